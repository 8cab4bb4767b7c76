// Invariants of the commit unit, bound into nd_commit.
module nd_commit_checker
  import nd_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  valid_i,
    input logic                  hold_i,
    input logic                  commit_i,
    input logic                  trap_i,
    input logic                  boundary_i,  // trap after a voted bundle, C empty
    input logic                  ext_go_i,
    input logic                  redirect_i,
    input logic                  machine_check_i,
    input logic                  run_i,
    input logic                  halted_i,
    input logic [    DepthW-1:0] depth_i,
    input logic [TrfEntries-1:0] trf_live_i,
    input logic [TrfEntries-1:0] trf_free_i,
    input logic                  r0_unchecked_i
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
  assert property (redirect_i |-> (commit_i || trap_i))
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
  assert property (run_i != halted_i)
  else $error("run and halted disagree");

endmodule
