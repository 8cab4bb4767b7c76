// Core pipeline from D to W with the arithmetic slots and the commit unit.
module nd_core
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_ni,
    input logic fetch_enable_i,
    nd_fetch_if.core fetch,
    nd_lsu_if.core lsu,
    nd_debug_if.core dbg,
    input logic fetch_ecc_fix_i,
    input logic mem_ecc_fix_i,
    input logic [nd_irq_pkg::NumIrq-1:0] irq_i,
    output nd_mpu_pkg::mpu_cfg_t mpu_cfg_o,
    output logic supervisor_o,
    output logic core_halted_o,
    output logic machine_check_o,
    output logic fault_event_o
);

  nd_commit_if commit_bus ();
  nd_vote_if vote_bus ();

  // STAGE RECORDS
  bundle_t r_bundle;  // picked in R AND E1 RECORDS
  bundle_t e1_bundle;
  bundle_t e2_q;
  bundle_t e3_q;
  bundle_t e4_q;
  bundle_t c_q;
  // verilator lint_off UNUSEDSIGNAL
  bundle_t w_q;
  // verilator lint_on UNUSEDSIGNAL
  logic r_valid_q;
  logic e1_valid_q;
  logic e2_valid_q;
  logic e3_valid_q;
  logic e4_valid_q;
  logic c_valid_q;
  logic w_valid_q;

  logic [NumAslots-1:0] w_wb_en_q;
  logic [NumAslots-1:0][AccW-1:0] w_wb_val_q;
  logic [NumLslots-1:0][63:0] w_load_q;

  // HOLDS AND FLUSHES
  logic hold_c;  // C and everything older wait, W takes a bubble
  logic hold_e1;  // E1 and older wait, E2 takes a bubble
  logic flush_young;  // commit restarts fetch and discards D to E4
  logic commit_now;
  logic b_redirect;
  logic e1_redirect;  // a mispredict or LOOP at E1 discards D and R
  logic interlock;
  logic operand_wait;  // an E1 operand comes from a load that is not final
  logic replay_full;
  logic replay_empty;
  logic replaying;  // D takes its bundle from the replay buffer
  logic replay_side;  // D reads the replay buffer if it issues
  logic d_valid;
  logic issue;
  logic discard;  // R to E4 are dropped while a bundle is voted

  assign hold_c = lsu.stall_c
      || (c_valid_q && !commit_bus.c_commit && !commit_bus.c_trap && !commit_bus.c_halt);
  assign hold_e1 = hold_c || lsu.stall_e1 || (e1_valid_q && operand_wait);
  assign flush_young = commit_bus.redirect || commit_bus.c_trap;
  assign discard = flush_young || vote_bus.active;
  assign commit_now = c_valid_q && commit_bus.c_commit && !lsu.stall_c;
  assign e1_redirect = e1_valid_q && b_redirect && !hold_e1 && !flush_young;
  assign replaying = vote_bus.replay && !replay_empty;
  assign replay_side = !replay_empty;
  assign d_valid = replaying
      || (fetch.valid && (!vote_bus.freeze || (vote_bus.replay && replay_empty)));
  assign issue = d_valid && commit_bus.run && !interlock && !(replay_full && !replaying)
      && !hold_e1 && !flush_young && !e1_redirect;

  // D STAGE
  // A replayed bundle comes from its replay entry, with the prediction and
  // loop snapshot that fetch gave it the first time. The entry is picked
  // whenever one waits for its replay, by the buffer's registered empty flag,
  // to keep decode and the interlock off the vote state and the commit
  // decision at C. Entries wait only while the vote freezes fetch, and D is
  // not valid in the extra cycles this selects.
  bundle_t d_bundle;
  replay_entry_t fetch_entry;
  replay_entry_t replay_next;
  replay_entry_t d_entry;

  assign fetch_entry = '{
          syl: fetch.syl,
          nsyl: fetch.nsyl,
          pc: fetch.pc,
          loop_cnt: fetch.loop_cnt,
          seq_npc: fetch.seq_npc,
          pred_npc: fetch.pred_npc,
          ecc_err: fetch.ecc_err,
          fetch_fault: fetch.fetch_fault
      };
  assign d_entry = replay_side ? replay_next : fetch_entry;

  nd_issue u_issue (
      .valid_i      (d_valid),
      .pc_i         (d_entry.pc),
      .syl_i        (d_entry.syl),
      .nsyl_i       (d_entry.nsyl),
      .seq_npc_i    (d_entry.seq_npc),
      .pred_npc_i   (d_entry.pred_npc),
      .loop_cnt_i   (d_entry.loop_cnt),
      .ecc_err_i    (d_entry.ecc_err),
      .fetch_fault_i(d_entry.fetch_fault),
      .fault_vec_i  (commit_bus.fault_vec),
      .gen_vec_i    (commit_bus.gen_vec),
      .supervisor_i (commit_bus.supervisor),
      .frm_i        (commit_bus.frm),
      .break_en_i   (dbg.break_en),
      .break_pc_i   (dbg.break_pc),
      .bundle_o     (d_bundle)
  );

  nd_scoreboard u_scoreboard (
      .d_valid_i  (d_valid),
      .d_bundle_i (d_bundle),
      .r_valid_i  (r_valid_q),
      .r_bundle_i (r_bundle),
      .e1_valid_i (e1_valid_q),
      .e1_bundle_i(e1_bundle),
      .e2_valid_i (e2_valid_q),
      .e2_bundle_i(e2_q),
      .e3_valid_i (e3_valid_q),
      .e3_bundle_i(e3_q),
      .stall_o    (interlock)
  );

  assign fetch.ready = issue && !replaying;

  // REPLAY BUFFER
  // verilator lint_off UNUSEDSIGNAL
  logic [ReplayIdxW:0] replay_count;  // read by the checker
  logic [ReplayIdxW:0] replay_waiting;
  replay_entry_t replay_oldest;
  // verilator lint_on UNUSEDSIGNAL

  nd_replay u_replay (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_ni),
      .offer_i        (fetch.valid),
      .push_i         (issue && !replaying),
      .entry_i        (fetch_entry),
      .pop_i          (commit_now),
      .drop_youngest_i(e1_redirect && r_valid_q),
      .drop_i         (e1_redirect),
      .clear_i        (flush_young),
      .rewind_i       (vote_bus.rewind),
      .rewind_k_i     (vote_bus.rewind_k),
      .replay_i       (issue && replaying),
      .full_o         (replay_full),
      .count_o        (replay_count),
      .oldest_o       (replay_oldest),
      .replay_empty_o (replay_empty),
      .waiting_o      (replay_waiting),
      .replay_o       (replay_next)
  );

  assign vote_bus.replay_empty = replay_empty;

  // DEBUG STATE ACCESS
  logic                dbg_reg_rd;
  logic [RegAddrW-1:0] dbg_reg_addr;
  logic                dbg_reg_we;
  logic [    Xlen-1:0] dbg_reg_wdata;
  logic [    Xlen-1:0] dbg_reg_rdata;
  logic                dbg_reg_double;
  logic                dbg_acc_rd;
  logic [ AccIdxW-1:0] dbg_acc_addr;
  logic                dbg_acc_we;
  logic [ AccIdxW-1:0] dbg_acc_waddr;
  logic [    AccW-1:0] dbg_acc_wdata;
  logic [    AccW-1:0] dbg_acc_rdata;
  logic                dbg_acc_double;

  nd_dbg_state u_dbg_state (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_ni),
      .halted_i    (commit_bus.halted),
      .req_i       (dbg.state_req),
      .we_i        (dbg.state_we),
      .space_i     (dbg.state_space),
      .idx_i       (dbg.state_idx),
      .wdata_i     (dbg.state_wdata),
      .done_o      (dbg.state_done),
      .rdata_o     (dbg.state_rdata),
      .err_o       (dbg.state_err),
      .reg_rd_o    (dbg_reg_rd),
      .reg_addr_o  (dbg_reg_addr),
      .reg_rdata_i (dbg_reg_rdata),
      .reg_double_i(dbg_reg_double),
      .reg_we_o    (dbg_reg_we),
      .reg_wdata_o (dbg_reg_wdata),
      .acc_rd_o    (dbg_acc_rd),
      .acc_addr_o  (dbg_acc_addr),
      .acc_rdata_i (dbg_acc_rdata),
      .acc_double_i(dbg_acc_double),
      .acc_we_o    (dbg_acc_we),
      .acc_waddr_o (dbg_acc_waddr),
      .acc_wdata_o (dbg_acc_wdata),
      .ptr_req_o   (lsu.dbg_ptr_req),
      .ptr_we_o    (lsu.dbg_ptr_we),
      .ptr_idx_o   (lsu.dbg_ptr_idx),
      .ptr_wdata_o (lsu.dbg_ptr_wdata),
      .ptr_rdata_i (lsu.dbg_ptr_rdata),
      .ptr_double_i(lsu.dbg_ptr_double),
      .csr_req_o   (commit_bus.dbg_csr_req),
      .csr_we_o    (commit_bus.dbg_csr_we),
      .csr_addr_o  (commit_bus.dbg_csr_addr),
      .csr_wdata_o (commit_bus.dbg_csr_wdata),
      .csr_done_i  (commit_bus.dbg_csr_done),
      .csr_rdata_i (commit_bus.dbg_csr_rdata),
      .csr_err_i   (commit_bus.dbg_csr_err)
  );

  // WATCHPOINTS
  assign lsu.watch_cfg = dbg.watch;
  assign commit_bus.c_watch = lsu.c_watch;

  // OPERANDS
  logic [ NumAslots-1:0][    AccW-1:0] slot_e2;
  logic [ NumAslots-1:0][    AccW-1:0] slot_e3;
  logic [ NumAslots-1:0][    AccW-1:0] slot_e4;
  logic [ NumAslots-1:0][    AccW-1:0] res_e2;
  logic [ NumAslots-1:0][    AccW-1:0] res_e3;
  logic [ NumAslots-1:0][    AccW-1:0] res_e4;
  logic [ NumAslots-1:0][    AccW-1:0] res_c;
  logic [ NumAslots-1:0][   FlagW-1:0] flags_c;
  // verilator lint_off UNUSEDSIGNAL
  logic [ NumAslots-1:0]               rdy_e2;  // read by the checker
  logic [ NumAslots-1:0]               rdy_e3;
  logic [ NumAslots-1:0]               rdy_e4;
  // verilator lint_on UNUSEDSIGNAL
  logic [ NumAslots-1:0][    Xlen-1:0] e1_a;
  logic [ NumAslots-1:0][    Xlen-1:0] e1_b;
  logic [ NumAslots-1:0][    Xlen-1:0] e1_c;
  logic [ NumAslots-1:0][    AccW-1:0] e1_acc;
  logic [      Xlen-1:0]               e1_bsrc;
  logic                                file_fix;
  logic                                e1_reg_fail;
  logic                                e1_acc_fail;

  logic [NumWrPorts-1:0]               reg_wr_en;
  logic [NumWrPorts-1:0][RegAddrW-1:0] reg_wr_addr;
  logic [NumWrPorts-1:0][    Xlen-1:0] reg_wr_data;
  logic [ NumAslots-1:0]               acc_wr_en;
  logic [ NumAslots-1:0][ AccIdxW-1:0] acc_wr_addr;
  logic [ NumAslots-1:0][    AccW-1:0] acc_wr_data;

  // A split duplicate on a marked operator forwards its original's result.
  logic [ NumAslots-1:0][    AccW-1:0] fwd_c;

  nd_dup_fwd u_dup_fwd (
      .clk_i        (clk_i),
      .stages_move_i(!hold_c),
      .e1_bundle_i  (e1_bundle),
      .e2_valid_i   (e2_valid_q),
      .e2_bundle_i  (e2_q),
      .e3_valid_i   (e3_valid_q),
      .e3_bundle_i  (e3_q),
      .e4_valid_i   (e4_valid_q),
      .e4_bundle_i  (e4_q),
      .c_valid_i    (c_valid_q),
      .c_bundle_i   (c_q),
      .res_e2_i     (slot_e2),
      .res_e3_i     (slot_e3),
      .res_e4_i     (slot_e4),
      .res_c_i      (res_c),
      .trf_value_i  (commit_bus.trf_value),
      .res_e2_o     (res_e2),
      .res_e3_o     (res_e3),
      .res_e4_o     (res_e4),
      .res_c_o      (fwd_c)
  );

  nd_operands u_operands (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_ni),
      .r_valid_i       (r_valid_q),
      .r_bundle_i      (r_bundle),
      .e1_load_i       (!hold_e1),
      .stages_move_i   (!hold_c),
      .e1_valid_i      (e1_valid_q),
      .e1_bundle_i     (e1_bundle),
      .e2_valid_i      (e2_valid_q),
      .e2_bundle_i     (e2_q),
      .e3_valid_i      (e3_valid_q),
      .e3_bundle_i     (e3_q),
      .e4_valid_i      (e4_valid_q),
      .e4_bundle_i     (e4_q),
      .c_valid_i       (c_valid_q),
      .c_bundle_i      (c_q),
      .res_e2_i        (res_e2),
      .res_e3_i        (res_e3),
      .res_e4_i        (res_e4),
      .res_c_i         (fwd_c),
      .load_e4_i       (lsu.res_e4),
      .load_c_i        (lsu.res_c),
      .load_rdy_e4_i   (lsu.rdy_e4),
      .c_commit_i      (commit_now),
      .c_wb_en_i       (commit_bus.c_wb_en),
      .reg_wr_en_i     (reg_wr_en),
      .reg_wr_addr_i   (reg_wr_addr),
      .reg_wr_data_i   (reg_wr_data),
      .acc_wr_en_i     (acc_wr_en),
      .acc_wr_addr_i   (acc_wr_addr),
      .acc_wr_data_i   (acc_wr_data),
      .e1_a_o          (e1_a),
      .e1_b_o          (e1_b),
      .e1_c_o          (e1_c),
      .e1_acc_o        (e1_acc),
      .e1_store_o      (lsu.e1_wdata),
      .e1_bsrc_o       (e1_bsrc),
      .e1_reg_fail_o   (e1_reg_fail),
      .e1_acc_fail_o   (e1_acc_fail),
      .e1_wait_o       (operand_wait),
      .fix_o           (file_fix),
      .dbg_reg_rd_i    (dbg_reg_rd),
      .dbg_reg_addr_i  (dbg_reg_addr),
      .dbg_reg_we_i    (dbg_reg_we),
      .dbg_reg_wdata_i (dbg_reg_wdata),
      .dbg_reg_rdata_o (dbg_reg_rdata),
      .dbg_reg_double_o(dbg_reg_double),
      .dbg_acc_rd_i    (dbg_acc_rd),
      .dbg_acc_addr_i  (dbg_acc_addr),
      .dbg_acc_we_i    (dbg_acc_we),
      .dbg_acc_waddr_i (dbg_acc_waddr),
      .dbg_acc_wdata_i (dbg_acc_wdata),
      .dbg_acc_rdata_o (dbg_acc_rdata),
      .dbg_acc_double_o(dbg_acc_double)
  );

  // B SLOT AT E1
  logic           [ PcW-1:0] b_next_pc;
  logic                      b_taken;
  logic           [ PcW-1:0] b_target;
  loop_snap_t                b_loop_cnt;
  logic           [Xlen-1:0] b_link;
  loop_redirect_t            b_redirect_loop;
  bundle_t                   e1_next;

  nd_bslot u_bslot (
      .valid_i        (e1_valid_q),
      .bundle_i       (e1_bundle),
      .rs_i           (e1_bsrc),
      .next_pc_o      (b_next_pc),
      .taken_o        (b_taken),
      .target_o       (b_target),
      .loop_cnt_o     (b_loop_cnt),
      .link_o         (b_link),
      .redirect_o     (b_redirect),
      .redirect_loop_o(b_redirect_loop)
  );

  always_comb begin
    e1_next = e1_bundle;
    e1_next.next_pc = b_next_pc;
    e1_next.b_taken = b_taken;
    e1_next.b_target = b_target;
    e1_next.loop_cnt = b_loop_cnt;
    e1_next.b_src = e1_bsrc;
    e1_next.b_wdata = b_link;

    // An uncorrectable operand outranks every cause found in D but a fetch machine check.
    if (!(e1_bundle.exc.valid && e1_bundle.exc.cause == CauseMcheck)) begin
      if (e1_reg_fail) begin
        e1_next.exc = '{
            valid: 1'b1,
            cause: CauseMcheck,
            mcause: McRegEcc,
            tval: AddrW'(McRegEcc)
        };
      end else if (e1_acc_fail) begin
        e1_next.exc = '{
            valid: 1'b1,
            cause: CauseMcheck,
            mcause: McAccEcc,
            tval: AddrW'(McAccEcc)
        };
      end
    end
  end

  // C TO W
  bundle_t c_next;

  always_comb begin
    c_next = c_q;
    if (c_q.bop.valid && c_q.bop.opcode == OpCsrr) begin
      c_next.b_wdata = commit_bus.c_csr_rdata;
    end
  end

  // PIPELINE REGISTERS
  // A bundle with a generator vote never commits from that attempt. rewind_k drops it from C,
  // and it issues again from the replay buffer.
  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      r_valid_q  <= 1'b0;
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e4_valid_q <= 1'b0;
      c_valid_q  <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      w_valid_q <= commit_now;
      if (!hold_c) begin
        c_valid_q  <= e4_valid_q && !flush_young;
        e4_valid_q <= e3_valid_q && !flush_young;
        e3_valid_q <= e2_valid_q && !flush_young;
        e2_valid_q <= e1_valid_q && !hold_e1 && !flush_young;
      end else begin
        c_valid_q  <= c_valid_q && !commit_bus.c_trap && !commit_bus.c_halt && !vote_bus.rewind_k;
        e4_valid_q <= e4_valid_q && !discard;
        e3_valid_q <= e3_valid_q && !discard;
        e2_valid_q <= e2_valid_q && !discard;
      end
      if (!hold_e1) begin
        e1_valid_q <= r_valid_q && !flush_young && !e1_redirect;
        r_valid_q  <= issue;
      end else begin
        e1_valid_q <= e1_valid_q && !discard;
        r_valid_q  <= r_valid_q && !discard;
      end
    end
  end

  // Data registers are not reset. Every use is qualified by a valid bit.
  always_ff @(posedge clk_i) begin
    if (!hold_c) begin
      c_q  <= e4_q;
      e4_q <= e3_q;
      e3_q <= e2_q;
      e2_q <= e1_next;
    end
    if (commit_now) begin
      w_q        <= c_next;
      w_wb_en_q  <= commit_bus.c_wb_en;
      w_wb_val_q <= commit_bus.c_wb_val;
      w_load_q   <= lsu.res_c;
    end
  end

  // R AND E1 RECORDS
  // The E1 hold settles late in the cycle, after the bank and address checks of
  // the load-store unit, and must not select the input of every R and E1
  // register. Three records are therefore loaded every cycle, the bundle from
  // D, the R record and the E1 record, and registered copies of the hold pick R
  // and E1 among them. Each copy selects one group of bits to keep its select
  // tree short, and keep stops synthesis from merging the copies.
  localparam int unsigned RecordW = $bits(bundle_t);
  localparam int unsigned TookGroupW = 64;
  localparam int unsigned TookCopies = (RecordW + TookGroupW - 1) / TookGroupW;

  bundle_t r_next_q;  // the bundle D offered
  bundle_t r_last_q;  // R a cycle ago
  bundle_t e1_last_q;  // E1 a cycle ago
  (* keep *) logic [TookCopies-1:0] took_r_q;  // E1 moved at the last edge
  (* keep *) logic [TookCopies-1:0] took_e1_q;

  always_ff @(posedge clk_i) begin
    r_next_q  <= d_bundle;
    r_last_q  <= r_bundle;
    e1_last_q <= e1_bundle;
  end

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      took_r_q  <= '1;
      took_e1_q <= '1;
    end else begin
      took_r_q  <= {TookCopies{!hold_e1}};
      took_e1_q <= {TookCopies{!hold_e1}};
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < RecordW; b++) begin
      r_bundle[b]  = took_r_q[b/TookGroupW] ? r_next_q[b] : r_last_q[b];
      e1_bundle[b] = took_e1_q[b/TookGroupW] ? r_last_q[b] : e1_last_q[b];
    end
  end

  // ARITHMETIC SLOTS
  for (genvar s = 0; s < NumAslots; s++) begin : g_aslot
    nd_aslot_if slot_bus ();
    logic vote_op;

    // A third execution enters E1 only while R to E4 are empty, and the
    // slot's E2 to E4 then advance under the held bundle at C.
    assign vote_op = vote_bus.issue_slots[s];
    assign slot_bus.e1_live = vote_op || (e1_valid_q && e1_bundle.aop[s].valid);
    assign slot_bus.e1_valid = vote_op
        || (e1_valid_q && e1_bundle.aop[s].valid && !hold_e1 && !flush_young);
    assign slot_bus.e1_op = vote_op ? vote_bus.issue_op : e1_bundle.aop[s];
    assign slot_bus.e1_a = vote_op ? vote_bus.issue_a : e1_a[s];
    assign slot_bus.e1_b = vote_op ? vote_bus.issue_b : e1_b[s];
    assign slot_bus.e1_c = vote_op ? vote_bus.issue_c : e1_c[s];
    assign slot_bus.e1_acc = vote_op ? vote_bus.issue_acc : e1_acc[s];
    assign slot_bus.en_e2 = !hold_c || vote_bus.active;
    assign slot_bus.en_e3 = !hold_c || vote_bus.active;
    assign slot_bus.en_e4 = !hold_c || vote_bus.active;
    assign slot_bus.en_c = !hold_c;

    // OPERAND HOLD
    nd_ophold u_ophold (
        .clk_i     (clk_i),
        .en_i      (!hold_c),
        .e1_class_i(e1_bundle.aop[s].opclass),
        .e1_a_i    (e1_a[s]),
        .e1_b_i    (e1_b[s]),
        .e1_c_i    (e1_c[s]),
        .e1_acc_i  (e1_acc[s]),
        .c_a_o     (vote_bus.hold_a[s]),
        .c_b_o     (vote_bus.hold_b[s]),
        .c_c_o     (vote_bus.hold_c[s]),
        .c_acc_o   (vote_bus.hold_acc[s])
    );

    assign vote_bus.res_next[s]   = slot_bus.res_c_next;
    assign vote_bus.flags_next[s] = slot_bus.flags_c_next;

    nd_aslot #(
        .HasFma(s < NumFmaSlots)
    ) u_aslot (
        .clk_i (clk_i),
        .rst_ni(core_rst_ni),
        .io    (slot_bus.slot)
    );

    assign slot_e2[s] = slot_bus.res_e2;
    assign slot_e3[s] = slot_bus.res_e3;
    assign slot_e4[s] = slot_bus.res_e4;
    assign res_c[s]   = slot_bus.res_c;
    assign flags_c[s] = slot_bus.flags_c;
    assign rdy_e2[s]  = slot_bus.rdy_e2;
    assign rdy_e3[s]  = slot_bus.rdy_e3;
    assign rdy_e4[s]  = slot_bus.rdy_e4;
  end

  // LOAD-STORE SLOTS
  assign lsu.r_valid = r_valid_q;
  assign lsu.r_op = r_bundle.lop;
  assign lsu.r_syl = r_bundle.lsyl;
  assign lsu.en_e1 = !hold_e1;
  assign lsu.en_e2 = !hold_c;
  assign lsu.en_e3 = !hold_c;
  assign lsu.en_e4 = !hold_c;
  assign lsu.en_c = !hold_c;
  assign lsu.v_e1 = e1_valid_q;
  assign lsu.v_e2 = e2_valid_q;
  assign lsu.v_e3 = e3_valid_q;
  assign lsu.v_e4 = e4_valid_q;
  assign lsu.v_c = c_valid_q;
  assign lsu.v_w = w_valid_q;
  assign lsu.flush = commit_bus.c_trap || commit_bus.c_halt || vote_bus.rewind_k;
  assign lsu.c_ext_go = commit_bus.c_ext_go;

  // THIRD GENERATION OF A VOTE
  assign lsu.third_req = commit_bus.third_req;
  assign lsu.third_access = commit_bus.third_access;
  assign lsu.third_slot = commit_bus.third_slot;
  assign lsu.third_chk = commit_bus.third_chk;
  assign commit_bus.third_valid = lsu.third_valid;
  assign commit_bus.third_value = lsu.third_value;

  // COMMIT UNIT
  assign commit_bus.c_valid = c_valid_q;
  assign commit_bus.c_pc = c_q.pc;
  assign commit_bus.c_fall_pc = c_q.fall_pc;
  assign commit_bus.c_next_pc = c_q.next_pc;
  assign commit_bus.c_loop_cnt = c_q.loop_cnt;
  assign commit_bus.c_exc = c_q.exc;
  assign commit_bus.c_aop = c_q.aop;
  assign commit_bus.c_ares = res_c;
  assign commit_bus.c_aflags = flags_c;
  assign commit_bus.c_lop = c_q.lop;
  assign commit_bus.c_lexc = lsu.exc_c;
  assign commit_bus.c_gen = lsu.c_gen;
  assign commit_bus.c_bop = c_q.bop;
  assign commit_bus.c_bsrc = c_q.b_src;
  assign commit_bus.c_hold = lsu.stall_c;
  assign commit_bus.c_ext_pending = lsu.c_ext_pending;
  assign commit_bus.c_ext_issued = lsu.c_ext_issued;
  assign commit_bus.fetch_enable = fetch_enable_i;
  assign commit_bus.ecc_fix = {file_fix, mem_ecc_fix_i, fetch_ecc_fix_i};
  assign commit_bus.bank_stall = lsu.bank_stall;
  assign commit_bus.async_mcheck = lsu.store_ecc_err;

  nd_commit u_commit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .core_rst_ni(core_rst_ni),
      .io         (commit_bus.commit),
      .vote       (vote_bus.vote)
  );

  // RUN CONTROL, BREAKPOINTS AND FAULT STATE
  assign commit_bus.halt_req   = dbg.halt_req;
  assign commit_bus.resume     = dbg.resume;
  assign commit_bus.step       = dbg.step;
  assign commit_bus.dpc_we     = dbg.dpc_we;
  assign commit_bus.dpc_wdata  = dbg.dpc_wdata;
  assign commit_bus.sb_empty   = lsu.sb_empty;
  assign commit_bus.c_break    = c_q.break_hit;
  assign commit_bus.fault_sel  = dbg.fault_sel;
  assign commit_bus.ground_req = dbg.ground_req;
  assign commit_bus.ground_set = dbg.ground_set;
  assign commit_bus.ground_op  = dbg.ground_op;

  assign dbg.halted            = commit_bus.halted;
  assign dbg.reset_state       = commit_bus.reset_state;
  assign dbg.reason            = commit_bus.reason;
  assign dbg.break_hit         = commit_bus.break_hit;
  assign dbg.watch_hit         = commit_bus.watch_hit;
  assign dbg.dpc               = commit_bus.dpc;
  assign dbg.fault_rdata       = commit_bus.fault_rdata;
  assign dbg.ground_done       = commit_bus.ground_done;

  // INTERRUPT CONTROLLER AND MPU REGIONS
  logic [31:0] irq_rdata;
  logic [31:0] mpu_rdata;
  // The boundary takes the source with its priority from the controller at
  // the acknowledge.
  // verilator lint_off UNUSEDSIGNAL
  logic [nd_irq_pkg::PrioW-1:0] irq_prio;
  // verilator lint_on UNUSEDSIGNAL

  nd_irq u_irq (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_ni),
      .irq_i       (irq_i),
      .csr_we_i    (commit_bus.csr_we),
      .csr_addr_i  (commit_bus.csr_addr),
      .csr_wdata_i (commit_bus.csr_wdata),
      .csr_rdata_o (irq_rdata),
      .irq_enable_i(commit_bus.irq_enable),
      .trap_i      (commit_bus.c_trap),
      .rte_i       (commit_bus.rte_commit),
      .req_o       (commit_bus.irq_req),
      .src_o       (commit_bus.irq_src),
      .prio_o      (irq_prio),
      .ack_i       (commit_bus.irq_ack)
  );

  nd_mpu u_mpu (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_ni),
      .csr_we_i   (commit_bus.csr_we),
      .csr_addr_i (commit_bus.csr_addr),
      .csr_wdata_i(commit_bus.csr_wdata),
      .csr_rdata_o(mpu_rdata),
      .cfg_o      (mpu_cfg_o)
  );

  assign commit_bus.csr_ext_rdata = irq_rdata | mpu_rdata;

  // An interrupt or debug halt requested during a vote is taken at the
  // boundary after the voted bundle commits. The halt goes as CauseNone.
  assign vote_bus.trap_req = commit_bus.irq_req || commit_bus.halt_pending;
  assign vote_bus.trap_req_cause = commit_bus.halt_pending ? CauseNone : CauseInterrupt;

  // FETCH CONTROL
  assign fetch.redirect = commit_bus.redirect || e1_redirect;
  assign fetch.redirect_pc = commit_bus.redirect ? commit_bus.redirect_pc : b_next_pc;
  assign fetch.redirect_loop = commit_bus.redirect ? commit_bus.redirect_loop : b_redirect_loop;
  assign fetch.run = commit_bus.run;

  // W STAGE WRITES
  localparam int unsigned LsPort = NumAslots;
  localparam int unsigned BPort = NumWrPorts - 1;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      reg_wr_en[s]   = w_valid_q && w_wb_en_q[s] && w_q.aop[s].wr_reg;
      reg_wr_addr[s] = reg_idx(w_q.aop[s].dst);
      reg_wr_data[s] = w_wb_val_q[s][Xlen-1:0];
      acc_wr_en[s]   = w_valid_q && w_wb_en_q[s] && w_q.aop[s].wr_acc;
      acc_wr_addr[s] = acc_idx(w_q.aop[s].dst);
      acc_wr_data[s] = w_wb_val_q[s];
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      reg_wr_en[LsPort+2*l] = w_valid_q && w_q.lop[l].wr_reg;
      reg_wr_addr[LsPort+2*l] = reg_idx(w_q.lop[l].reg_idx);
      reg_wr_data[LsPort+2*l] = w_load_q[l][Xlen-1:0];
      reg_wr_en[LsPort+2*l+1] = w_valid_q && w_q.lop[l].wr_pair;
      reg_wr_addr[LsPort+2*l+1] = reg_idx(reg_next(w_q.lop[l].reg_idx));
      reg_wr_data[LsPort+2*l+1] = w_load_q[l][32+:Xlen];
    end
    reg_wr_en[BPort]   = w_valid_q && w_q.bop.wr_reg;
    reg_wr_addr[BPort] = reg_idx(w_q.bop.rd);
    reg_wr_data[BPort] = w_q.b_wdata;
  end

  // BTB TRAINING
  assign fetch.btb_train = w_valid_q && w_q.bop.valid
      && w_q.bop.opcode inside {OpBr, OpJr, OpCall, OpCallr};
  assign fetch.btb_pc = w_q.pc;
  assign fetch.btb_target = w_q.b_target;
  assign fetch.btb_taken = w_q.b_taken;

  // COMMIT TRACE
  // A trap is listed one cycle after the decision, in the W slot its bundle
  // would have taken, so a commit and a trap never share a trace cycle.
  logic                w_trap_q;
  cause_e              w_cause_q;
  mcause_e             w_mcause_q;
  logic    [  PcW-1:0] w_epc_q;
  logic    [AddrW-1:0] w_tval_q;
  // verilator lint_off UNUSEDSIGNAL
  trace_t              trace;  // read by the testbench
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      w_trap_q <= 1'b0;
    end else begin
      w_trap_q <= commit_bus.c_trap;
    end
  end

  // A debug halt is listed like a trap, and a ground command with its bundle.
  logic w_debug_q;
  logic w_ground_q;

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      w_debug_q  <= 1'b0;
      w_ground_q <= 1'b0;
    end else begin
      w_debug_q  <= commit_bus.c_halt;
      w_ground_q <= commit_bus.c_ground;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_bus.c_trap) begin
      w_cause_q  <= commit_bus.trap_cause;
      w_mcause_q <= commit_bus.trap_mcause;
      w_epc_q    <= commit_bus.trap_epc;
      w_tval_q   <= commit_bus.trap_tval;
    end
  end

  always_comb begin
    trace = '0;
    trace.valid = w_valid_q;
    trace.pc = w_q.pc;
    for (int unsigned p = 0; p < NumWrPorts; p++) begin
      trace.reg_wr[p] = '{
          valid: reg_wr_en[p] && reg_wr_addr[p] != '0,
          addr: reg_wr_addr[p],
          data: reg_wr_data[p]
      };
    end
    for (int unsigned s = 0; s < NumAslots; s++) begin
      trace.acc_wr[s] = '{valid: acc_wr_en[s], addr: acc_wr_addr[s], data: acc_wr_data[s]};
    end
    trace.store  = lsu.w_store;
    trace.ptr_wr = lsu.w_ptr;
    trace.halt   = w_valid_q && w_q.bop.valid && w_q.bop.opcode == OpHalt;
    trace.trap   = w_trap_q;
    if (w_trap_q) begin
      trace.cause = w_cause_q;
      trace.mcause = w_mcause_q;
      trace.epc = w_epc_q;
      trace.tval = w_tval_q;
    end
    if (!w_valid_q) begin
      trace.pc = '0;
      trace.reg_wr = '0;
      trace.acc_wr = '0;
      trace.store = '0;
      trace.ptr_wr = '0;
    end
    trace.debug  = w_debug_q;
    trace.ground = w_ground_q;
    if (w_debug_q) trace.pc = commit_bus.dpc;
  end

  // STATUS
  assign supervisor_o = commit_bus.supervisor;
  assign core_halted_o = commit_bus.halted;
  assign machine_check_o = commit_bus.machine_check;
  assign fault_event_o = vote_bus.fault_event;

endmodule
