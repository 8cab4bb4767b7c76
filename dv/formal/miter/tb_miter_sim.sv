// Simulation of the fault miter: a random paired program and a random result on one operator.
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
      .tap_fma  ('0)
  );

  // PROGRAM
  // Each bundle holds one same-bundle pair on two random slots, and
  // sometimes a no-op on a random load-store slot and one on the branch slot.
  logic        [ProgEntries-1:0][SylW-1:0] arith;
  logic        [ProgEntries-1:0][     1:0] orig_slot;
  logic        [ProgEntries-1:0][     1:0] dup_slot;
  logic        [ProgEntries-1:0]           has_lslot;
  logic        [ProgEntries-1:0]           has_bslot;
  logic        [ProgEntries-1:0][SylW-1:0] lslot;
  int unsigned                             fault_slot;
  int unsigned                             fault_class;
  int unsigned                             cycles;

  initial begin
    cycles = 2000;
    void'($value$plusargs("CYCLES=%d", cycles));
    fault_slot  = $urandom_range(NumAslots - 1);
    fault_class = $urandom_range(NumOpClass - 1);
    void'($value$plusargs("FAULT_SLOT=%d", fault_slot));
    void'($value$plusargs("FAULT_CLASS=%d", fault_class));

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

      arith[e] = fields;
      orig_slot[e] = 2'(orig);
      dup_slot[e] = 2'(dup);
      has_lslot[e] = 1'($urandom_range(1));
      has_bslot[e] = 1'($urandom_range(1));
      lslot[e] = {1'b0, ls_slot_code($urandom_range(NumLslots - 1)), OpLnop, 38'h0};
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
    $display("miter: fault on slot %0d, class %0d", fault_slot, fault_class);
  end

  // FAULT
  // One block per slot and unit, because force needs a constant path. The
  // forced value changes on every falling edge.
  `define TB_MITER_FAULT(CLASS, PATH, WIDTH) \
    always @(negedge clk) begin \
      if (fault_slot == slot && fault_class == CLASS) force PATH = WIDTH'($urandom); \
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

  // RESULT
  // The run must have compared writes, voted at least once and compared
  // the voted bundle's writes, or it checked nothing of the scheme. A
  // machine check of the faulty copy is the one excuse for the last.
  int unsigned votes = 0;

  always @(posedge clk) begin
    if (u_miter.voting[1]) votes <= votes + 1;
  end

  initial begin
    int unsigned failed;
    repeat (cycles) @(posedge clk);
    failed = u_miter.u_checker.mismatches;
    if (u_miter.u_checker.compares == 0) failed++;
    if (votes == 0) failed++;
    if (!u_miter.seen_q[0] && !u_miter.mcheck_q) failed++;
    $display(
        "miter: vote %0d, mark %0d, errOpc %0d, mark cleared %0d, replay %0d, voted compare %0d",
        u_miter.seen_q[5], u_miter.seen_q[4], u_miter.seen_q[3], u_miter.seen_q[2],
        u_miter.seen_q[1], u_miter.seen_q[0]);
    $display("miter: %0d writes compared, %0d votes, machine check %0d, %0d in the queue",
             u_miter.u_checker.compares, votes, u_miter.mcheck_q, u_miter.count_q);
    $display("TEST: %0d passed, %0d failed",
             u_miter.u_checker.compares - u_miter.u_checker.mismatches, failed);
    if (failed != 0) $error("miter: failed");
    $finish;
  end

endmodule
