// Binds the interrupt-controller checker into every nd_irq.
bind nd_irq nd_irq_checker u_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pending_i   (pending),
    .enable_i    (enable_q),
    .prio_i      (prio_q),
    .best_valid_i(best_valid_q),
    .best_prio_i (best_prio_q),
    .best_src_i  (best_src_q),
    .level_i     (level_q),
    .act_valid_i (act_valid_q),
    .act_src_i   (act_src_q),
    .irq_enable_i(irq_enable_i),
    .trap_i      (trap_i),
    .req_i       (req_o),
    .ack_i       (ack_i)
);
