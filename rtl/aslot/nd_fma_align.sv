// Alignment of the addend significand against the product in FMA stage E2.
module nd_fma_align #(
    parameter  int unsigned ExpW     = 8,
    parameter  int unsigned FracW    = 23,
    localparam int unsigned SigW     = FracW + 1,
    localparam int unsigned FrameW   = 4 * SigW + 3,
    localparam int unsigned ExpCalcW = ExpW + 4
) (
    input logic [SigW-1:0] addend_sig,
    input logic [ExpW-1:0] addend_exp,
    input logic signed [ExpCalcW-1:0] distance,  // addend shift down from the frame top
    output logic [FrameW-1:0] addend,
    output logic sticky,
    output logic signed [ExpCalcW-1:0] frame_exp  // biased exponent of frame bit 0
);

  localparam int unsigned TailW = SigW + 1;
  localparam int unsigned AddendLsb = TailW + 2 * SigW + 2;
  localparam int unsigned AmountW = $clog2(FrameW + 1);

  // SHIFT AMOUNT
  // A negative distance means the addend is so far above the product that
  // the product only acts as a sticky bit, so the addend stays at the top
  // and the frame takes its exponent from the addend.
  logic               clamped;
  logic [AmountW-1:0] amount;

  assign clamped = distance < 0;

  always_comb begin
    if (clamped) begin
      amount = '0;
    end else if (distance > $signed(ExpCalcW'(FrameW))) begin
      amount = AmountW'(FrameW);
    end else begin
      amount = AmountW'(distance);
    end
  end

  // ALIGNMENT
  logic [2*FrameW-1:0] placed;
  logic [2*FrameW-1:0] shifted;

  assign placed = {addend_sig, {(2 * FrameW - SigW) {1'b0}}};
  assign shifted = placed >> amount;
  assign addend = shifted[2*FrameW-1:FrameW];
  assign sticky = |shifted[FrameW-1:0];

  // FRAME EXPONENT
  assign frame_exp = ExpCalcW'(addend_exp) - ExpCalcW'(SigW - 1 + AddendLsb)
      + (clamped ? '0 : distance);

endmodule
