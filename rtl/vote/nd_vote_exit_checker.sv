// Bound on the time from a vote's start to the commit or machine check of its bundle.
module nd_vote_exit_checker #(
    parameter int unsigned VoteLimit = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic start_i,     // mismatch at C starts a vote, cycle 0
    input logic commit_i,
    input logic trap_i,
    input logic boundary_i,
    input logic halt_i,
    input logic rewind_k_i,  // k is dropped after a generator vote and issues again
    input logic c_hold_i     // external access of the bundle outstanding
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // VOTE AGE
  // The age counts the cycles after cycle 0. An external access of the
  // voted bundle is released after the last vote, and its wait at C is not
  // part of the bound, so the age stops while the access is outstanding.
  // After a generator vote k is dropped from C and issues again first, and
  // the bound runs on to the commit of the replayed k. A trap or halt taken
  // before the replayed k also ends it.
  localparam int unsigned AgeW = 6;

  logic            retire;
  logic            open_q;
  logic            rewound_q;
  logic [AgeW-1:0] age_q;

  assign retire = valid_i && (commit_i || (trap_i && !boundary_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      rewound_q <= 1'b0;
      age_q     <= '0;
    end else if (start_i) begin
      open_q    <= 1'b1;
      rewound_q <= 1'b0;
      age_q     <= AgeW'(1);
    end else if (retire || boundary_i || halt_i) begin
      open_q <= 1'b0;
    end else if (rewind_k_i) begin
      rewound_q <= 1'b1;
      age_q     <= age_q + AgeW'(1);
    end else if (open_q && !c_hold_i && age_q != '1) begin
      age_q <= age_q + AgeW'(1);
    end
  end

  a_vote_exit :
  assert property (open_q && age_q >= AgeW'(VoteLimit) |-> retire)
  else $error("voted bundle still at C %0d cycles after the vote started", age_q);

  a_vote_bundle :
  assert property (open_q && !rewound_q |-> valid_i)
  else $error("voted bundle left C without a commit or a trap");

endmodule
