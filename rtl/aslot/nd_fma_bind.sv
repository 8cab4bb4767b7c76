// Attaches the FMA checker to every FMA.
bind nd_fma nd_fma_checker #(
    .ExpW (ExpW),
    .FracW(FracW)
) u_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .valid (valid),
    .en_e2 (en_e2),
    .en_e3 (en_e3),
    .en_e4 (en_e4),
    .result(result_e4),  // ahead of the forced output nets
    .flags (flags_e4)
);
