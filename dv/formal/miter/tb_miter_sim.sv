// Simulation of the fault miter: a random program and a random result on one operator or generator.
module tb_miter_sim;
  import nd_pkg::*;

  localparam int unsigned ProgEntries = 4;
  localparam int unsigned LaneW = 2 * HalfW + 2;

  localparam aop_e Ops[20] = '{
      OpAdd,
      OpSub,
      OpAdds,
      OpSubs,
      OpAnd,
      OpOr,
      OpXor,
      OpMin,
      OpMaxu,
      OpAbs,
      OpSll,
      OpSrl,
      OpSra,
      OpRor,
      OpMul,
      OpMac,
      OpMul2q,
      OpFadd,
      OpFmul,
      OpFmadd
  };

  logic clk = 1'b0;

  always #1 clk = !clk;

  tb_miter u_miter (
      .clk_i    (clk),
      .tap_alu  ('0),
      .tap_shf  ('0),
      .tap_lane0('0),
      .tap_lane1('0),
      .tap_fma  ('0),
      .tap_agu  ('0),
      .tap_chk  ('0)
  );

  // PROGRAM
  // Each bundle holds one same-bundle pair on two random slots, and
  // sometimes a no-op on a random load-store slot and one on the branch slot.
  // With the fault on a generator every bundle holds a load-store syllable
  // instead, at offset 8 or post-incremented by 8.
  logic        [ProgEntries-1:0][SylW-1:0] arith;
  logic        [ProgEntries-1:0][     1:0] orig_slot;
  logic        [ProgEntries-1:0][     1:0] dup_slot;
  logic        [ProgEntries-1:0]           has_lslot;
  logic        [ProgEntries-1:0]           has_bslot;
  logic        [ProgEntries-1:0][SylW-1:0] lslot;
  int unsigned                             fault_slot;
  int unsigned                             fault_class;
  int unsigned                             fault_gen;
  logic                                    on_gen;
  logic                                    marked;
  int unsigned                             cycles;

  initial begin
    cycles = 2000;
    void'($value$plusargs("CYCLES=%d", cycles));
    fault_slot  = $urandom_range(NumAslots - 1);
    fault_class = $urandom_range(NumOpClass - 1);
    void'($value$plusargs("FAULT_SLOT=%d", fault_slot));
    void'($value$plusargs("FAULT_CLASS=%d", fault_class));
    // one run in five puts the fault on a generator
    fault_gen = $urandom_range(NumGens - 1);
    on_gen = $urandom_range(4) == 0;
    marked = 1'b0;
    void'($value$plusargs("FAULT_GEN=%d", fault_gen));
    if ($test$plusargs("FAULT_GEN=")) on_gen = 1'b1;
    if ($test$plusargs("MARKED")) marked = 1'b1;

    for (int unsigned e = 0; e < ProgEntries; e++) begin
      int unsigned            orig;
      int unsigned            dup;
      logic        [SylW-1:0] fields;

      orig = $urandom_range(NumAslots - 1);
      dup = (orig + 1 + $urandom_range(NumAslots - 2)) % NumAslots;
      fields = '0;
      fields[OpcodeLsb+:OpcodeW] = Ops[$urandom_range(19)];
      fields[ADstLsb+:RegFieldW] = RegFieldW'($urandom_range(NumRegs - 1));
      fields[ASrc1Lsb+:RegFieldW] = RegFieldW'($urandom_range(NumRegs - 1));
      fields[ASrc2Lsb+:RegFieldW] = RegFieldW'($urandom_range(NumRegs - 1));
      fields[ASrc3Lsb+:RegFieldW] = RegFieldW'($urandom_range(NumRegs - 1));
      fields[ARefRegLsb+:TrfIdxW] = TrfIdxW'($urandom_range(TrfEntries - 1));

      // The first bundle puts the faulty operator to work.
      if (e == 0) begin
        localparam aop_e ClassOp[NumOpClass] = '{OpAdd, OpSll, OpMul, OpFadd};
        orig = fault_slot;
        dup = (fault_slot + 1) % NumAslots;
        fields[OpcodeLsb+:OpcodeW] = ClassOp[fault_class];
      end

      // only the ALU and the shifter take an immediate
      if (fields[OpcodeLsb+:OpcodeW] < OpFmadd
          || (fields[OpcodeLsb+:OpcodeW] >= OpSll && fields[OpcodeLsb+:OpcodeW] < OpMul)) begin
        fields[AImmBit] = 1'($urandom_range(1));
      end

      // loads of the generator runs take the upper half of the registers
      if (on_gen) fields[ADstLsb+:RegFieldW] = RegFieldW'($urandom_range(NumRegs / 2 - 1));

      arith[e] = fields;
      orig_slot[e] = 2'(orig);
      dup_slot[e] = 2'(dup);
      has_lslot[e] = 1'($urandom_range(1));
      has_bslot[e] = 1'($urandom_range(1));
      lslot[e] = {1'b0, ls_slot_code($urandom_range(NumLslots - 1)), OpLnop, 38'h0};
      // Three syllables a bundle step the entry by one, so every entry runs.
      if (on_gen) begin
        has_lslot[e] = 1'b1;
        has_bslot[e] = 1'b0;
        lslot[e] = gen_syllable(e);
      end
    end

    force u_miter.prog_arith = arith;
    force u_miter.prog_orig_slot = orig_slot;
    force u_miter.prog_dup_slot = dup_slot;
    force u_miter.prog_has_pair = '1;
    force u_miter.prog_has_lslot = has_lslot;
    force u_miter.prog_has_bslot = has_bslot;

    force u_miter.prog_lslot = lslot;
    force u_miter.prog_bslot = {ProgEntries{{1'b0, SlotB, OpBnop, 38'h0}}};
    force u_miter.irq_level = '0;
    force u_miter.fault_slot = 2'(fault_slot);
    force u_miter.fault_class = opclass_e'(fault_class);
    force u_miter.fault_on_gen = on_gen;
    force u_miter.fault_gen = GenIdxW'(fault_gen);
    force u_miter.mark_start = marked;
    if (on_gen) $display("miter: fault on generator %0d, marked %0d", fault_gen, marked);
    else $display("miter: fault on slot %0d, class %0d", fault_slot, fault_class);
  end

  // Bundle 0 points P0 at a random doubleword of the DTCM, and the others
  // load and store doublewords through it, so every address stays aligned.
  // Bundle 1 is the access that the faulty generator takes part in.
  function automatic logic [SylW-1:0] gen_syllable(int unsigned entry);
    logic        [SylW-1:0] syl;
    int unsigned            slot;
    int unsigned            site;
    site = fault_gen / NumGenKinds;
    if (fault_gen % NumGenKinds == GenChk) site = (site + NumLslots - 1) % NumLslots;
    slot = entry == 1 ? site : $urandom_range(NumLslots - 1);
    syl = '0;
    syl[SlotLsb+:SlotIdW] = ls_slot_code(slot);
    if (entry == 0) begin
      syl[OpcodeLsb+:OpcodeW] = OpPseti;
      syl[31:0] = DtcmBase + 32'($urandom_range(255)) * 8;
    end else begin
      syl[OpcodeLsb+:OpcodeW] = $urandom_range(1) == 0 ? OpLd : OpSt;
      syl[LRegLsb+:6] = 6'(NumRegs / 2 + $urandom_range(NumRegs / 4 - 1) * 2);
      syl[LSizeLsb+:2] = 2'd3;
      syl[LModeLsb+:2] = 2'($urandom_range(1));
      syl[LOffLsb+:16] = 16'h0008;
    end
    return syl;
  endfunction

  // FAULT
  // One block per slot and unit, because force needs a constant path. The
  // forced value changes on every falling edge.
  `define TB_MITER_FAULT(CLASS, PATH, WIDTH) \
    always @(negedge clk) begin \
      if (!on_gen && fault_slot == slot && fault_class == CLASS) force PATH = WIDTH'($urandom); \
    end

  // A generator result differs from the right one in one random bit, which
  // moves on every falling edge, so the fault is not confined to the address
  // half. The force follows the generator's own inputs.
  logic [GenValueW-1:0] flip;

  always @(negedge clk) flip <= GenValueW'(1) << $urandom_range(GenValueW - 1);

  `define TB_MITER_GEN_FAULT(KIND, PATH) \
    initial begin \
      #0; \
      if (on_gen && fault_gen == NumGenKinds * lslot + KIND) begin \
        force PATH.result = {PATH.wrapped, PATH.address} ^ flip; \
      end \
    end

  for (genvar lslot = 0; lslot < NumLslots; lslot++) begin : g_lslot
    `TB_MITER_GEN_FAULT(GenAgu, u_miter.g_copy[1].u_mem.g_lslot[lslot].u_lsu.u_agu)
    `TB_MITER_GEN_FAULT(GenChk, u_miter.g_copy[1].u_mem.g_lslot[lslot].u_lsu.u_chk)
  end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_slot
    `TB_MITER_FAULT(OpcAlu, u_miter.g_copy[1].u_core.g_aslot[slot].u_aslot.u_alu.result, Xlen)
    `TB_MITER_FAULT(OpcShf, u_miter.g_copy[1].u_core.g_aslot[slot].u_aslot.u_shifter.result, Xlen)
    `TB_MITER_FAULT(
        OpcMac, u_miter.g_copy[1].u_core.g_aslot[slot].u_aslot.g_lane[0].u_mac_lane.result, LaneW)
    `TB_MITER_FAULT(
        OpcMac, u_miter.g_copy[1].u_core.g_aslot[slot].u_aslot.g_lane[1].u_mac_lane.result, LaneW)
    `TB_MITER_FAULT(OpcFma, u_miter.g_copy[1].u_core.g_aslot[slot].u_aslot.g_fma.u_fma.result, Xlen)
  end

  `undef TB_MITER_FAULT
  `undef TB_MITER_GEN_FAULT

  // RESULT
  // The run must have compared writes, voted at least once and compared
  // the voted bundle's writes, or it checked nothing of the scheme. A
  // machine check of the faulty copy is the one excuse for the last. A
  // generator that is marked from the start must never be voted on.
  int unsigned votes = 0;

  always @(posedge clk) begin
    if (u_miter.voting[1]) votes <= votes + 1;
  end

  initial begin
    int unsigned failed;
    repeat (cycles) @(posedge clk);
    failed = u_miter.u_checker.mismatches;
    if (u_miter.u_checker.compares == 0) failed++;
    if (on_gen && marked) begin
      if (votes != 0) failed++;
    end else begin
      if (votes == 0) failed++;
      if (!u_miter.seen_q[on_gen?7 : 0] && !u_miter.mcheck_q) failed++;
    end
    $display(
        "miter: vote %0d, mark %0d, errOpc %0d, mark cleared %0d, replay %0d, voted compare %0d",
        u_miter.seen_q[5], u_miter.seen_q[4], u_miter.seen_q[3], u_miter.seen_q[2],
        u_miter.seen_q[1], u_miter.seen_q[0]);
    $display("miter: generator vote %0d, replayed bundle compared %0d", u_miter.seen_q[6],
             u_miter.seen_q[7]);
    $display("miter: %0d writes compared, %0d votes, machine check %0d, %0d in the queue",
             u_miter.u_checker.compares, votes, u_miter.mcheck_q, u_miter.count_q);
    $display("TEST: %0d passed, %0d failed",
             u_miter.u_checker.compares - u_miter.u_checker.mismatches, failed);
    if (failed != 0) $error("miter: failed");
    $finish;
  end

endmodule
