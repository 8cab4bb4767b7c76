+define+ND_PROOF
-F ../../../rtl/nd_top.f
../../bfm/nd_apb_bfm.sv
../../bfm/nd_irq_bfm.sv
tb_csr_proof.sv
