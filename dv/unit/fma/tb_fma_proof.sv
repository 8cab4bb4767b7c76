// The nd_fma unit testbench in the proof build, on the 1-4-3 format.
module tb_fma_proof;
  tb_fma u_tb ();
endmodule
