// Rounding increment and Q31 or Q15 saturation of a shifted value.
module nd_satround
  import nd_pkg::*;
#(
    parameter int unsigned InW = AccW
) (
    input  logic [ InW-1:0] shifted,
    input  logic            increment,
    input  logic [     1:0] sat_mode,
    output logic [Xlen-1:0] result,
    output logic            sat
);

  localparam logic [1:0] SatWord = 2'd1;
  localparam logic [1:0] SatHalf = 2'd2;

  // ROUND
  logic [InW-1:0] rounded;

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
