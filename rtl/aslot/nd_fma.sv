// IEEE 754 fused multiply-add of an arithmetic slot.
module nd_fma
  import nd_pkg::*;
#(
    parameter  int unsigned ExpW  = FpExpW,
    parameter  int unsigned FracW = FpFracW,
    localparam int unsigned FpW   = ExpW + FracW + 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid,     // an FMA syllable is in E1
    input  aop_e             opcode,
    input  frm_e             rounding,  // resolved in D, never FrmDyn
    input  logic [  FpW-1:0] a,
    input  logic [  FpW-1:0] b,
    input  logic [  FpW-1:0] c,
    input  logic             en_e2,
    input  logic             en_e3,
    input  logic             en_e4,
    output logic [  FpW-1:0] result,    // of the syllable in E4
    output wire  [FlagW-1:0] flags      // a net, so that one flag can be forced
);

  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned FrameW = 4 * SigW + 3;
  localparam int unsigned SumW = FrameW + 1;
  localparam int unsigned CountW = $clog2(SumW + 1);
  localparam int unsigned ExpCalcW = ExpW + 4;
  localparam int unsigned Bias = 2 ** (ExpW - 1) - 1;
  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic [ExpCalcW-1:0] DistanceBase = ExpCalcW'(SigW + 3) - ExpCalcW'(Bias);
  localparam logic [FpW-1:0] CanonicalNan = {1'b0, ExpOnes, 1'b1, {(FracW - 1) {1'b0}}};

  // OPERAND SELECT
  // FADD and FSUB run as s1 * 1.0 + s2. FMUL adds a zero that takes no part
  // in the sign of a zero result.
  logic           add_only;
  logic           mul_only;
  logic           negate_product;
  logic           negate_addend;
  logic [FpW-1:0] operand_c;

  assign add_only       = opcode inside {OpFadd, OpFsub};
  assign mul_only       = opcode == OpFmul;
  assign negate_product = opcode inside {OpFnmsub, OpFnmadd};
  assign negate_addend  = opcode inside {OpFmsub, OpFnmadd, OpFsub};
  assign operand_c      = add_only ? b : mul_only ? '0 : c;

  // E1 UNPACK
  // The class of s2 is replaced by that of 1.0 for FADD and FSUB, while the
  // multiplier takes the significand of s2 as it is and its output is replaced.
  logic            sign_a;
  logic            sign_b;
  logic            sign_c;
  logic [ExpW-1:0] exp_a;
  logic [ExpW-1:0] exp_b;
  logic [ExpW-1:0] exp_c;
  logic [SigW-1:0] sig_a;
  logic [SigW-1:0] sig_b;
  logic [SigW-1:0] sig_c;
  logic [     2:0] zero;
  logic [     2:0] infinite;
  logic [     2:0] nan;
  logic [     2:0] signalling;
  logic            raw_sign_b;
  logic [ExpW-1:0] raw_exp_b;
  logic            raw_zero_b;
  logic            raw_infinite_b;
  logic            raw_nan_b;
  logic            raw_signalling_b;

  nd_fma_class #(
      .ExpW (ExpW),
      .FracW(FracW)
  ) u_class_a (
      .value      (a),
      .sign       (sign_a),
      .exponent   (exp_a),
      .significand(sig_a),
      .zero       (zero[0]),
      .infinite   (infinite[0]),
      .nan        (nan[0]),
      .signalling (signalling[0])
  );

  nd_fma_class #(
      .ExpW (ExpW),
      .FracW(FracW)
  ) u_class_b (
      .value      (b),
      .sign       (raw_sign_b),
      .exponent   (raw_exp_b),
      .significand(sig_b),
      .zero       (raw_zero_b),
      .infinite   (raw_infinite_b),
      .nan        (raw_nan_b),
      .signalling (raw_signalling_b)
  );

  assign sign_b        = raw_sign_b && !add_only;
  assign exp_b         = add_only ? ExpW'(Bias) : raw_exp_b;
  assign zero[1]       = raw_zero_b && !add_only;
  assign infinite[1]   = raw_infinite_b && !add_only;
  assign nan[1]        = raw_nan_b && !add_only;
  assign signalling[1] = raw_signalling_b && !add_only;

  nd_fma_class #(
      .ExpW (ExpW),
      .FracW(FracW)
  ) u_class_c (
      .value      (operand_c),
      .sign       (sign_c),
      .exponent   (exp_c),
      .significand(sig_c),
      .zero       (zero[2]),
      .infinite   (infinite[2]),
      .nan        (nan[2]),
      .signalling (signalling[2])
  );

  // E1 SPECIAL RESULTS
  // NaN, infinite and zero products never reach the adder. A zero product
  // returns the addend exactly, so the frame only sees nonzero products.
  logic           product_sign;
  logic           addend_sign;
  logic           inf_times_zero;
  logic           product_inf;
  logic           invalid;
  logic           nan_result;
  logic           special;
  logic           zero_sign;
  logic [FpW-1:0] special_value;

  assign product_sign = sign_a ^ sign_b ^ negate_product;
  assign addend_sign = sign_c ^ negate_addend;
  assign inf_times_zero = (infinite[0] && zero[1]) || (zero[0] && infinite[1]);
  assign product_inf = (infinite[0] || infinite[1]) && !nan[0] && !nan[1] && !inf_times_zero;
  assign invalid        = (|signalling) || inf_times_zero
      || (product_inf && infinite[2] && product_sign != addend_sign);
  assign nan_result = (|nan) || invalid;
  assign special = nan_result || (|infinite) || zero[0] || zero[1];

  always_comb begin
    if (mul_only || product_sign == addend_sign) begin
      zero_sign = product_sign;
    end else begin
      zero_sign = rounding == FrmRdn;
    end
  end

  always_comb begin
    if (nan_result) begin
      special_value = CanonicalNan;
    end else if (product_inf) begin
      special_value = {product_sign, ExpOnes, {FracW{1'b0}}};
    end else if (infinite[2]) begin
      special_value = {addend_sign, ExpOnes, {FracW{1'b0}}};
    end else if (zero[2]) begin
      special_value = {zero_sign, {(FpW - 1) {1'b0}}};
    end else begin
      special_value = {addend_sign, operand_c[FpW-2:0]};
    end
  end

  // E1 PRODUCT AND DISTANCE
  // For FADD and FSUB the product s1 * 1.0 replaces the array output, which
  // keeps the select off the array inputs. distance is how far the addend
  // must move down from the top of the frame.
  logic        [   ProdW-1:0] array_sum;
  logic        [   ProdW-1:0] array_carry;
  logic        [   ProdW-1:0] product_sum;
  logic        [   ProdW-1:0] product_carry;
  logic signed [ExpCalcW-1:0] distance;

  nd_fma_mul #(
      .SigW(SigW)
  ) u_mul (
      .a    (sig_a),
      .b    (sig_b),
      .sum  (array_sum),
      .carry(array_carry)
  );

  assign product_sum = add_only ? ProdW'(sig_a) << FracW : array_sum;
  assign product_carry = add_only ? '0 : array_carry;
  assign distance = ExpCalcW'(exp_a) + ExpCalcW'(exp_b) - ExpCalcW'(exp_c) + DistanceBase;

  // E2 REGISTERS
  logic                       valid_e2;
  logic                       special_e2;
  logic        [     FpW-1:0] special_value_e2;
  logic                       invalid_e2;
  frm_e                       rounding_e2;
  logic        [   ProdW-1:0] product_sum_e2;
  logic        [   ProdW-1:0] product_carry_e2;
  logic        [    SigW-1:0] sig_c_e2;
  logic        [    ExpW-1:0] exp_c_e2;
  logic signed [ExpCalcW-1:0] distance_e2;
  logic                       product_sign_e2;
  logic                       addend_sign_e2;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_e2 <= 1'b0;
    end else if (en_e2) begin
      valid_e2 <= valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_e2 && valid) begin
      special_e2       <= special;
      special_value_e2 <= special_value;
      invalid_e2       <= invalid;
      rounding_e2      <= rounding;
      product_sum_e2   <= product_sum;
      product_carry_e2 <= product_carry;
      sig_c_e2         <= sig_c;
      exp_c_e2         <= exp_c;
      distance_e2      <= distance;
      product_sign_e2  <= product_sign;
      addend_sign_e2   <= addend_sign;
    end
  end

  // E2 PRODUCT AND ALIGN
  logic        [   ProdW-1:0] product;
  logic        [  FrameW-1:0] addend;
  logic                       addend_sticky;
  logic signed [ExpCalcW-1:0] frame_exp;

  nd_fma_adder #(
      .Width(ProdW)
  ) u_product (
      .a       (product_sum_e2),
      .b       (product_carry_e2),
      .carry_in(1'b0),
      .sum     (product)
  );

  nd_fma_align #(
      .ExpW (ExpW),
      .FracW(FracW)
  ) u_align (
      .addend_sig(sig_c_e2),
      .addend_exp(exp_c_e2),
      .distance  (distance_e2),
      .addend    (addend),
      .sticky    (addend_sticky),
      .frame_exp (frame_exp)
  );

  // E3 REGISTERS
  logic                       valid_e3;
  logic                       special_e3;
  logic        [     FpW-1:0] special_value_e3;
  logic                       invalid_e3;
  frm_e                       rounding_e3;
  logic        [   ProdW-1:0] product_e3;
  logic        [  FrameW-1:0] addend_e3;
  logic                       sticky_e3;
  logic signed [ExpCalcW-1:0] frame_exp_e3;
  logic                       product_sign_e3;
  logic                       addend_sign_e3;
  logic                       subtract_e3;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_e3 <= 1'b0;
    end else if (en_e3) begin
      valid_e3 <= valid_e2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_e3 && valid_e2) begin
      special_e3       <= special_e2;
      special_value_e3 <= special_value_e2;
      invalid_e3       <= invalid_e2;
      rounding_e3      <= rounding_e2;
      product_e3       <= product;
      addend_e3        <= addend;
      sticky_e3        <= addend_sticky;
      frame_exp_e3     <= frame_exp;
      product_sign_e3  <= product_sign_e2;
      addend_sign_e3   <= addend_sign_e2;
      subtract_e3      <= product_sign_e2 != addend_sign_e2;
    end
  end

  // E3 ADD
  logic [  SumW-1:0] magnitude;
  logic              sum_sign;
  logic [CountW-1:0] zeros;

  nd_fma_add #(
      .FracW(FracW)
  ) u_add (
      .product     (product_e3),
      .addend      (addend_e3),
      .sticky      (sticky_e3),
      .subtract    (subtract_e3),
      .product_sign(product_sign_e3),
      .addend_sign (addend_sign_e3),
      .magnitude   (magnitude),
      .sign        (sum_sign),
      .zeros       (zeros)
  );

  // E3 NORMALIZE LIMIT
  // The exponent of the top frame bit and the shift that stops at the
  // subnormal boundary are prepared here, off the E4 path. The limit is
  // clamped to the shifter range, which changes no shift.
  logic signed [ExpCalcW-1:0] frame_top;
  logic signed [ExpCalcW-1:0] boundary;
  logic        [  CountW-1:0] limit;

  assign frame_top = frame_exp_e3 + ExpCalcW'(FrameW);
  assign boundary  = frame_top - ExpCalcW'(1);

  always_comb begin
    if (boundary < 0) begin
      limit = '0;
    end else if (boundary > $signed(ExpCalcW'(SumW))) begin
      limit = CountW'(SumW);
    end else begin
      limit = CountW'(boundary);
    end
  end

  // E4 REGISTERS
  logic                       special_e4;
  logic        [     FpW-1:0] special_value_e4;
  logic                       invalid_e4;
  frm_e                       rounding_e4;
  logic        [    SumW-1:0] magnitude_e4;
  logic        [  CountW-1:0] zeros_e4;
  logic                       sticky_e4;
  logic signed [ExpCalcW-1:0] frame_top_e4;
  logic        [  CountW-1:0] limit_e4;
  logic                       sign_e4;

  always_ff @(posedge clk_i) begin
    if (en_e4 && valid_e3) begin
      special_e4       <= special_e3;
      special_value_e4 <= special_value_e3;
      invalid_e4       <= invalid_e3;
      rounding_e4      <= rounding_e3;
      magnitude_e4     <= magnitude;
      zeros_e4         <= zeros;
      sticky_e4        <= sticky_e3;
      frame_top_e4     <= frame_top;
      limit_e4         <= limit;
      sign_e4          <= sum_sign;
    end
  end

  // E4 ROUND
  logic [  FpW-1:0] rounded;
  logic [FlagW-1:0] rounded_flags;

  nd_fma_round #(
      .ExpW (ExpW),
      .FracW(FracW)
  ) u_round (
      .magnitude(magnitude_e4),
      .zeros    (zeros_e4),
      .sticky   (sticky_e4),
      .frame_top(frame_top_e4),
      .limit    (limit_e4),
      .sign     (sign_e4),
      .rounding (rounding_e4),
      .result   (rounded),
      .flags    (rounded_flags)
  );

  // RESULT
  // The result and the flags leave through continuous assignments, so that a
  // value the testbench forces on either ends with the release.
  logic [  FpW-1:0] result_e4;
  logic [FlagW-1:0] flags_e4;

  always_comb begin
    if (special_e4) begin
      result_e4 = special_value_e4;
      flags_e4 = '0;
      flags_e4[FlagNv] = invalid_e4;
    end else begin
      result_e4 = rounded;
      flags_e4  = rounded_flags;
    end
  end

  assign result = result_e4;
  assign flags  = flags_e4;

endmodule
