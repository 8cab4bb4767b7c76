// Arithmetic right shift with rounding and Q31 or Q15 saturation.
module nd_satround
  import nd_pkg::*;
  import nd_aslot_pkg::*;
#(
    parameter int unsigned InW = AccW
) (
    input  logic [    InW-1:0] value,
    input  logic [AmountW-1:0] amount,
    input  logic [        1:0] round_mode,
    input  logic [        1:0] sat_mode,
    output logic [   Xlen-1:0] result,
    output logic               sat
);

  localparam logic [1:0] RoundHalfUp = 2'd1;
  localparam logic [1:0] RoundEven = 2'd2;
  localparam logic [1:0] SatWord = 2'd1;
  localparam logic [1:0] SatHalf = 2'd2;
  localparam int unsigned ClampW = $clog2(InW + 1);

  // SHIFT
  // Amounts of InW and more give the same result as InW, so the shift is
  // clamped there.
  logic [ClampW-1:0] shift;
  logic [     InW:0] with_round;
  logic [   InW-1:0] shifted;
  logic              round_bit;
  logic [   InW-1:0] below_mask;
  logic              sticky;

  assign shift = (amount >= AmountW'(InW)) ? ClampW'(InW) : ClampW'(amount);
  assign with_round = $signed({value, 1'b0}) >>> shift;
  assign shifted = with_round[InW:1];
  assign round_bit = with_round[0];
  assign below_mask = (shift > ClampW'(1)) ? ~({InW{1'b1}} << (shift - ClampW'(1))) : '0;
  assign sticky = |(value & below_mask);

  // ROUND
  logic           increment;
  logic [InW-1:0] rounded;

  always_comb begin
    unique case (round_mode)
      RoundHalfUp: increment = round_bit;
      RoundEven: increment = round_bit && (sticky || shifted[0]);
      default: increment = 1'b0;
    endcase
  end

  assign rounded = shifted + InW'(increment);

  // SATURATE
  // A value fits w bits when every bit from w-1 upwards equals the sign.
  logic word_fits;
  logic half_fits;

  assign word_fits = (rounded[InW-1:Xlen-1] == '0) || (rounded[InW-1:Xlen-1] == '1);
  assign half_fits = (rounded[InW-1:HalfW-1] == '0) || (rounded[InW-1:HalfW-1] == '1);

  always_comb begin
    result = Xlen'(rounded);
    sat = 1'b0;
    unique case (sat_mode)
      SatWord: begin
        if (!word_fits) begin
          result = rounded[InW-1] ? {1'b1, {(Xlen - 1) {1'b0}}} : {1'b0, {(Xlen - 1) {1'b1}}};
          sat = 1'b1;
        end
      end
      SatHalf: begin
        if (half_fits) begin
          result = {{(Xlen - HalfW) {rounded[HalfW-1]}}, rounded[HalfW-1:0]};
        end else begin
          result = rounded[InW-1] ? {{(Xlen - HalfW + 1) {1'b1}}, {(HalfW - 1) {1'b0}}} :
              {{(Xlen - HalfW + 1) {1'b0}}, {(HalfW - 1) {1'b1}}};
          sat = 1'b1;
        end
      end
      default: ;
    endcase
  end

endmodule
