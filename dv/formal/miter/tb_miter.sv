// Fault miter of the proof build: a fault-free and a faulty core on one program.
module tb_miter
  import nd_pkg::*;
#(
    parameter int unsigned QueueDepth = 16
) (
    input logic                                clk_i,
    // Operator results of the faulty copy, joined to the cut nets by the proof script
    input logic [NumAslots-1:0][     Xlen-1:0] tap_alu,
    input logic [NumAslots-1:0][     Xlen-1:0] tap_shf,
    input logic [NumAslots-1:0][  2*HalfW+1:0] tap_lane0,
    input logic [NumAslots-1:0][  2*HalfW+1:0] tap_lane1,
    input logic [NumAslots-1:0][     Xlen-1:0] tap_fma,
    // Generator results of the faulty copy, joined the same way
    input logic [NumLslots-1:0][GenValueW-1:0] tap_agu,
    input logic [NumLslots-1:0][GenValueW-1:0] tap_chk
);

  localparam int unsigned Copies = 2;  // copy 0 is fault-free, copy 1 carries the fault
  localparam int unsigned ProgEntries = 4;
  localparam int unsigned ProgIdxW = $clog2(ProgEntries);
  localparam int unsigned LaneW = 2 * HalfW + 2;
  localparam int unsigned ResetCycles = 2;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  // FREE VALUES
  // Left undriven on purpose: the proof script makes the program, the
  // interrupt levels and the fault site free constants and the fault values
  // free in every cycle.
  logic     [       ProgEntries-1:0][     SylW-1:0] prog_arith;  // fields of the pair
  logic     [       ProgEntries-1:0][          1:0] prog_orig_slot;
  logic     [       ProgEntries-1:0][          1:0] prog_dup_slot;
  logic     [       ProgEntries-1:0][     SylW-1:0] prog_lslot;
  logic     [       ProgEntries-1:0][     SylW-1:0] prog_bslot;
  logic     [       ProgEntries-1:0]                prog_has_pair;
  logic     [       ProgEntries-1:0]                prog_has_lslot;
  logic     [       ProgEntries-1:0]                prog_has_bslot;
  logic     [nd_irq_pkg::NumIrq-1:0]                irq_level;
  logic     [                   1:0]                fault_slot;
  opclass_e                                         fault_class;
  logic     [         NumAslots-1:0][     Xlen-1:0] fault_alu;
  logic     [         NumAslots-1:0][     Xlen-1:0] fault_shf;
  logic     [         NumAslots-1:0][    LaneW-1:0] fault_lane0;
  logic     [         NumAslots-1:0][    LaneW-1:0] fault_lane1;
  logic     [         NumAslots-1:0][     Xlen-1:0] fault_fma;
  logic                                             fault_on_gen;
  logic     [           GenIdxW-1:0]                fault_gen;  // 2l + g as in FAULTVEC
  logic                                             mark_start;  // both copies start with it marked
  logic     [         NumLslots-1:0][GenValueW-1:0] fault_agu;
  logic     [         NumLslots-1:0][GenValueW-1:0] fault_chk;

  // RESET
  logic     [                   1:0]                reset_count_q = '0;
  logic                                             rst_n;

  always @(posedge clk_i) begin
    if (reset_count_q != 2'(ResetCycles)) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = reset_count_q == 2'(ResetCycles);

  // FAULT SITE
  // One operator of the faulty copy: its result bus takes a free value in
  // every cycle, which may equal the right one. A proof task may fix the
  // operator class with MITER_CLASS, or put the fault on an address
  // generator with MITER_GEN.
  logic [NumAslots-1:0][ Xlen-1:0] inject_alu;
  logic [NumAslots-1:0][ Xlen-1:0] inject_shf;
  logic [NumAslots-1:0][LaneW-1:0] inject_lane0;
  logic [NumAslots-1:0][LaneW-1:0] inject_lane1;
  logic [NumAslots-1:0][ Xlen-1:0] inject_fma;

  always @* assume (32'(fault_slot) < NumAslots);
  always @* assume (32'(fault_gen) < NumGens);
`ifdef MITER_CLASS
  always @* assume (fault_class == opclass_e'(`MITER_CLASS));
`endif
`ifdef MITER_GEN
  always @* assume (fault_on_gen);
`elsif MITER_CLASS
  always @* assume (!fault_on_gen && !mark_start);
`endif

  for (genvar s = 0; s < NumAslots; s++) begin : g_site
    logic here;

    assign here = !fault_on_gen && 32'(fault_slot) == s;
    assign inject_alu[s] = here && fault_class == OpcAlu ? fault_alu[s] : tap_alu[s];
    assign inject_shf[s] = here && fault_class == OpcShf ? fault_shf[s] : tap_shf[s];
    assign inject_lane0[s] = here && fault_class == OpcMac ? fault_lane0[s] : tap_lane0[s];
    assign inject_lane1[s] = here && fault_class == OpcMac ? fault_lane1[s] : tap_lane1[s];
    assign inject_fma[s] = here && fault_class == OpcFma ? fault_fma[s] : tap_fma[s];
  end

  logic [NumLslots-1:0][GenValueW-1:0] inject_agu;
  logic [NumLslots-1:0][GenValueW-1:0] inject_chk;

  for (genvar l = 0; l < NumLslots; l++) begin : g_gen_site
    logic agu_here;
    logic chk_here;

    assign agu_here = fault_on_gen && 32'(fault_gen) == NumGenKinds * l + GenAgu;
    assign chk_here = fault_on_gen && 32'(fault_gen) == NumGenKinds * l + GenChk;
    assign inject_agu[l] = agu_here ? fault_agu[l] : tap_agu[l];
    assign inject_chk[l] = chk_here ? fault_chk[l] : tap_chk[l];
  end

  // PROGRAM
  // A table of four bundles, the bundle at a PC being entry PC[2:1], so both
  // copies read the same program whatever their timing. Unrelated PCs may
  // share an entry, which is still a valid program. A bundle holds at most
  // one same-bundle pair, one load-store syllable on L0, L1 or L2 and one
  // branch-slot syllable, in that order. The pair is built from one free
  // syllable, so the original and the duplicate agree in every field but
  // the slot, the stop bit, RefFU and the duplicate bit.
  logic [ProgEntries-1:0][MaxSyl-1:0][SylW-1:0] prog_syl;
  logic [ProgEntries-1:0][ NsylW-1:0]           prog_nsyl;

  function automatic logic csr_allowed(logic [CsrAddrW-1:0] addr);
    return addr <= CsrFrm || addr == CsrTrfOpen || addr == CsrVoteCfg
        || addr == CsrLeakPeriod || addr == CsrHartId;
  endfunction

  function automatic logic [SylW-1:0] arith(logic [SylW-1:0] fields, logic [1:0] slot,
                                            logic [1:0] partner, logic duplicate);
    logic [SylW-1:0] syl;
    syl = fields;
    syl[StopBit] = 1'b0;
    syl[SlotLsb+:SlotIdW] = SlotIdW'(slot);
    syl[AModBit] = duplicate;
    syl[ARefFuLsb+:FuIdW] = FuIdW'(partner);
    return syl;
  endfunction

  // A task may narrow the program further. MITER_ARITH_ONLY leaves out the
  // load-store and branch-slot syllables. MITER_CLASS_OPS draws the pair's
  // opcode from the ALU and the faulty class only. MITER_LSU_ONLY keeps one
  // load-store syllable a bundle, an LD, ST or PSETI. All are built into the
  // table rather than assumed, so that the solver drops the idle logic.
`ifdef MITER_ARITH_ONLY
  localparam bit OtherSlots = 1'b0;
`else
  localparam bit OtherSlots = 1'b1;
`endif
`ifdef MITER_LSU_ONLY
  localparam bit LsuOnly = 1'b1;
`else
  localparam bit LsuOnly = 1'b0;
`endif

  function automatic logic [OpcodeW-1:0] ls_opcode(logic [OpcodeW-1:0] free);
    if (!LsuOnly) return free;
    if (!free[1]) return OpLd;
    return free[0] ? OpPseti : OpSt;
  endfunction

  function automatic logic [OpcodeW-1:0] pair_opcode(logic [OpcodeW-1:0] free);
`ifdef MITER_CLASS_OPS
    logic [OpcodeW-1:0] alu;
    alu = {1'b0, free[4], free[3] && !free[4], free[2:0]};  // 0x00 to 0x17
    if (!free[5]) return alu;
    case (opclass_e'(`MITER_CLASS))
      OpcShf:  return {2'b10, free[3:0]};
      OpcMac:  return {2'b11, free[3:0]};
      OpcFma:  return {3'b011, free[2:0]};
      default: return alu;
    endcase
`else
    return free;
`endif
  endfunction

  for (genvar e = 0; e < ProgEntries; e++) begin : g_prog
    logic [SylW-1:0] fields;
    logic [SylW-1:0] orig;
    logic [SylW-1:0] dup;
    logic [SylW-1:0] lslot;
    logic [SylW-1:0] bslot;
    logic            has_pair;
    logic            has_lslot;
    logic            has_bslot;

    always_comb begin
      fields = prog_arith[e];
      fields[OpcodeLsb+:OpcodeW] = pair_opcode(prog_arith[e][OpcodeLsb+:OpcodeW]);
    end

    assign has_lslot = OtherSlots && (prog_has_lslot[e] || LsuOnly);
    assign has_bslot = OtherSlots && prog_has_bslot[e] && !LsuOnly;
    assign has_pair = (prog_has_pair[e] || !OtherSlots) && !LsuOnly;
    assign orig = arith(fields, prog_orig_slot[e], prog_dup_slot[e], 1'b0);
    assign dup = arith(fields, prog_dup_slot[e], prog_orig_slot[e], 1'b1);

    always_comb begin
      lslot = prog_lslot[e];
      lslot[OpcodeLsb+:OpcodeW] = ls_opcode(prog_lslot[e][OpcodeLsb+:OpcodeW]);
      lslot[StopBit] = 1'b0;
      lslot[SlotLsb+:SlotIdW] =
          ls_slot_code(prog_lslot[e][SlotLsb+1] ? 2 : 32'(prog_lslot[e][SlotLsb]));
      bslot = prog_bslot[e];
      bslot[StopBit] = 1'b0;
      bslot[SlotLsb+:SlotIdW] = SlotB;
    end

    always_comb begin
      int unsigned count;
      prog_syl[e] = '0;
      count = 0;
      if (has_pair) begin
        prog_syl[e][0] = prog_orig_slot[e] < prog_dup_slot[e] ? orig : dup;
        prog_syl[e][1] = prog_orig_slot[e] < prog_dup_slot[e] ? dup : orig;
        count = 2;
      end
      if (has_lslot) begin
        prog_syl[e][count] = lslot;
        count++;
      end
      if (has_bslot) begin
        prog_syl[e][count] = bslot;
        count++;
      end
      if (count != 0) prog_syl[e][count-1][StopBit] = 1'b1;
      prog_nsyl[e] = NsylW'(count);
    end

    // No empty bundle, no hardware loops, no fault state or counters. The
    // table is constant, so holding it to the rules out of reset is enough,
    // and the simulator has forced it by then.
    always @* begin
      if (rst_n) begin
        assume (has_pair || has_lslot || has_bslot);
        assume (32'(prog_orig_slot[e]) < NumAslots && 32'(prog_dup_slot[e]) < NumAslots);
        assume (prog_orig_slot[e] != prog_dup_slot[e]);
        assume (syl_opcode(bslot) != OpLoop);
        if (syl_opcode(bslot) == OpCsrr || syl_opcode(bslot) == OpCsrw) begin
          assume (csr_allowed(bslot[BCsrLsb+:CsrAddrW]));
        end
      end
    end
  end

  // CORES
  trace_t     [Copies-1:0]                entry;
  logic       [Copies-1:0]                csr_write_q;
  logic       [Copies-1:0][ CsrAddrW-1:0] csr_addr_q;
  logic       [Copies-1:0][         31:0] csr_data_q;
  logic       [Copies-1:0]                pushes;
  logic       [Copies-1:0]                voting;
  logic       [Copies-1:0]                replaying;
  fault_vec_t [Copies-1:0][NumAslots-1:0] fault_vec;
  logic       [Copies-1:0][NumAslots-1:0] err_opc;
  logic       [Copies-1:0]                gen_mismatch;
  logic       [Copies-1:0]                gen_voting;
  logic       [Copies-1:0]                gen_rewind;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    nd_fetch_if fetch ();
    nd_lsu_if lsu ();
    nd_debug_if debug ();
    nd_tcm_if dma ();
    nd_tcm_if dbg_tcm ();
    nd_ext_if ext ();

    nd_mpu_pkg::mpu_cfg_t                mpu_cfg;
    logic                                supervisor;
    logic                                mem_ecc_fix;
    logic                                sb_empty;
    logic                                halted;
    logic                                machine_check;
    logic                                fault_event;

    // Fetch below the ITCM: the bundle of the table entry at the PC, no BTB
    logic                 [     PcW-1:0] pc_q;
    logic                                valid_q;
    logic                 [ProgIdxW-1:0] index;

    assign index = pc_q[1+:ProgIdxW];

    always @(posedge clk_i) begin
      if (!rst_n) begin
        pc_q    <= '0;
        valid_q <= 1'b0;
      end else if (fetch.redirect) begin
        pc_q    <= fetch.redirect_pc;
        valid_q <= 1'b0;
      end else begin
        if (valid_q && fetch.ready) pc_q <= fetch.seq_npc;
        valid_q <= fetch.run || (valid_q && !fetch.ready);
      end
    end

    assign fetch.valid       = valid_q;
    assign fetch.pc          = pc_q;
    assign fetch.syl         = prog_syl[index];
    assign fetch.nsyl        = prog_nsyl[index];
    assign fetch.seq_npc     = pc_q + PcW'(SylW / 8) * PcW'(prog_nsyl[index]);
    assign fetch.pred_npc    = fetch.seq_npc;
    assign fetch.pred_taken  = 1'b0;
    assign fetch.loop_cnt    = '0;
    assign fetch.ecc_err     = 1'b0;
    assign fetch.fetch_fault = 1'b0;

    // Start with the faulty generator marked. The core is stopped in its first
    // cycle out of reset, so the command is applied before the first fetch.
    logic ground_q;

    always @(posedge clk_i) begin
      if (!rst_n) ground_q <= mark_start;
      else if (debug.ground_done) ground_q <= 1'b0;
    end

    // debug unit and DMA idle apart from that command
    assign debug.halt_req    = 1'b0;
    assign debug.resume      = 1'b0;
    assign debug.step        = 1'b0;
    assign debug.dpc_we      = 1'b0;
    assign debug.dpc_wdata   = '0;
    assign debug.break_en    = '0;
    assign debug.break_pc    = '0;
    assign debug.watch       = '0;
    assign debug.state_req   = 1'b0;
    assign debug.state_we    = 1'b0;
    assign debug.state_space = DbgReg;
    assign debug.state_idx   = '0;
    assign debug.state_wdata = '0;
    assign debug.fault_sel   = '0;
    assign debug.ground_req  = ground_q;
    assign debug.ground_set  = 1'b1;
    assign debug.ground_op   = GroundOpW'(GenFaultLsb + 32'(fault_gen));
    assign dma.req           = 1'b0;
    assign dma.we            = 1'b0;
    assign dma.addr          = '0;
    assign dma.wdata         = '0;
    assign dma.strb          = '0;
    assign dbg_tcm.req       = 1'b0;
    assign dbg_tcm.we        = 1'b0;
    assign dbg_tcm.addr      = '0;
    assign dbg_tcm.wdata     = '0;
    assign dbg_tcm.strb      = '0;

    // External bus: every request taken at once and answered with zero a cycle later
    logic ext_busy_q;

    always @(posedge clk_i) begin
      if (!rst_n) ext_busy_q <= 1'b0;
      else ext_busy_q <= ext.req;
    end

    assign ext.ack       = ext.req;
    assign ext.rsp_valid = ext_busy_q;
    assign ext.rsp_rdata = '0;
    assign ext.rsp_err   = 1'b0;
    assign ext.idle      = !ext_busy_q;

    nd_core u_core (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .core_rst_ni    (rst_n),
        .fetch_enable_i (1'b1),
        .fetch          (fetch.core),
        .lsu            (lsu.core),
        .dbg            (debug.core),
        .fetch_ecc_fix_i(1'b0),
        .mem_ecc_fix_i  (mem_ecc_fix),
        .irq_i          (irq_level),
        .mpu_cfg_o      (mpu_cfg),
        .supervisor_o   (supervisor),
        .core_halted_o  (halted),
        .machine_check_o(machine_check),
        .fault_event_o  (fault_event)
    );

    nd_mem u_mem (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .core_rst_ni (rst_n),
        .lsu         (lsu.lsu),
        .dma         (dma.mem),
        .dbg_tcm     (dbg_tcm.mem),
        .ext         (ext.host),
        .mpu_cfg_i   (mpu_cfg),
        .supervisor_i(supervisor),
        .ecc_fix_o   (mem_ecc_fix),
        .sb_empty_o  (sb_empty)
    );

    // Architectural writes: the commit trace at W and the CSR write made at C
    always @(posedge clk_i) begin
      csr_write_q[c] <= u_core.u_commit.csr_write_now;
      csr_addr_q[c]  <= u_core.u_commit.csr_addr;
      csr_data_q[c]  <= 32'(u_core.u_commit.csr_src);
    end

    assign entry[c]      = u_core.trace;
    assign pushes[c]     = rst_n && (u_core.trace.valid || u_core.trace.trap);
    assign voting[c]     = u_core.u_commit.vote_start;
    assign replaying[c]  = u_core.replaying;
    assign fault_vec[c]  = u_core.commit_bus.fault_vec;
    assign gen_voting[c] = u_core.u_commit.u_vote.gen_vote;
    assign gen_rewind[c] = u_core.vote_bus.rewind_k;

    for (genvar s = 0; s < NumAslots; s++) begin : g_err
      assign err_opc[c][s] = u_core.u_issue.aop[s].valid && u_core.u_issue.aop[s].err_opc;
    end

    // Outside the generator tasks no generator carries a fault and no free
    // value reaches them apart from the program, so a mismatch at C would be
    // a fault of the design itself.
    always_comb begin
      gen_mismatch[c] = 1'b0;
      for (int unsigned l = 0; l < NumLslots; l++) begin
        if (lsu.c_gen[l].valid && lsu.c_gen[l].diff) gen_mismatch[c] = 1'b1;
      end
    end
  end

  // WRITE STREAMS
  // Register and accumulator writes are kept by register, because the write
  // port that carries them depends on which member of a pair writes.
  typedef struct packed {
    logic                         commit;
    logic [PcW-1:0]               pc;
    logic [NumRegs-1:0]           reg_written;
    logic [NumRegs-1:0][Xlen-1:0] reg_data;
    logic [NumAcc-1:0]            acc_written;
    logic [NumAcc-1:0][AccW-1:0]  acc_data;
    trace_store_t [NumLslots-1:0] store;
    trace_ptr_t [NumLslots-1:0]   ptr;
    logic                         csr_write;
    logic [CsrAddrW-1:0]          csr_addr;
    logic [31:0]                  csr_data;
    logic                         halt;
    logic                         trap;
    cause_e                       cause;
    mcause_e                      mcause;
    logic [PcW-1:0]               epc;
    logic [AddrW-1:0]             tval;
  } write_t;

  write_t [Copies-1:0] write;

  for (genvar c = 0; c < Copies; c++) begin : g_write
    always_comb begin
      write[c] = '0;
      write[c].commit = entry[c].valid;
      write[c].pc = entry[c].pc;
      for (int unsigned p = 0; p < NumWrPorts; p++) begin
        if (entry[c].reg_wr[p].valid) begin
          write[c].reg_written[entry[c].reg_wr[p].addr] = 1'b1;
          write[c].reg_data[entry[c].reg_wr[p].addr] = entry[c].reg_wr[p].data;
        end
      end
      for (int unsigned s = 0; s < NumAslots; s++) begin
        if (entry[c].acc_wr[s].valid) begin
          write[c].acc_written[entry[c].acc_wr[s].addr] = 1'b1;
          write[c].acc_data[entry[c].acc_wr[s].addr] = entry[c].acc_wr[s].data;
        end
      end
      for (int unsigned l = 0; l < NumLslots; l++) begin
        if (entry[c].store[l].valid) write[c].store[l] = entry[c].store[l];
        if (entry[c].ptr_wr[l].valid) write[c].ptr[l] = entry[c].ptr_wr[l];
      end
      if (entry[c].valid && csr_write_q[c]) begin
        write[c].csr_write = 1'b1;
        write[c].csr_addr  = csr_addr_q[c];
        write[c].csr_data  = csr_data_q[c];
      end
      write[c].halt   = entry[c].halt;
      write[c].trap   = entry[c].trap;
      write[c].cause  = entry[c].cause;
      write[c].mcause = entry[c].mcause;
      write[c].epc    = entry[c].epc;
      write[c].tval   = entry[c].tval;
    end
  end

  // The queue holds the writes of whichever copy is ahead, and the other
  // copy's writes are compared with its head in order.
  write_t [QueueDepth-1:0] queue_q;
  logic   [    CountW-1:0] count_q = '0;
  logic                    lead_q = 1'b0;  // copy whose writes wait
  logic                    mcheck_q = 1'b0;  // the faulty copy took a machine check

  logic   [    CountW-1:0] count_next;
  logic                    lead_next;
  logic                    compare;
  write_t                  leader;
  write_t                  follower;
  logic                    overflow;
  logic                    faulty_mcheck;

  // Only a vote that finds no majority (MCAUSE 1 or 11) excuses the faulty
  // copy. A generator machine check never does, because a single faulty
  // generator is always outvoted.
  assign faulty_mcheck = pushes[1] && write[1].trap && write[1].cause == CauseMcheck
      && (write[1].mcause == McMismatch || write[1].mcause == McNoMajority);

  always_comb begin
    count_next = count_q;
    lead_next  = lead_q;
    compare    = 1'b0;
    leader     = queue_q[0];
    follower   = write[!lead_q];
    overflow   = 1'b0;
    if (count_q == '0) begin
      lead_next = pushes[1] && !pushes[0];
      if (pushes[0] && pushes[1]) begin
        compare  = 1'b1;
        leader   = write[0];
        follower = write[1];
      end else if (pushes[0] || pushes[1]) begin
        count_next = CountW'(1);
      end
    end else begin
      compare    = pushes[!lead_q];
      count_next = count_q - CountW'(pushes[!lead_q]) + CountW'(pushes[lead_q]);
      overflow   = count_q == CountW'(QueueDepth) && pushes[lead_q] && !pushes[!lead_q];
    end
  end

  always @(posedge clk_i) begin
    count_q  <= count_next;
    lead_q   <= lead_next;
    mcheck_q <= mcheck_q || faulty_mcheck;
    if (count_q == '0) begin
      queue_q[0] <= pushes[0] ? write[0] : write[1];
    end else begin
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        if (pushes[!lead_q]) begin
          if (k + 1 < 32'(count_q)) queue_q[k] <= queue_q[k+1];
          else if (k + 1 == 32'(count_q) && pushes[lead_q]) queue_q[k] <= write[lead_q];
        end else if (k == 32'(count_q) && pushes[lead_q]) begin
          queue_q[k] <= write[lead_q];
        end
      end
    end
  end

  // PROPERTIES
  // The faulty copy makes the same writes in the same order, or it stops at
  // a machine check, after which nothing is compared. The fault-free copy
  // never reports a generator mismatch, and the faulty one only when the
  // fault is on a generator. Simulation checks the same in tb_miter_checker.
  logic [Copies-1:0] gen_mismatch_seen;

  assign gen_mismatch_seen = {gen_mismatch[1] && !fault_on_gen, gen_mismatch[0]};

`ifdef FORMAL
`ifndef MITER_REACH
  always @* begin
    if (rst_n) begin
      if (compare && !mcheck_q && !faulty_mcheck) assert (leader == follower);
      if (!mcheck_q) assert (!overflow);
      assert (gen_mismatch_seen == '0);
    end
  end
`endif
`endif

  // COVERS
  // The voted bundle of the faulty copy is known by its PC from the vote to
  // its commit, and its record counts when it meets the other copy's.
  logic [NumAslots-1:0][NumOpClass-1:0] fault_vec_q = '0;
  logic                                 discarded_q = 1'b0;
  logic                                 voted_wait_q = 1'b0;
  logic [      PcW-1:0]                 voted_pc_q;
  logic                                 voted_commit;
  logic                                 voted_compare;

  assign voted_commit = voted_wait_q && pushes[1] && write[1].commit && write[1].pc == voted_pc_q;
  assign voted_compare = voted_commit && (count_q == '0 ? pushes[0] : !lead_q)
      && !mcheck_q && !faulty_mcheck;

  always @(posedge clk_i) begin
    fault_vec_q <= fault_vec[1];
    if (voting[1]) discarded_q <= 1'b1;
    if (voting[1]) begin
      voted_wait_q <= 1'b1;
      voted_pc_q   <= g_copy[1].u_core.commit_bus.c_pc;
    end else if (voted_commit || (pushes[1] && write[1].trap)) begin
      voted_wait_q <= 1'b0;
    end
  end

  // The same for the bundle that a generator vote drops from C and replays
  logic           gen_wait_q = 1'b0;
  logic [PcW-1:0] gen_pc_q;
  logic           gen_commit;
  logic           gen_compare;

  assign gen_commit = gen_wait_q && pushes[1] && write[1].commit && write[1].pc == gen_pc_q;
  assign gen_compare = gen_commit && (count_q == '0 ? pushes[0] : !lead_q)
      && !mcheck_q && !faulty_mcheck;

  always @(posedge clk_i) begin
    if (gen_rewind[1]) begin
      gen_wait_q <= 1'b1;
      gen_pc_q   <= g_copy[1].u_core.commit_bus.c_pc;
    end else if (gen_commit || (pushes[1] && write[1].trap)) begin
      gen_wait_q <= 1'b0;
    end
  end

  logic [7:0] events;
  logic [7:0] seen_q = '0;

  assign events = {
    gen_compare,
    gen_voting[1],
    voting[1],
    fault_vec[1] != '0,
    err_opc[1] != '0,
    (fault_vec_q & ~fault_vec[1]) != '0,
    discarded_q && replaying[1],
    voted_compare
  };

  always @(posedge clk_i) begin
    if (rst_n) seen_q <= seen_q | events;
  end

`ifdef FORMAL
  // The reach task looks for a trace in which the voted bundle's writes are
  // compared, which BMC finds faster than the cover search.
`ifdef MITER_REACH
  always @* assert (!seen_q[0]);
`endif

  // Arithmetic marks have no cause in a generator task.
  always @* begin
    if (rst_n) begin
      cover (voting[1]);
      cover (discarded_q && replaying[1]);
`ifdef MITER_GEN
      cover (gen_voting[1]);
      cover (gen_compare);
`else
      cover (fault_vec[1] != '0);
      cover (err_opc[1] != '0);
      cover ((fault_vec_q & ~fault_vec[1]) != '0);
      cover (voted_compare);
`endif
    end
  end
`endif

endmodule
