// Effective address and updated pointer of one load-store syllable.
module nd_agu
  import nd_pkg::*;
(
    input  logic   [  AddrW-1:0] ptr_i,
    input  logic   [  AddrW-1:0] step_i,   // sign-extended offset or modifier
    input  logic   [  AddrW-1:0] base_i,
    input  logic   [  AddrW-1:0] len_i,
    input  amode_e               amode_i,
    input  logic                 circ_i,
    output logic   [2*AddrW-1:0] result_o  // {updated pointer, effective address}
);

  logic [  AddrW-1:0] sum;
  logic [  AddrW-1:0] buffer_end;
  logic [  AddrW-1:0] sum_less_len;
  logic [  AddrW-1:0] sum_plus_len;
  logic [  AddrW-1:0] wrapped;
  logic [  AddrW-1:0] address;
  // Fault injection forces this net, so it stays a named net at the output.
  wire  [2*AddrW-1:0] result;

  // The wrap candidates are three-operand sums next to the plain sum, so only the compare and
  // a mux follow the adders.
  assign sum = ptr_i + step_i;
  assign buffer_end = base_i + len_i;
  assign sum_less_len = ptr_i + step_i - len_i;
  assign sum_plus_len = ptr_i + step_i + len_i;

  // CIRCULAR WRAP
  always_comb begin
    wrapped = sum;
    if (circ_i && len_i != '0 && (amode_i == AmPostImm || amode_i == AmPostMod)) begin
      if (sum >= buffer_end) begin
        wrapped = sum_less_len;
      end else if (sum < base_i) begin
        wrapped = sum_plus_len;
      end
    end
  end

  assign address  = (amode_i == AmOffset || amode_i == AmIndex) ? sum : ptr_i;

  assign result   = {wrapped, address};
  assign result_o = result;

endmodule
