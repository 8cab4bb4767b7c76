[tasks]
vote vote_check prv
vote_cover vote_check cov
reads reads_check prv
reads_cover reads_check cov

[options]
vote: depth 14
prv: mode prove
reads: depth 5
cov: mode cover
vote_cover: depth 16
reads_cover: depth 8

[engines]
prv: smtbmc bitwuzla
cov: smtbmc yices

[script]
vote_check: read_slang -DND_PROOF -DND_CHECK_VOTE -F commit.f --top tb_commit
reads_check: read_slang -DND_PROOF -DND_CHECK_READS -F commit.f --top tb_commit
prep -top tb_commit

[files]
../../../rtl/pkg/nd_pkg.sv
../../../rtl/lib/nd_secded_pkg.sv
../../../rtl/pkg/nd_commit_if.sv
../../../rtl/pkg/nd_vote_if.sv
../../../rtl/lib/nd_tmr_reg.sv
../../../rtl/irq/nd_irq_pkg.sv
../../../rtl/mpu/nd_mpu_pkg.sv
../../../rtl/issue/nd_core_pkg.sv
../../../rtl/commit/nd_commit_pkg.sv
../../../rtl/commit/nd_fdc.sv
../../../rtl/commit/nd_trf.sv
../../../rtl/commit/nd_unchecked.sv
../../../rtl/commit/nd_csr.sv
../../../rtl/commit/nd_except.sv
../../../rtl/commit/nd_commit.sv
../../../rtl/vote/nd_vote_pkg.sv
../../../rtl/vote/nd_bucket.sv
../../../rtl/vote/nd_vote_seq.sv
../../../rtl/vote/nd_gen_vote.sv
../../../rtl/vote/nd_fault_read.sv
../../../rtl/vote/nd_vote.sv
../../../rtl/vote/nd_ophold.sv
../core/nd_fault_log_free.sv
tb_commit.sv
commit.f
