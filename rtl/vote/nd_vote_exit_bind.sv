// Binds the voting-exit checker into every nd_commit.
bind nd_commit nd_vote_exit_checker u_vote_exit_checker (
    .clk_i     (clk_i),
    .rst_ni    (core_rst_ni),
    .valid_i   (io.c_valid),
    .start_i   (vote_start),
    .commit_i  (commit),
    .trap_i    (trap),
    .boundary_i(boundary),
    .halt_i    (halt),
    .rewind_k_i(vote.rewind_k),
    .c_hold_i  (io.c_hold)
);
