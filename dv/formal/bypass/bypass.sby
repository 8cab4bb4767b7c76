[tasks]
bypass ci
bypass_full full
bypass_reg reg
bypass_cover cov

[options]
ci: mode bmc
ci: depth 12
full: mode bmc
full: depth 14
reg: mode bmc
reg: depth 10
cov: mode cover
cov: depth 14

[engines]
ci: smtbmc bitwuzla
full: smtbmc bitwuzla
# A test bug fails the writer check at E1 before the check after W, so the
# solver carries on past a failure and shows every check that it breaks.
reg: smtbmc --keep-going bitwuzla
cov: smtbmc yices

[script]
# The free slot results are undriven nets that the reader ties to x. They
# are made free before prep, because its optimizer would otherwise copy the
# x into every net of the path, and each copy would become a free value of
# its own.
ci: read_slang -DND_PROOF -DND_CHECK_BYPASS -F bypass.f --top tb_core
full: read_slang -DND_PROOF -DND_CHECK_BYPASS -F bypass.f --top tb_core
reg: read_slang -DND_PROOF -DND_CHECK_BYPASS -DND_CHECK_BYPASS_W -F bypass.f --top tb_core
cov: read_slang -DND_PROOF -DND_CHECK_BYPASS -DND_CHECK_BYPASS_W -F bypass.f --top tb_core
setundef -undriven -anyseq
prep -top tb_core

[files]
../../../rtl/pkg/nd_pkg.sv
../../../rtl/lib/nd_secded_pkg.sv
../../../rtl/pkg/nd_fetch_if.sv
../../../rtl/pkg/nd_aslot_if.sv
../../../rtl/pkg/nd_lsu_if.sv
../../../rtl/pkg/nd_commit_if.sv
../../../rtl/pkg/nd_vote_if.sv
../../../rtl/pkg/nd_debug_if.sv
../../../rtl/pkg/nd_tcm_if.sv
../../../rtl/pkg/nd_ext_if.sv
../../../rtl/lib/nd_ram_sp.sv
../../../rtl/lib/nd_secded_enc.sv
../../../rtl/lib/nd_secded_dec.sv
../../../rtl/lib/nd_sync.sv
../../../rtl/lib/nd_clock_gate.sv
../../../rtl/lib/nd_tmr_reg.sv
../../../rtl/irq/nd_irq_pkg.sv
../../../rtl/irq/nd_irq.sv
../../../rtl/mpu/nd_mpu_pkg.sv
../../../rtl/mpu/nd_mpu_check.sv
../../../rtl/fetch/nd_itcm.sv
../../../rtl/fetch/nd_aligner.sv
../../../rtl/fetch/nd_btb.sv
../../../rtl/fetch/nd_hwloop.sv
../../../rtl/fetch/nd_fetch.sv
../../../rtl/aslot/nd_aslot_pkg.sv
../../../rtl/vote/nd_vote_pkg.sv
../../../rtl/vote/nd_bucket.sv
../../../rtl/vote/nd_vote_seq.sv
../../../rtl/vote/nd_gen_vote.sv
../../../rtl/vote/nd_fault_read.sv
../../../rtl/vote/nd_vote.sv
../../../rtl/vote/nd_ophold.sv
../../../rtl/commit/nd_commit_pkg.sv
../../../rtl/commit/nd_fdc.sv
../../../rtl/commit/nd_trf.sv
../../../rtl/commit/nd_unchecked.sv
../../../rtl/commit/nd_csr.sv
../../../rtl/commit/nd_except.sv
../../../rtl/commit/nd_commit.sv
../../../rtl/issue/nd_core_pkg.sv
../../../rtl/issue/nd_decode.sv
../../../rtl/issue/nd_issue.sv
../../../rtl/issue/nd_scoreboard.sv
../../../rtl/issue/nd_replay.sv
../../../rtl/issue/nd_regfile.sv
../../../rtl/issue/nd_accfile.sv
../../../rtl/issue/nd_bypass.sv
../../../rtl/issue/nd_dup_fwd.sv
../../../rtl/issue/nd_bslot.sv
../../../rtl/issue/nd_dbg_state.sv
../../../rtl/issue/nd_core.sv
../../../rtl/issue/nd_bypass_checker.sv
../../../rtl/issue/nd_bypass_bind.sv
nd_aslot_staged.sv
../../../rtl/issue/nd_operands.sv
../core/nd_fault_log_free.sv
tb_bypass_gen.sv
../core/nd_mpu_free.sv
../core/tb_core.sv
bypass.f
