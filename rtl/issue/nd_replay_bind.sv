// Binds the replay buffer checker into every nd_replay.
bind nd_replay nd_replay_checker #(
    .PtrW(PtrW)
) u_replay_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .replay     (replay_i),
    .drop       (drop_i),
    .clear      (clear_i),
    .rd         (rd_q),
    .tail       (tail_q),
    .empty      (replay_empty_o),
    .window     (replay_o),
    .entry_at_rd(entries_q[rd_q[ReplayIdxW-1:0]])
);
