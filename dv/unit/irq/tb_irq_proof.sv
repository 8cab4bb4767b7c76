// Proof-build run of the interrupt testbench; the file list selects the 8-bit package.
module tb_irq_proof;

  tb_irq u_tb ();

endmodule
