// Invariants of the commit unit, bound into nd_commit.
module nd_commit_checker
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic hold_i,
    input logic commit_i,
    input logic trap_i,
    input logic boundary_i,  // trap after a voted bundle, C empty
    input logic ext_go_i,
    input logic redirect_i,
    input logic machine_check_i,
    input logic run_i,
    input logic halted_i,
    input logic stopped_i,
    input logic halt_i,  // debug halt taken
    input logic step_i,
    input logic resume_i,
    input nd_pkg::halt_reason_e reason_i,
    input logic csr_write_i,  // CSR write at commit or from the debug port
    input logic [CsrAddrW-1:0] csr_addr_i,
    input logic [PcW-1:0] epc_i,
    input logic [31:0] tval_i,
    input logic [DepthW-1:0] depth_i,
    input logic [TrfEntries-1:0] trf_live_i,
    input logic [TrfEntries-1:0] trf_free_i,
    input logic r0_unchecked_i,
    input logic vote_start_i,
    input logic [NumAslots-1:0] mismatch_i,
    input nd_vote_pkg::vote_state_e vote_state_i,
    input logic [NumAslots-1:0] vote_pending_i,  // pairs not issued yet
    input logic vote_gap_i,
    input logic [NumAslots-1:0] vote_two_pass_i,  // the pair uses the lanes twice
    input nd_vote_pkg::vote_tag_t [4:0] vote_tags_i,  // E1 to E4, then the vote
    input logic [NumAslots-1:0] vote_fix_i,
    input logic vote_mcheck_i,
    input logic vote_gen_i,  // the episode votes generators, k does not commit
    input logic rewind_k_i,
    input logic [NumLslots-1:0] gen_mismatch_i,  // neither generator marked
    input logic [NumLslots-1:0] gen_both_marked_i,
    input logic clear_i  // a compare of the committing bundle clears a mark
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // DECISIONS
  a_commit_xor_trap :
  assert property (!(commit_i && trap_i))
  else $error("bundle committed and trapped in one cycle");

  a_decide_valid :
  assert property ((commit_i || trap_i) |-> valid_i || boundary_i)
  else $error("decision without a bundle at C");

  a_commit_not_held :
  assert property (commit_i |-> !hold_i)
  else $error("held bundle committed");

  a_ext_go_clean :
  assert property (ext_go_i |-> !trap_i)
  else $error("external access released for a trapping bundle");

  a_trap_redirects :
  assert property (trap_i |-> redirect_i)
  else $error("trap without redirect");

  a_clear_restarts :
  assert property (clear_i |-> commit_i && redirect_i && !halt_i)
  else $error("clear without a restart after its committing bundle");

  a_redirect_decided :
  assert property (redirect_i |-> (commit_i || trap_i || halt_i || stopped_i))
  else $error("redirect without a decision");

  // TRAP DEPTH
  a_depth_entry :
  assert property (trap_i |=> depth_i == ($past(
      depth_i
  ) == DepthW'(MaxDepth) ? DepthW'(MaxDepth) : $past(
      depth_i
  ) + DepthW'(1)))
  else $error("trap depth not raised by a trap");

  // TRF AND UNCHECKED BITS
  a_free_live :
  assert property ((trf_free_i & ~trf_live_i) == '0)
  else $error("TRF entry freed while not live");

  a_r0_checked :
  assert property (!r0_unchecked_i)
  else $error("unchecked bit set for r0");

  // MACHINE CHECK AND RUN
  a_mcheck_sticky :
  assert property (machine_check_i |=> machine_check_i)
  else $error("machine_check dropped before reset");

  a_run_halted :
  assert property (halted_i |-> !run_i && stopped_i)
  else $error("halted while the core runs");

  a_run_stopped :
  assert property (run_i != stopped_i)
  else $error("run and stopped disagree");

  // DEBUG HALT
  a_halt_no_commit :
  assert property (halt_i |-> !commit_i && !trap_i && !ext_go_i)
  else $error("debug halt committed, trapped or released its bundle");

  a_halt_stops :
  assert property (halt_i |=> stopped_i)
  else $error("debug halt did not stop the core");

  a_stopped_empty :
  assert property (stopped_i |-> !valid_i && !commit_i && !trap_i)
  else $error("bundle at C while the core is stopped");

  a_halted_empty :
  assert property (halted_i |-> !valid_i && !$past(commit_i))
  else $error("bundle at C or W while the core is halted");

  a_stopped_csr :
  assert property (csr_write_i && stopped_i |-> !commit_i)
  else $error("debug CSR write with a bundle at C");

  // PROOF-BUILD CSR WRITES
  // A CSRW writes bits Xlen-1:0 only. EPC and TVAL take wider values from
  // traps, so their upper bits show a write that reaches too far.
  localparam int unsigned CsrWordW = 32;

  if (Xlen < CsrWordW) begin : g_low_write
    a_csrw_epc_low :
    assert property (csr_write_i && csr_addr_i == CsrEpc && !trap_i |=> $stable(epc_i[PcW-1:Xlen]))
    else $error("EPC write changed bits above %0d", Xlen - 1);

    a_csrw_tval_low :
    assert property (csr_write_i && csr_addr_i == CsrTval && !trap_i |=> $stable(
        tval_i[CsrWordW-1:Xlen]
    ))
    else $error("TVAL write changed bits above %0d", Xlen - 1);
  end

  // STEP
  // Between STEP and the next halt exactly one bundle commits or one trap is
  // entered, and a step halt follows exactly one.
  logic       stepping_q;
  logic [1:0] events_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stepping_q <= 1'b0;
      events_q   <= '0;
    end else if (stopped_i && (step_i || resume_i)) begin
      stepping_q <= step_i;
      events_q   <= '0;
    end else if (stepping_q) begin
      if ((commit_i || trap_i) && events_q != 2'd3) events_q <= events_q + 2'd1;
      if (halt_i) stepping_q <= 1'b0;
    end
  end

  a_step_one_event :
  assert property (stepping_q |-> events_q <= 2'd1)
  else $error("a step ran more than one event");

  a_step_reason :
  assert property (stepping_q && halt_i |=> reason_i != nd_pkg::HaltStep || events_q == 2'd1)
  else $error("step halt without exactly one event");

  // VOTE SEQUENCER
  // Every pair issues by cycle 2 * NumAslots - 1 and reaches the vote five
  // cycles later, so the longest vote commits in cycle 2 * NumAslots + 5 (11
  // in the proof build). The age stops while the load-store unit holds C.
  localparam int unsigned IssueEnd = 2 * NumAslots + 1;

  logic                 vote_retire;
  logic                 vote_exit;  // k retires, or leaves C after a generator vote
  logic                 vote_open_q;
  logic [          4:0] vote_age_q;
  logic [          2:0] vote_youngest;  // first valid tag, 1 for E1 to 5 for the vote
  logic [NumAslots-1:0] vote_in_flight;
  logic [          3:0] vote_issue_cost;  // two cycles a pending pair, one for a gap
  logic                 vote_settled;

  assign vote_retire = valid_i && (commit_i || (trap_i && !boundary_i));
  assign vote_exit   = vote_retire || (vote_state_i == nd_vote_pkg::VsCommit && vote_gen_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vote_open_q <= 1'b0;
      vote_age_q  <= '0;
    end else if (vote_start_i) begin
      vote_open_q <= 1'b1;
      vote_age_q  <= 5'd1;
    end else if (vote_exit) begin
      vote_open_q <= 1'b0;
    end else if (vote_open_q && !hold_i && vote_age_q != '1) begin
      vote_age_q <= vote_age_q + 5'd1;
    end
  end

  always_comb begin
    vote_in_flight = '0;
    vote_youngest  = '0;
    for (int t = 4; t >= 0; t--) begin
      if (vote_tags_i[t].valid) begin
        vote_youngest = 3'(t + 1);
        for (int unsigned s = 0; s < NumAslots; s++) begin
          if (vote_tags_i[t].pair == FuIdW'(s)) vote_in_flight[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    vote_issue_cost = 4'(vote_gap_i);
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (vote_pending_i[s]) vote_issue_cost = vote_issue_cost + 4'd2;
    end
  end

  // ISSUE CYCLE
  // A pair that uses the lanes twice issues over two cycles. This count does
  // not stop for the load-store unit, because the sequencer does not either.
  logic [NumAslots-1:0] vote_pairs_q;
  logic [          4:0] vote_cycle_q;
  logic [          4:0] vote_issue_cycle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vote_pairs_q <= '0;
      vote_cycle_q <= '0;
    end else if (vote_start_i) begin
      vote_pairs_q <= mismatch_i;
      vote_cycle_q <= 5'd1;
    end else if (vote_cycle_q != '1) begin
      vote_cycle_q <= vote_cycle_q + 5'd1;
    end
  end

  always_comb begin
    vote_issue_cycle = 5'd1 - 5'(vote_gap_i);
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (vote_pairs_q[s] && !vote_pending_i[s]) begin
        vote_issue_cycle = vote_issue_cycle + 5'd1 + 5'(vote_two_pass_i[s]);
      end
    end
  end

  assign vote_settled = (mismatch_i & ~vote_pending_i & ~vote_in_flight & ~vote_fix_i) == '0
      || vote_mcheck_i;

  a_vote_seq_open :
  assert property (vote_open_q == (vote_state_i inside {nd_vote_pkg::VsIssue, nd_vote_pkg::VsWait,
                                                        nd_vote_pkg::VsCommit}))
  else $error("voting sequencer in state %0d with the vote open %b", vote_state_i, vote_open_q);

  a_vote_seq_drained :
  assert property (vote_state_i inside {nd_vote_pkg::VsWait, nd_vote_pkg::VsCommit}
      |-> vote_pending_i == '0 && (vote_state_i != nd_vote_pkg::VsCommit || vote_youngest == '0))
  else $error("pairs pending or in flight in state %0d", vote_state_i);

  a_vote_seq_issue :
  assert property (vote_state_i == nd_vote_pkg::VsIssue
      |-> (vote_pending_i != '0 || vote_gen_i) && 5'(vote_issue_cost) + vote_age_q <= 5'(IssueEnd))
  else $error("vote issue late, age %0d, pending %b", vote_age_q, vote_pending_i);

  a_vote_seq_issue_cycle :
  assert property (vote_state_i == nd_vote_pkg::VsIssue
      |-> (vote_pending_i & ~vote_pairs_q) == '0 && vote_cycle_q == vote_issue_cycle)
  else $error("vote issue in cycle %0d, due in cycle %0d", vote_cycle_q, vote_issue_cycle);

  // Generator votes take the cycles that the arithmetic votes leave free,
  // from cycle 5 on, so k still leaves C by cycle IssueEnd + 4.
  a_vote_seq_wait :
  assert property (vote_state_i == nd_vote_pkg::VsWait
      |-> (vote_youngest != '0 && vote_age_q <= 5'(vote_youngest) + 5'(IssueEnd - 2))
      || (vote_gen_i && vote_age_q <= 5'(IssueEnd + 3)))
  else $error("vote wait late, age %0d, youngest tag %0d", vote_age_q, vote_youngest);

  a_vote_seq_commit :
  assert property (vote_state_i == nd_vote_pkg::VsCommit
      |-> vote_age_q <= 5'(IssueEnd + 4) && (vote_retire || hold_i || vote_gen_i))
  else $error("voted bundle not retired in the commit phase, age %0d", vote_age_q);

  a_vote_seq_pairs :
  assert property (vote_open_q |-> vote_settled)
  else $error("mismatching pairs %b neither pending, in flight nor decided", mismatch_i);

  // GENERATOR VOTES
  a_gen_no_commit :
  assert property (valid_i && gen_mismatch_i != '0 |-> !commit_i && !ext_go_i)
  else $error("bundle with a generator mismatch committed or released its access");

  a_gen_both_marked :
  assert property (commit_i |-> gen_both_marked_i == '0)
  else $error("bundle committed with both generators of an access marked");

  a_gen_rewind :
  assert property (rewind_k_i |-> vote_state_i == nd_vote_pkg::VsCommit && vote_gen_i
      && valid_i && !commit_i && !trap_i && !halt_i)
  else $error("replay restarted at k outside the end of a generator vote");

endmodule
