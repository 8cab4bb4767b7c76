// Formal harness of the commit unit with a free bundle at C.
module tb_commit
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              next_valid,
    input logic   [      PcW-1:0]            next_pc,
    input logic   [      PcW-1:0]            next_next_pc,
    input exc_t                              next_exc,
    input aop_t   [NumAslots-1:0]            next_aop,
    input logic   [NumAslots-1:0][ AccW-1:0] next_ares,
    input logic   [NumAslots-1:0][FlagW-1:0] next_aflags,
    input lop_t   [NumLslots-1:0]            next_lop,
    input exc_t   [NumLslots-1:0]            next_lexc,
    input gen_c_t [NumLslots-1:0]            next_gen,
    input logic   [GenValueW-1:0]            third_value,
    input bop_t                              next_bop,
    input logic   [     Xlen-1:0]            next_bsrc,
    input logic   [NumAslots-1:0][ AccW-1:0] third_res,
    input logic   [NumAslots-1:0][FlagW-1:0] third_flags,
    input logic                              async_mcheck,
    input logic                              irq_req,
    input logic   [          5:0]            irq_src,
    input logic                              replay_empty,
    input logic   [         31:0]            csr_ext_rdata,
    input logic                              ground_req,
    input logic                              ground_set,
    input logic   [GroundOpW-1:0]            ground_op
);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
  end

  nd_commit_if io ();
  nd_vote_if vote ();

  // C STAGE
  // The bundle at C stays while it is held, as the core's C register does,
  // and any bundle may follow it.
  logic c_valid_q;
  logic [PcW-1:0] c_pc_q;
  logic [PcW-1:0] c_next_pc_q;
  exc_t c_exc_q;
  aop_t [NumAslots-1:0] c_aop_q;
  logic [NumAslots-1:0][AccW-1:0] c_ares_q;
  logic [NumAslots-1:0][FlagW-1:0] c_aflags_q;
  lop_t [NumLslots-1:0] c_lop_q;
  exc_t [NumLslots-1:0] c_lexc_q;
  gen_c_t [NumLslots-1:0] c_gen_q;
  bop_t c_bop_q;
  logic [Xlen-1:0] c_bsrc_q;
  logic hold_c;

  // After a generator vote the bundle at C is dropped for its replay.
  assign hold_c = c_valid_q && !io.c_commit && !io.c_trap && !io.c_halt && !vote.rewind_k;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (!hold_c) begin
      c_valid_q <= next_valid && !io.redirect;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_c) begin
      c_pc_q      <= next_pc;
      c_next_pc_q <= next_next_pc;
      c_exc_q     <= next_exc;
      c_aop_q     <= next_aop;
      c_ares_q    <= next_ares;
      c_aflags_q  <= next_aflags;
      c_lop_q     <= next_lop;
      c_lexc_q    <= next_lexc;
      c_gen_q     <= next_gen;
      c_bop_q     <= next_bop;
      c_bsrc_q    <= next_bsrc;
    end
  end

  // Decode marks a syllable as a same-bundle member exactly when its
  // partner on slot RefFU names it back with the other mod, the same opcode
  // and the same RefReg.
  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      logic paired;
      paired = 1'b0;
      for (int unsigned p = 0; p < NumAslots; p++) begin
        if (p != s && 32'(c_aop_q[s].reffu) == p && c_aop_q[p].valid && c_aop_q[s].valid
            && c_aop_q[p].mod != c_aop_q[s].mod && 32'(c_aop_q[p].reffu) == s
            && c_aop_q[p].opcode == c_aop_q[s].opcode
            && c_aop_q[p].refreg == c_aop_q[s].refreg) begin
          paired = 1'b1;
        end
      end
      assume (c_aop_q[s].same_bundle == paired);
    end
  end

  assign io.c_valid = c_valid_q;
  assign io.c_pc = c_pc_q;
  assign io.c_fall_pc = c_next_pc_q;
  assign io.c_next_pc = c_next_pc_q;
  assign io.c_loop_cnt = '0;
  assign io.c_exc = c_exc_q;
  assign io.c_aop = c_aop_q;
  assign io.c_ares = c_ares_q;
  assign io.c_aflags = c_aflags_q;
  assign io.c_lop = c_lop_q;
  assign io.c_lexc = c_lexc_q;
  assign io.c_gen = c_gen_q;

  // Both generators give an address for every load and store at C. The
  // difference flag stands for a disagreement of the kept values.
  always_comb begin
    for (int unsigned l = 0; l < NumLslots; l++) begin
      assume (!c_gen_q[l].valid || c_lop_q[l].valid);
      assume (c_gen_q[l].diff == (c_gen_q[l].agu_value != c_gen_q[l].chk_value));
    end
  end

  // THIRD GENERATIONS
  // Any value comes back two cycles after the request.
  logic [1:0] third_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      third_q <= '0;
    end else begin
      third_q <= {third_q[0], io.third_req};
    end
  end

  assign io.third_valid = third_q[1];
  assign io.third_value = third_value;
  assign io.c_bop = c_bop_q;
  assign io.c_bsrc = c_bsrc_q;

  // No external access and no full store buffer hold C.
  assign io.c_hold = 1'b0;
  assign io.c_ext_pending = 1'b0;
  assign io.c_ext_issued = 1'b0;
  assign io.fetch_enable = 1'b1;
  assign io.ecc_fix = '0;
  assign io.bank_stall = 1'b0;
  assign io.async_mcheck = async_mcheck;

  // INTERRUPTS, CSRS AND DEBUG
  assign io.irq_req = irq_req;
  assign io.irq_src = irq_src;
  assign io.csr_ext_rdata = csr_ext_rdata;
  assign io.halt_req = 1'b0;
  assign io.resume = 1'b0;
  assign io.step = 1'b0;
  assign io.dpc_we = 1'b0;
  assign io.dpc_wdata = '0;
  assign io.sb_empty = 1'b1;
  assign io.c_break = '0;
  assign io.c_watch = '0;
  assign io.dbg_csr_req = 1'b0;
  assign io.dbg_csr_we = 1'b0;
  assign io.dbg_csr_addr = '0;
  assign io.dbg_csr_wdata = '0;
  assign io.fault_sel = '0;
  assign io.ground_req = ground_req;
  assign io.ground_set = ground_set;
  assign io.ground_op = ground_op;

  // A ground command marks or clears operators in a few cycles, so a vote
  // can meet any fault vector. Its request is held with its operands until
  // the unit answers, as the debug unit does.
  logic                 ground_wait_q;
  logic                 ground_set_q;
  logic [GroundOpW-1:0] ground_op_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ground_wait_q <= 1'b0;
    end else begin
      ground_wait_q <= ground_req && !io.ground_done;
      ground_set_q  <= ground_set;
      ground_op_q   <= ground_op;
    end
  end

  always_comb begin
    if (ground_wait_q)
      assume (ground_req && ground_set == ground_set_q && ground_op == ground_op_q);
  end

  // THIRD EXECUTIONS
  // The slots give any result, and the held operands are not looked at.
  assign vote.hold_a = '0;
  assign vote.hold_b = '0;
  assign vote.hold_c = '0;
  assign vote.hold_acc = '0;
  assign vote.res_next = third_res;
  assign vote.flags_next = third_flags;
  assign vote.replay_empty = replay_empty;
  assign vote.trap_req = io.irq_req || io.halt_pending;
  assign vote.trap_req_cause = io.halt_pending ? CauseNone : CauseInterrupt;

  nd_commit dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .core_rst_ni(rst_ni),
      .io         (io.commit),
      .vote       (vote.vote)
  );

`ifdef ND_CHECK_VOTE
  // VOTING EXIT
  // Cycle 0 is the mismatch at C. The voted bundle must commit or take its
  // machine check by cycle 24.
  localparam int unsigned VoteLimit = 24;

  logic                 retire;
  logic                 vote_open_q;
  logic [          4:0] vote_cycle_q;
  logic [NumAslots-1:0] vote_pairs_q;

  // After a generator vote k leaves C unretired, at the rewind or for the
  // trap taken before it. Its replay reaches C and commits seven cycles
  // after the rewind, so the rewind must come by cycle VoteLimit - 7.
  localparam int unsigned RefillCycles = 7;

  logic gen_episode;
  logic gen_exit;

  assign retire = c_valid_q && (io.c_commit || (io.c_trap && !dut.boundary));
  assign gen_episode = dut.u_vote.u_seq.q.gen;
  assign gen_exit = gen_episode && dut.u_vote.u_seq.q.state == nd_vote_pkg::VsCommit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vote_open_q  <= 1'b0;
      vote_cycle_q <= '0;
      vote_pairs_q <= '0;
    end else if (dut.vote_start) begin
      vote_open_q  <= 1'b1;
      vote_cycle_q <= 5'd1;
      vote_pairs_q <= dut.mismatch;
    end else if (retire || gen_exit) begin
      vote_open_q <= 1'b0;
    end else if (vote_open_q && vote_cycle_q != '1) begin
      vote_cycle_q <= vote_cycle_q + 5'd1;
    end
  end

  // SEQUENCER INVARIANTS
  // These carry the induction. The sequencer runs exactly while a vote is
  // open, every pair that still mismatches is pending, in flight or decided,
  // and the cycle count is bounded by the issues and tags still to come.
  // Every pair issues by cycle 5 and reaches the vote five cycles later, so
  // the longest vote commits in cycle 11.
  localparam int unsigned IssueEnd = 2 * NumAslots + 1;

  nd_vote_pkg::vote_state_e state;
  logic [NumAslots-1:0] pending;
  logic gap;
  nd_vote_pkg::vote_tag_t [4:0] tags;  // E1 to E4, then the vote
  logic [NumAslots-1:0] in_flight;
  logic [2:0] youngest;  // first valid tag, 1 for E1 to 5 for the vote
  logic [3:0] issue_cost;  // two cycles a pending pair, one for a gap
  logic seq_copies_same;
  logic pairs_copies_same;
  logic pairs_settled;

  assign state = dut.u_vote.u_seq.q.state;
  assign pending = dut.u_vote.u_seq.q.pending;
  assign gap = dut.u_vote.u_seq.q.gap;
  assign tags = {
    dut.u_vote.u_seq.q.vote,
    dut.u_vote.u_seq.q.e4,
    dut.u_vote.u_seq.q.e3,
    dut.u_vote.u_seq.q.e2,
    dut.u_vote.u_seq.q.e1
  };

  always_comb begin
    in_flight = '0;
    youngest  = '0;
    for (int t = 4; t >= 0; t--) begin
      if (tags[t].valid) begin
        youngest = 3'(t + 1);
        for (int unsigned s = 0; s < NumAslots; s++) begin
          if (tags[t].pair == FuIdW'(s)) in_flight[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    issue_cost = 4'(gap);
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (pending[s]) issue_cost = issue_cost + 4'd2;
    end
  end

  // The issues take a cycle each, and a pair that uses the lanes twice one
  // more, so the cycle count in Issue is known from the pairs already issued.
  logic [4:0] issue_cycle;

  always_comb begin
    issue_cycle = 5'd1 - 5'(gap);
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (vote_pairs_q[s] && !pending[s]) begin
        issue_cycle = issue_cycle + 5'd1 + 5'(dut.u_vote.two_pass[s]);
      end
    end
  end

  // A pair still mismatching is pending, on its way to the vote, fixed by
  // it or covered by the machine check.
  always_comb begin
    pairs_settled = 1'b1;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (dut.mismatch[s] && !pending[s] && !in_flight[s] && !dut.u_vote.pairs_q.fix[s]
          && !dut.u_vote.pairs_q.mcheck) begin
        pairs_settled = 1'b0;
      end
    end
  end

  assign seq_copies_same = dut.u_vote.u_seq.u_state.g_copy[0].copy_q
      == dut.u_vote.u_seq.u_state.g_copy[1].copy_q
      && dut.u_vote.u_seq.u_state.g_copy[1].copy_q
      == dut.u_vote.u_seq.u_state.g_copy[2].copy_q;
  assign pairs_copies_same = dut.u_vote.u_pairs.g_copy[0].copy_q
      == dut.u_vote.u_pairs.g_copy[1].copy_q
      && dut.u_vote.u_pairs.g_copy[1].copy_q == dut.u_vote.u_pairs.g_copy[2].copy_q
      && dut.u_vote.u_gen.u_state.g_copy[0].copy_q
      == dut.u_vote.u_gen.u_state.g_copy[1].copy_q
      && dut.u_vote.u_gen.u_state.g_copy[1].copy_q
      == dut.u_vote.u_gen.u_state.g_copy[2].copy_q;

  // GENERATOR EPISODE
  // Requests leave one a cycle from cycle 2, their answers are voted from
  // cycle 5 in the cycles the arithmetic votes leave free. Outside a vote
  // nothing of an episode is left.
  logic gen_quiet;
  logic gen_late;

  assign gen_quiet = dut.u_vote.u_gen.q.requests == '0 && dut.u_vote.u_gen.q.votes == '0
      && !dut.u_vote.u_gen.q.ask.valid && !dut.u_vote.u_gen.q.answer.valid;
  assign gen_late = !gen_quiet && (vote_cycle_q > 5'(IssueEnd + 3) || !gen_episode);

  // GENERATOR THIRDS
  // The pair of access l is the AGU of slot l and the checker of slot
  // l + 1 mod 3, and the preferred third is the AGU of slot l + 2 mod 3.
  // Marks are those of the fault vector when the vote starts.
  logic [NumLslots-1:0] gen_pair_voted;
  logic [NumGens-1:0] start_marks;
  logic [NumGens-1:0] pair_members;
  logic [NumLslots-1:0][GenIdxW-1:0] spec_third;
  logic [NumLslots-1:0] third_voted_q;
  logic [NumLslots-1:0][GenIdxW-1:0] third_expect_q;

  function automatic int unsigned agu_of(int unsigned slot);
    return NumGenKinds * (slot % NumLslots);
  endfunction

  function automatic int unsigned chk_of(int unsigned slot);
    return NumGenKinds * (slot % NumLslots) + 1;
  endfunction

  always_comb begin
    pair_members = '0;
    for (int unsigned l = 0; l < NumLslots; l++) begin
      gen_pair_voted[l] = c_gen_q[l].valid && c_gen_q[l].diff && !c_gen_q[l].agu_err
          && !c_gen_q[l].chk_err;
      start_marks[agu_of(l)] = io.gen_vec[l][0];
      start_marks[chk_of(l)] = io.gen_vec[l][1];
      if (gen_pair_voted[l]) begin
        pair_members[agu_of(l)]   = 1'b1;
        pair_members[chk_of(l+1)] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLslots; l++) begin
      spec_third[l] = NoGen;
      for (int g = NumGens - 1; g >= 0; g--) begin
        if (!start_marks[g] && !pair_members[g]) spec_third[l] = GenIdxW'(g);
      end
      if (!start_marks[agu_of(l+2)] && !pair_members[agu_of(l+2)]) begin
        spec_third[l] = GenIdxW'(agu_of(l + 2));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dut.vote_start) begin
      third_voted_q  <= gen_pair_voted;
      third_expect_q <= spec_third;
    end
  end

  // the access and generator of a third request, and its expected generator
  logic [GenIdxW-1:0] asked_gen;
  logic [GenIdxW-1:0] asked_expect;
  logic asked_voted;
  logic [GenIdxW-1:0] asked_preferred;
  logic thirds_held;

  assign asked_gen = GenIdxW'(NumGenKinds * 32'(io.third_slot) + 32'(io.third_chk));

  always_comb begin
    asked_expect = NoGen;
    asked_voted = 1'b0;
    asked_preferred = NoGen;
    for (int unsigned l = 0; l < NumLslots; l++) begin
      if (32'(io.third_access) == l) begin
        asked_expect = third_expect_q[l];
        asked_voted = third_voted_q[l];
        asked_preferred = GenIdxW'(agu_of(l + 2));
      end
    end
  end

  // The choice is held from the start of the vote. A third is asked for a
  // voted access only.
  always_comb begin
    thirds_held = 1'b1;
    for (int unsigned l = 0; l < NumLslots; l++) begin
      if (third_voted_q[l] && dut.u_vote.u_gen.q.third[l] != third_expect_q[l]) begin
        thirds_held = 1'b0;
      end
      if (dut.u_vote.u_gen.q.requests[l] && !third_voted_q[l]) thirds_held = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_vote_exit : assert (!(vote_open_q && !retire && vote_cycle_q >= 5'(VoteLimit)));
      a_vote_bundle : assert (!(vote_open_q && !c_valid_q));

      a_seq_copies : assert (seq_copies_same && pairs_copies_same);
      a_seq_state : assert (state <= nd_vote_pkg::VsReplay);
      a_seq_open :
      assert (vote_open_q == (state inside {nd_vote_pkg::VsIssue, nd_vote_pkg::VsWait,
                                            nd_vote_pkg::VsCommit}));
      a_seq_drained :
      assert (!(state inside {nd_vote_pkg::VsWait, nd_vote_pkg::VsCommit} && pending != '0)
          && !(state == nd_vote_pkg::VsCommit && youngest != '0));
      a_seq_ext_idle : assert (!dut.u_except.ext_started_q);
      a_seq_issue :
      assert (!(state == nd_vote_pkg::VsIssue && ((pending == '0 && !gen_episode)
          || 5'(issue_cost) + vote_cycle_q > 5'(IssueEnd))));
      a_seq_issue_cycle :
      assert (!(state == nd_vote_pkg::VsIssue
          && ((pending & ~vote_pairs_q) != '0 || vote_cycle_q != issue_cycle)));
      a_seq_wait :
      assert (!(state == nd_vote_pkg::VsWait && (youngest == '0 && !gen_episode
          || youngest != '0 && vote_cycle_q > 5'(youngest) + 5'(IssueEnd - 2)
          || vote_cycle_q > 5'(IssueEnd + 3))));
      a_seq_commit :
      assert (!(state == nd_vote_pkg::VsCommit && (vote_cycle_q > 5'(IssueEnd + 4)
          || !retire && !gen_episode)));
      a_gen_quiet : assert (!(gen_late || !vote_open_q && !gen_quiet));
      a_gen_exit : assert (!(gen_exit && vote_cycle_q > 5'(VoteLimit - RefillCycles)));
      a_seq_pairs : assert (!(vote_open_q && !pairs_settled));
      a_gen_no_commit : assert (!(io.c_commit && gen_pair_voted != '0));
      a_gen_third : assert (!(vote_open_q && !thirds_held));
      a_gen_third_req :
      assert (!(io.third_req && (!asked_voted || asked_expect == NoGen
          || asked_gen != asked_expect)));

      c_vote_commit : cover (vote_open_q && io.c_commit);
      c_vote_mcheck : cover (vote_open_q && io.c_trap);
      c_vote_three : cover (vote_open_q && retire && vote_pairs_q == '1);
      c_vote_longest : cover (vote_open_q && retire && vote_pairs_q == '1 && vote_cycle_q == 5'd11);
      c_gen_rewind : cover (vote_open_q && vote.rewind_k);
      c_gen_mixed : cover (vote_open_q && vote.rewind_k && vote_pairs_q != '0);
      c_gen_three :
      cover (gen_exit && dut.u_vote.u_gen.q.fail == 1'b0 && $countones(
          dut.gen_mismatch
      ) == NumLslots);
      c_gen_mcheck : cover (gen_exit && io.c_trap);
      c_gen_third_member :
      cover (io.third_req && pair_members[asked_preferred] && asked_gen != asked_preferred);
      c_gen_third_marked :
      cover (io.third_req && !pair_members[asked_preferred] && asked_gen != asked_preferred);
    end
  end

`endif

`ifdef ND_CHECK_READS
  // READS OF UNCHECKED STATE
  // The open state is kept here from the pair rules alone: a split original
  // opens its destination at the trap depth, the split duplicate of the
  // same entry that writes it closes it and TRFDROP closes a depth. A committing bundle may
  // not read a register or accumulator open at the current depth, except
  // the duplicate that closes it.
  typedef struct packed {
    logic               open;
    logic [DepthW-1:0]  depth;
    logic [TrfIdxW-1:0] entry;
  } open_t;

  open_t [  NumRegs-1:0] reg_open_q;
  open_t [   NumAcc-1:0] acc_open_q;
  logic  [   DepthW-1:0] depth;
  logic  [NumAslots-1:0] pair_same;
  logic  [NumAslots-1:0] pair_orig;
  logic  [NumAslots-1:0] pair_dup;
  logic                  bad_read;
  logic                  closer_read;  // a split duplicate reads the register its entry opened

  assign depth = dut.depth;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      aop_t op;
      op = io.c_aop[s];
      pair_same[s] = 1'b0;
      for (int unsigned p = 0; p < NumAslots; p++) begin
        aop_t other;
        other = io.c_aop[p];
        if (p != s && 32'(op.reffu) == p && other.valid && other.mod != op.mod
            && 32'(other.reffu) == s && other.opcode == op.opcode && other.refreg == op.refreg) begin
          pair_same[s] = 1'b1;
        end
      end
      pair_orig[s] = op.valid && !op.mod && !pair_same[s];
      pair_dup[s]  = op.valid && op.mod && !pair_same[s];
    end
  end

  function automatic logic reg_unsafe(open_t state, logic [DepthW-1:0] at, logic closer,
                                      logic [TrfIdxW-1:0] entry);
    return state.open && state.depth == at && !(closer && state.entry == entry);
  endfunction

  always_comb begin
    bad_read = 1'b0;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      aop_t op;
      op = io.c_aop[s];
      if (op.valid) begin
        if (op.rd_src1 && reg_unsafe(reg_open_q[reg_idx(op.src1)], depth, pair_dup[s], op.refreg))
          bad_read = 1'b1;
        if (op.rd_src2 && reg_unsafe(reg_open_q[reg_idx(op.src2)], depth, pair_dup[s], op.refreg))
          bad_read = 1'b1;
        if (op.rd_src3 && reg_unsafe(reg_open_q[reg_idx(op.src3)], depth, pair_dup[s], op.refreg))
          bad_read = 1'b1;
        if (op.rd_acc && reg_unsafe(acc_open_q[op.acc_src], depth, pair_dup[s], op.refreg))
          bad_read = 1'b1;
      end
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      lop_t op;
      op = io.c_lop[l];
      if (op.valid && op.rd_reg && reg_unsafe(reg_open_q[reg_idx(op.reg_idx)], depth, 1'b0, '0))
        bad_read = 1'b1;
      if (op.valid && op.rd_pair && reg_unsafe(
              reg_open_q[reg_idx(reg_next(op.reg_idx))], depth, 1'b0, '0
          ))
        bad_read = 1'b1;
    end
    if (io.c_bop.valid && io.c_bop.rd_reg && reg_unsafe(
            reg_open_q[reg_idx(io.c_bop.rs)], depth, 1'b0, '0
        ))
      bad_read = 1'b1;
  end

  always_comb begin
    closer_read = 1'b0;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      open_t state;
      state = reg_open_q[reg_idx(io.c_aop[s].src1)];
      if (pair_dup[s] && io.c_aop[s].rd_src1 && state.open && state.depth == depth
          && state.entry == io.c_aop[s].refreg) begin
        closer_read = 1'b1;
      end
    end
  end

  // Closes first, then opens, so an entry reopened in one bundle stays open.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_open_q <= '0;
      acc_open_q <= '0;
    end else if (io.c_commit) begin
      for (int unsigned s = 0; s < NumAslots; s++) begin
        aop_t op;
        op = io.c_aop[s];
        if (pair_dup[s] && op.wr_reg && reg_open_q[reg_idx(op.dst)].entry == op.refreg) begin
          reg_open_q[reg_idx(op.dst)] <= '0;
        end
        if (pair_dup[s] && op.wr_acc && acc_open_q[acc_idx(op.dst)].entry == op.refreg) begin
          acc_open_q[acc_idx(op.dst)] <= '0;
        end
      end
      if (io.c_bop.valid && io.c_bop.opcode == OpTrfdrop) begin
        for (int unsigned r = 0; r < NumRegs; r++) begin
          if (reg_open_q[r].depth == io.c_bop.offset[DepthW-1:0]) reg_open_q[r] <= '0;
        end
        for (int unsigned a = 0; a < NumAcc; a++) begin
          if (acc_open_q[a].depth == io.c_bop.offset[DepthW-1:0]) acc_open_q[a] <= '0;
        end
      end
      for (int unsigned s = 0; s < NumAslots; s++) begin
        aop_t op;
        op = io.c_aop[s];
        if (pair_orig[s] && op.wr_reg && reg_idx(op.dst) != '0) begin
          reg_open_q[reg_idx(op.dst)] <= '{open: 1'b1, depth: depth, entry: op.refreg};
        end
        if (pair_orig[s] && op.wr_acc) begin
          acc_open_q[acc_idx(op.dst)] <= '{open: 1'b1, depth: depth, entry: op.refreg};
        end
      end
    end
  end

  // Induction helper: the open state above equals the unchecked bits.
  logic shadow_same;

  always_comb begin
    shadow_same = 1'b1;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      if (reg_open_q[r].open != dut.u_unchecked.reg_set_q[r]) shadow_same = 1'b0;
      if (reg_open_q[r].open && (reg_open_q[r].depth != dut.u_unchecked.reg_depth_q[r]
          || reg_open_q[r].entry != dut.u_unchecked.reg_entry_q[r])) begin
        shadow_same = 1'b0;
      end
    end
    for (int unsigned a = 0; a < NumAcc; a++) begin
      if (acc_open_q[a].open != dut.u_unchecked.acc_set_q[a]) shadow_same = 1'b0;
      if (acc_open_q[a].open && (acc_open_q[a].depth != dut.u_unchecked.acc_depth_q[a]
          || acc_open_q[a].entry != dut.u_unchecked.acc_entry_q[a])) begin
        shadow_same = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_read_checked : assert (!(io.c_commit && bad_read));
      a_shadow_state : assert (shadow_same);
      c_read_trapped :
      cover (c_valid_q && io.c_trap && !dut.boundary && bad_read && io.trap_cause == CauseSchedule);
      c_read_closer : cover (io.c_commit && closer_read);
    end
  end
`endif

endmodule
