// Binds the operand checker into every nd_operands.
bind nd_operands nd_operands_checker #(
    .NumOperands(NumOperands),
    .NumLate    (NumLate),
    .NumEarly   (NumEarly),
    .IdxW       (nd_pkg::RegAddrW)
) u_operands_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .e1_valid   (e1_valid_i),
    .use_e1     (opnd_use),
    .idx_e1     (opnd_idx),
    .late_valid (late_valid),
    .late_idx   (late_idx),
    .late_first (late_first),
    .early_first(early_first),
    .early_hit  (early_hit)
);
