// Sum or difference of product and addend in FMA stage E3, with its leading zeros.
module nd_fma_add #(
    parameter  int unsigned FracW  = 23,
    localparam int unsigned SigW   = FracW + 1,
    localparam int unsigned FrameW = 4 * SigW + 3,
    localparam int unsigned SumW   = FrameW + 1,
    localparam int unsigned CountW = $clog2(SumW + 1)
) (
    input  logic [2*SigW-1:0] product,
    input  logic [FrameW-1:0] addend,
    input  logic              sticky,
    input  logic              subtract,
    input  logic              product_sign,
    input  logic              addend_sign,
    output logic [  SumW-1:0] magnitude,
    output logic              sign,
    output logic [CountW-1:0] zeros
);

  localparam int unsigned TailW = SigW + 1;

  // SUM AND DIFFERENCES
  // A sticky addend tail is only possible when the product is at least four
  // times the addend, so the forward difference takes the borrow and the
  // backward one never needs it. The borrow goes in as the carry-in of the
  // complemented addend, so each difference is one two-input adder.
  logic [SumW-1:0] framed;
  logic [SumW-1:0] addend_wide;
  logic [SumW-1:0] sum;
  logic [  SumW:0] forward;
  logic [SumW-1:0] backward;

  assign framed      = SumW'(product) << TailW;
  assign addend_wide = SumW'(addend);

  nd_fma_adder #(
      .Width(SumW)
  ) u_sum (
      .a       (framed),
      .b       (addend_wide),
      .carry_in(1'b0),
      .sum     (sum)
  );

  nd_fma_adder #(
      .Width(SumW + 1)
  ) u_forward (
      .a       ({1'b0, framed}),
      .b       ({1'b1, ~addend_wide}),
      .carry_in(!sticky),
      .sum     (forward)
  );

  nd_fma_adder #(
      .Width(SumW)
  ) u_backward (
      .a       (addend_wide),
      .b       (~framed),
      .carry_in(1'b1),
      .sum     (backward)
  );

  always_comb begin
    if (!subtract) begin
      magnitude = sum;
      sign      = product_sign;
    end else if (!forward[SumW]) begin
      magnitude = forward[SumW-1:0];
      sign      = product_sign;
    end else begin
      magnitude = backward;
      sign      = addend_sign;
    end
  end

  // LEADING ZEROS
  nd_fma_lzc #(
      .Width(SumW)
  ) u_lzc (
      .value(magnitude),
      .zeros(zeros)
  );

endmodule
