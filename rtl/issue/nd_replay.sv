// Replay buffer holding every issued bundle that has not committed, oldest first.
module nd_replay
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic offer_i,  // fetch holds a bundle
    input logic push_i,  // bundle issues from fetch
    input replay_entry_t entry_i,
    input logic pop_i,  // oldest bundle commits
    input logic drop_youngest_i,  // bundle in R discarded by a mispredict
    input logic drop_i,  // mispredict at E1: drop what follows it
    input logic clear_i,  // everything in flight discarded
    input logic rewind_i,  // replay restarts after the oldest
    input logic rewind_k_i,  // replay restarts at the oldest entry, which did not commit
    input logic replay_i,  // the next entry issues again from D
    output logic full_o,
    output logic [ReplayIdxW:0] count_o,
    output replay_entry_t oldest_o,
    output logic replay_empty_o,  // every entry has issued
    output logic [ReplayIdxW:0] waiting_o,  // entries not issued again yet
    output replay_entry_t replay_o
);

  // Pointers carry a wrap bit. rd_q is the next entry to issue, and equals
  // tail_q unless discarded bundles wait for their replay.
  localparam int unsigned PtrW = ReplayIdxW + 1;

  replay_entry_t entries_q[ReplayEntries];
  logic [PtrW-1:0] head_q;  // oldest
  logic [PtrW-1:0] tail_q;  // next free
  logic [PtrW-1:0] rd_q;
  logic empty_q;  // rd_q equals tail_q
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
      end else if (rewind_k_i) begin
        rd_q <= head_q;
      end else if (rewind_i) begin
        rd_q <= head_q + PtrW'(1);
      end
    end
  end

  // The empty flag is kept in its own flop, so D does not wait for a pointer compare. Its
  // next value is picked from compares of the registered pointers.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      empty_q <= 1'b1;
    end else if (drop_i) begin
      empty_q <= 1'b1;
    end else if (push_i) begin
      empty_q <= empty_q;
    end else if (replay_i) begin
      empty_q <= rd_q + PtrW'(1) == tail_q;
    end else if (rewind_k_i) begin
      empty_q <= head_q == tail_q;
    end else if (rewind_i) begin
      empty_q <= head_q + PtrW'(1) == tail_q;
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

  // READ WINDOW
  // D reads the entry at rd_q from one of two registers, so the read mux and its pointer
  // decode stay out of decode and the interlock. Every cycle the slot at window_head_q
  // reloads the entry at rd_q and the other slot the entry after it, and a replay only
  // flips window_head_q. A rewind moves rd_q without a replay, so the window is one cycle
  // behind it. A rewind only happens while the vote runs, several cycles before D reads.
  // A rewind to the oldest entry comes in the cycle before D may read, so it
  // loads the window from the head itself.
  replay_entry_t [1:0] window_q;
  logic window_head_q;  // slot holding the entry at rd_q
  logic [ReplayIdxW-1:0] window_base;
  logic window_flip;

  assign window_base = rewind_k_i ? head_q[ReplayIdxW-1:0] : rd_q[ReplayIdxW-1:0];
  assign window_flip = rewind_k_i ? 1'b0 : window_head_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < 2; s++) begin
      window_q[s] <= entries_q[window_base+ReplayIdxW'(1'(s)^window_flip)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      window_head_q <= 1'b0;
    end else if (rewind_k_i) begin
      window_head_q <= 1'b0;
    end else if (!drop_i && !push_i && replay_i) begin
      window_head_q <= !window_head_q;
    end
  end

  assign full_o         = count == PtrW'(ReplayEntries);
  assign count_o        = count;
  assign oldest_o       = entries_q[head_q[ReplayIdxW-1:0]];
  assign replay_empty_o = empty_q;
  assign waiting_o      = tail_q - rd_q;
  assign replay_o       = window_q[window_head_q];

endmodule
