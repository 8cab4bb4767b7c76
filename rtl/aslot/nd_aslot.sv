// One arithmetic slot with its ALU, shifter, MAC lanes and FMA.
module nd_aslot
  import nd_pkg::*;
  import nd_aslot_pkg::*;
#(
    parameter bit HasFma = 1'b1  // A3 has no FMA
) (
    input logic            clk_i,
    input logic            rst_ni,
          nd_aslot_if.slot io
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned SumW = AccW + 2;  // accumulator plus term, before saturation
  localparam int unsigned ClampW = AccW + 2;  // 32x32 term after the clamp
  localparam int unsigned ClampSumW = ClampW + 1;
  localparam logic [LongW-1:0] Q31Half = LongW'(1) << (Xlen - 2);
  localparam logic [AmountW-1:0] Q15Shift = AmountW'(HalfW - 1);
  localparam logic [1:0] RoundHalfUp = 2'd1;
  localparam logic [1:0] SatHalf = 2'd2;

  // E1 DECODE
  // The hold and flush of E1 settle late, so they only decide what E2 takes. The
  // lanes are steered by the registered E1 state alone.
  kind_e            e1_kind;
  kind_e            e1_lane_kind;
  logic             e1_mac;
  logic             e1_shift;
  logic  [CtlW-1:0] e1_ctl;

  assign e1_kind = io.e1_valid ? op_kind(io.e1_op.opcode) : KindNone;
  assign e1_lane_kind = io.e1_live ? op_kind(io.e1_op.opcode) : KindNone;
  assign e1_mac = io.e1_live && (aop_class(io.e1_op.opcode) == OpcMac);
  assign e1_shift = aop_class(io.e1_op.opcode) == OpcShf;
  assign e1_ctl = io.e1_op.ctl;

  // ALU AND SHIFTER
  logic [Xlen-1:0] alu_result;
  logic            alu_sat;
  logic [Xlen-1:0] shift_result;
  logic            shift_sat;

  nd_alu u_alu (
      .opcode(io.e1_op.opcode),
      .a     (io.e1_a),
      .b     (io.e1_b),
      .c     (io.e1_c),
      .result(alu_result),
      .sat   (alu_sat)
  );

  nd_shifter u_shifter (
      .opcode(io.e1_op.opcode),
      .a     (io.e1_a),
      .b     (io.e1_b),
      .result(shift_result),
      .sat   (shift_sat)
  );

  // E2 REGISTERS
  kind_e                           kind_e2;
  logic  [    CtlW-1:0]            ctl_e2;
  logic  [ AmountW-1:0]            amount_e2;
  logic  [    Xlen-1:0]            res_e2_q;
  logic                            sat_e2_q;
  logic  [NumLanes-1:0][ProdW-1:0] prod_e2;
  logic  [    AccW-1:0]            acc_e2;
  logic  [    Xlen-1:0]            opa_e2;
  logic  [    Xlen-1:0]            opb_e2;

  // LANE OPERANDS
  // The second pass of CMULQ, MAC32 and MUL32 runs while the syllable sits in
  // E2. A live MAC-class syllable in E1 keeps the lanes, because issue never
  // places one behind a two-pass syllable, so E2 then holds a bubble. This
  // holds while E1 waits too, as E2 then keeps the syllable ahead or a bubble.
  logic                            second_pass;
  logic                            two_pass_e2_q;  // kind_e2 is a two-pass kind
  logic                            cmulq_e2_q;  // kind_e2 is CMULQ
  logic  [    Xlen-1:0]            lane_src_a;
  logic  [    Xlen-1:0]            lane_src_b;
  logic  [    CtlW-1:0]            lane_ctl;
  logic  [NumLanes-1:0][HalfW-1:0] lane_a;
  logic  [NumLanes-1:0][HalfW-1:0] lane_b;
  logic  [NumLanes-1:0]            lane_a_unsigned;
  logic  [NumLanes-1:0]            lane_b_unsigned;
  logic  [NumLanes-1:0][ProdW-1:0] lane_result;

  // The kind of E2 is decoded as it is loaded, so the lane muxes are steered from flops.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      two_pass_e2_q <= 1'b0;
      cmulq_e2_q    <= 1'b0;
    end else if (io.en_e2) begin
      two_pass_e2_q <= two_pass(e1_kind);
      cmulq_e2_q    <= e1_kind == KindCmulq;
    end
  end

  assign second_pass = two_pass_e2_q && !e1_mac;
  assign lane_src_a = second_pass ? opa_e2 : io.e1_a;
  assign lane_src_b = second_pass ? opb_e2 : io.e1_b;
  assign lane_ctl = second_pass ? ctl_e2 : e1_ctl;

  always_comb begin
    lane_a[0] = lane_src_a[HalfW-1:0];
    lane_a[1] = lane_src_a[Xlen-1:HalfW];
    lane_b[0] = lane_src_b[HalfW-1:0];
    lane_b[1] = lane_src_b[Xlen-1:HalfW];
    lane_a_unsigned = {NumLanes{lane_ctl[CtlUns1]}};
    lane_b_unsigned = {NumLanes{lane_ctl[CtlUns2]}};
    if (second_pass) begin
      if (cmulq_e2_q) begin
        // imaginary cross products
        lane_b[0] = lane_src_b[Xlen-1:HalfW];
        lane_b[1] = lane_src_b[HalfW-1:0];
      end else begin
        // high half of s2 against both halves of s1
        lane_b[0] = lane_src_b[Xlen-1:HalfW];
        lane_a_unsigned[0] = 1'b1;
      end
    end else begin
      unique case (e1_lane_kind)
        KindCmaci: begin
          lane_b[0] = lane_src_b[Xlen-1:HalfW];
          lane_b[1] = lane_src_b[HalfW-1:0];
        end
        KindMac32, KindMul32: begin
          // low half of s2 against both halves of s1
          lane_b[1] = lane_src_b[HalfW-1:0];
          lane_a_unsigned[0] = 1'b1;
          lane_b_unsigned = '1;
        end
        default: ;
      endcase
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    nd_mac_lane u_mac_lane (
        .a         (lane_a[lane]),
        .b         (lane_b[lane]),
        .a_unsigned(lane_a_unsigned[lane]),
        .b_unsigned(lane_b_unsigned[lane]),
        .result    (lane_result[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_e2 <= KindNone;
    end else if (io.en_e2) begin
      kind_e2 <= e1_kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (io.en_e2) begin
      ctl_e2    <= e1_ctl;
      amount_e2 <= io.e1_op.src2;
      res_e2_q  <= e1_shift ? shift_result : alu_result;
      sat_e2_q  <= e1_shift ? shift_sat : alu_sat;
      prod_e2   <= lane_result;
      acc_e2    <= io.e1_acc;
      opa_e2    <= io.e1_a;
      opb_e2    <= io.e1_b;
    end
  end

  // E2 EXTRACT SHIFT
  logic [AccW-1:0] extract_shifted_e2;
  logic            extract_increment_e2;

  nd_round_shift #(
      .InW(AccW)
  ) u_extract_shift (
      .value     (acc_e2),
      .amount    (amount_e2),
      .round_mode(ctl_e2[CtlRndLsb+:2]),
      .shifted   (extract_shifted_e2),
      .increment (extract_increment_e2)
  );

  // E2 COMBINE
  // The wide sums of the E2 to E4 stages use carry-select adders, because a
  // plain adder of this width is built as a ripple chain that misses the clock.
  logic [TermW-1:0] prod0_wide;
  logic [TermW-1:0] prod1_wide;
  logic             pair_subtract;
  logic [TermW-1:0] pair_sum;
  logic [TermW-1:0] term_e2;
  logic [LongW-1:0] first_low;
  logic [LongW-1:0] first_high;
  logic [LongW-1:0] first_round;
  logic [LongW-1:0] first_save_sum;
  logic [LongW-1:0] first_save_carry;
  logic [LongW-1:0] first_pass_sum;

  assign prod0_wide = TermW'($signed(prod_e2[0]));
  assign prod1_wide = TermW'($signed(prod_e2[1]));
  assign pair_subtract = kind_e2 inside {KindCmacr, KindCmulq};

  nd_add_select #(
      .Width(TermW)
  ) u_pair_add (
      .a       (prod0_wide),
      .b       (pair_subtract ? ~prod1_wide : prod1_wide),
      .carry_in(pair_subtract),
      .sum     (pair_sum)
  );

  always_comb begin
    unique case (kind_e2)
      KindMac2s, KindCmaci, KindCmacr, KindCmulq: term_e2 = pair_sum;
      KindAccw: term_e2 = ctl_e2[CtlUns1] ? TermW'(opa_e2) : TermW'($signed(opa_e2));
      default: term_e2 = prod0_wide;
    endcase
  end

  // first pass of the 32x32 product, with the Q31 rounding half
  assign first_low = LongW'($signed(prod_e2[0]));
  assign first_high = LongW'($signed(prod_e2[1])) << HalfW;
  assign first_round = ctl_e2[CtlQ31] ? Q31Half : '0;
  assign first_save_sum = first_low ^ first_high ^ first_round;
  assign first_save_carry = ((first_low & first_high) | (first_low & first_round) |
                             (first_high & first_round)) << 1;

  nd_add_select #(
      .Width(LongW)
  ) u_first_add (
      .a       (first_save_sum),
      .b       (first_save_carry),
      .carry_in(1'b0),
      .sum     (first_pass_sum)
  );

  // E3 REGISTERS
  kind_e                           kind_e3;
  logic  [    CtlW-1:0]            ctl_e3;
  logic  [    AccW-1:0]            extract_shifted_e3;
  logic                            extract_increment_e3;
  logic  [    Xlen-1:0]            res_e3_q;
  logic                            sat_e3_q;
  logic  [   LongW-1:0]            sum_e3;
  logic  [NumLanes-1:0][ProdW-1:0] prod_e3;
  logic  [    AccW-1:0]            acc_e3;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_e3 <= KindNone;
    end else if (io.en_e3) begin
      kind_e3 <= kind_e2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (io.en_e3) begin
      ctl_e3               <= ctl_e2;
      extract_shifted_e3   <= extract_shifted_e2;
      extract_increment_e3 <= extract_increment_e2;
      res_e3_q             <= res_e2_q;
      sat_e3_q             <= sat_e2_q;
      sum_e3               <= long_product(kind_e2) ? first_pass_sum : LongW'($signed(term_e2));
      prod_e3              <= two_pass_e2_q ? lane_result : prod_e2;
      acc_e3               <= acc_e2;
    end
  end

  // E3 ACCUMULATE
  logic [SumW-1:0] acc_base;
  logic [SumW-1:0] acc_term;
  logic [SumW-1:0] acc_total;
  logic [AccW-1:0] acc_next;
  logic            acc_sat;

  assign acc_base = ctl_e3[CtlZero] ? '0 : SumW'($signed(acc_e3));
  assign acc_term = SumW'($signed(sum_e3[TermW-1:0]));

  nd_add_select #(
      .Width(SumW)
  ) u_acc_add (
      .a       (acc_base),
      .b       (ctl_e3[CtlNeg] ? ~acc_term : acc_term),
      .carry_in(ctl_e3[CtlNeg]),
      .sum     (acc_total)
  );

  nd_sat #(
      .InW (SumW),
      .OutW(AccW)
  ) u_acc_sat (
      .value (acc_total),
      .result(acc_next),
      .sat   (acc_sat)
  );

  // E3 Q15 ROUNDING
  logic [NumLanes-1:0][TermW-1:0] round_in;
  logic [NumLanes-1:0][ Xlen-1:0] round_out;
  logic [NumLanes-1:0]            round_sat;

  assign round_in[0] = (kind_e3 == KindCmulq) ? sum_e3[TermW-1:0] : TermW'($signed(prod_e3[0]));
  assign round_in[1] = (kind_e3 == KindCmulq) ? TermW'($signed(
      prod_e3[0]
  )) + TermW'($signed(
      prod_e3[1]
  )) : TermW'($signed(
      prod_e3[1]
  ));

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_round
    logic [TermW-1:0] round_shifted;
    logic             round_increment;

    nd_round_shift #(
        .InW(TermW)
    ) u_round_shift (
        .value     (round_in[lane]),
        .amount    (Q15Shift),
        .round_mode(RoundHalfUp),
        .shifted   (round_shifted),
        .increment (round_increment)
    );

    nd_satround #(
        .InW(TermW)
    ) u_round (
        .shifted  (round_shifted),
        .increment(round_increment),
        .sat_mode (SatHalf),
        .result   (round_out[lane]),
        .sat      (round_sat[lane])
    );
  end

  // E3 EXTRACT
  // The accumulator was shifted in E2, so E3 only rounds and saturates.
  logic [Xlen-1:0] extract_out;
  logic            extract_sat;

  nd_satround #(
      .InW(AccW)
  ) u_extract (
      .shifted  (extract_shifted_e3),
      .increment(extract_increment_e3),
      .sat_mode (ctl_e3[CtlSatLsb+:2]),
      .result   (extract_out),
      .sat      (extract_sat)
  );

  // E3 RESULT
  logic [LongW-1:0] long_product_e3;
  logic [ Xlen-1:0] guard_word;
  logic [ AccW-1:0] mac_value;
  logic [ AccW-1:0] mac_result;  // one-pass MAC-class result
  logic             mac_sat;
  logic [ AccW-1:0] e3_result;
  logic             e3_sat;

  assign guard_word = Xlen'($signed(acc_e3[AccW-1:Xlen]));

  logic [LongW-1:0] second_low;
  logic [LongW-1:0] second_high;
  logic [LongW-1:0] long_save_sum;
  logic [LongW-1:0] long_save_carry;

  assign second_low = LongW'($signed(prod_e3[0])) << HalfW;
  assign second_high = LongW'($signed(prod_e3[1])) << Xlen;
  assign long_save_sum = sum_e3 ^ second_low ^ second_high;
  assign long_save_carry = ((sum_e3 & second_low) | (sum_e3 & second_high) |
                            (second_low & second_high)) << 1;

  nd_add_select #(
      .Width(LongW)
  ) u_long_add (
      .a       (long_save_sum),
      .b       (long_save_carry),
      .carry_in(1'b0),
      .sum     (long_product_e3)
  );

  // E3 LONG TERM
  // The 32x32 term is clamped to ClampW bits here, so E4 only adds two
  // accumulator-wide values. A term beyond that range saturates the sum in
  // its own direction whatever the accumulator holds, so the clamp does not
  // change any result.
  logic [ LongW-1:0] long_term_e3;
  logic [ClampW-1:0] long_clamp_e3;
  logic [  Xlen-1:0] long_word_e3;
  logic              long_word_sat_e3;
  logic              long_clamped_e3;  // only the full sum in E4 decides the flag

  assign long_term_e3 = ctl_e3[CtlQ31] ? LongW'($signed(
      long_product_e3
  ) >>> (Xlen - 1)) : long_product_e3;

  nd_sat #(
      .InW (LongW),
      .OutW(ClampW)
  ) u_long_clamp (
      .value (long_term_e3),
      .result(long_clamp_e3),
      .sat   (long_clamped_e3)
  );

  nd_sat #(
      .InW (LongW),
      .OutW(Xlen)
  ) u_long_word_sat (
      .value (long_term_e3),
      .result(long_word_e3),
      .sat   (long_word_sat_e3)
  );

  always_comb begin
    mac_value = '0;
    mac_sat   = 1'b0;
    unique case (kind_e3)
      KindMul:   mac_value = AccW'(sum_e3[Xlen-1:0]);
      KindMul2q, KindCmulq: begin
        mac_value = AccW'({round_out[1][HalfW-1:0], round_out[0][HalfW-1:0]});
        mac_sat   = |round_sat;
      end
      KindMac, KindMac2s, KindCmacr, KindCmaci, KindAccw: begin
        mac_value = acc_next;
        mac_sat   = acc_sat;
      end
      KindAccr:  mac_value = AccW'(acc_e3[Xlen-1:0]);
      KindAccrh: mac_value = AccW'(guard_word);
      KindExtr: begin
        mac_value = AccW'(extract_out);
        mac_sat   = extract_sat;
      end
      default:   ;
    endcase
  end

  // The MAC-class result leaves through a continuous assignment, so that a
  // value the testbench forces on it ends with the release. MAC32 and MUL32
  // finish in E4 on long_result, which is driven the same way.
  assign mac_result = mac_value;
  assign e3_result  = (kind_e3 == KindAlu) ? AccW'(res_e3_q) : mac_result;
  assign e3_sat     = (kind_e3 == KindAlu) ? sat_e3_q : mac_sat;

  // E4 REGISTERS
  kind_e              kind_e4;
  logic  [  CtlW-1:0] ctl_e4;
  logic  [  AccW-1:0] res_e4_q;
  logic               sat_e4_q;
  logic  [ClampW-1:0] long_clamp_e4;
  logic  [  Xlen-1:0] long_word_e4;
  logic               long_word_sat_e4;
  logic  [  AccW-1:0] acc_e4;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_e4 <= KindNone;
    end else if (io.en_e4) begin
      kind_e4 <= kind_e3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (io.en_e4) begin
      ctl_e4           <= ctl_e3;
      res_e4_q         <= e3_result;
      sat_e4_q         <= e3_sat;
      long_clamp_e4    <= long_clamp_e3;
      long_word_e4     <= ctl_e3[CtlQ31] ? long_word_e3 : long_product_e3[Xlen-1:0];
      long_word_sat_e4 <= ctl_e3[CtlQ31] && long_word_sat_e3;
      acc_e4           <= acc_e3;
    end
  end

  // E4 LONG ACCUMULATE
  logic [ClampSumW-1:0] long_base;
  logic [ClampSumW-1:0] long_total;
  logic [     AccW-1:0] long_acc;
  logic                 long_acc_sat;
  logic [     AccW-1:0] long_result;
  logic                 long_sat;

  logic [ClampSumW-1:0] long_addend;

  assign long_base   = ctl_e4[CtlZero] ? '0 : ClampSumW'($signed(acc_e4));
  assign long_addend = ClampSumW'($signed(long_clamp_e4));

  nd_add_select #(
      .Width(ClampSumW)
  ) u_long_acc_add (
      .a       (long_base),
      .b       (ctl_e4[CtlNeg] ? ~long_addend : long_addend),
      .carry_in(ctl_e4[CtlNeg]),
      .sum     (long_total)
  );

  nd_sat #(
      .InW (ClampSumW),
      .OutW(AccW)
  ) u_long_acc_sat (
      .value (long_total),
      .result(long_acc),
      .sat   (long_acc_sat)
  );

  assign long_result = (kind_e4 == KindMac32) ? long_acc : AccW'(long_word_e4);
  assign long_sat = (kind_e4 == KindMac32) ? long_acc_sat : long_word_sat_e4;

  // FMA
  logic [ Xlen-1:0] fma_result;
  logic [FlagW-1:0] fma_flags;

  if (HasFma) begin : g_fma
    nd_fma u_fma (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid   (e1_kind == KindFma),
        .opcode  (io.e1_op.opcode),
        .rounding(frm_e'(e1_ctl[CtlFrmLsb+:FrmW])),
        .a       (io.e1_a),
        .b       (io.e1_b),
        .c       (io.e1_c),
        .en_e2   (io.en_e2),
        .en_e3   (io.en_e3),
        .en_e4   (io.en_e4),
        .result  (fma_result),
        .flags   (fma_flags)
    );
  end else begin : g_no_fma
    assign fma_result = '0;
    assign fma_flags  = '0;
  end

  // C REGISTERS
  logic [ AccW-1:0] res_c_d;
  logic [FlagW-1:0] flags_c_d;
  logic [ AccW-1:0] res_c_q;
  logic [FlagW-1:0] flags_c_q;

  always_comb begin
    if (kind_e4 == KindFma) begin
      res_c_d   = AccW'(fma_result);
      flags_c_d = fma_flags;
    end else begin
      res_c_d   = long_product(kind_e4) ? long_result : res_e4_q;
      flags_c_d = FlagW'(long_product(kind_e4) ? long_sat : sat_e4_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (io.en_c) begin
      res_c_q   <= res_c_d;
      flags_c_q <= flags_c_d;
    end
  end

  // OUTPUTS
  assign io.res_e2 = AccW'(res_e2_q);
  assign io.res_e3 = AccW'(res_e3_q);
  assign io.res_e4 = res_e4_q;
  assign io.res_c = res_c_q;
  assign io.rdy_e2 = (kind_e2 == KindAlu);
  assign io.rdy_e3 = (kind_e3 == KindAlu);
  assign io.rdy_e4 = mac_kind(kind_e4) ? !long_product(kind_e4) : (kind_e4 == KindAlu);
  assign io.flags_c = flags_c_q;
  assign io.res_c_next = res_c_d;
  assign io.flags_c_next = flags_c_d;

endmodule
