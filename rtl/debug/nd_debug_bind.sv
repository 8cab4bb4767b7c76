// Attaches the APB, command and soft reset checker to nd_debug.
bind nd_debug nd_debug_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .halted(dbg.halted),
    .halt_req(dbg.halt_req),
    .resume(dbg.resume),
    .step(dbg.step),
    .dpc_we(dbg.dpc_we),
    .halt_cmd_q(halt_cmd_q),
    .halt_keep_q(halt_keep_q),
    .soft_pending(soft_pending),
    .state_req(dbg.state_req),
    .state_done(dbg.state_done),
    .state_fields({dbg.state_we, dbg.state_space, dbg.state_idx, dbg.state_wdata}),
    .ground_req(dbg.ground_req),
    .ground_done(dbg.ground_done),
    .ground_fields({dbg.ground_set, dbg.ground_op}),
    .fault_sel(dbg.fault_sel),
    .tcm_req({dtcm.req, itcm.req}),
    .tcm_gnt({dtcm.gnt, itcm.gnt}),
    .tcm_rsp_valid({dtcm.rsp_valid, itcm.rsp_valid}),
    .tcm_fields({
      {dtcm.we, dtcm.addr, dtcm.wdata, dtcm.strb}, {itcm.we, itcm.addr, itcm.wdata, itcm.strb}
    }),
    .sb_empty_i(sb_empty_i),
    .ext_idle_i(ext_idle_i),
    .soft_rst_no(soft_rst_no)
);
