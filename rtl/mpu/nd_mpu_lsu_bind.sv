// Binds the MPU access-fault checker into every nd_lsu.
bind nd_lsu nd_mpu_lsu_checker u_mpu_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .v_e2_i     (v_e2_i),
    .en_e3_i    (en_e3_i),
    .flush_i    (flush_i),
    .e2_denied_i(e2_denied),
    .e2_addr_i  (e2_q.addr),
    .e3_exc_i   (e3_q.exc),
    .c_ext_i    (c_ext_o),
    .c_exc_i    (c_q.exc)
);
