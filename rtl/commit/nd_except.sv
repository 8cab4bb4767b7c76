// Cause ranking, trap entry and return, machine check and run control.
module nd_except
  import nd_pkg::*;
  import nd_commit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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
    input logic [NumCheckSlots-1:0]            sched_bad_i,
    input logic [NumCheckSlots-1:0][AddrW-1:0] sched_tval_i,
    input logic                                trap_instr_i,
    input logic [             15:0]            trap_code_i,
    input logic                                rte_i,
    input logic                                halt_i,

    // CSR WRITES
    input exc_csr_we_t            csr_we_i,
    input logic        [CsrW-1:0] csr_wdata_i,

    // CONTROL
    input logic fetch_enable_i,
    input logic async_mcheck_i,
    input logic ext_issued_i,

    // INTERRUPT REQUEST
    input  logic       irq_req_i,
    input  logic [5:0] irq_src_i,
    output logic       irq_ack_o,
    output logic       irq_enable_o,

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

  logic                   sup_q;
  logic                   irq_en_q;
  logic    [  DepthW-1:0] depth_q;
  logic    [     PcW-1:1] epc_q;
  cause_e                 cause_q;
  logic    [   AddrW-1:0] tval_q;
  logic    [EstatusW-1:0] estatus_q;
  mcause_e                mcause_q;
  logic                   mcheck_q;
  logic                   async_q;  // imprecise machine check waiting for a boundary
  logic                   ext_started_q;  // the bundle at C has its access on the bus
  logic                   run_q;
  logic                   stopped_q;  // HALT seen, fetch_enable no longer starts the core

  logic                   async_take;
  logic                   irq_take;
  logic    [EstatusW-1:0] status_bits;

  logic                   mc_hit;
  mcause_e                mc_code;
  logic                   sv_hit;
  logic    [   AddrW-1:0] sv_tval;
  logic                   ma_hit;
  logic    [   AddrW-1:0] ma_tval;
  logic                   ac_hit;
  logic    [   AddrW-1:0] ac_tval;
  logic                   be_hit;
  logic    [   AddrW-1:0] be_tval;
  logic                   any_cause;
  cause_e                 cause;
  mcause_e                mcause;
  logic    [   AddrW-1:0] tval;

  // An imprecise machine check does not interrupt a bundle whose external
  // access is already on the bus. It waits for the next boundary.
  assign async_take = async_q && !ext_started_q;
  assign irq_take   = irq_req_i && !ext_started_q;

  // MACHINE CHECK
  always_comb begin
    mc_hit  = 1'b1;
    mc_code = McNone;
    if (async_take) begin
      mc_code = McStoreEcc;
    end else if (exc_i.valid && exc_i.cause == CauseMcheck) begin
      mc_code = exc_i.mcause;
    end else begin
      mc_hit = 1'b0;
      for (int s = NumAslots - 1; s >= 0; s--) begin
        if (both_marked_i[s]) begin
          mc_hit  = 1'b1;
          mc_code = McBothMarked;
        end else if (mismatch_i[s]) begin
          mc_hit  = 1'b1;
          mc_code = McMismatch;
        end
      end
      if (!mc_hit) begin
        for (int l = NumLslots - 1; l >= 0; l--) begin
          if (lexc_i[l].valid && lexc_i[l].cause == CauseMcheck) begin
            mc_hit  = 1'b1;
            mc_code = lexc_i[l].mcause;
          end
        end
      end
    end
  end

  // SCHEDULE
  always_comb begin
    sv_hit  = 1'b1;
    sv_tval = '0;
    if (exc_i.valid && exc_i.cause == CauseSchedule) begin
      sv_tval = exc_i.tval;
    end else begin
      sv_hit = 1'b0;
      for (int s = NumCheckSlots - 1; s >= 0; s--) begin
        if (sched_bad_i[s]) begin
          sv_hit  = 1'b1;
          sv_tval = sched_tval_i[s];
        end
      end
    end
  end

  // LOAD-STORE CAUSES
  // verilator lint_off UNUSEDSIGNAL
  // MCAUSE is not needed for these causes.
  function automatic logic ls_hit(exc_t bundle, exc_t [NumLslots-1:0] slots, cause_e code,
                                  output logic [AddrW-1:0] value);
    value = '0;
    if (bundle.valid && bundle.cause == code) begin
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
    ma_hit = ls_hit(exc_i, lexc_i, CauseMisaligned, ma_tval);
    ac_hit = ls_hit(exc_i, lexc_i, CauseAccess, ac_tval);
    be_hit = ls_hit(exc_i, lexc_i, CauseBusError, be_tval);
  end

  // RANKING
  always_comb begin
    any_cause = 1'b1;
    mcause    = McNone;
    tval      = '0;
    cause     = CauseNone;
    if (mc_hit) begin
      cause  = CauseMcheck;
      mcause = mc_code;
    end else if (irq_take) begin
      cause = CauseInterrupt;
      tval  = AddrW'(irq_src_i);
    end else if (exc_i.valid && exc_i.cause == CauseFetchAccess) begin
      cause = CauseFetchAccess;
      tval  = exc_i.tval;
    end else if (exc_i.valid && exc_i.cause == CauseIllegal) begin
      cause = CauseIllegal;
      tval  = exc_i.tval;
    end else if (sv_hit) begin
      cause = CauseSchedule;
      tval  = sv_tval;
    end else if (ma_hit) begin
      cause = CauseMisaligned;
      tval  = ma_tval;
    end else if (ac_hit) begin
      cause = CauseAccess;
      tval  = ac_tval;
    end else if (be_hit) begin
      cause = CauseBusError;
      tval  = be_tval;
    end else if (trap_instr_i) begin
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

  // DECISIONS
  assign commit_o     = valid_i && !hold_i && !any_cause;
  assign trap_o       = valid_i && any_cause && !(ext_started_q && hold_i);
  assign ext_go_o     = valid_i && ext_pending_i && !any_cause;
  assign trap_instr_o = cause == CauseTrap;
  assign irq_ack_o    = trap_o && cause == CauseInterrupt;
  assign irq_enable_o = irq_en_q;
  assign cause_o      = cause;
  assign mcause_o     = mcause;
  assign tval_o       = tval;
  assign epc_o        = (cause == CauseTrap) ? next_pc_i : pc_i;

  // TRAP ENTRY, RTE AND CSR WRITES
  assign status_bits  = {depth_q, 2'b00, irq_en_q, sup_q};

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
    end else if (commit_o) begin
      if (rte_i) begin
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
      if (commit_o || trap_o) begin
        ext_started_q <= 1'b0;
      end else if (ext_issued_i) begin
        ext_started_q <= 1'b1;
      end
    end
  end

  // RUN CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      stopped_q <= 1'b0;
    end else if (commit_o && halt_i) begin
      run_q     <= 1'b0;
      stopped_q <= 1'b1;
    end else if (fetch_enable_i && !stopped_q) begin
      run_q <= 1'b1;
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
  assign run_o           = run_q;
  assign halted_o        = !run_q;

endmodule
