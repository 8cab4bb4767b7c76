// Binds the commit-unit checker into every nd_commit.
bind nd_commit nd_commit_checker u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (io.c_valid),
    .hold_i         (io.c_hold),
    .commit_i       (commit),
    .trap_i         (trap),
    .boundary_i     (boundary),
    .ext_go_i       (io.c_ext_go),
    .redirect_i     (io.redirect),
    .machine_check_i(io.machine_check),
    .run_i          (io.run),
    .halted_i       (io.halted),
    .depth_i        (depth),
    .trf_live_i     (trf_live),
    .trf_free_i     (trf_free),
    .r0_unchecked_i (reg_unchecked[0])
);
