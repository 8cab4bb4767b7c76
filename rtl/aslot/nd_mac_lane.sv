// One MAC lane, a 17x17 signed multiplier with a sign control per operand.
module nd_mac_lane
  import nd_pkg::*;
  import nd_aslot_pkg::*;
(
    input  logic [HalfW-1:0] a,
    input  logic [HalfW-1:0] b,
    input  logic             a_unsigned,
    input  logic             b_unsigned,
    output logic [ProdW-1:0] result
);

  logic signed [LaneW-1:0] factor_a;
  logic signed [LaneW-1:0] factor_b;

  assign factor_a = {a[HalfW-1] & !a_unsigned, a};
  assign factor_b = {b[HalfW-1] & !b_unsigned, b};
  assign result   = factor_a * factor_b;

endmodule
