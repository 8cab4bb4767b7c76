// Formal harness of the proof build of nd_core with free fetch, load-store and slot answers.
module tb_core
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      fetch_valid,
    input logic   [            MaxSyl-1:0][SylW-1:0] fetch_syl,
    input logic   [             NsylW-1:0]           fetch_nsyl,
    input logic                                      fetch_ecc_err,
    input logic                                      fetch_fault,
    input logic                                      lsu_stall_e1,
    input logic   [         NumLslots-1:0][    63:0] lsu_res_e4,
    input logic   [         NumLslots-1:0]           lsu_rdy_e4,
    input logic   [         NumLslots-1:0][    63:0] lsu_res_c,
    input exc_t   [         NumLslots-1:0]           lsu_exc_c,
    input gen_c_t [         NumLslots-1:0]           lsu_gen_c,
    input logic   [         GenValueW-1:0]           lsu_third_value,
    input logic                                      lsu_store_ecc_err,
    input logic   [nd_irq_pkg::NumIrq-1:0]           irq,
    input logic                                      start,
    input logic                                      ground_req,
    input logic                                      ground_set,
    input logic   [         GroundOpW-1:0]           ground_op
);

  // RESET
  // The first cycle is in reset and every later one is out of it.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // FETCH
  // Fetch gives a new bundle at the next PC and follows every redirect,
  // so the PC of a committed bundle names it in program order.
  localparam logic [PcW-1:0] BundleStep = PcW'(16);

  nd_fetch_if fetch ();
  logic [PcW-1:0] fetch_pc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_pc_q <= '0;
    end else if (fetch.redirect) begin
      fetch_pc_q <= fetch.redirect_pc;
    end else if (fetch.valid && fetch.ready) begin
      fetch_pc_q <= fetch_pc_q + BundleStep;
    end
  end

  assign fetch.valid = fetch_valid;
  assign fetch.pc = fetch_pc_q;
  assign fetch.syl = fetch_syl;
  assign fetch.nsyl = fetch_nsyl;
  assign fetch.seq_npc = fetch_pc_q + BundleStep;
  assign fetch.pred_npc = fetch_pc_q + BundleStep;
  assign fetch.pred_taken = 1'b0;
  assign fetch.loop_cnt = '0;
  assign fetch.ecc_err = fetch_ecc_err;
  assign fetch.fetch_fault = fetch_fault;

  always_comb begin
    assume (fetch_nsyl != '0 && fetch_nsyl <= NsylW'(MaxSyl));
  end

  // LOAD-STORE UNIT
  // No external access and no full store buffer, so C is never held by it.
  nd_lsu_if lsu ();

  assign lsu.stall_e1 = lsu_stall_e1;
  assign lsu.stall_c = 1'b0;
  assign lsu.res_e4 = lsu_res_e4;
  assign lsu.rdy_e4 = lsu_rdy_e4;
  assign lsu.res_c = lsu_res_c;
  assign lsu.c_ext_pending = 1'b0;
  assign lsu.c_ext_issued = 1'b0;
  assign lsu.w_store = '0;
  assign lsu.w_ptr = '0;
  assign lsu.sb_empty = 1'b1;
  assign lsu.bank_stall = 1'b0;
  assign lsu.store_ecc_err = lsu_store_ecc_err;
  assign lsu.c_watch = '0;
  assign lsu.dbg_ptr_rdata = '0;
  assign lsu.dbg_ptr_double = 1'b0;

  // A load-store exception only comes with a load-store syllable at C.
  exc_t [NumLslots-1:0] exc_c;

  always_comb begin
    for (int unsigned l = 0; l < NumLslots; l++) begin
      assume (lsu_exc_c[l] == '0 || dut.c_q.lop[l].valid);
      exc_c[l] = lsu_exc_c[l];
    end
  end

  assign lsu.exc_c = exc_c;

  // GENERATOR COMPARE
  // Both generators answer for every load and store at C, and the answer
  // stays while C holds. A third generation comes back two cycles after its
  // request with any value.
  logic gen_held_q;
  gen_c_t [NumLslots-1:0] gen_q;
  logic [1:0] third_q;

  always_ff @(posedge clk_i) begin
    gen_held_q <= rst_ni && dut.hold_c;
    gen_q      <= lsu_gen_c;
    if (!rst_ni) begin
      third_q <= '0;
    end else begin
      third_q <= {third_q[0], lsu.third_req};
    end
  end

  // The bundle at C is dropped at the rewind after a generator vote, so the
  // answer is kept only while C still holds a bundle.
  always_comb begin
    for (int unsigned l = 0; l < NumLslots; l++) begin
      assume (!lsu_gen_c[l].valid || (dut.c_valid_q && dut.c_q.lop[l].valid));
      assume (lsu_gen_c[l].diff == (lsu_gen_c[l].agu_value != lsu_gen_c[l].chk_value));
      assume (!gen_held_q || !dut.c_valid_q || lsu_gen_c[l] == gen_q[l]);
    end
  end

`ifndef ND_CHECK_BYPASS
  // The bypass harness binds the same rules from tb_bypass_gen.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned l = 0; l < NumLslots; l++) begin
        // Only LD and ST have a generated address, and both generators
        // compare it for every such syllable at C.
        assume (lsu_gen_c[l].valid == (dut.c_valid_q && dut.c_q.lop[l].valid
            && (dut.c_q.lop[l].opcode == OpLd || dut.c_q.lop[l].opcode == OpSt)));

        // The LSU reports the marks that decode set from the fault vector.
        if (lsu_gen_c[l].valid) begin
          assume (lsu_gen_c[l].agu_err == dut.c_q.lop[l].agu_err);
          assume (lsu_gen_c[l].chk_err == dut.c_q.lop[l].chk_err);
        end
      end
    end
  end
`endif

  assign lsu.c_gen = lsu_gen_c;
  assign lsu.third_valid = third_q[1];
  assign lsu.third_value = lsu_third_value;

  // DEBUG UNIT
  nd_debug_if dbg ();

  assign dbg.halt_req = 1'b0;
  assign dbg.resume = 1'b0;
  assign dbg.step = 1'b0;
  assign dbg.dpc_we = 1'b0;
  assign dbg.dpc_wdata = '0;
  assign dbg.break_en = '0;
  assign dbg.break_pc = '0;
  assign dbg.watch = '0;
  assign dbg.state_req = 1'b0;
  assign dbg.state_we = 1'b0;
  assign dbg.state_space = DbgReg;
  assign dbg.state_idx = '0;
  assign dbg.state_wdata = '0;
  assign dbg.fault_sel = '0;

  // CORE
  nd_mpu_pkg::mpu_cfg_t mpu_cfg;
  logic                 supervisor;
  logic                 halted;
  logic                 machine_check;
  logic                 fault_event;
  logic                 fetch_enable;

  nd_core dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_ni    (rst_ni),
      .fetch_enable_i (fetch_enable),
      .fetch          (fetch.core),
      .lsu            (lsu.core),
      .dbg            (dbg.core),
      .fetch_ecc_fix_i(1'b0),
      .mem_ecc_fix_i  (1'b0),
      .irq_i          (irq),
      .mpu_cfg_o      (mpu_cfg),
      .supervisor_o   (supervisor),
      .core_halted_o  (halted),
      .machine_check_o(machine_check),
      .fault_event_o  (fault_event)
  );

  // START AND GROUND COMMANDS
  // The bypass proof lets ground commands mark operators while the core waits
  // in its reset state, and the core starts when the solver picks. Marks then
  // exist from the first bundle, as after a ground command before start, and
  // no vote or FAULTVEC write is needed to reach a marked operator.
`ifdef ND_CHECK_BYPASS
  logic started_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) started_q <= 1'b0;
    else if (start) started_q <= 1'b1;
  end

  assign fetch_enable   = started_q || start;
  assign dbg.ground_req = ground_req;
  assign dbg.ground_set = ground_set;
  assign dbg.ground_op  = ground_op;

  always_comb begin
    assume (!ground_req || (halted && !started_q));
  end
`else
  assign fetch_enable   = 1'b1;
  assign dbg.ground_req = 1'b0;
  assign dbg.ground_set = 1'b0;
  assign dbg.ground_op  = '0;

  logic unused_ground;
  assign unused_ground = ^{start, ground_req, ground_set, ground_op};
`endif

`ifdef ND_CHECK_BYPASS

  // LOAD RESULTS
  // The E4 result stays while C is held, and a load that is final in E4 keeps
  // its result in C, as in nd_lsu. Only an external load gets its value at C.
  logic                       held_q;
  logic [NumLslots-1:0][63:0] load_e4_q;
  logic [NumLslots-1:0]       load_final_q;
  logic [NumLslots-1:0][63:0] load_value_q;

  always_ff @(posedge clk_i) begin
    held_q    <= rst_ni && dut.hold_c;
    load_e4_q <= lsu_res_e4;
    if (!dut.hold_c) begin
      load_final_q <= lsu_rdy_e4;
      load_value_q <= lsu_res_e4;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLslots; l++) begin
      assume (!(rst_ni && held_q) || lsu_res_e4[l] == load_e4_q[l]);
      assume (!(rst_ni && dut.c_valid_q && load_final_q[l]) || lsu_res_c[l] == load_value_q[l]);
    end
  end

  // The bypass proof leaves retirement to formal-retire.
`else

  // RETIREMENT AT C
  // A bundle at C retires when it commits or traps. The trap at the
  // boundary after a voted bundle belongs to no bundle at C.
  logic           c_valid;
  logic           c_commit;
  logic           c_trap;
  logic           retire;
  logic [PcW-1:0] c_pc;

  assign c_valid = dut.c_valid_q;
  assign c_commit = dut.commit_now;
  assign c_trap = dut.commit_bus.c_trap && !dut.u_commit.boundary;
  assign retire = c_valid && (c_commit || c_trap);
  assign c_pc = dut.c_q.pc;

  // EXACTLY-ONCE RETIREMENT
  // Each retiring bundle is the one that program order names next: the
  // resolved next PC of the last commit, or the target of the last redirect
  // from C. A bundle skipped, retired twice or out of order breaks the chain.
  logic           expect_valid_q;
  logic [PcW-1:0] expect_pc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
    end else if (dut.commit_bus.redirect) begin
      expect_valid_q <= 1'b1;
      expect_pc_q    <= dut.commit_bus.redirect_pc;
    end else if (c_commit) begin
      expect_valid_q <= 1'b1;
      expect_pc_q    <= dut.c_q.next_pc;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_retire_in_order : assert (!(retire && expect_valid_q && c_pc != expect_pc_q));
      a_retire_once : assert (!(c_commit && c_trap));
    end
  end

  // BUNDLE TAGS
  // Each bundle takes a tag at its first issue, in issue order, and the tag
  // waits beside its replay entry. In R to C a bundle carries its tag and the
  // replay position it issued from, and both move under the same holds as
  // the pipeline registers.
  localparam int unsigned TagW = 6;
  localparam int unsigned PtrW = ReplayIdxW + 1;

  logic [TagW-1:0] next_tag_q;
  logic [TagW-1:0] entry_tag_q [ReplayEntries];
  logic            first_issue;
  logic [PtrW-1:0] head;
  logic [PtrW-1:0] rd;
  logic [PtrW-1:0] tail;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [PtrW-1:0] pos;
  } mark_t;

  mark_t d_mark;
  mark_t r_mark_q;
  mark_t e1_mark_q;
  mark_t e2_mark_q;
  mark_t e3_mark_q;
  mark_t e4_mark_q;
  mark_t c_mark_q;

  assign head = dut.u_replay.head_q;
  assign rd = dut.u_replay.rd_q;
  assign tail = dut.u_replay.tail_q;
  assign first_issue = dut.issue && !dut.replaying;
  assign d_mark = '{tag: dut.replaying ? entry_tag_q[rd[ReplayIdxW-1:0]] : next_tag_q, pos: rd};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_tag_q <= '0;
    end else if (first_issue) begin
      next_tag_q <= next_tag_q + TagW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_issue) entry_tag_q[tail[ReplayIdxW-1:0]] <= next_tag_q;
    if (!dut.hold_e1) begin
      r_mark_q  <= d_mark;
      e1_mark_q <= r_mark_q;
    end
    if (!dut.hold_c) begin
      e2_mark_q <= e1_mark_q;
      e3_mark_q <= e2_mark_q;
      e4_mark_q <= e3_mark_q;
      c_mark_q  <= e4_mark_q;
    end
  end

  // BRANCH OPERAND OF A BUNDLE ISSUED AGAIN
  // The interlock holds a branch until the producers of its operand have
  // committed, so a bundle whose first pass left E1 read a committed register
  // that nothing changes before it issues again from the replay buffer, after
  // a generator vote or behind an arithmetic one. It reads the operand it read
  // then and resolves the same way. The free operand would let it turn the
  // other way while fetch follows its first resolution.
  logic [Xlen-1:0] first_bsrc_q[ReplayEntries];
  logic [ReplayEntries-1:0] left_e1_q;  // the entry's first pass has left E1
  logic [ReplayIdxW-1:0] e1_entry;
  logic e1_again;

  assign e1_entry = e1_mark_q.pos[ReplayIdxW-1:0];
  assign e1_again = dut.e1_valid_q && left_e1_q[e1_entry];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      left_e1_q <= '0;
    end else begin
      if (dut.e1_valid_q && !dut.hold_e1 && !e1_again) begin
        left_e1_q[e1_entry]    <= 1'b1;
        first_bsrc_q[e1_entry] <= dut.e1_bsrc;
      end
      if (first_issue) left_e1_q[tail[ReplayIdxW-1:0]] <= 1'b0;
    end
  end

`ifndef ND_CHECK_BYPASS
  // The bypass tasks read the operand from the real register file.
  always_comb begin
    assume (!e1_again || dut.hold_e1 || dut.e1_bsrc == first_bsrc_q[e1_entry]);
  end
`endif

  // EVERY BUNDLE IN ONE PLACE
  // The bundles in R to C, oldest first, issued from the replay positions
  // from the head up to the read pointer, and the entries after it wait for
  // their replay. A bundle lost or copied in the pipeline, or issued again
  // while it is still in flight, breaks this at once.
  logic  [5:0] stage_valid;
  mark_t [5:0] stage_mark;
  logic        in_flight_ok;

  assign stage_valid = {
    dut.c_valid_q, dut.e4_valid_q, dut.e3_valid_q, dut.e2_valid_q, dut.e1_valid_q, dut.r_valid_q
  };
  assign stage_mark = {c_mark_q, e4_mark_q, e3_mark_q, e2_mark_q, e1_mark_q, r_mark_q};

  always_comb begin
    logic [PtrW-1:0] next_pos;
    next_pos = head;
    in_flight_ok = 1'b1;
    for (int s = 5; s >= 0; s--) begin
      if (stage_valid[s]) begin
        if (stage_mark[s].pos != next_pos) in_flight_ok = 1'b0;
        next_pos = next_pos + PtrW'(1);
      end
    end
    if (next_pos != rd) in_flight_ok = 1'b0;
  end

  // Tags retire in issue order, each one once.
  logic            retired_q;
  logic [TagW-1:0] retired_tag_q;
  logic [TagW-1:0] tag_step;

  assign tag_step = c_mark_q.tag - retired_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q     <= 1'b0;
      retired_tag_q <= '0;
    end else if (retire) begin
      retired_q     <= 1'b1;
      retired_tag_q <= c_mark_q.tag;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_retire_in_flight : assert (in_flight_ok);
      a_retire_tag : assert (!(retire && retired_q && (tag_step == '0 || tag_step[TagW-1])));
    end
  end

  // a vote, its commit and the commit of a replayed bundle
  logic voted_q;
  logic replayed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      voted_q    <= 1'b0;
      replayed_q <= 1'b0;
    end else begin
      if (c_commit && dut.u_commit.vote_phase) voted_q <= 1'b1;
      if (voted_q && dut.issue && dut.replaying) replayed_q <= 1'b1;
    end
  end

  // a generator vote and the commit of its bundle from the replay
  logic           gen_voted_q;
  logic [PcW-1:0] gen_pc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_voted_q <= 1'b0;
    end else if (dut.vote_bus.rewind_k) begin
      gen_voted_q <= 1'b1;
      gen_pc_q    <= c_pc;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_vote_replay : cover (replayed_q && c_commit && expect_valid_q);
      c_gen_replay : cover (gen_voted_q && c_commit && c_pc == gen_pc_q);
    end
  end

`endif

endmodule
