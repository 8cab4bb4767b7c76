// Assertions on the pipeline control of nd_core, bound into it.
module nd_core_checker
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          r_valid,
    input logic                          e1_valid,
    input logic                          e2_valid,
    input logic                          e3_valid,
    input logic                          e4_valid,
    input logic                          c_valid,
    input logic                          w_valid,
    input bundle_t                       e1_bundle,
    input bundle_t                       e2_bundle,
    input bundle_t                       e3_bundle,
    input bundle_t                       e4_bundle,
    input bundle_t                       c_bundle,
    input logic                          hold_c,
    input logic                          hold_e1,
    input logic                          flush_young,
    input logic                          e1_redirect,
    input logic                          issue,
    input logic                          commit_now,
    input logic                          c_commit,
    input logic                          c_trap,
    input logic                          c_halt,
    input logic                          core_run,
    input logic                          commit_redirect,
    input logic          [      PcW-1:0] commit_redirect_pc,
    input logic                          stall_c,
    input logic                          fetch_valid,
    input logic                          fetch_redirect,
    input logic          [ ReplayIdxW:0] replay_count,
    input logic          [ ReplayIdxW:0] replay_waiting,
    input logic                          replaying,
    input logic                          replay_side,
    input logic                          d_valid,
    input logic                          replay_full,
    input logic                          vote_active,
    input logic                          vote_freeze,
    input logic                          vote_rewind_k,
    input logic                          fetch_ready,
    input replay_entry_t                 replay_oldest,
    input logic          [NumAslots-1:0] rdy_e2,
    input logic          [NumAslots-1:0] rdy_e3,
    input logic          [NumAslots-1:0] rdy_e4,
    input logic                          halted,
    input logic                          state_access,        // debug access to a file or a CSR
    input logic                          state_reg_we,
    input logic                          state_acc_we,
    input logic                          pipe_reg_we,         // the W writes on the borrowed ports
    input logic                          pipe_acc_we
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // COMMIT HANDSHAKE
  a_commit_needs_bundle :
  assert property (c_commit |-> c_valid);
  a_commit_or_trap :
  assert property (!(c_commit && c_trap));
  a_no_commit_in_hold :
  assert property (c_commit |-> !stall_c);
  a_redirect_at_boundary :
  assert property (commit_redirect |-> (c_commit || c_trap || c_halt || !core_run));
  a_w_follows_commit :
  assert property (commit_now |=> w_valid);
  a_w_only_after_commit :
  assert property (!commit_now |=> !w_valid);

  // HOLDS
  a_hold_blocks_issue :
  assert property (hold_e1 |-> !issue);
  a_issue_needs_bundle :
  assert property (issue |-> (fetch_valid || replaying) && !fetch_redirect);
  a_replay_selected :
  assert property (replaying |-> replay_side);
  a_replay_side_idle :
  assert property (replay_side && !replaying |-> !d_valid);
  a_push_written :
  assert property (issue && !replaying |-> fetch_valid && !replay_full);
  a_e1_hold_bubble :
  assert property (hold_e1 && !hold_c |=> !e2_valid);
  a_c_hold_bubble :
  assert property (hold_c |=> !w_valid);
  a_c_held_in_place :
  assert property (hold_c && c_valid && !c_trap && !c_halt && !vote_rewind_k |=> c_valid
      && c_bundle.pc == $past(
      c_bundle.pc
  ));
  a_rewind_k_drops_c :
  assert property (vote_rewind_k |=> !c_valid);

  // FLUSHES
  a_flush_empties :
  assert property (flush_young |=> !r_valid && !e1_valid && !e2_valid && !e3_valid && !e4_valid);
  a_trap_discards_c :
  assert property (c_trap |=> !c_valid);
  a_halt_discards_c :
  assert property (c_halt |=> !c_valid && !r_valid && !e1_valid);
  a_stopped_no_issue :
  assert property (!core_run |-> !issue);
  a_mispredict_kills_r :
  assert property (e1_redirect |=> !r_valid && !e1_valid);

  // REPLAY BUFFER
  // The buffer holds exactly the bundles in R to C and those waiting for
  // their replay, and its oldest entry is the one at C.
  localparam int unsigned CountW = ReplayIdxW + 1;

  logic [CountW-1:0] in_flight;
  assign in_flight = CountW'(r_valid) + CountW'(e1_valid) + CountW'(e2_valid) + CountW'(e3_valid)
      + CountW'(e4_valid) + CountW'(c_valid);

  a_replay_count :
  assert property (replay_count == in_flight + replay_waiting);
  a_replay_waits_for_vote :
  assert property (replay_waiting != '0 |-> vote_freeze);

  // VOTING
  a_vote_no_issue :
  assert property (vote_active |-> !issue);
  a_vote_discards :
  assert property (vote_active |=> !r_valid && !e1_valid && !e2_valid && !e3_valid && !e4_valid);
  a_vote_keeps_c :
  assert property (vote_active |-> c_valid && !commit_now);
  a_freeze_holds_fetch :
  assert property (vote_freeze && replay_waiting != '0 |-> !fetch_ready);
  a_replay_oldest :
  assert property (c_valid |-> replay_oldest.pc == c_bundle.pc);

  // PROGRAM ORDER
  // Each committed bundle starts where the previous one said the next one would.
  logic [PcW-1:0] expect_pc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_pc_q <= '0;
    end else if (commit_redirect) begin
      expect_pc_q <= commit_redirect_pc;
    end else if (commit_now) begin
      expect_pc_q <= c_bundle.next_pc;
    end
  end

  a_in_order :
  assert property (commit_now |-> c_bundle.pc == expect_pc_q);

  // OPERANDS AT E1
  // The youngest producer of every register an E1 syllable reads must hold its
  // final value, which is what the interlock promises.
  function automatic logic stale_operand(logic [RegFieldW-1:0] field);
    logic [RegAddrW-1:0] target;
    logic found;
    logic stale;
    target = reg_idx(field);
    found  = 1'b0;
    stale  = 1'b0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      // verilator lint_off UNUSEDSIGNAL
      bundle_t b;
      // verilator lint_on UNUSEDSIGNAL
      logic live;
      logic [NumAslots-1:0] ready;
      unique case (stage)
        0: begin
          b = e2_bundle;
          live = e2_valid;
          ready = rdy_e2;
        end
        1: begin
          b = e3_bundle;
          live = e3_valid;
          ready = rdy_e3;
        end
        default: begin
          b = e4_bundle;
          live = e4_valid;
          ready = rdy_e4;
        end
      endcase
      if (live && !found) begin
        for (int unsigned s = 0; s < NumAslots; s++) begin
          logic writes;
          writes = b.aop[s].valid && b.aop[s].wb_owner && b.aop[s].wr_reg;
          if (writes && reg_idx(b.aop[s].dst) == target && target != '0) begin
            found = 1'b1;
            stale |= !ready[s];
          end
        end
        for (int unsigned l = 0; l < NumLslots; l++) begin
          logic [RegAddrW-1:0] low;
          logic [RegAddrW-1:0] high;
          low  = reg_idx(b.lop[l].reg_idx);
          high = reg_idx(reg_next(b.lop[l].reg_idx));
          if ((b.lop[l].wr_reg && low == target || b.lop[l].wr_pair && high == target)
              && target != '0) begin
            found = 1'b1;
            // A load that will trap keeps rdy_e4 low and its consumers are
            // discarded with it, so only the stage is checked for loads.
            stale |= (stage < 2);
          end
        end
      end
    end
    return stale;
  endfunction

  logic operand_stale;

  always_comb begin
    operand_stale = 1'b0;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (e1_bundle.aop[s].rd_src1) operand_stale |= stale_operand(e1_bundle.aop[s].src1);
      if (e1_bundle.aop[s].rd_src2) operand_stale |= stale_operand(e1_bundle.aop[s].src2);
      if (e1_bundle.aop[s].rd_src3) operand_stale |= stale_operand(e1_bundle.aop[s].src3);
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      if (e1_bundle.lop[l].rd_reg) operand_stale |= stale_operand(e1_bundle.lop[l].reg_idx);
      if (e1_bundle.lop[l].rd_pair) begin
        operand_stale |= stale_operand(reg_next(e1_bundle.lop[l].reg_idx));
      end
    end
  end

  a_operands_final :
  assert property (e1_valid && !hold_e1 |-> !operand_stale);

  // DEBUG STATE ACCESS
  // The debug unit borrows the B-slot read and write ports and the A0 accumulator ports, which
  // is safe only while no bundle is in R or W.
  a_state_only_halted :
  assert property (state_access || state_reg_we || state_acc_we |-> halted);
  a_state_pipe_empty :
  assert property (state_access || state_reg_we || state_acc_we |-> !r_valid && !w_valid);
  a_state_reg_port_free :
  assert property (state_reg_we |-> !pipe_reg_we);
  a_state_acc_port_free :
  assert property (state_acc_we |-> !pipe_acc_we);

  // COVERAGE OF THE CONTROL CASES
  c_interlock_seen :
  cover property (fetch_valid && !issue && !hold_e1 && !flush_young);
  c_mispredict_seen :
  cover property (e1_redirect);
  c_trap_seen :
  cover property (c_trap);
  c_hold_c_seen :
  cover property (hold_c && c_valid);

endmodule
