// Proof-build run of the slot testbench; the file list selects the 8-bit package.
module tb_aslot_proof;

  tb_aslot u_tb ();

endmodule
