// Invariants of the voting unit and its sequencer, bound into nd_vote.
module nd_vote_checker
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input vote_state_e                                 state_i,
    input logic                                        start_i,
    input logic        [NumAslots-1:0]                 pairs_i,
    input logic                                        commit_i,
    input logic                                        trap_i,
    input logic                                        halt_i,
    input logic        [      PcW-1:0]                 pc_i,
    input logic                                        issue_i,
    input logic                                        vote_i,            // a pair is compared
    input logic                                        majority_i,
    input logic                                        mark_i,
    input logic                                        third_eq_dup_i,
    input logic                                        third_eq_orig_i,
    input logic                                        third_ok_i,
    input logic                                        request_i,
    input logic                                        boundary_i,
    input logic                                        replay_empty_i,
    input logic                                        faultvec_write_i,
    input logic                                        cfg_write_i,
    input logic                                        period_write_i,
    input logic        [3*BucketW-1:0]                 cfg_i,
    input logic        [    LeakW-1:0]                 leak_period_i,
    input logic                                        ground_req_i,
    input logic                                        ground_done_i,
    input logic                                        ground_commit_i,
    input logic                                        stopped_i,
    input logic        [NumAslots-1:0][NumOpClass-1:0] compare_i,
    input fault_vec_t  [NumAslots-1:0]                 marks_i,
    input logic        [NumAslots-1:0][NumOpClass-1:0] perm_i,
    input logic                                        fault_event_i,
    input logic                                        gen_start_i,
    input logic                                        gen_episode_i,
    input logic                                        gen_vote_i,
    input logic                                        gen_mark_i,
    input logic                                        gen_majority_i,
    input logic                                        gen_third_ok_i,
    input logic                                        third_req_i,
    input logic                                        third_valid_i,
    input logic                                        rewind_k_i,
    input logic        [  NumGens-1:0]                 gen_compare_i,
    input logic        [  NumGens-1:0]                 gen_marks_i,
    input logic        [  NumGens-1:0]                 gen_perm_i,
    input logic        [NumAslots-1:0][NumOpClass-1:0] clear_i,
    input logic        [  NumGens-1:0]                 gen_clear_i
);

  // issue gaps, the pipeline from issue to vote and the vote itself
  localparam int unsigned MaxVoteCycles = 2 * NumAslots + 6;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // STATES
  a_state_legal :
  assert property (state_i inside {VsIdle, VsIssue, VsWait, VsCommit, VsBoundary, VsReplay})
  else $error("vote sequencer in an undefined state");

  a_idle_next :
  assert property (state_i == VsIdle |=> state_i inside {VsIdle, VsIssue})
  else $error("vote sequencer left idle without a mismatch");

  a_idle_start :
  assert property (state_i == VsIdle && start_i |=> state_i == VsIssue)
  else $error("mismatch at C did not start a vote");

  a_idle_stays :
  assert property (state_i == VsIdle && !start_i |=> state_i == VsIdle)
  else $error("vote sequencer left idle on its own");

  a_issue_next :
  assert property (state_i == VsIssue |=> state_i inside {VsIssue, VsWait})
  else $error("vote sequencer left issue for a wrong state");

  a_wait_next :
  assert property (state_i == VsWait |=> state_i inside {VsWait, VsCommit})
  else $error("vote sequencer left wait for a wrong state");

  a_commit_next :
  assert property (state_i == VsCommit |=> state_i inside {VsCommit, VsIdle, VsReplay, VsBoundary})
  else $error("vote sequencer left commit for a wrong state");

  a_commit_leaves :
  assert property (state_i == VsCommit && (commit_i || trap_i || gen_episode_i) |=> state_i != VsCommit)
  else $error("vote sequencer stayed in commit after the decision");

  a_commit_waits :
  assert property (state_i == VsCommit && !commit_i && !trap_i && !gen_episode_i
      |=> state_i == VsCommit)
  else $error("vote sequencer left commit without a decision");

  a_boundary_next :
  assert property (state_i == VsBoundary |=> state_i == VsIdle)
  else $error("trap boundary lasted more than one cycle");

  a_boundary_traps :
  assert property (state_i == VsBoundary |-> (trap_i != halt_i) && boundary_i)
  else $error("kept trap or halt request not taken at the boundary");

  a_boundary_requested :
  assert property (state_i == VsBoundary |-> $past(state_i) == VsCommit)
  else $error("boundary without a kept request");

  a_replay_next :
  assert property (state_i == VsReplay |=> state_i inside {VsReplay, VsIdle, VsIssue})
  else $error("vote sequencer left replay for a wrong state");

  a_replay_ends :
  assert property (state_i == VsReplay && replay_empty_i && !start_i |=> state_i == VsIdle)
  else $error("replay did not end with an empty replay buffer");

  // BUNDLE k
  a_start_pairs :
  assert property (start_i |-> (pairs_i != '0 || gen_start_i) && state_i inside {VsIdle, VsReplay})
  else $error("vote started without a mismatching pair or during a vote");

  a_no_decision_while_voting :
  assert property (state_i inside {VsIssue, VsWait} |-> !commit_i && !trap_i)
  else $error("a bundle committed or trapped while k was voted");

  a_k_stays :
  assert property (state_i inside {VsIssue, VsWait, VsCommit} |-> $stable(pc_i))
  else $error("the bundle at C changed during its vote");

  a_vote_bounded :
  assert property (start_i |-> ##[1:MaxVoteCycles] state_i == VsCommit)
  else $error("vote did not finish within its bound");

  a_one_commit :
  assert property (state_i == VsCommit && commit_i |=> !(state_i == VsCommit))
  else $error("voted bundle committed twice");

  // ISSUE AND VOTE
  a_issue_state :
  assert property (issue_i |-> state_i == VsIssue)
  else $error("third execution issued outside the issue state");

  a_vote_state :
  assert property (vote_i |-> state_i inside {VsIssue, VsWait})
  else $error("vote outside voting");

  a_members_differ :
  assert property (vote_i && third_ok_i |-> !(third_eq_dup_i && third_eq_orig_i))
  else $error("voted pair whose members agree");

  a_mark_majority :
  assert property (vote_i && mark_i |-> majority_i && third_ok_i)
  else $error("mark without a majority of three");

  a_event_per_record :
  assert property (vote_i || gen_vote_i |=> fault_event_i)
  else $error("record written without fault_event_o");

  a_event_only_record :
  assert property (fault_event_i |-> $past(vote_i || gen_vote_i))
  else $error("fault_event_o without a record");

  // GENERATOR VOTES
  a_gen_one_record :
  assert property (!(vote_i && gen_vote_i))
  else $error("arithmetic and generator records in one cycle");

  a_gen_vote_state :
  assert property (gen_vote_i || third_req_i |-> state_i inside {VsIssue, VsWait} && gen_episode_i)
  else $error("generator vote or third request outside a generator vote");

  a_gen_third_late :
  assert property (third_req_i |-> $past(state_i) inside {VsIssue, VsWait})
  else $error("third request in the first cycle of a vote");

  a_gen_third_answer :
  assert property (third_req_i |-> ##2 third_valid_i)
  else $error("third generation not answered two cycles after its request");

  a_gen_mark_majority :
  assert property (gen_vote_i && gen_mark_i |-> gen_majority_i && gen_third_ok_i)
  else $error("generator mark without a majority of three");

  a_gen_rewind :
  assert property (rewind_k_i |-> state_i == VsCommit && gen_episode_i && !commit_i)
  else $error("replay restarted at k outside the end of a generator vote");

  a_gen_no_fix :
  assert property (state_i == VsCommit && gen_episode_i |-> !commit_i)
  else $error("bundle committed from the attempt with a generator vote");

  // FAULT VECTOR
  a_marks_change :
  assert property (!$stable(
      {gen_marks_i, marks_i}
  ) |-> $past(
      vote_i || gen_vote_i || faultvec_write_i || compare_i != '0 || gen_compare_i != '0
      || ground_done_i
  ))
  else $error("fault vector changed outside a vote, a ground command or a clear");

  // A clear that no FAULTVEC write or ground command overrides drops its
  // mark, and a mark only drops that way.
  a_clear_drops_mark :
  assert property (!(faultvec_write_i || ground_done_i) |=> ($past(
      {gen_marks_i, marks_i}
  ) & ~{gen_marks_i, marks_i}) == $past(
      {gen_clear_i, clear_i}
  ))
  else $error("mark dropped without a clear, or a clear kept its mark");

  a_gen_perm_marked :
  assert property (gen_perm_i == (gen_perm_i & gen_marks_i))
  else $error("permanent generator bit without a mark");

  // GROUND COMMANDS
  a_ground_requested :
  assert property (ground_done_i |-> ground_req_i)
  else $error("ground command applied without a request");

  a_ground_once :
  assert property (ground_done_i |=> !ground_done_i)
  else $error("ground command applied twice");

  a_ground_outside_vote :
  assert property (ground_done_i |-> stopped_i || (ground_commit_i && commit_i
      && state_i inside {VsIdle, VsReplay}))
  else $error("ground command applied inside a vote or without a committing bundle");

  a_ground_not_halted :
  assert property (ground_req_i && stopped_i |-> ground_done_i)
  else $error("ground command waits while the core is stopped");

  a_perm_marked :
  assert property (perm_i == (perm_i & marks_i))
  else $error("permanent bit without a mark");

  // PROOF-BUILD CSR WRITES
  // A CSRW writes bits Xlen-1:0 only. The fault vector check leaves out the
  // cycles in which a vote, a compare or a ground command may change it.
  localparam int unsigned CsrWordW = 32;
  localparam int unsigned CfgW = 3 * BucketW;

  if (Xlen < CsrWordW) begin : g_low_write
    logic [CsrWordW-1:0] mark_word;
    logic [CsrWordW-1:0] perm_word;

    assign mark_word = CsrWordW'(marks_i) | (CsrWordW'(gen_marks_i) << GenFaultLsb);
    assign perm_word = CsrWordW'(perm_i) | (CsrWordW'(gen_perm_i) << GenFaultLsb);

    a_cfg_write_low :
    assert property (cfg_write_i |=> $stable(cfg_i[CfgW-1:Xlen]))
    else $error("VOTECFG write changed bits above %0d", Xlen - 1);

    a_period_write_low :
    assert property (period_write_i |=> $stable(leak_period_i[LeakW-1:Xlen]))
    else $error("LEAKPERIOD write changed bits above %0d", Xlen - 1);

    a_faultvec_write_low :
    assert property (faultvec_write_i && !ground_done_i && !vote_i && !gen_vote_i
        && compare_i == '0 && gen_compare_i == '0
        |=> $stable(
        {mark_word[CsrWordW-1:Xlen], perm_word[CsrWordW-1:Xlen]}
    ))
    else $error("FAULTVEC write changed marks above bit %0d", Xlen - 1);
  end

endmodule
