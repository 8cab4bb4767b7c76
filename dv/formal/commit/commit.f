nd_pkg.sv
nd_secded_pkg.sv
nd_commit_if.sv
nd_vote_if.sv
nd_tmr_reg.sv
nd_irq_pkg.sv
nd_mpu_pkg.sv
nd_core_pkg.sv
nd_commit_pkg.sv
nd_fdc.sv
nd_trf.sv
nd_unchecked.sv
nd_csr.sv
nd_except.sv
nd_commit.sv
nd_vote_pkg.sv
nd_bucket.sv
nd_vote_seq.sv
nd_gen_vote.sv
nd_fault_read.sv
nd_vote.sv
nd_ophold.sv
nd_fault_log_free.sv
tb_commit.sv
