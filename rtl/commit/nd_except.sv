// Trap decision, exception registers and run control of the commit unit.
module nd_except
  import nd_pkg::*;
  import nd_commit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni, // core reset, soft reset included

    // BUNDLE AT C
    input logic                                valid_i,
    input logic                                hold_i,
    input logic                                ext_pending_i,
    input logic [          PcW-1:0]            pc_i,
    input logic [          PcW-1:0]            next_pc_i,
    input exc_t                                exc_i,
    input exc_t [    NumLslots-1:0]            lexc_i,
    input logic [    NumAslots-1:0]            mismatch_i,
    input logic [    NumAslots-1:0]            both_marked_i,
    input logic [    NumLslots-1:0]            gen_mismatch_i,     // neither generator marked
    input logic [    NumLslots-1:0]            gen_both_marked_i,
    input logic                                gen_retry_i,        // again after a replay
    input logic [NumCheckSlots-1:0]            sched_bad_i,
    input logic [NumCheckSlots-1:0][AddrW-1:0] sched_tval_i,
    input logic                                trap_instr_i,
    input logic [             15:0]            trap_code_i,
    input logic                                rte_i,
    input logic                                halt_i,

    // VOTING
    input  logic              vote_hold_i,       // k waits for its third executions
    input  logic              vote_phase_i,      // every pair of k is voted
    input  logic              vote_mcheck_i,
    input  mcause_e           vote_mcause_i,
    input  logic              boundary_i,        // trap request kept during a vote
    input  cause_e            boundary_cause_i,
    input  logic    [PcW-1:0] boundary_epc_i,
    output logic              vote_start_o,

    // CSR WRITES
    input exc_csr_we_t            csr_we_i,
    input logic        [CsrW-1:0] csr_wdata_i,

    // CONTROL
    input logic fetch_enable_i,
    input logic async_mcheck_i,
    input logic ext_issued_i,

    // DEBUG
    input logic halt_req_i,
    input logic resume_i,
    input logic step_i,
    input logic dpc_we_i,
    input logic [PcW-1:1] dpc_wdata_i,
    input logic sb_empty_i,
    input logic [NumBreak-1:0] break_i,
    input logic [NumLslots-1:0][NumWatch-1:0] watch_i,
    output logic halt_o,  // debug halt taken in this cycle
    output logic [PcW-1:0] halt_pc_o,
    output logic halt_pending_o,
    output logic stopped_o,
    output logic reset_state_o,
    output halt_reason_e reason_o,
    output logic [NumBreak-1:0] break_hit_o,
    output logic [NumWatch-1:0] watch_hit_o,
    output logic [PcW-1:0] dpc_o,

    // INTERRUPT REQUEST
    input  logic                           irq_req_i,
    input  logic [nd_irq_pkg::IrqIdxW-1:0] irq_src_i,
    output logic                           irq_ack_o,
    output logic                           irq_enable_o,

    // DECISIONS
    output logic                commit_o,
    output logic                trap_o,
    output logic                ext_go_o,
    output logic                trap_instr_o,  // the trap taken is TRAP
    output cause_e              cause_o,
    output mcause_e             mcause_o,
    output logic    [  PcW-1:0] epc_o,
    output logic    [AddrW-1:0] tval_o,

    // STATE
    output logic [DepthW-1:0] depth_o,
    output logic              supervisor_o,
    output logic [   PcW-1:0] epc_q_o,
    output logic [  CsrW-1:0] status_o,
    output logic [  CsrW-1:0] cause_q_o,
    output logic [  CsrW-1:0] tval_q_o,
    output logic [  CsrW-1:0] estatus_o,
    output logic [  CsrW-1:0] mcause_q_o,
    output logic              machine_check_o,
    output logic              run_o,
    output logic              halted_o
);

  localparam int unsigned EstatusW = StDepthLsb + DepthW;
  localparam logic [EstatusW-1:0] EstatusMask = {{DepthW{1'b1}}, 2'b00, 2'b11};

  logic sup_q;
  logic irq_en_q;
  logic [DepthW-1:0] depth_q;
  logic [PcW-1:1] epc_q;
  cause_e cause_q;
  logic [AddrW-1:0] tval_q;
  logic [EstatusW-1:0] estatus_q;
  mcause_e mcause_q;
  logic mcheck_q;
  logic async_q;  // imprecise machine check waiting for a boundary
  logic ext_started_q;  // the bundle at C has its access on the bus
  logic stopped_q;  // no bundle reaches C
  logic reset_state_q;  // stopped since reset, fetch_enable_i starts the core
  logic step_q;  // a step runs
  logic step_done_q;  // the step had its event, halt the next bundle at C
  logic skip_q;  // the first bundle after resume ignores break and watch
  halt_reason_e reason_q;
  logic [NumBreak-1:0] break_q;
  logic [NumWatch-1:0] watch_q;
  logic [PcW-1:1] dpc_q;
  logic w_busy_q;  // the last committed bundle is at W

  logic async_take;
  logic irq_take;
  logic [EstatusW-1:0] status_bits;

  logic mc_hit;
  mcause_e mc_code;
  logic sched_hit;
  logic [AddrW-1:0] sched_tval;
  logic misaligned_hit;
  logic [AddrW-1:0] misaligned_tval;
  logic access_hit;
  logic [AddrW-1:0] access_tval;
  logic bus_error_hit;
  logic [AddrW-1:0] bus_error_tval;
  logic any_cause;
  logic any_mismatch;
  logic gen_vote;  // k is voted for its generators, and its own causes are dropped
  logic own_exc;
  exc_t [NumLslots-1:0] own_lexc;
  cause_e cause;
  mcause_e mcause;
  logic [AddrW-1:0] tval;

  logic [NumWatch-1:0] watch_any;
  logic break_take;
  logic watch_take;
  logic c_halt;  // debug halt of the bundle at C
  logic boundary_halt;  // debug halt after a voted bundle
  halt_reason_e halt_reason;

  // ASYNCHRONOUS EVENTS
  // An imprecise machine check or an interrupt waits for the next boundary
  // while the bundle at C has its external access on the bus or is being
  // voted. A mismatch is voted before an interrupt.
  assign async_take = async_q && !ext_started_q && !vote_hold_i && !vote_phase_i;
  assign any_mismatch = mismatch_i != '0 || gen_mismatch_i != '0;
  assign irq_take = irq_req_i && !ext_started_q && !any_mismatch && !vote_hold_i && !vote_phase_i;

  // GENERATOR MISMATCH
  // An address that the generators disagree on may have caused any exception
  // of k, so k's own causes wait for the replay after the vote.
  assign gen_vote = gen_mismatch_i != '0;
  assign own_exc = exc_i.valid && !gen_vote;

  always_comb begin
    for (int l = 0; l < NumLslots; l++) begin
      own_lexc[l] = gen_vote ? '0 : lexc_i[l];
    end
  end

  // MACHINE CHECK
  always_comb begin
    mc_hit  = 1'b1;
    mc_code = McNone;
    if (async_take) begin
      mc_code = McStoreEcc;
    end else if (gen_retry_i) begin
      mc_code = McAgu;
    end else if (own_exc && exc_i.cause == CauseMcheck) begin
      mc_code = exc_i.mcause;
    end else if (vote_mcheck_i) begin
      mc_code = vote_mcause_i;
    end else begin
      mc_hit = 1'b0;
      if (!gen_vote) begin
        for (int s = NumAslots - 1; s >= 0; s--) begin
          if (both_marked_i[s]) begin
            mc_hit  = 1'b1;
            mc_code = McBothMarked;
          end
        end
        for (int l = NumLslots - 1; l >= 0; l--) begin
          if (gen_both_marked_i[l]) begin
            mc_hit  = 1'b1;
            mc_code = McBothMarked;
          end
        end
      end
      if (!mc_hit) begin
        for (int l = NumLslots - 1; l >= 0; l--) begin
          if (own_lexc[l].valid && own_lexc[l].cause == CauseMcheck) begin
            mc_hit  = 1'b1;
            mc_code = own_lexc[l].mcause;
          end
        end
      end
    end
  end

  // SCHEDULE
  always_comb begin
    sched_hit  = 1'b1;
    sched_tval = '0;
    if (own_exc && exc_i.cause == CauseSchedule) begin
      sched_tval = exc_i.tval;
    end else begin
      sched_hit = 1'b0;
      for (int s = NumCheckSlots - 1; s >= 0; s--) begin
        if (sched_bad_i[s] && !gen_vote) begin
          sched_hit  = 1'b1;
          sched_tval = sched_tval_i[s];
        end
      end
    end
  end

  // LOAD-STORE CAUSES
  // verilator lint_off UNUSEDSIGNAL
  // MCAUSE is not needed for these causes.
  function automatic logic ls_hit(logic bundle_valid, exc_t bundle, exc_t [NumLslots-1:0] slots,
                                  cause_e code, output logic [AddrW-1:0] value);
    value = '0;
    if (bundle_valid && bundle.cause == code) begin
      value = bundle.tval;
      return 1'b1;
    end
    for (int l = 0; l < NumLslots; l++) begin
      if (slots[l].valid && slots[l].cause == code) begin
        value = slots[l].tval;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    misaligned_hit = ls_hit(own_exc, exc_i, own_lexc, CauseMisaligned, misaligned_tval);
    access_hit = ls_hit(own_exc, exc_i, own_lexc, CauseAccess, access_tval);
    bus_error_hit = ls_hit(own_exc, exc_i, own_lexc, CauseBusError, bus_error_tval);
  end

  // RANKING
  always_comb begin
    any_cause = 1'b1;
    mcause    = McNone;
    tval      = '0;
    cause     = CauseNone;
    if (boundary_i) begin
      cause = boundary_cause_i;
      if (boundary_cause_i == CauseInterrupt) tval = AddrW'(irq_src_i);
    end else if (mc_hit) begin
      cause  = CauseMcheck;
      mcause = mc_code;
    end else if (irq_take) begin
      cause = CauseInterrupt;
      tval  = AddrW'(irq_src_i);
    end else if (own_exc && exc_i.cause == CauseFetchAccess) begin
      cause = CauseFetchAccess;
      tval  = exc_i.tval;
    end else if (own_exc && exc_i.cause == CauseIllegal) begin
      cause = CauseIllegal;
      tval  = exc_i.tval;
    end else if (sched_hit) begin
      cause = CauseSchedule;
      tval  = sched_tval;
    end else if (misaligned_hit) begin
      cause = CauseMisaligned;
      tval  = misaligned_tval;
    end else if (access_hit) begin
      cause = CauseAccess;
      tval  = access_tval;
    end else if (bus_error_hit) begin
      cause = CauseBusError;
      tval  = bus_error_tval;
    end else if (trap_instr_i && !gen_vote) begin
      cause = CauseTrap;
      tval  = AddrW'(trap_code_i);
    end else begin
      any_cause = 1'b0;
    end

    if (any_cause && depth_q == DepthW'(MaxDepth)) begin
      cause  = CauseMcheck;
      mcause = McDepth;
    end
    if (cause == CauseMcheck) tval = AddrW'(mcause);
  end

  // DEBUG HALT
  // A debug halt outranks every cause of the bundle at C, the mismatch
  // included, but waits for a bundle whose external access is on the bus and
  // for the boundary after a vote. The vote boundary passes it as CauseNone.
  always_comb begin
    watch_any = '0;
    for (int l = 0; l < NumLslots; l++) watch_any |= watch_i[l];
    if (gen_vote) watch_any = '0;
  end

  assign break_take = !skip_q && break_i != '0;
  assign watch_take = !skip_q && watch_any != '0;
  assign c_halt = valid_i && (halt_req_i || step_done_q || break_take || watch_take)
      && !ext_started_q && !vote_hold_i && !vote_phase_i && !boundary_i;
  assign boundary_halt = boundary_i && boundary_cause_i == CauseNone;

  always_comb begin
    if (c_halt && break_take) begin
      halt_reason = HaltBreak;
    end else if (c_halt && watch_take) begin
      halt_reason = HaltWatch;
    end else if (c_halt ? step_done_q : step_q) begin
      halt_reason = HaltStep;
    end else begin
      halt_reason = HaltRequest;
    end
  end

  // DECISIONS
  // A mismatch with neither member marked is voted when it is the only cause.
  assign commit_o = valid_i && !hold_i && !any_cause && !any_mismatch && !vote_hold_i && !c_halt;
  assign trap_o = (valid_i && any_cause && !(ext_started_q && hold_i) && !vote_hold_i && !c_halt
      && !boundary_i) || (boundary_i && !boundary_halt);
  assign halt_o = c_halt || boundary_halt;
  assign halt_pc_o = boundary_halt ? boundary_epc_i : pc_i;
  assign halt_pending_o = halt_req_i || step_q;
  assign ext_go_o = valid_i && ext_pending_i && !any_cause && !any_mismatch && !vote_hold_i
      && !c_halt;
  assign vote_start_o = valid_i && any_mismatch && !any_cause && !vote_hold_i && !vote_phase_i
      && !c_halt;
  assign trap_instr_o = cause == CauseTrap;
  assign irq_ack_o = trap_o && cause == CauseInterrupt;
  assign irq_enable_o = irq_en_q;
  assign cause_o = cause;
  assign mcause_o = mcause;
  assign tval_o = tval;
  assign epc_o = boundary_i ? boundary_epc_i : (cause == CauseTrap) ? next_pc_i : pc_i;

  // TRAP ENTRY, RTE AND CSR WRITES
  assign status_bits = {depth_q, 2'b00, irq_en_q, sup_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sup_q     <= 1'b1;
      irq_en_q  <= 1'b0;
      depth_q   <= '0;
      epc_q     <= '0;
      cause_q   <= CauseNone;
      tval_q    <= '0;
      estatus_q <= '0;
      mcause_q  <= McNone;
      mcheck_q  <= 1'b0;
    end else if (trap_o) begin
      sup_q    <= 1'b1;
      irq_en_q <= 1'b0;
      if (depth_q != DepthW'(MaxDepth)) depth_q <= depth_q + DepthW'(1);
      epc_q     <= epc_o[PcW-1:1];
      cause_q   <= cause;
      tval_q    <= tval;
      estatus_q <= status_bits;
      if (cause == CauseMcheck) begin
        mcause_q <= mcause;
        mcheck_q <= 1'b1;
      end
    end else begin
      if (commit_o && rte_i) begin
        sup_q    <= estatus_q[StSupervisor];
        irq_en_q <= estatus_q[StIrqEnable];
        if (depth_q != '0) depth_q <= depth_q - DepthW'(1);
      end
      if (csr_we_i.status) begin
        sup_q    <= csr_wdata_i[StSupervisor];
        irq_en_q <= csr_wdata_i[StIrqEnable];
      end
      if (csr_we_i.epc) epc_q <= csr_wdata_i[PcW-1:1];
      if (csr_we_i.cause) cause_q <= cause_e'(csr_wdata_i[CauseW-1:0]);
      if (csr_we_i.tval) tval_q <= csr_wdata_i;
      if (csr_we_i.estatus) begin
        estatus_q <= csr_wdata_i[EstatusW-1:0] & EstatusMask;
      end
    end
  end

  // IMPRECISE MACHINE CHECK AND EXTERNAL ACCESS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      async_q       <= 1'b0;
      ext_started_q <= 1'b0;
    end else begin
      async_q <= async_mcheck_i || (async_q && !(trap_o && async_take));
      if (commit_o || trap_o || halt_o) begin
        ext_started_q <= 1'b0;
      end else if (ext_issued_i) begin
        ext_started_q <= 1'b1;
      end
    end
  end

  // RUN CONTROL
  // halted waits for the bundle at W, a HALT bundle included, so that a
  // halted core shows its writes and its stores are in the buffer.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_busy_q <= 1'b0;
    end else begin
      w_busy_q <= commit_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q     <= 1'b1;
      reset_state_q <= 1'b1;
      step_q        <= 1'b0;
      step_done_q   <= 1'b0;
      skip_q        <= 1'b0;
      reason_q      <= HaltReset;
      break_q       <= '0;
      watch_q       <= '0;
      dpc_q         <= '0;
    end else if (halt_o) begin
      stopped_q   <= 1'b1;
      step_q      <= 1'b0;
      step_done_q <= 1'b0;
      skip_q      <= 1'b0;
      reason_q    <= halt_reason;
      break_q     <= c_halt && !skip_q ? break_i : '0;
      watch_q     <= c_halt && !skip_q ? watch_any : '0;
      dpc_q       <= halt_pc_o[PcW-1:1];
    end else if (commit_o && halt_i) begin
      stopped_q   <= 1'b1;
      step_q      <= 1'b0;
      step_done_q <= 1'b0;
      skip_q      <= 1'b0;
      reason_q    <= HaltInstr;
      break_q     <= '0;
      watch_q     <= '0;
      dpc_q       <= next_pc_i[PcW-1:1];
    end else if (stopped_q) begin
      // A halt request in the reset state holds the core against fetch_enable_i.
      if (resume_i || step_i || (reset_state_q && fetch_enable_i && !halt_req_i)) begin
        stopped_q     <= 1'b0;
        reset_state_q <= 1'b0;
        step_q        <= step_i;
        skip_q        <= resume_i || step_i;
      end else if (reset_state_q && halt_req_i) begin
        reset_state_q <= 1'b0;
        reason_q      <= HaltRequest;
      end
      if (dpc_we_i) dpc_q <= dpc_wdata_i;
    end else begin
      if (step_q && (commit_o || trap_o)) step_done_q <= 1'b1;
      if (valid_i && (commit_o || trap_o)) skip_q <= 1'b0;
    end
  end

  assign depth_o         = depth_q;
  assign supervisor_o    = sup_q;
  assign epc_q_o         = {epc_q, 1'b0};
  assign status_o        = CsrW'(status_bits);
  assign cause_q_o       = CsrW'(cause_q);
  assign tval_q_o        = tval_q;
  assign estatus_o       = CsrW'(estatus_q);
  assign mcause_q_o      = CsrW'(mcause_q);
  assign machine_check_o = mcheck_q;
  assign run_o           = !stopped_q;
  assign halted_o        = stopped_q && sb_empty_i && !w_busy_q;
  assign stopped_o       = stopped_q;
  assign reset_state_o   = reset_state_q;
  assign reason_o        = reason_q;
  assign break_hit_o     = break_q;
  assign watch_hit_o     = watch_q;
  assign dpc_o           = {dpc_q, 1'b0};

endmodule
