// Attaches the owner and fairness checker to every nd_tcm_mux.
bind nd_tcm_mux nd_tcm_mux_checker #(
    .Outstanding(Outstanding)
) u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axi_req        (axi.req),
    .axi_gnt        (axi.gnt),
    .axi_rsp_valid  (axi.rsp_valid),
    .debug_req      (debug.req),
    .debug_gnt      (debug.gnt),
    .debug_rsp_valid(debug.rsp_valid),
    .tcm_req        (tcm.req),
    .tcm_gnt        (tcm.gnt),
    .tcm_rsp_valid  (tcm.rsp_valid),
    .pick_debug     (pick_debug),
    .count_q        (count_q)
);
