// Binds the FMA cover points into every nd_fma.
bind nd_fma tb_cover_fma #(
    .ExpW (ExpW),
    .FracW(FracW)
) u_cover_fma (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_e3_i(valid_e3),
    .en_e4_i   (en_e4),
    .rounding_i(rounding_e4),
    .result_i  (result_e4),
    .flags_i   (flags_e4)
);
