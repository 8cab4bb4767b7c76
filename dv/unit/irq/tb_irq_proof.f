+define+ND_PROOF
-F tb.f
tb_irq_proof.sv
