// Interrupt rules at the trap boundary, bound into nd_except.
module nd_irq_trap_checker
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic irq_req_i,
    input logic irq_ack_i,
    input logic mc_hit_i,
    input logic voting_i,  // a mismatch at C, or its bundle is voted
    input logic halt_i,  // debug halt of the bundle at C
    input logic ext_started_i,
    input logic ext_go_i,
    input logic commit_i,
    input logic trap_i,
    input cause_e cause_i,
    input logic irq_enable_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // INTERRUPT TRAPS
  a_ack_is_interrupt :
  assert property (irq_ack_i |-> trap_i && cause_i == CauseInterrupt && irq_req_i)
  else $error("interrupt acknowledged without an interrupt trap");

  a_request_taken :
  assert property (valid_i && irq_req_i && !mc_hit_i && !ext_started_i && !voting_i && !halt_i
                   |-> trap_i && !commit_i && !ext_go_i)
  else $error("bundle at C ignored an interrupt request");

  a_started_not_taken :
  assert property (ext_started_i |-> !irq_ack_i)
  else $error("interrupt taken by a bundle whose access has started");

  a_machine_check_first :
  assert property (mc_hit_i |-> !irq_ack_i)
  else $error("interrupt taken over a machine check");

  a_entry_masks :
  assert property (irq_ack_i |=> !irq_enable_i)
  else $error("interrupt entry left interrupts enabled");

endmodule
