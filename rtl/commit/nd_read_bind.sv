// Binds the unchecked-read checker into every nd_commit.
bind nd_commit nd_read_checker u_read_checker (
    .clk_i   (clk_i),
    .rst_ni  (core_rst_ni),
    .valid_i (io.c_valid),
    .commit_i(commit),
    .trap_i  (trap && !boundary),
    .cause_i (io.trap_cause),
    .depth_i (depth),
    .aop_i   (io.c_aop),
    .lop_i   (io.c_lop),
    .bop_i   (io.c_bop)
);
