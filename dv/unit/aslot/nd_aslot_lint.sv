// Flat-port wrapper that lets lint see nd_aslot with driven interface signals.
module nd_aslot_lint
  import nd_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             e1_live,
    input  logic             e1_valid,
    input  aop_t             e1_op,
    input  logic [ Xlen-1:0] e1_a,
    input  logic [ Xlen-1:0] e1_b,
    input  logic [ Xlen-1:0] e1_c,
    input  logic [ AccW-1:0] e1_acc,
    input  logic             en_e2,
    input  logic             en_e3,
    input  logic             en_e4,
    input  logic             en_c,
    output logic [ AccW-1:0] res_e2,
    output logic [ AccW-1:0] res_e3,
    output logic [ AccW-1:0] res_e4,
    output logic [ AccW-1:0] res_c,
    output logic             rdy_e2,
    output logic             rdy_e3,
    output logic             rdy_e4,
    output logic [FlagW-1:0] flags_c
);

  nd_aslot_if slot_if ();

  assign slot_if.e1_live = e1_live;
  assign slot_if.e1_valid = e1_valid;
  assign slot_if.e1_op = e1_op;
  assign slot_if.e1_a = e1_a;
  assign slot_if.e1_b = e1_b;
  assign slot_if.e1_c = e1_c;
  assign slot_if.e1_acc = e1_acc;
  assign slot_if.en_e2 = en_e2;
  assign slot_if.en_e3 = en_e3;
  assign slot_if.en_e4 = en_e4;
  assign slot_if.en_c = en_c;
  assign res_e2 = slot_if.res_e2;
  assign res_e3 = slot_if.res_e3;
  assign res_e4 = slot_if.res_e4;
  assign res_c = slot_if.res_c;
  assign rdy_e2 = slot_if.rdy_e2;
  assign rdy_e3 = slot_if.rdy_e3;
  assign rdy_e4 = slot_if.rdy_e4;
  assign flags_c = slot_if.flags_c;

  nd_aslot u_aslot (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .io    (slot_if.slot)
  );

endmodule
