+define+ND_PROOF
-F tb.f
tb_aslot_proof.sv
