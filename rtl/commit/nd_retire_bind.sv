// Binds the retirement checker into every nd_commit.
bind nd_commit nd_retire_checker u_retire_checker (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_ni),
    .valid_i      (io.c_valid),
    .commit_i     (commit),
    .trap_i       (trap),
    .boundary_i   (boundary),
    .pc_i         (io.c_pc),
    .next_pc_i    (io.c_next_pc),
    .redirect_i   (io.redirect),
    .redirect_pc_i(io.redirect_pc)
);
