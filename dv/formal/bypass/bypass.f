nd_pkg.sv
nd_secded_pkg.sv
nd_fetch_if.sv
nd_aslot_if.sv
nd_lsu_if.sv
nd_commit_if.sv
nd_vote_if.sv
nd_debug_if.sv
nd_tcm_if.sv
nd_ext_if.sv
nd_ram_sp.sv
nd_secded_enc.sv
nd_secded_dec.sv
nd_sync.sv
nd_clock_gate.sv
nd_tmr_reg.sv
nd_irq_pkg.sv
nd_irq.sv
nd_mpu_pkg.sv
nd_mpu_check.sv
nd_itcm.sv
nd_aligner.sv
nd_btb.sv
nd_hwloop.sv
nd_fetch.sv
nd_aslot_pkg.sv
nd_vote_pkg.sv
nd_bucket.sv
nd_vote_seq.sv
nd_gen_vote.sv
nd_fault_read.sv
nd_vote.sv
nd_ophold.sv
nd_commit_pkg.sv
nd_fdc.sv
nd_trf.sv
nd_unchecked.sv
nd_csr.sv
nd_except.sv
nd_commit.sv
nd_core_pkg.sv
nd_decode.sv
nd_issue.sv
nd_scoreboard.sv
nd_replay.sv
nd_regfile.sv
nd_accfile.sv
nd_bypass.sv
nd_dup_fwd.sv
nd_bslot.sv
nd_dbg_state.sv
nd_core.sv
nd_aslot_staged.sv
nd_operands.sv
nd_fault_log_free.sv
nd_mpu_free.sv
nd_bypass_checker.sv
nd_bypass_bind.sv
tb_core.sv
tb_bypass_gen.sv
