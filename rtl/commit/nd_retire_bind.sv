// Binds the retirement checker into every nd_core.
bind nd_core nd_retire_checker u_retire_checker (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_ni),
    .issue_i      (issue),
    .replaying_i  (replaying),
    .hold_e1_i    (hold_e1),
    .hold_c_i     (hold_c),
    .stage_valid_i({c_valid_q, e4_valid_q, e3_valid_q, e2_valid_q, e1_valid_q, r_valid_q}),
    .head_i       (u_replay.head_q),
    .rd_i         (u_replay.rd_q),
    .tail_i       (u_replay.tail_q),
    .commit_i     (commit_now),
    .trap_i       (commit_bus.c_trap),
    .boundary_i   (u_commit.boundary),
    .rewind_k_i   (vote_bus.rewind_k),
    .pc_i         (c_q.pc),
    .next_pc_i    (c_q.next_pc),
    .redirect_i   (commit_bus.redirect),
    .redirect_pc_i(commit_bus.redirect_pc)
);
