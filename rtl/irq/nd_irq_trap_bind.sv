// Binds the interrupt boundary checker into every nd_except.
bind nd_except nd_irq_trap_checker u_irq_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .irq_req_i    (irq_req_i),
    .irq_ack_i    (irq_ack_o),
    .mc_hit_i     (mc_hit),
    .voting_i     (any_mismatch || vote_hold_i || vote_phase_i),
    .halt_i       (c_halt),
    .ext_started_i(ext_started_q),
    .ext_go_i     (ext_go_o),
    .commit_i     (commit_o),
    .trap_i       (trap_o),
    .cause_i      (cause),
    .irq_enable_i (irq_en_q)
);
