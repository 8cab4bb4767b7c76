[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DND_PROOF -F vote.f --top tb_vote
prep -top tb_vote

[files]
../../../rtl/pkg/nd_pkg.sv
../../../rtl/lib/nd_secded_pkg.sv
../../../rtl/pkg/nd_commit_if.sv
../../../rtl/pkg/nd_vote_if.sv
../../../rtl/lib/nd_tmr_reg.sv
../../../rtl/irq/nd_irq_pkg.sv
../../../rtl/mpu/nd_mpu_pkg.sv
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
../../../rtl/vote/nd_vote.sv
../../../rtl/vote/nd_ophold.sv
../core/nd_fault_log_free.sv
tb_vote.sv
vote.f
