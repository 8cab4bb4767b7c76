// Arithmetic right shift that also decides the rounding increment.
module nd_round_shift
  import nd_pkg::*;
  import nd_aslot_pkg::*;
#(
    parameter int unsigned InW = AccW
) (
    input  logic [    InW-1:0] value,
    input  logic [AmountW-1:0] amount,
    input  logic [        1:0] round_mode,
    output logic [    InW-1:0] shifted,
    output logic               increment
);

  localparam logic [1:0] RoundHalfUp = 2'd1;
  localparam logic [1:0] RoundEven = 2'd2;
  localparam int unsigned ClampW = $clog2(InW + 1);

  // SHIFT
  // Amounts of InW and more give the same result as InW, so the shift is
  // clamped there.
  logic [ClampW-1:0] shift;
  logic [     InW:0] with_round;
  logic              round_bit;
  logic [   InW-1:0] below_mask;
  logic              sticky;

  assign shift = (amount >= AmountW'(InW)) ? ClampW'(InW) : ClampW'(amount);
  assign with_round = $signed({value, 1'b0}) >>> shift;
  assign shifted = with_round[InW:1];
  assign round_bit = with_round[0];
  assign below_mask = (shift > ClampW'(1)) ? ~({InW{1'b1}} << (shift - ClampW'(1))) : '0;
  assign sticky = |(value & below_mask);

  // ROUND DECISION
  always_comb begin
    unique case (round_mode)
      RoundHalfUp: increment = round_bit;
      RoundEven: increment = round_bit && (sticky || shifted[0]);
      default: increment = 1'b0;
    endcase
  end

endmodule
