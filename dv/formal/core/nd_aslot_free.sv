// Arithmetic slot for the core proofs, whose staged results the solver picks freely.
module nd_aslot
  import nd_pkg::*;
#(
    parameter bit HasFma = 1'b1
) (
    input logic            clk_i,
    input logic            rst_ni,
          nd_aslot_if.slot io
);

  // Left undriven on purpose: the formal flow turns undriven nets into free inputs.
  logic [AccW-1:0] free_e2;
  logic [AccW-1:0] free_e3;
  logic [AccW-1:0] free_e4;
  logic [AccW-1:0] free_c;
  logic [AccW-1:0] free_c_next;
  logic [FlagW-1:0] free_flags_c;
  logic [FlagW-1:0] free_flags_c_next;
  logic [2:0] free_rdy;

  assign io.res_e2 = free_e2;
  assign io.res_e3 = free_e3;
  assign io.res_e4 = free_e4;
  assign io.res_c = free_c;
  assign io.res_c_next = free_c_next;
  assign io.flags_c = free_flags_c;
  assign io.flags_c_next = free_flags_c_next;
  assign io.rdy_e2 = free_rdy[0];
  assign io.rdy_e3 = free_rdy[1];
  assign io.rdy_e4 = free_rdy[2];

  logic unused_ports;
  assign unused_ports = ^{clk_i, rst_ni, HasFma, io.e1_live, io.e1_valid, io.e1_op, io.e1_a, io.e1_b,
                          io.e1_c, io.e1_acc, io.en_e2, io.en_e3, io.en_e4, io.en_c};

endmodule
