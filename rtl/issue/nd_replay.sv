// Replay buffer holding every issued bundle that has not committed, oldest first.
module nd_replay
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_i,           // bundle issues from D
    input  replay_entry_t                entry_i,
    input  logic                         pop_i,            // oldest bundle commits
    input  logic                         drop_youngest_i,  // bundle in R discarded by a mispredict
    input  logic                         clear_i,          // everything in flight discarded
    output logic                         full_o,
    output logic          [ReplayIdxW:0] count_o,
    output replay_entry_t                oldest_o
);

  replay_entry_t entries_q[ReplayEntries];
  logic [ReplayIdxW-1:0] head_q;  // oldest
  logic [ReplayIdxW-1:0] tail_q;  // next free
  logic [ReplayIdxW:0] count_q;

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q <= head_q + ReplayIdxW'(pop_i);
      tail_q <= tail_q + ReplayIdxW'(push_i) - ReplayIdxW'(drop_youngest_i);
      count_q <= count_q + (ReplayIdxW + 1)'(push_i) - (ReplayIdxW + 1)'(pop_i)
          - (ReplayIdxW + 1)'(drop_youngest_i);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i && !clear_i) begin
      entries_q[tail_q-ReplayIdxW'(drop_youngest_i)] <= entry_i;
    end
  end

  assign full_o   = (count_q == (ReplayIdxW + 1)'(ReplayEntries));
  assign count_o  = count_q;
  assign oldest_o = entries_q[head_q];

endmodule
