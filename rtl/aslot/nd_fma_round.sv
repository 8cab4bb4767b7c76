// Normalization, single rounding and packing of the FMA result in E4.
module nd_fma_round
  import nd_pkg::*;
#(
    parameter  int unsigned ExpW     = 8,
    parameter  int unsigned FracW    = 23,
    localparam int unsigned FpW      = ExpW + FracW + 1,
    localparam int unsigned SigW     = FracW + 1,
    localparam int unsigned FrameW   = 4 * SigW + 3,
    localparam int unsigned SumW     = FrameW + 1,
    localparam int unsigned CountW   = $clog2(SumW + 1),
    localparam int unsigned ExpCalcW = ExpW + 4
) (
    input  logic        [    SumW-1:0] magnitude,
    input  logic        [  CountW-1:0] zeros,
    input  logic                       sticky,
    input  logic signed [ExpCalcW-1:0] frame_top,  // biased exponent of the top frame bit
    input  logic        [  CountW-1:0] limit,      // shift that reaches the subnormal boundary
    input  logic                       sign,
    input  frm_e                       rounding,
    output logic        [     FpW-1:0] result,
    output logic        [   FlagW-1:0] flags
);

  localparam int unsigned PackW = ExpCalcW + FracW;
  localparam logic [ExpW-1:0] ExpOnes = '1;

  function automatic logic round_up(frm_e mode, logic negative, logic lsb, logic guard, logic rest);
    unique case (mode)
      FrmRtz:  return 1'b0;
      FrmRdn:  return negative && (guard || rest);
      FrmRup:  return !negative && (guard || rest);
      default: return guard && (rest || lsb);
    endcase
  endfunction

  // NORMALIZE
  // The shift stops at the subnormal boundary, where the exponent field is 1
  // and the leading bit may be zero.
  logic signed [ExpCalcW-1:0] top_exp;  // exponent of the leading one, unbounded
  logic        [  CountW-1:0] amount;
  logic        [    SumW-1:0] normalized;
  logic        [    SigW-1:0] significand;
  logic                       guard;
  logic                       rest;
  logic signed [ExpCalcW-1:0] exponent;

  assign top_exp     = frame_top - ExpCalcW'(zeros);
  assign amount      = (zeros < limit) ? zeros : limit;

  assign normalized  = magnitude << amount;
  assign significand = normalized[SumW-1-:SigW];
  assign guard       = normalized[SumW-1-SigW];
  assign rest        = (|normalized[SumW-2-SigW:0]) || sticky;
  assign exponent    = frame_top - ExpCalcW'(amount);

  // ROUND
  logic             increment;
  logic [PackW-1:0] packed_value;
  logic [PackW-1:0] rounded;
  logic             overflow;
  logic             inexact;

  assign increment = round_up(rounding, sign, significand[0], guard, rest);
  assign packed_value = {significand[SigW-1] ? exponent : '0, significand[SigW-2:0]};

  nd_fma_adder #(
      .Width(PackW)
  ) u_increment (
      .a       (packed_value),
      .b       ('0),
      .carry_in(increment),
      .sum     (rounded)
  );

  assign overflow = $signed(rounded[PackW-1:FracW]) >= $signed(ExpCalcW'(ExpOnes));
  assign inexact  = guard || rest;

  // TININESS AFTER ROUNDING
  // Only a leading one just below the normal range can round up into it. At
  // that exponent the normalized value sits one place lower, so the wide
  // significand is the rounded one plus the guard bit.
  logic wide_guard;
  logic wide_rest;
  logic wide_carry;
  logic tiny;

  assign wide_guard = normalized[SumW-2-SigW];
  assign wide_rest = (|normalized[SumW-3-SigW:0]) || sticky;
  assign wide_carry = (&significand[SigW-2:0]) && guard && round_up(
      rounding, sign, guard, wide_guard, wide_rest
  );
  assign tiny = (top_exp < 0) || (top_exp == 0 && !wide_carry);

  // PACK
  logic to_infinity;
  logic exact_zero;

  assign to_infinity = (rounding == FrmRne) || (rounding == FrmRup && !sign)
      || (rounding == FrmRdn && sign);
  assign exact_zero = magnitude == '0 && !sticky;

  always_comb begin
    flags = '0;
    if (exact_zero) begin
      result = {rounding == FrmRdn, {(FpW - 1) {1'b0}}};
    end else if (overflow) begin
      result = to_infinity ? {sign, ExpOnes, {FracW{1'b0}}} :
          {sign, ExpOnes - ExpW'(1), {FracW{1'b1}}};
      flags[FlagOf] = 1'b1;
      flags[FlagNx] = 1'b1;
    end else begin
      result = {sign, rounded[FpW-2:0]};
      flags[FlagNx] = inexact;
      flags[FlagUf] = inexact && tiny;
    end
  end

endmodule
