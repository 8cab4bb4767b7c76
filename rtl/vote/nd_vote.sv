// Majority vote over the third execution of a mismatched pair.
module nd_vote
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // fault state, configuration and the leak counter
    input logic core_rst_ni,  // sequencer and pair state

    // BUNDLE AT C
    input logic [PcW-1:0] pc_i,
    input logic [PcW-1:0] next_pc_i,
    input aop_t [NumAslots-1:0] aop_i,
    input logic [NumAslots-1:0][AccW-1:0] dup_value_i,
    input logic [NumAslots-1:0][FlagW-1:0] dup_flags_i,
    input logic [NumAslots-1:0][AccW-1:0] ref_value_i,  // partner or TRF value
    input logic [NumAslots-1:0][FlagW-1:0] ref_flags_i,
    input logic [NumAslots-1:0] mismatch_i,
    input logic valid_i,
    input gen_c_t [NumLslots-1:0] gen_i,
    input logic start_i,
    input logic gen_start_i,  // k has a generator mismatch with neither generator marked
    input logic commit_i,
    input logic trap_i,
    input logic [NumAslots-1:0] single_marked_i,  // exactly one member marked
    input logic [NumAslots-1:0] agree_i,
    input logic [NumAslots-1:0][FuIdW-1:0] marked_slot_i,
    input logic [31:0] cycle_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic halt_i,  // debug halt taken, read by the checker
    // verilator lint_on UNUSEDSIGNAL
    input logic stopped_i,  // no bundle reaches C
    input logic leave_i,  // the bundle at C commits, traps or halts
    input logic gen_req_i,  // trap request without a step, taken before a replayed k
    input cause_e gen_req_cause_i,

    // CSR ACCESS AT C
    input  logic                write_i,     // a committing CSRW
    input  logic [CsrAddrW-1:0] addr_i,
    input  logic [    Xlen-1:0] wdata_i,
    output logic                csr_hit_o,
    output logic [        31:0] csr_rdata_o,

    // DECISIONS FOR THE COMMIT UNIT
    output logic hold_o,  // k waits for its votes
    output logic commit_phase_o,  // every pair of k is voted
    output logic mcheck_o,
    output mcause_e mcause_o,
    output logic [NumAslots-1:0] fix_o,  // the slot commits the majority
    output logic [NumAslots-1:0][AccW-1:0] fix_value_o,
    output logic [NumAslots-1:0][FlagW-1:0] fix_flags_o,
    output logic boundary_o,  // take the kept trap request
    output cause_e boundary_cause_o,
    output logic [PcW-1:0] boundary_epc_o,
    output fault_vec_t [NumAslots-1:0] fault_vec_o,
    output gen_vec_t [NumLslots-1:0] gen_vec_o,
    output logic gen_retry_o,  // k mismatched again after a replay without a third
    output logic clear_o,  // a compare of the committing bundle clears a mark

    // THIRD GENERATION
    output logic                 third_req_o,
    output logic [   LsIdxW-1:0] third_access_o,
    output logic [   LsIdxW-1:0] third_slot_o,
    output logic                 third_chk_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 third_valid_i,   // read by the checker
    // verilator lint_on UNUSEDSIGNAL
    input  logic [GenValueW-1:0] third_value_i,

    // DEBUG READOUT AND GROUND COMMANDS
    input  logic [FaultSelW-1:0] fault_sel_i,
    output logic [         31:0] fault_rdata_o,
    input  logic                 ground_req_i,
    input  logic                 ground_set_i,
    input  logic [GroundOpW-1:0] ground_op_i,     // 4 * slot + class, or GenFaultLsb + generator
    output logic                 ground_done_o,
    output logic                 ground_commit_o, // applied with the committing bundle

    nd_vote_if.vote io
);

  localparam int unsigned CfgW = 3 * BucketW;
  localparam logic [CfgW-1:0] CfgReset = {ClearRunReset, BucketThresholdReset, BucketWeightReset};
  localparam logic [FlogSlotW-1:0] NoSlotField = FlogSlotW'(NoSlot);

  // STATE OF THE VOTED PAIRS
  typedef struct packed {
    logic [NumAslots-1:0]                third_ok;
    logic [NumAslots-1:0][FuIdW-1:0]     third;
    logic [NumAslots-1:0][NumAslots-1:0] slots;     // slots that execute the pair again
    logic [NumAslots-1:0]                fix;
    logic                                mcheck;
    mcause_e                             mcause;
  } pairs_t;

  pairs_t                                    pairs_q;
  pairs_t                                    pairs_d;

  // SEQUENCER
  vote_state_e                               state;
  logic                                      issue;
  logic         [    FuIdW-1:0]              issue_pair;
  logic                                      e1_valid;
  vote_tag_t                                 capture_tag;
  vote_tag_t                                 vote_tag;
  // verilator lint_off UNUSEDSIGNAL
  logic                                      request;  // read by the checker
  // verilator lint_on UNUSEDSIGNAL
  logic         [NumAslots-1:0]              two_pass;
  logic                                      gen_episode;
  logic                                      gen_idle;
  logic                                      rewind_k;
  logic                                      gen_fail;
  logic                                      gen_vote;
  flog_record_t                              gen_record;
  logic                                      gen_count;
  logic         [  GenIdxW-1:0]              gen_count_idx;
  logic         [  NumGens-1:0]              gen_marks;
  logic         [  NumGens-1:0]              gen_perm;
  logic         [  NumGens-1:0][BucketW-1:0] gen_level;
  // verilator lint_off UNUSEDSIGNAL
  logic         [  NumGens-1:0]              gen_compare;  // read by the checker
  // verilator lint_on UNUSEDSIGNAL
  logic                                      gen_clear;

  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      two_pass[s] = aop_i[s].long_mul;
    end
  end

  nd_vote_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_ni),
      .start_i       (start_i),
      .pairs_i       (mismatch_i),
      .gen_i         (gen_start_i),
      .gen_idle_i    (gen_idle),
      .gen_req_i     (gen_req_i),
      .two_pass_i    (two_pass),
      .commit_i      (commit_i),
      .trap_i        (trap_i),
      .mcheck_i      (mcheck_o),
      .trap_req_i    (io.trap_req),
      .replay_empty_i(io.replay_empty),
      .state_o       (state),
      .issue_o       (issue),
      .issue_pair_o  (issue_pair),
      .e1_valid_o    (e1_valid),
      .capture_tag_o (capture_tag),
      .vote_tag_o    (vote_tag),
      .request_o     (request),
      .active_o      (io.active),
      .freeze_o      (io.freeze),
      .replay_o      (io.replay),
      .rewind_o      (io.rewind),
      .rewind_k_o    (rewind_k),
      .gen_o         (gen_episode)
  );

  assign io.rewind_k = rewind_k;

  // THIRD SLOT
  // The lowest slot that is neither member, has the class and is healthy for it.
  fault_vec_t [NumAslots-1:0] marks;
  logic [NumAslots-1:0] third_ok;
  logic [NumAslots-1:0][FuIdW-1:0] third;
  logic [NumAslots-1:0][NumAslots-1:0] run_slots;

  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      third_ok[s]  = 1'b0;
      third[s]     = '0;
      run_slots[s] = '0;
      for (int t = NumAslots - 1; t >= 0; t--) begin
        if (t != s && 32'(aop_i[s].reffu) != t && !marks[t][aop_i[s].opclass]
            && !(aop_i[s].opclass == OpcFma && t == 32'(SlotA3))) begin
          third_ok[s] = 1'b1;
          third[s]    = FuIdW'(t);
        end
      end
      if (third_ok[s]) begin
        run_slots[s][third[s]] = 1'b1;
      end else begin
        run_slots[s][s] = 1'b1;
        run_slots[s][aop_i[s].reffu] = 1'b1;
      end
    end
  end

  // VOTE ISSUE REGISTER
  logic [NumAslots-1:0] issue_slots_q;
  aop_t issue_op_q;
  logic [Xlen-1:0] issue_a_q;
  logic [Xlen-1:0] issue_b_q;
  logic [Xlen-1:0] issue_c_q;
  logic [AccW-1:0] issue_acc_q;

  // Pair selects are written as loops, because the proof build has fewer
  // slots than a slot field can name.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumAslots; s++) begin
      if (issue && issue_pair == FuIdW'(s)) begin
        issue_slots_q <= pairs_q.slots[s];
        issue_op_q    <= aop_i[s];
        issue_a_q     <= io.hold_a[s];
        issue_b_q     <= io.hold_b[s];
        issue_c_q     <= io.hold_c[s];
        issue_acc_q   <= io.hold_acc[s];
      end
    end
  end

  assign io.issue_slots = e1_valid ? issue_slots_q : '0;
  assign io.issue_op    = issue_op_q;
  assign io.issue_a     = issue_a_q;
  assign io.issue_b     = issue_b_q;
  assign io.issue_c     = issue_c_q;
  assign io.issue_acc   = issue_acc_q;

  // RESULT CAPTURE
  logic [NumAslots-1:0][AccW-1:0] cap_value_q;
  logic [NumAslots-1:0][FlagW-1:0] cap_flags_q;

  logic [NumAslots-1:0] capture_slots;

  always_comb begin
    capture_slots = '0;
    for (int s = 0; s < NumAslots; s++) begin
      if (capture_tag.valid && capture_tag.pair == FuIdW'(s)) capture_slots = pairs_q.slots[s];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumAslots; s++) begin
      if (capture_slots[s]) begin
        cap_value_q[s] <= io.res_next[s];
        cap_flags_q[s] <= io.flags_next[s];
      end
    end
  end

  // VOTE
  logic [FuIdW-1:0] pair;
  logic [FuIdW-1:0] orig_slot;
  opclass_e vote_class;
  logic [AccW-1:0] orig_value;
  logic [FlagW-1:0] orig_flags;
  logic [AccW-1:0] dup_value;
  logic [FlagW-1:0] dup_flags;
  logic [AccW-1:0] third_value;
  logic [FlagW-1:0] third_flags;
  logic [AccW-1:0] other_value;  // the original's re-execution when both ran again
  logic [FlagW-1:0] other_flags;
  logic third_ok_pair;
  logic [FuIdW-1:0] third_slot;
  logic third_eq_dup;
  logic third_eq_orig;
  logic majority;
  logic mark;
  logic [FuIdW-1:0] mark_slot;
  logic mark_permanent;
  vote_outcome_e outcome;
  mcause_e fail_code;
  flog_record_t record;

  assign pair = vote_tag.pair;

  always_comb begin
    orig_slot     = '0;
    vote_class    = OpcAlu;
    orig_value    = '0;
    orig_flags    = '0;
    dup_value     = '0;
    dup_flags     = '0;
    third_ok_pair = 1'b0;
    third_slot    = '0;
    for (int s = 0; s < NumAslots; s++) begin
      if (pair == FuIdW'(s)) begin
        orig_slot     = aop_i[s].reffu;
        vote_class    = aop_i[s].opclass;
        orig_value    = ref_value_i[s];
        orig_flags    = ref_flags_i[s];
        dup_value     = dup_value_i[s];
        dup_flags     = dup_flags_i[s];
        third_ok_pair = pairs_q.third_ok[s];
        third_slot    = third_ok_pair ? pairs_q.third[s] : FuIdW'(s);
      end
    end
  end

  always_comb begin
    third_value = '0;
    third_flags = '0;
    other_value = '0;
    other_flags = '0;
    for (int s = 0; s < NumAslots; s++) begin
      if (third_slot == FuIdW'(s)) begin
        third_value = cap_value_q[s];
        third_flags = cap_flags_q[s];
      end
      if (orig_slot == FuIdW'(s)) begin
        other_value = cap_value_q[s];
        other_flags = cap_flags_q[s];
      end
    end
  end
  assign third_eq_dup  = third_value == dup_value && third_flags == dup_flags;
  assign third_eq_orig = third_value == orig_value && third_flags == orig_flags;

  always_comb begin
    majority  = 1'b0;
    mark      = 1'b0;
    mark_slot = pair;
    fail_code = McNoMajority;
    if (third_ok_pair) begin
      majority  = third_eq_dup || third_eq_orig;
      mark      = third_eq_dup != third_eq_orig;
      mark_slot = third_eq_dup ? orig_slot : pair;
    end else begin
      majority  = third_value == other_value && third_flags == other_flags;
      fail_code = McMismatch;
    end
  end

  always_comb begin
    if (!majority) begin
      outcome = VoteMcheck;
    end else if (!mark) begin
      outcome = VoteTransient;
    end else if (mark_permanent) begin
      outcome = VotePermanent;
    end else begin
      outcome = VoteMarked;
    end
  end

  always_comb begin
    record = '0;
    record.cycle = cycle_i;
    record.pc = pc_i;
    record.marked = mark ? FlogSlotW'(mark_slot) : NoSlotField;
    record.opclass = vote_class;
    record.outcome = outcome;
    record.orig_slot = FlogSlotW'(orig_slot);
    record.dup_slot = FlogSlotW'(pair);
    record.third_slot = third_ok_pair ? FlogSlotW'(third_slot) : NoSlotField;
    record.orig_value = orig_value;
    record.dup_value = dup_value;
    record.third_value = third_value;
    record.orig_flags = orig_flags;
    record.dup_flags = dup_flags;
    record.third_flags = third_flags;
  end

  // PAIR STATE
  always_comb begin
    pairs_d = pairs_q;
    if (start_i) begin
      pairs_d.third_ok = third_ok;
      pairs_d.third    = third;
      pairs_d.slots    = run_slots;
      pairs_d.fix      = '0;
      pairs_d.mcheck   = 1'b0;
      pairs_d.mcause   = McNone;
    end else if (vote_tag.valid) begin
      if (majority) begin
        pairs_d.fix[pair] = 1'b1;
      end else if (!pairs_q.mcheck) begin
        pairs_d.mcheck = 1'b1;
        pairs_d.mcause = fail_code;
      end
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  nd_tmr_reg #(
      .Width     ($bits(pairs_t)),
      .ResetValue('0)
  ) u_pairs (
      .clk_i  (clk_i),
      .rst_ni (core_rst_ni),
      .we_i   (1'b1),
      .d_i    (pairs_d),
      .q_o    (pairs_q),
      .upset_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // MAJORITY VALUES
  logic [NumAslots-1:0][ AccW-1:0] fix_value_q;
  logic [NumAslots-1:0][FlagW-1:0] fix_flags_q;

  always_ff @(posedge clk_i) begin
    if (vote_tag.valid && majority) begin
      fix_value_q[pair] <= third_value;
      fix_flags_q[pair] <= third_flags;
    end
  end

  // DECISIONS
  logic [PcW-1:0] boundary_epc_q;
  cause_e boundary_cause_q;

  // The cause is taken with the request at the commit of k, so a debug halt
  // that joins a waiting interrupt wins. After a generator vote k did not
  // commit, and the trap is taken before it.
  always_ff @(posedge clk_i) begin
    if (state == VsCommit && gen_episode) begin
      boundary_epc_q   <= pc_i;
      boundary_cause_q <= gen_req_cause_i;
    end else if (state == VsCommit && commit_i) begin
      boundary_epc_q   <= next_pc_i;
      boundary_cause_q <= io.trap_req_cause;
    end
  end

  assign hold_o           = state inside {VsIssue, VsWait};
  assign commit_phase_o   = state == VsCommit;
  assign mcheck_o         = commit_phase_o && (pairs_q.mcheck || gen_fail);
  assign mcause_o         = pairs_q.mcheck ? pairs_q.mcause : McNoMajority;
  assign fix_o            = commit_phase_o && !gen_episode ? pairs_q.fix : '0;
  assign fix_value_o      = fix_value_q;
  assign fix_flags_o      = fix_flags_q;
  assign boundary_o       = state == VsBoundary;
  assign boundary_cause_o = boundary_cause_q;
  assign boundary_epc_o   = boundary_epc_q;

  // CONFIGURATION
  localparam int unsigned CsrWordW = 32;

  logic [CfgW-1:0] cfg;
  logic [LeakW-1:0] leak_period;
  logic [LeakW-1:0] leak_count;
  logic [LeakW-1:0] leak_count_d;
  logic leak;
  logic cfg_write;
  logic period_write;
  logic faultvec_write;
  logic [CfgW-1:0] cfg_wdata;
  logic [LeakW-1:0] period_wdata;

  assign cfg_write      = write_i && addr_i == CsrVoteCfg;
  assign period_write   = write_i && addr_i == CsrLeakPeriod;
  assign faultvec_write = write_i && addr_i == CsrFaultVec;

  assign leak           = leak_period != '0 && leak_count >= leak_period - LeakW'(1);
  assign leak_count_d   = (leak || leak_period == '0) ? '0 : leak_count + LeakW'(1);

  // A proof-build CSRW writes bits Xlen-1:0 and keeps the rest.
  if (Xlen < CsrWordW) begin : g_low_write
    assign cfg_wdata    = {cfg[CfgW-1:Xlen], wdata_i};
    assign period_wdata = {leak_period[LeakW-1:Xlen], wdata_i};
  end else begin : g_full_write
    assign cfg_wdata    = CfgW'(CsrWordW'(wdata_i));
    assign period_wdata = LeakW'(CsrWordW'(wdata_i));
  end

  // verilator lint_off PINCONNECTEMPTY
  nd_tmr_reg #(
      .Width     (CfgW),
      .ResetValue(CfgReset)
  ) u_cfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (cfg_write),
      .d_i    (cfg_wdata),
      .q_o    (cfg),
      .upset_o()
  );

  nd_tmr_reg #(
      .Width     (LeakW),
      .ResetValue(LeakPeriodReset)
  ) u_leak_period (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (period_write),
      .d_i    (period_wdata),
      .q_o    (leak_period),
      .upset_o()
  );

  nd_tmr_reg #(
      .Width     (LeakW),
      .ResetValue('0)
  ) u_leak_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (leak_count_d),
      .q_o    (leak_count),
      .upset_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // GROUND COMMANDS
  // A command waits for a bundle that commits outside a vote, or is applied
  // at once while no bundle can reach C. It lands on top of a FAULTVEC write
  // of the same bundle.
  logic ground_now;
  logic [NumAslots-1:0][NumOpClass-1:0] ground_we;
  logic [NumAslots-1:0][NumOpClass-1:0] ground_bit;

  assign ground_now = ground_req_i && (stopped_i || (commit_i && state inside {VsIdle, VsReplay}));
  assign ground_done_o = ground_now;
  assign ground_commit_o = ground_now && commit_i;

  // BUCKETS
  logic [CsrWordW-1:0] wide_wdata;
  logic [NumAslots-1:0][NumOpClass-1:0] perm;
  logic [NumAslots-1:0][NumOpClass-1:0][BucketW-1:0] level;
  logic [NumAslots-1:0][NumOpClass-1:0] charge;
  logic [NumAslots-1:0][NumOpClass-1:0] charge_permanent;
  logic [NumAslots-1:0][NumOpClass-1:0] compare;
  logic [NumAslots-1:0][NumOpClass-1:0] compare_agree;
  logic [NumAslots-1:0][NumOpClass-1:0] clear;

  // Operators above bit Xlen-1 get no FAULTVEC write at all, because writing
  // their own mark back would make it permanent and restart its clear run.
  localparam logic [CsrWordW-1:0] FaultVecWritable = CsrWordW'({Xlen{1'b1}});

  assign wide_wdata = CsrWordW'(wdata_i);

  always_comb begin
    charge = '0;
    mark_permanent = 1'b0;
    for (int s = 0; s < NumAslots; s++) begin
      if (mark_slot == FuIdW'(s)) begin
        charge[s][vote_class] = vote_tag.valid && majority && mark;
        mark_permanent = charge_permanent[s][vote_class];
      end
    end
  end

  // A marked operator counts once per committed bundle, and a disagreement wins.
  always_comb begin
    compare = '0;
    compare_agree = '1;
    for (int s = 0; s < NumAslots; s++) begin
      if (commit_i && single_marked_i[s]) begin
        compare[marked_slot_i[s]][aop_i[s].opclass] = 1'b1;
        if (!agree_i[s]) compare_agree[marked_slot_i[s]][aop_i[s].opclass] = 1'b0;
      end
    end
  end

  logic [NumGens-1:0] gen_ground_we;
  logic [NumGens-1:0] gen_ground_bit;

  always_comb begin
    for (int g = 0; g < NumGens; g++) begin
      if (ground_now && 32'(ground_op_i) == GenFaultLsb + g) begin
        gen_ground_we[g]  = 1'b1;
        gen_ground_bit[g] = ground_set_i;
      end else begin
        gen_ground_we[g]  = faultvec_write && FaultVecWritable[GenFaultLsb+g];
        gen_ground_bit[g] = wide_wdata[GenFaultLsb+g];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      for (int c = 0; c < NumOpClass; c++) begin
        if (ground_now && 32'(ground_op_i) == NumOpClass * s + c) begin
          ground_we[s][c]  = 1'b1;
          ground_bit[s][c] = ground_set_i;
        end else begin
          ground_we[s][c]  = faultvec_write && FaultVecWritable[NumOpClass*s+c];
          ground_bit[s][c] = wide_wdata[NumOpClass*s+c];
        end
      end
    end
  end

  for (genvar s = 0; s < NumAslots; s++) begin : g_slot
    for (genvar c = 0; c < NumOpClass; c++) begin : g_class
      nd_bucket u_bucket (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .weight_i          (cfg[0+:BucketW]),
          .threshold_i       (cfg[BucketW+:BucketW]),
          .run_length_i      (cfg[2*BucketW+:ClearRunW]),
          .leak_i            (leak),
          .charge_i          (charge[s][c]),
          .charge_permanent_o(charge_permanent[s][c]),
          .ground_we_i       (ground_we[s][c]),
          .ground_bit_i      (ground_bit[s][c]),
          .compare_i         (compare[s][c]),
          .agree_i           (compare_agree[s][c]),
          .clear_o           (clear[s][c]),
          .mark_o            (marks[s][c]),
          .perm_o            (perm[s][c]),
          .level_o           (level[s][c])
      );
    end
  end

  assign fault_vec_o = marks;
  assign clear_o = clear != '0 || gen_clear;

  // GENERATOR VOTES

  nd_gen_vote u_gen (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_rst_ni   (core_rst_ni),
      .valid_i       (valid_i),
      .pc_i          (pc_i),
      .gen_i         (gen_i),
      .start_i       (start_i),
      .commit_i      (commit_i),
      .leave_i       (leave_i),
      .active_i      (io.active),
      .log_busy_i    (vote_tag.valid),
      .rewind_k_i    (rewind_k),
      .cycle_i       (cycle_i),
      .idle_o        (gen_idle),
      .fail_o        (gen_fail),
      .retry_o       (gen_retry_o),
      .third_req_o   (third_req_o),
      .third_access_o(third_access_o),
      .third_slot_o  (third_slot_o),
      .third_chk_o   (third_chk_o),
      .third_value_i (third_value_i),
      .vote_o        (gen_vote),
      .record_o      (gen_record),
      .count_o       (gen_count),
      .count_idx_o   (gen_count_idx),
      .weight_i      (cfg[0+:BucketW]),
      .threshold_i   (cfg[BucketW+:BucketW]),
      .run_length_i  (cfg[2*BucketW+:ClearRunW]),
      .leak_i        (leak),
      .ground_we_i   (gen_ground_we),
      .ground_bit_i  (gen_ground_bit),
      .marks_o       (gen_marks),
      .perm_o        (gen_perm),
      .level_o       (gen_level),
      .compare_o     (gen_compare),
      .clear_o       (gen_clear)
  );

  always_comb begin
    for (int l = 0; l < NumLslots; l++) begin
      gen_vec_o[l] = gen_marks[NumGenKinds*l+:NumGenKinds];
    end
  end

  // FAULT LOG
  // Generator votes only take cycles without an arithmetic vote.
  logic [31:0] log_rdata;
  logic log_hit;
  logic [31:0] log_peek;

  nd_fault_log u_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (vote_tag.valid || gen_vote),
      .record_i       (vote_tag.valid ? record : gen_record),
      .count_i        (vote_tag.valid && majority && mark),
      .count_slot_i   (mark_slot),
      .count_class_i  (vote_class),
      .count_gen_i    (gen_count),
      .count_gen_idx_i(gen_count_idx),
      .write_i        (write_i),
      .addr_i         (addr_i),
      .select_i       (wdata_i[FlogIdxW-1:0]),
      .hit_o          (log_hit),
      .rdata_o        (log_rdata),
      .peek_sel_i     (fault_sel_i),
      .peek_rdata_o   (log_peek),
      .event_o        (io.fault_event)
  );

  // CSR READ AND FAULT STATE READOUT
  nd_fault_read u_read (
      .clk_i        (clk_i),
      .marks_i      (marks),
      .perm_i       (perm),
      .level_i      (level),
      .gen_marks_i  (gen_marks),
      .gen_perm_i   (gen_perm),
      .gen_level_i  (gen_level),
      .cfg_i        (cfg),
      .leak_period_i(leak_period),
      .addr_i       (addr_i),
      .log_hit_i    (log_hit),
      .log_rdata_i  (log_rdata),
      .csr_hit_o    (csr_hit_o),
      .csr_rdata_o  (csr_rdata_o),
      .fault_sel_i  (fault_sel_i),
      .log_peek_i   (log_peek),
      .fault_rdata_o(fault_rdata_o)
  );

endmodule
