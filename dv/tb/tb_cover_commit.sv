// Cover points of voting, traps, interrupts and debug halts, bound into nd_commit.
module tb_cover_commit
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic vote_start_i,
    input logic [NumAslots-1:0] mismatch_i,
    input logic voted_i,  // a pair is compared
    input logic third_ok_i,
    input logic third_eq_dup_i,
    input logic majority_i,
    input logic mark_i,
    input vote_outcome_e outcome_i,
    input logic request_i,
    input logic [NumAslots-1:0] marks_i,  // any class marked per slot
    input logic marks_written_i,  // FAULTVEC write or ground command
    input logic log_overflow_i,
    input logic [PcW-1:0] c_pc_i,
    input logic [PcW-1:0] c_next_pc_i,
    input logic [PcW-1:0] c_fall_pc_i,
    input logic c_branch_i,
    input logic c_ext_i,
    input logic [NumLoops-1:0][PcW-1:0] loop_end_i,
    input loop_snap_t loop_count_i,
    input logic trap_i,
    input cause_e cause_i,
    input mcause_e mcause_i,
    input logic [DepthW-1:0] depth_i,
    input logic irq_ack_i,
    input logic halted_i,
    input halt_reason_e reason_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // VOTE OUTCOMES
  c_vote_dup_marked :
  cover property (voted_i && third_ok_i && mark_i && !third_eq_dup_i);

  c_vote_orig_marked :
  cover property (voted_i && third_ok_i && mark_i && third_eq_dup_i);

  c_vote_transient :
  cover property (voted_i && outcome_i == VoteTransient);

  c_vote_both_again :
  cover property (voted_i && !third_ok_i);

  c_vote_no_majority :
  cover property (voted_i && !majority_i);

  c_vote_permanent :
  cover property (voted_i && outcome_i == VotePermanent);

  // MISMATCHING PAIRS IN ONE BUNDLE
  // The covergroups take their values as arguments of sample(), which the
  // calling block reads at the edge. A coverpoint that read the ports itself
  // was once seen under Verilator to sample after the flops of that edge.
  covergroup cg_vote_pairs with function sample (logic [NumAslots-1:0] mismatch);
    cp_pairs: coverpoint $countones(
        mismatch
    ) {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
  endgroup

  cg_vote_pairs vote_pairs = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && vote_start_i) vote_pairs.sample(mismatch_i);
  end

  // BUNDLE CONTENTS AT THE VOTE
  c_vote_trap_waiting :
  cover property (voted_i && request_i);

  c_vote_branch :
  cover property (vote_start_i && c_branch_i && c_next_pc_i != c_fall_pc_i);

  c_vote_external :
  cover property (vote_start_i && c_ext_i);

  c_vote_loop0_end :
  cover property (vote_start_i && c_pc_i == loop_end_i[0] && loop_count_i[0] != '0);

  c_vote_loop1_end :
  cover property (vote_start_i && c_pc_i == loop_end_i[1] && loop_count_i[1] != '0);

  // FAULT STATE
  c_mark_cleared :
  cover property ((marks_i & ~$past(
      marks_i
  )) == '0 && marks_i != $past(
      marks_i
  ) && !$past(
      marks_written_i
  ));

  c_log_overflow :
  cover property ($rose(log_overflow_i));

  // INTERRUPT NESTING
  // An interrupt taken at depth d - 1 runs its handler at depth d.
  covergroup cg_irq_depth with function sample (logic [DepthW-1:0] depth);
    cp_depth: coverpoint depth {
      bins depth1 = {0};
      bins depth2 = {1};
      bins depth3 = {2};
      bins depth4 = {3};
      bins depth5 = {4};
      bins depth6 = {5};
      bins depth7 = {6};
    }
  endgroup

  cg_irq_depth irq_depth = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && irq_ack_i) irq_depth.sample(depth_i);
  end

  c_depth_mcheck :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McDepth);

  // DOUBLE ERRORS AT C
  c_double_fetch :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McFetchEcc);

  c_double_reg :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McRegEcc);

  c_double_acc :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McAccEcc);

  c_double_load :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McLoadEcc);

  c_double_store :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McStoreEcc);

  c_double_ptr :
  cover property (trap_i && cause_i == CauseMcheck && mcause_i == McPtrEcc);

  // DEBUG HALT CAUSES
  c_halt_reset :
  cover property (halted_i && reason_i == HaltReset);

  c_halt_instr :
  cover property (halted_i && reason_i == HaltInstr);

  c_halt_request :
  cover property (halted_i && reason_i == HaltRequest);

  c_halt_step :
  cover property (halted_i && reason_i == HaltStep);

  c_halt_break :
  cover property (halted_i && reason_i == HaltBreak);

  c_halt_watch :
  cover property (halted_i && reason_i == HaltWatch);

endmodule
