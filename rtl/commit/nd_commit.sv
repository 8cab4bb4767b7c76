// Commit unit of the core, which decides at C whether a bundle commits or traps.
module nd_commit
  import nd_pkg::*;
  import nd_commit_pkg::*;
  import nd_vote_pkg::gen_voted;
  import nd_vote_pkg::gen_both_marked;
(
    input logic               clk_i,
    input logic               rst_ni,       // fault state of the voting unit
    input logic               core_rst_ni,  // everything else, soft reset included
          nd_commit_if.commit io,
          nd_vote_if.vote     vote
);

  localparam int unsigned BSlot = NumAslots + NumLslots;

  // B-SLOT DECODE
  logic                                            is_csrw;
  logic                                            is_rte;
  logic                                            is_sync;
  logic                                            is_halt;
  logic                                            is_trap;
  logic                                            is_drop;
  logic                                            is_loop;

  // PAIR CHECKS
  logic           [    NumAslots-1:0]              split_orig;
  logic           [    NumAslots-1:0]              split_dup;
  logic           [    NumAslots-1:0]              reffu_bad;
  logic           [    NumAslots-1:0]              mismatch;
  logic           [    NumAslots-1:0]              both_marked;
  logic           [    NumAslots-1:0]              partner_marked;
  logic           [    NumAslots-1:0][   AccW-1:0] partner_result;
  logic           [    NumAslots-1:0][  FlagW-1:0] partner_flags;
  logic           [    NumAslots-1:0][  FlagW-1:0] wb_flags;
  logic           [    NumAslots-1:0][TrfIdxW-1:0] refreg;
  logic           [    NumAslots-1:0][  FuIdW-1:0] reffu;
  logic           [    NumAslots-1:0][        1:0] opclass;
  logic           [    NumAslots-1:0]              marked;
  trf_entry_t     [    NumAslots-1:0]              trf_entry;
  logic           [    NumAslots-1:0]              trf_orig_bad;
  logic           [    NumAslots-1:0]              trf_dup_bad;
  logic           [    NumAslots-1:0]              orig_dst_bad;
  logic                                            trf_open_after;
  logic           [      TrfIdxW-1:0]              trf_open_idx;
  logic           [   TrfEntries-1:0]              trf_live;

  // Read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic           [   TrfEntries-1:0]              trf_free;
  logic           [      NumRegs-1:0]              reg_unchecked;
  logic           [       NumAcc-1:0]              acc_unchecked;
  // verilator lint_on UNUSEDSIGNAL

  // VOTING
  logic           [    NumAslots-1:0]              single_marked;
  logic           [    NumAslots-1:0]              agree;
  logic           [    NumAslots-1:0][  FuIdW-1:0] marked_slot;
  logic           [    NumAslots-1:0][   AccW-1:0] ref_value;
  logic           [    NumAslots-1:0][  FlagW-1:0] ref_flags;
  logic                                            vote_start;
  logic                                            vote_hold;
  logic                                            vote_phase;
  logic                                            vote_mcheck;
  mcause_e                                         vote_mcause;
  logic           [    NumAslots-1:0]              fix;
  logic           [    NumAslots-1:0][   AccW-1:0] fix_value;
  logic           [    NumAslots-1:0][  FlagW-1:0] fix_flags;
  logic                                            boundary;
  cause_e                                          boundary_cause;
  logic           [          PcW-1:0]              boundary_epc;
  logic                                            vote_csr_hit;
  logic           [         CsrW-1:0]              vote_csr_rdata;
  logic           [         CsrW-1:0]              cycle;
  logic           [    NumLslots-1:0]              gen_mismatch;
  logic           [    NumLslots-1:0]              gen_both;
  logic                                            gen_retry;
  logic                                            vote_clear;
  logic                                            full_restart;  // any redirect cause but a clear
  logic                                            gen_req;

  // SCHEDULE CHECKS
  logic           [NumCheckSlots-1:0]              sched_bad;
  logic           [NumCheckSlots-1:0][  AddrW-1:0] sched_tval;
  logic           [NumCheckSlots-1:0]              reg_bad;
  logic           [NumCheckSlots-1:0][  AddrW-1:0] reg_tval;

  // DECISION AND STATE
  logic                                            commit;
  logic                                            trap;
  logic                                            trap_instr;
  logic           [       DepthW-1:0]              depth;
  logic                                            supervisor;
  logic           [        FlagW-1:0]              bundle_flags;
  logic           [         CsrW-1:0]              csr_wdata;
  exc_csr_we_t                                     csr_exc_we;
  logic           [          PcW-1:0]              tvec;
  logic           [          PcW-1:0]              epc;
  logic           [         CsrW-1:0]              status;
  logic           [         CsrW-1:0]              cause_q;
  logic           [         CsrW-1:0]              tval_q;
  logic           [         CsrW-1:0]              estatus;
  logic           [         CsrW-1:0]              mcause_q;
  loop_redirect_t                                  loop_state;

  // RUN CONTROL AND DEBUG ACCESS
  logic                                            halt;
  logic           [          PcW-1:0]              halt_pc;
  logic                                            stopped;
  logic                                            ground_commit;
  logic                                            dbg_done_q;
  logic           [         CsrW-1:0]              dbg_rdata_q;
  logic                                            dbg_err_q;
  logic                                            dbg_accept;
  logic                                            dbg_side;  // the CSR port serves the debug unit
  logic                                            dbg_ok;
  logic                                            dbg_write;
  logic                                            dpc_write;
  logic                                            csr_write;  // CSRW or debug write
  logic                                            csr_write_now;
  logic           [     CsrAddrW-1:0]              csr_addr;
  logic           [         Xlen-1:0]              csr_src;
  logic           [         Xlen-1:0]              csr_rdata;

  assign is_csrw = io.c_bop.valid && io.c_bop.opcode == OpCsrw;
  assign is_rte  = io.c_bop.valid && io.c_bop.opcode == OpRte;
  assign is_sync = io.c_bop.valid && io.c_bop.opcode == OpSync;
  assign is_halt = io.c_bop.valid && io.c_bop.opcode == OpHalt;
  assign is_trap = io.c_bop.valid && io.c_bop.opcode == OpTrap;
  assign is_drop = io.c_bop.valid && io.c_bop.opcode == OpTrfdrop;
  assign is_loop = io.c_bop.valid && io.c_bop.opcode == OpLoop;

  // PAIR COMPARE
  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      partner_marked[s] = 1'b0;
      partner_result[s] = '0;
      partner_flags[s]  = '0;
      for (int p = 0; p < NumAslots; p++) begin
        if (32'(io.c_aop[s].reffu) == p) begin
          partner_marked[s] = io.c_aop[p].err_opc;
          partner_result[s] = io.c_ares[p];
          partner_flags[s]  = io.c_aflags[p];
        end
      end
      refreg[s]  = io.c_aop[s].refreg;
      reffu[s]   = io.c_aop[s].reffu;
      opclass[s] = io.c_aop[s].opclass;
      marked[s]  = io.c_aop[s].err_opc;
    end
  end

  for (genvar s = 0; s < NumAslots; s++) begin : g_fdc
    nd_fdc #(
        .Slot(s)
    ) u_fdc (
        .aop_i           (io.c_aop[s]),
        .result_i        (io.c_ares[s]),
        .flags_i         (io.c_aflags[s]),
        .partner_marked_i(partner_marked[s]),
        .partner_result_i(partner_result[s]),
        .partner_flags_i (partner_flags[s]),
        .entry_i         (trf_entry[s]),
        .entry_bad_i     (trf_dup_bad[s]),
        .fix_i           (fix[s]),
        .fix_value_i     (fix_value[s]),
        .fix_flags_i     (fix_flags[s]),
        .split_orig_o    (split_orig[s]),
        .split_dup_o     (split_dup[s]),
        .reffu_bad_o     (reffu_bad[s]),
        .mismatch_o      (mismatch[s]),
        .both_marked_o   (both_marked[s]),
        .single_marked_o (single_marked[s]),
        .agree_o         (agree[s]),
        .marked_slot_o   (marked_slot[s]),
        .ref_value_o     (ref_value[s]),
        .ref_flags_o     (ref_flags[s]),
        .wb_en_o         (io.c_wb_en[s]),
        .wb_val_o        (io.c_wb_val[s]),
        .wb_flags_o      (wb_flags[s])
    );
  end

  always_comb begin
    bundle_flags = '0;
    for (int s = 0; s < NumAslots; s++) begin
      if (io.c_wb_en[s]) bundle_flags = bundle_flags | wb_flags[s];
    end
  end

  // GENERATOR COMPARE
  always_comb begin
    for (int l = 0; l < NumLslots; l++) begin
      gen_mismatch[l] = gen_voted(io.c_gen[l]);
      gen_both[l]     = gen_both_marked(io.c_gen[l]);
    end
  end

  // TEMPORARY REGISTER FILE
  nd_trf u_trf (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_ni),
      .depth_i     (depth),
      .split_orig_i(split_orig),
      .split_dup_i (split_dup),
      .refreg_i    (refreg),
      .reffu_i     (reffu),
      .opclass_i   (opclass),
      .marked_i    (marked),
      .result_i    (io.c_ares),
      .flags_i     (io.c_aflags),
      .commit_i    (commit),
      .drop_i      (is_drop),
      .drop_depth_i(io.c_bop.offset[DepthW-1:0]),
      .entry_o     (trf_entry),
      .orig_bad_o  (trf_orig_bad),
      .dup_bad_o   (trf_dup_bad),
      .open_after_o(trf_open_after),
      .open_idx_o  (trf_open_idx),
      .live_o      (trf_live),
      .free_o      (trf_free),
      .value_o     (io.trf_value)
  );

  // UNCHECKED REGISTERS
  nd_unchecked u_unchecked (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_ni),
      .depth_i       (depth),
      .aop_i         (io.c_aop),
      .lop_i         (io.c_lop),
      .bop_i         (io.c_bop),
      .split_orig_i  (split_orig),
      .split_dup_i   (split_dup),
      .commit_i      (commit),
      .drop_i        (is_drop),
      .drop_depth_i  (io.c_bop.offset[DepthW-1:0]),
      .bad_o         (reg_bad),
      .tval_o        (reg_tval),
      .orig_dst_bad_o(orig_dst_bad),
      .reg_set_o     (reg_unchecked),
      .acc_set_o     (acc_unchecked)
  );

  // SCHEDULE VIOLATIONS PER SLOT
  // Register checks come first in a slot, then the pair fields, which name
  // the TRF entry in TVAL.
  always_comb begin
    sched_bad  = reg_bad;
    sched_tval = reg_tval;
    for (int s = 0; s < NumAslots; s++) begin
      if (!reg_bad[s] && (reffu_bad[s] || trf_orig_bad[s] || orig_dst_bad[s] || trf_dup_bad[s])) begin
        sched_bad[s]  = 1'b1;
        sched_tval[s] = AddrW'(refreg[s]) | (AddrW'(1) << TvalTrfBit);
      end
    end
    if (!reg_bad[BSlot] && is_rte && trf_open_after) begin
      sched_bad[BSlot]  = 1'b1;
      sched_tval[BSlot] = AddrW'(trf_open_idx) | (AddrW'(1) << TvalTrfBit);
    end
  end

  // EXCEPTIONS
  nd_except u_except (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_ni),
      .valid_i          (io.c_valid),
      .hold_i           (io.c_hold),
      .ext_pending_i    (io.c_ext_pending),
      .pc_i             (io.c_pc),
      .next_pc_i        (io.c_next_pc),
      .exc_i            (io.c_exc),
      .lexc_i           (io.c_lexc),
      .mismatch_i       (mismatch),
      .both_marked_i    (both_marked),
      .gen_mismatch_i   (gen_mismatch),
      .gen_both_marked_i(gen_both),
      .gen_retry_i      (gen_retry),
      .sched_bad_i      (sched_bad),
      .sched_tval_i     (sched_tval),
      .trap_instr_i     (is_trap),
      .trap_code_i      (io.c_bop.offset[15:0]),
      .rte_i            (is_rte),
      .halt_i           (is_halt),
      .vote_hold_i      (vote_hold),
      .vote_phase_i     (vote_phase),
      .vote_mcheck_i    (vote_mcheck),
      .vote_mcause_i    (vote_mcause),
      .boundary_i       (boundary),
      .boundary_cause_i (boundary_cause),
      .boundary_epc_i   (boundary_epc),
      .vote_start_o     (vote_start),
      .csr_we_i         (csr_exc_we),
      .csr_wdata_i      (csr_wdata),
      .fetch_enable_i   (io.fetch_enable),
      .async_mcheck_i   (io.async_mcheck),
      .ext_issued_i     (io.c_ext_issued),
      .halt_req_i       (io.halt_req),
      .resume_i         (io.resume),
      .step_i           (io.step),
      .dpc_we_i         (dpc_write),
      .dpc_wdata_i      (io.dpc_wdata[PcW-1:1]),
      .sb_empty_i       (io.sb_empty),
      .break_i          (io.c_break),
      .watch_i          (io.c_watch),
      .halt_o           (halt),
      .halt_pc_o        (halt_pc),
      .halt_pending_o   (io.halt_pending),
      .stopped_o        (stopped),
      .reset_state_o    (io.reset_state),
      .reason_o         (io.reason),
      .break_hit_o      (io.break_hit),
      .watch_hit_o      (io.watch_hit),
      .dpc_o            (io.dpc),
      .irq_req_i        (io.irq_req),
      .irq_src_i        (io.irq_src),
      .irq_ack_o        (io.irq_ack),
      .irq_enable_o     (io.irq_enable),
      .commit_o         (commit),
      .trap_o           (trap),
      .ext_go_o         (io.c_ext_go),
      .trap_instr_o     (trap_instr),
      .cause_o          (io.trap_cause),
      .mcause_o         (io.trap_mcause),
      .epc_o            (io.trap_epc),
      .tval_o           (io.trap_tval),
      .depth_o          (depth),
      .supervisor_o     (supervisor),
      .epc_q_o          (epc),
      .status_o         (status),
      .cause_q_o        (cause_q),
      .tval_q_o         (tval_q),
      .estatus_o        (estatus),
      .mcause_q_o       (mcause_q),
      .machine_check_o  (io.machine_check),
      .run_o            (io.run),
      .halted_o         (io.halted)
  );

  // CONTROL AND STATUS REGISTERS
  nd_csr u_csr (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_ni),
      .write_i     (csr_write),
      .addr_i      (csr_addr),
      .wdata_i     (csr_src),
      .rdata_o     (csr_rdata),
      .wdata_o     (csr_wdata),
      .exc_we_o    (csr_exc_we),
      .commit_i    (commit),
      .trap_i      (trap),
      .trap_instr_i(trap_instr),
      .debug_i     (halt || dpc_write || dbg_side),
      .status_i    (status),
      .epc_i       (CsrW'(epc)),
      .cause_i     (cause_q),
      .tval_i      (tval_q),
      .estatus_i   (estatus),
      .mcause_i    (mcause_q),
      .trf_open_i  (trf_live),
      .ext_rdata_i (io.csr_ext_rdata),
      .loop_cnt_i  (io.c_loop_cnt),
      .loop_setup_i(is_loop),
      .loop_idx_i  (io.c_bop.loop_idx),
      .loop_reg_i  (io.c_bop.loop_reg),
      .loop_count_i(io.c_bop.loop_count),
      .loop_end_i  (io.c_bop.loop_end),
      .pc_i        (io.c_pc),
      .fall_pc_i   (io.c_fall_pc),
      .loop_o      (loop_state),
      .flags_i     (bundle_flags),
      .ecc_fix_i   (io.ecc_fix),
      .bank_stall_i(io.bank_stall),
      .vote_hit_i  (vote_csr_hit),
      .vote_rdata_i(vote_csr_rdata),
      .cycle_o     (cycle),
      .tvec_o      (tvec),
      .frm_o       (io.frm)
  );

  // VOTING UNIT
  nd_vote u_vote (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_rst_ni     (core_rst_ni),
      .pc_i            (io.c_pc),
      .next_pc_i       (io.c_next_pc),
      .aop_i           (io.c_aop),
      .dup_value_i     (io.c_ares),
      .dup_flags_i     (io.c_aflags),
      .ref_value_i     (ref_value),
      .ref_flags_i     (ref_flags),
      .mismatch_i      (mismatch),
      .valid_i         (io.c_valid),
      .gen_i           (io.c_gen),
      .start_i         (vote_start),
      .gen_start_i     (gen_mismatch != '0),
      .commit_i        (commit),
      .trap_i          (trap),
      .single_marked_i (single_marked),
      .agree_i         (agree),
      .marked_slot_i   (marked_slot),
      .cycle_i         (cycle),
      .halt_i          (halt),
      .stopped_i       (stopped),
      .leave_i         (commit || trap || halt),
      .gen_req_i       (gen_req),
      .gen_req_cause_i (io.halt_req ? CauseNone : CauseInterrupt),
      .write_i         (csr_write_now),
      .addr_i          (csr_addr),
      .wdata_i         (csr_src),
      .csr_hit_o       (vote_csr_hit),
      .csr_rdata_o     (vote_csr_rdata),
      .hold_o          (vote_hold),
      .commit_phase_o  (vote_phase),
      .mcheck_o        (vote_mcheck),
      .mcause_o        (vote_mcause),
      .fix_o           (fix),
      .fix_value_o     (fix_value),
      .fix_flags_o     (fix_flags),
      .boundary_o      (boundary),
      .boundary_cause_o(boundary_cause),
      .boundary_epc_o  (boundary_epc),
      .fault_vec_o     (io.fault_vec),
      .gen_vec_o       (io.gen_vec),
      .gen_retry_o     (gen_retry),
      .clear_o         (vote_clear),
      .third_req_o     (io.third_req),
      .third_access_o  (io.third_access),
      .third_slot_o    (io.third_slot),
      .third_chk_o     (io.third_chk),
      .third_valid_i   (io.third_valid),
      .third_value_i   (io.third_value),
      .fault_sel_i     (io.fault_sel),
      .fault_rdata_o   (io.fault_rdata),
      .ground_req_i    (io.ground_req),
      .ground_set_i    (io.ground_set),
      .ground_op_i     (io.ground_op),
      .ground_done_o   (io.ground_done),
      .ground_commit_o (ground_commit),
      .io              (vote)
  );

  // A step is left out of the request before a generator-voted k, because
  // the step ends after the replayed k commits.
  assign gen_req = io.irq_req || io.halt_req;

  // DEBUG CSR PORT
  // The port borrows the CSR access of the bundle at C, which is empty while
  // the core is stopped. Each request is served once and answered a cycle
  // later, because the request stays high until the answer.
  assign dbg_accept = io.dbg_csr_req && !dbg_done_q;
  assign dbg_side = dbg_accept && stopped;
  assign dbg_ok = stopped && csr_defined(
      io.dbg_csr_addr
  ) && !(io.dbg_csr_we && csr_read_only(
      io.dbg_csr_addr
  ));
  assign dbg_write = dbg_side && dbg_ok && io.dbg_csr_we;
  assign dpc_write = io.dpc_we && stopped;

  assign csr_addr = dbg_side ? io.dbg_csr_addr : io.c_bop.csr;
  assign csr_src = dbg_side ? io.dbg_csr_wdata : io.c_bsrc;
  assign csr_write = dbg_side ? dbg_write : is_csrw && commit;
  assign csr_write_now = dbg_write || (commit && is_csrw);

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      dbg_done_q <= 1'b0;
      dbg_err_q  <= 1'b0;
    end else begin
      dbg_done_q <= dbg_accept;
      dbg_err_q  <= dbg_accept && !dbg_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_accept) dbg_rdata_q <= dbg_ok ? CsrW'(csr_rdata) : '0;
  end

  assign io.c_csr_rdata   = csr_rdata;
  assign io.dbg_csr_done  = dbg_done_q;
  assign io.dbg_csr_rdata = dbg_rdata_q;
  assign io.dbg_csr_err   = dbg_err_q;

  // REDIRECT
  // A debug halt points fetch at DPC, and a DPC or CSR write while halted
  // reloads it, so RESUME only has to raise run. A clear restarts fetch at
  // the next bundle, because the bundles behind it were decoded with the old
  // mark. Its compare is only counted at commit.
  always_comb begin
    io.redirect_pc = io.c_next_pc;
    if (trap) begin
      io.redirect_pc = tvec;
    end else if (halt) begin
      io.redirect_pc = halt_pc;
    end else if (dpc_write) begin
      io.redirect_pc = io.dpc_wdata & ~PcW'(1);
    end else if (dbg_write) begin
      io.redirect_pc = io.dpc;
    end else if (is_rte) begin
      io.redirect_pc = epc;
    end
  end

  assign io.c_commit = commit;
  assign io.c_trap = trap;
  assign io.c_halt = halt;
  assign io.c_ground = ground_commit;
  assign io.supervisor = supervisor;
  assign full_restart = trap || halt || dpc_write || dbg_write
      || (commit && (is_rte || is_sync || is_csrw || is_halt || ground_commit));
  assign io.redirect = full_restart || vote_clear;

  // A restart for a clear alone changes neither the mode, the MPU regions nor the ITCM,
  // so fetch may keep its saved loop lines.
  always_comb begin
    io.redirect_loop = loop_state;
    io.redirect_loop.keep_lines = !full_restart;
  end

  // INTERRUPT AND MPU CSR PORT
  assign io.rte_commit = commit && is_rte;
  assign io.csr_we = csr_write_now;
  assign io.csr_addr = csr_addr;
  assign io.csr_wdata = csr_wdata;

endmodule
