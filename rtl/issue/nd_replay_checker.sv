// Assertions on the read window and empty flag of nd_replay, bound into it.
module nd_replay_checker
  import nd_core_pkg::*;
#(
    parameter int unsigned PtrW = ReplayIdxW + 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     replay,      // D issues the entry at rd
    input logic                     drop,        // redirect at E1
    input logic                     clear,       // redirect or trap from C
    input logic          [PtrW-1:0] rd,
    input logic          [PtrW-1:0] tail,
    input logic                     empty,
    input replay_entry_t            window,      // the entry that D reads
    input replay_entry_t            entry_at_rd
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // EMPTY FLAG
  a_empty_flag :
  assert property (empty == (rd == tail));

  // REDIRECTS
  a_redirect_leaves_none_waiting :
  assert property (drop || clear |=> rd == tail);

  // READ WINDOW
  a_window_replays_rd :
  assert property (replay |-> window == entry_at_rd);

endmodule
