// Invariants of the commit unit, bound into nd_commit.
module nd_commit_checker
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic hold_i,
    input logic commit_i,
    input logic trap_i,
    input logic boundary_i,  // trap after a voted bundle, C empty
    input logic ext_go_i,
    input logic redirect_i,
    input logic machine_check_i,
    input logic run_i,
    input logic halted_i,
    input logic stopped_i,
    input logic halt_i,  // debug halt taken
    input logic step_i,
    input logic resume_i,
    input nd_pkg::halt_reason_e reason_i,
    input logic csr_write_i,  // CSR write at commit or from the debug port
    input logic [DepthW-1:0] depth_i,
    input logic [TrfEntries-1:0] trf_live_i,
    input logic [TrfEntries-1:0] trf_free_i,
    input logic r0_unchecked_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // DECISIONS
  a_commit_xor_trap :
  assert property (!(commit_i && trap_i))
  else $error("bundle committed and trapped in one cycle");

  a_decide_valid :
  assert property ((commit_i || trap_i) |-> valid_i || boundary_i)
  else $error("decision without a bundle at C");

  a_commit_not_held :
  assert property (commit_i |-> !hold_i)
  else $error("held bundle committed");

  a_ext_go_clean :
  assert property (ext_go_i |-> !trap_i)
  else $error("external access released for a trapping bundle");

  a_trap_redirects :
  assert property (trap_i |-> redirect_i)
  else $error("trap without redirect");

  a_redirect_decided :
  assert property (redirect_i |-> (commit_i || trap_i || halt_i || stopped_i))
  else $error("redirect without a decision");

  // TRAP DEPTH
  a_depth_entry :
  assert property (trap_i |=> depth_i == ($past(
      depth_i
  ) == DepthW'(MaxDepth) ? DepthW'(MaxDepth) : $past(
      depth_i
  ) + DepthW'(1)))
  else $error("trap depth not raised by a trap");

  // TRF AND UNCHECKED BITS
  a_free_live :
  assert property ((trf_free_i & ~trf_live_i) == '0)
  else $error("TRF entry freed while not live");

  a_r0_checked :
  assert property (!r0_unchecked_i)
  else $error("unchecked bit set for r0");

  // MACHINE CHECK AND RUN
  a_mcheck_sticky :
  assert property (machine_check_i |=> machine_check_i)
  else $error("machine_check dropped before reset");

  a_run_halted :
  assert property (halted_i |-> !run_i && stopped_i)
  else $error("halted while the core runs");

  a_run_stopped :
  assert property (run_i != stopped_i)
  else $error("run and stopped disagree");

  // DEBUG HALT
  a_halt_no_commit :
  assert property (halt_i |-> !commit_i && !trap_i && !ext_go_i)
  else $error("debug halt committed, trapped or released its bundle");

  a_halt_stops :
  assert property (halt_i |=> stopped_i)
  else $error("debug halt did not stop the core");

  a_stopped_empty :
  assert property (stopped_i |-> !valid_i && !commit_i && !trap_i)
  else $error("bundle at C while the core is stopped");

  a_halted_empty :
  assert property (halted_i |-> !valid_i && !$past(commit_i))
  else $error("bundle at C or W while the core is halted");

  a_stopped_csr :
  assert property (csr_write_i && stopped_i |-> !commit_i)
  else $error("debug CSR write with a bundle at C");

  // STEP
  // Between STEP and the next halt exactly one bundle commits or one trap is
  // entered, and a step halt follows exactly one.
  logic       stepping_q;
  logic [1:0] events_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stepping_q <= 1'b0;
      events_q   <= '0;
    end else if (stopped_i && (step_i || resume_i)) begin
      stepping_q <= step_i;
      events_q   <= '0;
    end else if (stepping_q) begin
      if ((commit_i || trap_i) && events_q != 2'd3) events_q <= events_q + 2'd1;
      if (halt_i) stepping_q <= 1'b0;
    end
  end

  a_step_one_event :
  assert property (stepping_q |-> events_q <= 2'd1)
  else $error("a step ran more than one event");

  a_step_reason :
  assert property (stepping_q && halt_i |=> reason_i != nd_pkg::HaltStep || events_q == 2'd1)
  else $error("step halt without exactly one event");

endmodule
