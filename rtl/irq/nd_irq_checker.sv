// Invariants of the interrupt controller, bound into nd_irq.
module nd_irq_checker
  import nd_pkg::*;
  import nd_irq_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [   NumIrq-1:0]              pending_i,
    input logic [   NumIrq-1:0]              enable_i,
    input logic [   NumIrq-1:0][  PrioW-1:0] prio_i,
    input logic                              best_valid_i,
    input logic [    PrioW-1:0]              best_prio_i,
    input logic [  IrqIdxW-1:0]              best_src_i,
    input logic [    PrioW-1:0]              level_i,
    input logic [NumLevels-1:0]              act_valid_i,
    input logic [NumLevels-1:0][IrqIdxW-1:0] act_src_i,
    input logic                              irq_enable_i,
    input logic                              trap_i,
    input logic                              req_i,
    input logic                              ack_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // REFERENCE WINNER
  // A flat scan of all 64 sources, two cycles before the registered winner.
  logic               best_ref_valid;
  logic [  PrioW-1:0] best_ref_prio;
  logic [IrqIdxW-1:0] best_ref_src;

  always_comb begin
    best_ref_valid = 1'b0;
    best_ref_prio  = '0;
    best_ref_src   = '0;
    for (int n = NumIrq - 1; n >= 0; n--) begin
      if (pending_i[n] && enable_i[n] && prio_i[n] != '0 && prio_i[n] >= best_ref_prio) begin
        best_ref_valid = 1'b1;
        best_ref_prio  = prio_i[n];
        best_ref_src   = IrqIdxW'(n);
      end
    end
  end

  logic       track_q;  // two cycles out of reset, so $past is meaningful
  logic [1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != 2'd3) begin
      age_q <= age_q + 2'd1;
    end
  end

  assign track_q = age_q == 2'd3;

  a_tree_winner :
  assert property (track_q |-> best_valid_i == $past(
      best_ref_valid, 2
  ) && (!best_valid_i || (best_prio_i == $past(
      best_ref_prio, 2
  ) && best_src_i == $past(
      best_ref_src, 2
  ))))
  else $error("priority tree winner differs from a flat scan two cycles earlier");

  // REQUEST AND ACKNOWLEDGE
  a_req_masked :
  assert property (req_i |-> irq_enable_i && best_valid_i && best_prio_i > level_i)
  else $error("interrupt requested while masked");

  a_ack_requested :
  assert property (ack_i |-> req_i && trap_i)
  else $error("interrupt acknowledged without a request or a trap");

  a_ack_raises_level :
  assert property (ack_i |=> level_i == $past(
      best_prio_i
  ) && act_valid_i[$past(
      best_prio_i
  )] && act_src_i[$past(
      best_prio_i
  )] == $past(
      best_src_i
  ))
  else $error("interrupt entry did not raise the level to the source's priority");

  a_level_zero_inactive :
  assert property (!act_valid_i[0])
  else $error("a source is active at level 0");

endmodule
