// Binds the MPU register checker into every nd_mpu.
bind nd_mpu nd_mpu_checker u_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .csr_we_i  (csr_we_i),
    .csr_addr_i(csr_addr_i),
    .cfg_i     (cfg_q)
);
