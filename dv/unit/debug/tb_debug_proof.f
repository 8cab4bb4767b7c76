+define+ND_PROOF
-F tb.f
tb_debug_proof.sv
