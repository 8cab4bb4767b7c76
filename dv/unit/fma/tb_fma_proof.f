+define+ND_PROOF
-F tb.f
tb_fma_proof.sv
