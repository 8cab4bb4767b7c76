// Assertions on the operand bypass of nd_operands, bound into it.
module nd_operands_checker
  import nd_pkg::*;
#(
    parameter int unsigned NumOperands = 3 * NumAslots + 2 * NumLslots + 1,
    parameter int unsigned NumLate = NumWrPorts,
    parameter int unsigned NumEarly = 4 * NumAslots + 4 * NumLslots,
    parameter int unsigned IdxW = RegAddrW
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 e1_valid,
    input logic [NumOperands-1:0]               use_e1,
    input logic [NumOperands-1:0][    IdxW-1:0] idx_e1,
    input logic [    NumLate-1:0]               late_valid,
    input logic [    NumLate-1:0][    IdxW-1:0] late_idx,
    input logic [NumOperands-1:0][ NumLate-1:0] late_first,
    input logic [NumOperands-1:0][NumEarly-1:0] early_first,
    input logic [NumOperands-1:0]               early_hit
);

  // For a live bundle in E1, the W match found a cycle ahead equals a compare of the W
  // writes with its operands.
  for (genvar p = 0; p < NumOperands; p++) begin : g_operand
    logic [NumLate-1:0] match;
    logic [NumLate-1:0] first;

    always_comb begin
      for (int unsigned s = 0; s < NumLate; s++) begin
        match[s] = use_e1[p] && late_valid[s] && late_idx[s] == idx_e1[p];
      end
      for (int unsigned s = 0; s < NumLate; s++) begin
        first[s] = match[s] && ((match & ((NumLate'(1) << s) - NumLate'(1))) == '0);
      end
    end

    a_early_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid |-> early_hit[p] == |early_first[p]);

    a_late_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid |-> late_first[p] == first);
  end

endmodule
