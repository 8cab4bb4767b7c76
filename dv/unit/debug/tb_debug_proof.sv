// Proof-build run of the debug testbench; the file list selects eight registers.
module tb_debug_proof;

  tb_debug u_tb ();

endmodule
