// Attaches the FMA checker to every FMA.
// The checker reads the rounded result and flags ahead of the output nets,
// because the testbench forces faults on those nets.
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
    .result(result_e4),
    .flags (flags_e4)
);
