// Binds the top-level cover points into nd_top.
bind nd_top tb_cover_top u_cover_top (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_bvalid_i(s_axi_bvalid),
    .s_bready_i(s_axi_bready),
    .s_bresp_i(s_axi_bresp),
    .s_rvalid_i(s_axi_rvalid),
    .s_rready_i(s_axi_rready),
    .s_rresp_i(s_axi_rresp),
    .m_bvalid_i(m_axi_bvalid),
    .m_bready_i(m_axi_bready),
    .m_bresp_i(m_axi_bresp),
    .m_rvalid_i(m_axi_rvalid),
    .m_rready_i(m_axi_rready),
    .m_rresp_i(m_axi_rresp),
    .fix_fetch_i(fetch_ecc_fix),
    .fix_dtcm_i(u_mem.fix_count != '0),
    .fix_ptr_i(u_mem.ptr_fix),
    .fix_reg_i(u_core.u_operands.reg_fixed),
    .fix_acc_i(u_core.u_operands.acc_fixed),
    .mpu_enable_i(mpu_cfg.enable),
    .supervisor_i(supervisor),
    .fetch_i(u_fetch.f2_valid_q),
    .fetch_hit_i(u_fetch.u_mpu_check.hit != '0),
    .data_i({
      u_mem.g_lslot[1].u_lsu.v_e2_i && (u_mem.g_lslot[1].u_lsu.e2_q.is_ld
          || u_mem.g_lslot[1].u_lsu.e2_q.is_st) && !u_mem.g_lslot[1].u_lsu.e2_q.exc.valid,
      u_mem.g_lslot[0].u_lsu.v_e2_i && (u_mem.g_lslot[0].u_lsu.e2_q.is_ld
          || u_mem.g_lslot[0].u_lsu.e2_q.is_st) && !u_mem.g_lslot[0].u_lsu.e2_q.exc.valid
    }),
    .data_hit_i({
      u_mem.g_lslot[1].u_lsu.u_mpu_check.hit != '0, u_mem.g_lslot[0].u_lsu.u_mpu_check.hit != '0
    }),
    .vote_issue_i(u_core.u_commit.u_vote.issue),
    .vote_slots_i(u_core.u_commit.u_vote.pairs_q.slots[u_core.u_commit.u_vote.issue_pair]),
    .fma_busy_i({
      1'b0,
      u_core.g_aslot[2].u_aslot.g_fma.u_fma.valid_e2 || u_core.g_aslot[2].u_aslot.g_fma.u_fma.valid_e3,
      u_core.g_aslot[1].u_aslot.g_fma.u_fma.valid_e2 || u_core.g_aslot[1].u_aslot.g_fma.u_fma.valid_e3,
      u_core.g_aslot[0].u_aslot.g_fma.u_fma.valid_e2 || u_core.g_aslot[0].u_aslot.g_fma.u_fma.valid_e3
    })
);
