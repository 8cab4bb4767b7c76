// Operands into one arithmetic slot at E1 and its staged results back out.
interface nd_aslot_if;
  import nd_pkg::*;

  // E1 OPERANDS, AFTER THE BYPASS
  logic             e1_live;  // a syllable sits in E1, held or not, for the lanes only
  logic             e1_valid;  // it leaves E1 in this cycle
  aop_t             e1_op;
  logic [ Xlen-1:0] e1_a;
  logic [ Xlen-1:0] e1_b;  // immediate already substituted when use_imm is set
  logic [ Xlen-1:0] e1_c;
  logic [ AccW-1:0] e1_acc;

  // STAGE REGISTER LOADS
  logic             en_e2;
  logic             en_e3;
  logic             en_e4;
  logic             en_c;

  // STAGED RESULTS
  logic [ AccW-1:0] res_e2;
  logic [ AccW-1:0] res_e3;
  logic [ AccW-1:0] res_e4;
  logic [ AccW-1:0] res_c;
  logic             rdy_e2;  // the value in the stage register is final
  logic             rdy_e3;
  logic             rdy_e4;
  logic [FlagW-1:0] flags_c;
  logic [ AccW-1:0] res_c_next;  // entering C, for the vote
  logic [FlagW-1:0] flags_c_next;

  modport slot(
      input e1_live,
      input e1_valid,
      input e1_op,
      input e1_a,
      input e1_b,
      input e1_c,
      input e1_acc,
      input en_e2,
      input en_e3,
      input en_e4,
      input en_c,
      output res_e2,
      output res_e3,
      output res_e4,
      output res_c,
      output rdy_e2,
      output rdy_e3,
      output rdy_e4,
      output flags_c,
      output res_c_next,
      output flags_c_next
  );

  modport core(
      output e1_live,
      output e1_valid,
      output e1_op,
      output e1_a,
      output e1_b,
      output e1_c,
      output e1_acc,
      output en_e2,
      output en_e3,
      output en_e4,
      output en_c,
      input res_e2,
      input res_e3,
      input res_e4,
      input res_c,
      input rdy_e2,
      input rdy_e3,
      input rdy_e4,
      input flags_c,
      input res_c_next,
      input flags_c_next
  );

endinterface
