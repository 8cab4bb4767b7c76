// Concurrent assertions on the result and flags that nd_fma presents from E4.
module nd_fma_checker
  import nd_pkg::*;
#(
    parameter int unsigned ExpW  = FpExpW,
    parameter int unsigned FracW = FpFracW
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                valid,
    input logic                en_e2,
    input logic                en_e3,
    input logic                en_e4,
    input logic [ExpW+FracW:0] result,
    input logic [   FlagW-1:0] flags
);

  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic [ExpW+FracW:0] CanonicalNan = {1'b0, ExpOnes, 1'b1, {(FracW - 1) {1'b0}}};

  // E4 OCCUPANCY
  logic valid_e2;
  logic valid_e3;
  logic valid_e4;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_e2 <= 1'b0;
      valid_e3 <= 1'b0;
      valid_e4 <= 1'b0;
    end else begin
      if (en_e2) valid_e2 <= valid;
      if (en_e3) valid_e3 <= valid_e2;
      if (en_e4) valid_e4 <= valid_e3;
    end
  end

  logic result_nan;

  assign result_nan = result[FracW+:ExpW] == ExpOnes && result[FracW-1:0] != '0;

  // RESULT AND FLAGS
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_e4 |-> !$isunknown(
      {result, flags}
  ));

  a_integer_flags_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_e4 |-> flags[FlagNx-1:0] == '0 && !flags[FlagDz]);

  a_nan_canonical :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_e4 && result_nan |-> result == CanonicalNan);

  a_invalid_gives_nan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_e4 && flags[FlagNv] |-> result == CanonicalNan && !flags[FlagNx]);

  a_underflow_inexact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_e4 && (flags[FlagUf] || flags[FlagOf]) |-> flags[FlagNx]);

  a_overflow_not_tiny :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_e4 |-> !(flags[FlagOf] && flags[FlagUf]));

  c_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_e4 && flags[FlagUf]);

  c_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_e4 && flags[FlagOf]);

  c_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_e4 && flags[FlagNv]);

endmodule
