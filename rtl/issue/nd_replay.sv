// Replay buffer holding every issued bundle that has not committed, oldest first.
module nd_replay
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         offer_i,          // fetch holds a bundle
    input  logic                         push_i,           // bundle issues from fetch
    input  replay_entry_t                entry_i,
    input  logic                         pop_i,            // oldest bundle commits
    input  logic                         drop_youngest_i,  // bundle in R discarded by a mispredict
    input  logic                         drop_i,           // mispredict at E1: drop what follows it
    input  logic                         clear_i,          // everything in flight discarded
    input  logic                         rewind_i,         // replay restarts after the oldest
    input  logic                         replay_i,         // the next entry issues again from D
    output logic                         full_o,
    output logic          [ReplayIdxW:0] count_o,
    output replay_entry_t                oldest_o,
    output logic                         replay_empty_o,   // every entry has issued
    output logic          [ReplayIdxW:0] waiting_o,        // entries not issued again yet
    output replay_entry_t                replay_o
);

  // Pointers carry a wrap bit. rd_q is the next entry to issue, and equals
  // tail_q unless discarded bundles wait for their replay.
  localparam int unsigned PtrW = ReplayIdxW + 1;

  replay_entry_t entries_q[ReplayEntries];
  logic [PtrW-1:0] head_q;  // oldest
  logic [PtrW-1:0] tail_q;  // next free
  logic [PtrW-1:0] rd_q;
  logic [PtrW-1:0] count;
  logic [PtrW-1:0] kept;  // end of the entries kept by a mispredict

  assign count = tail_q - head_q;
  assign kept  = rd_q - PtrW'(drop_youngest_i);

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      head_q <= '0;
      tail_q <= '0;
      rd_q   <= '0;
    end else begin
      head_q <= head_q + PtrW'(pop_i);
      if (drop_i) begin
        tail_q <= kept;
        rd_q   <= kept;
      end else if (push_i) begin
        tail_q <= tail_q + PtrW'(1);
        rd_q   <= rd_q + PtrW'(1);
      end else if (replay_i) begin
        rd_q <= rd_q + PtrW'(1);
      end else if (rewind_i) begin
        rd_q <= head_q + PtrW'(1);
      end
    end
  end

  // STORAGE
  // The free entry at the tail takes every bundle that fetch offers, and
  // only the push keeps it. The write enable therefore does not wait for the
  // issue decision.
  always_ff @(posedge clk_i) begin
    if (offer_i && !full_o) begin
      entries_q[tail_q[ReplayIdxW-1:0]] <= entry_i;
    end
  end

  assign full_o         = count == PtrW'(ReplayEntries);
  assign count_o        = count;
  assign oldest_o       = entries_q[head_q[ReplayIdxW-1:0]];
  assign replay_empty_o = rd_q == tail_q;
  assign waiting_o      = tail_q - rd_q;
  assign replay_o       = entries_q[rd_q[ReplayIdxW-1:0]];

endmodule
