// Exactly-once retirement in program order, bound into nd_commit.
module nd_retire_checker
  import nd_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           valid_i,
    input logic           commit_i,
    input logic           trap_i,
    input logic           boundary_i,    // trap after a voted bundle, no bundle at C
    input logic [PcW-1:0] pc_i,
    input logic [PcW-1:0] next_pc_i,     // resolved next PC of the bundle at C
    input logic           redirect_i,
    input logic [PcW-1:0] redirect_pc_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // EXPECTED NEXT BUNDLE
  // Program order names the next bundle: the resolved next PC of the last
  // commit, or the target of the last redirect from C. The first bundle
  // after reset starts the chain.
  logic           retire;
  logic           expect_valid_q;
  logic [PcW-1:0] expect_pc_q;

  assign retire = valid_i && (commit_i || (trap_i && !boundary_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      expect_pc_q    <= '0;
    end else if (redirect_i) begin
      expect_valid_q <= 1'b1;
      expect_pc_q    <= redirect_pc_i;
    end else if (commit_i) begin
      expect_valid_q <= 1'b1;
      expect_pc_q    <= next_pc_i;
    end
  end

  // RETIREMENT
  a_retire_in_order :
  assert property (retire && expect_valid_q |-> pc_i == expect_pc_q)
  else $error("bundle %h retired where program order names %h", pc_i, expect_pc_q);

  a_retire_once :
  assert property (!(commit_i && trap_i))
  else $error("bundle %h committed and trapped", pc_i);

endmodule
