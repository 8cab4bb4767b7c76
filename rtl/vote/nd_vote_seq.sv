// Sequencer of voting mode, from the held bundle at C to the replay.
module nd_vote_seq
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BUNDLE AT C
    input logic start_i,  // mismatch with neither member marked, no other cause
    input logic [NumAslots-1:0] pairs_i,  // mismatching duplicates
    input logic gen_i,  // k has a generator vote and never commits from this attempt
    input logic gen_idle_i,  // no generator vote after this cycle
    input logic gen_req_i,  // interrupt or debug halt request, steps left out
    input logic [NumAslots-1:0] two_pass_i,  // the duplicate's syllable uses the lanes twice
    input logic commit_i,
    input logic trap_i,
    input logic mcheck_i,  // a vote of k failed
    input logic trap_req_i,
    input logic replay_empty_i,

    output vote_state_e             state_o,
    output logic                    issue_o,        // load the vote issue register
    output logic        [FuIdW-1:0] issue_pair_o,
    output logic                    e1_valid_o,     // a vote operation is at E1
    output vote_tag_t               capture_tag_o,  // result enters C at the end of this cycle
    output vote_tag_t               vote_tag_o,     // compared in this cycle
    output logic                    request_o,      // a trap request waits for the boundary
    output logic                    active_o,
    output logic                    freeze_o,
    output logic                    replay_o,
    output logic                    rewind_o,
    output logic                    rewind_k_o,     // k is dropped and replayed first
    output logic                    gen_o
);

  typedef struct packed {
    vote_state_e          state;
    logic                 gen;
    logic [NumAslots-1:0] pending;  // pairs not issued yet
    logic                 gap;      // the last issue used the lanes twice
    logic                 request;
    vote_tag_t            e1;
    vote_tag_t            e2;
    vote_tag_t            e3;
    vote_tag_t            e4;
    vote_tag_t            vote;
  } seq_t;

  seq_t q;
  seq_t d;

  logic [FuIdW-1:0] next_pair;
  logic in_flight;

  // NEXT PAIR
  always_comb begin
    next_pair = '0;
    for (int s = NumAslots - 1; s >= 0; s--) begin
      if (q.pending[s]) next_pair = FuIdW'(s);
    end
  end

  assign issue_o = q.state == VsIssue && !q.gap && q.pending != '0;
  assign issue_pair_o = next_pair;
  assign in_flight = q.e1.valid || q.e2.valid || q.e3.valid || q.e4.valid;

  // TRANSITIONS
  always_comb begin
    d = q;
    d.e1 = '{valid: issue_o, pair: next_pair};
    d.e2 = q.e1;
    d.e3 = q.e2;
    d.e4 = q.e3;
    d.vote = q.e4;
    d.request = q.request || trap_req_i;
    unique case (q.state)
      VsIdle, VsReplay: begin
        d.request = 1'b0;
        if (start_i) begin
          d.state   = VsIssue;
          d.gen     = gen_i;
          d.pending = pairs_i;
          d.gap     = 1'b0;
          d.request = trap_req_i;
        end else if (q.state == VsReplay && replay_empty_i) begin
          d.state = VsIdle;
        end
      end
      VsIssue: begin
        d.gap = 1'b0;
        if (q.pending == '0) begin
          d.state = VsWait;
        end else if (issue_o) begin
          d.pending[next_pair] = 1'b0;
          for (int s = 0; s < NumAslots; s++) begin
            if (next_pair == FuIdW'(s)) d.gap = two_pass_i[s];
          end
          if ((q.pending & ~(NumAslots'(1) << next_pair)) == '0) d.state = VsWait;
        end
      end
      VsWait: begin
        if (!in_flight && gen_idle_i) d.state = VsCommit;
      end
      VsCommit: begin
        if (trap_i) begin
          d.state = VsIdle;
        end else if (q.gen) begin
          d.state = gen_req_i ? VsBoundary : VsReplay;
        end else if (commit_i) begin
          // A request withdrawn during the vote is not taken.
          d.state = trap_req_i ? VsBoundary : VsReplay;
        end
      end
      default: begin
        d.state = VsIdle;
      end
    endcase
  end

  // verilator lint_off PINCONNECTEMPTY
  nd_tmr_reg #(
      .Width     ($bits(seq_t)),
      .ResetValue('0)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (d),
      .q_o    (q),
      .upset_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // OUTPUTS
  assign state_o       = q.state;
  assign e1_valid_o    = q.e1.valid;
  assign capture_tag_o = q.e4;
  assign vote_tag_o    = q.vote;
  assign request_o     = q.request;
  assign active_o      = q.state inside {VsIssue, VsWait};
  assign freeze_o      = q.state != VsIdle;
  assign rewind_o      = q.state inside {VsIssue, VsWait, VsCommit};
  assign rewind_k_o    = q.state == VsCommit && q.gen && !mcheck_i && !gen_req_i;
  assign gen_o         = q.gen;
  assign replay_o      = q.state == VsReplay || (q.state == VsCommit && commit_i && !trap_req_i);

endmodule
