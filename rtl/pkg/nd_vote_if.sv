// Third executions, operand hold and replay control between the voting unit and the core.
interface nd_vote_if;
  import nd_pkg::*;

  // THIRD EXECUTION AT E1
  logic [NumAslots-1:0] issue_slots;  // slot executes the vote operation
  aop_t issue_op;
  logic [Xlen-1:0] issue_a;
  logic [Xlen-1:0] issue_b;
  logic [Xlen-1:0] issue_c;
  logic [AccW-1:0] issue_acc;

  // OPERANDS HELD WITH EACH SLOT'S SYLLABLE AT C
  logic [NumAslots-1:0][Xlen-1:0] hold_a;
  logic [NumAslots-1:0][Xlen-1:0] hold_b;
  logic [NumAslots-1:0][Xlen-1:0] hold_c;
  logic [NumAslots-1:0][AccW-1:0] hold_acc;

  // SLOT RESULTS ENTERING C
  logic [NumAslots-1:0][AccW-1:0] res_next;
  logic [NumAslots-1:0][FlagW-1:0] flags_next;

  // PIPELINE CONTROL
  logic active;  // slots advance, R to E4 are discarded
  logic freeze;  // fetch issues nothing
  logic replay;  // D may take a bundle from the replay buffer
  logic rewind;  // replay restarts after the bundle at C
  logic rewind_k;  // replay restarts at the bundle at C, which is dropped
  logic replay_empty;  // no discarded bundle is left to issue
  logic trap_req;  // interrupt or debug halt request
  cause_e trap_req_cause;
  logic fault_event;

  modport vote(
      output issue_slots,
      output issue_op,
      output issue_a,
      output issue_b,
      output issue_c,
      output issue_acc,
      input hold_a,
      input hold_b,
      input hold_c,
      input hold_acc,
      input res_next,
      input flags_next,
      output active,
      output freeze,
      output replay,
      output rewind,
      output rewind_k,
      input replay_empty,
      input trap_req,
      input trap_req_cause,
      output fault_event
  );

  modport core(
      input issue_slots,
      input issue_op,
      input issue_a,
      input issue_b,
      input issue_c,
      input issue_acc,
      output hold_a,
      output hold_b,
      output hold_c,
      output hold_acc,
      output res_next,
      output flags_next,
      input active,
      input freeze,
      input replay,
      input rewind,
      input rewind_k,
      output replay_empty,
      output trap_req,
      output trap_req_cause,
      input fault_event
  );

endinterface
