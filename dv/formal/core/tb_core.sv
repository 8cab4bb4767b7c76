// Formal harness of the proof build of nd_core with free fetch, load-store and slot answers.
module tb_core
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    fetch_valid,
    input logic [            MaxSyl-1:0][SylW-1:0] fetch_syl,
    input logic [             NsylW-1:0]           fetch_nsyl,
    input logic                                    fetch_ecc_err,
    input logic                                    fetch_fault,
    input logic                                    lsu_stall_e1,
    input logic [         NumLslots-1:0][    63:0] lsu_res_e4,
    input logic [         NumLslots-1:0]           lsu_rdy_e4,
    input logic [         NumLslots-1:0][    63:0] lsu_res_c,
    input exc_t [         NumLslots-1:0]           lsu_exc_c,
    input logic                                    lsu_store_ecc_err,
    input logic [nd_irq_pkg::NumIrq-1:0]           irq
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
  assign dbg.ground_req = 1'b0;
  assign dbg.ground_set = 1'b0;
  assign dbg.ground_op = '0;

  // CORE
  nd_mpu_pkg::mpu_cfg_t mpu_cfg;
  logic                 supervisor;
  logic                 halted;
  logic                 machine_check;
  logic                 fault_event;

  nd_core dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_ni    (rst_ni),
      .fetch_enable_i (1'b1),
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

  // RETIREMENT AT C
  // A bundle at C retires when it commits or traps. The trap at the
  // boundary after a voted bundle belongs to no bundle at C.
  logic              c_valid;
  logic              c_commit;
  logic              c_trap;
  logic              retire;
  logic    [PcW-1:0] c_pc;
  bundle_t           c_bundle;

  assign c_valid = dut.c_valid_q;
  assign c_commit = dut.commit_now;
  assign c_trap = dut.commit_bus.c_trap && !dut.u_commit.boundary;
  assign retire = c_valid && (c_commit || c_trap);
  assign c_pc = dut.c_q.pc;
  assign c_bundle = dut.c_q;

`ifdef ND_CHECK_RETIRE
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

  always_comb begin
    if (rst_ni) begin
      c_vote_replay : cover (replayed_q && c_commit && expect_valid_q);
    end
  end
`endif

`ifdef ND_CHECK_READS
  // READS OF UNCHECKED STATE
  // The open state is kept here from the pair rules alone: a split original
  // opens its destination at the trap depth, the split duplicate of the
  // same entry closes it and TRFDROP closes a depth. A committing bundle may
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

  assign depth = dut.u_commit.depth;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      aop_t op;
      op = c_bundle.aop[s];
      pair_same[s] = 1'b0;
      for (int unsigned p = 0; p < NumAslots; p++) begin
        aop_t other;
        other = c_bundle.aop[p];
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
      op = c_bundle.aop[s];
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
      op = c_bundle.lop[l];
      if (op.valid && op.rd_reg && reg_unsafe(reg_open_q[reg_idx(op.reg_idx)], depth, 1'b0, '0))
        bad_read = 1'b1;
      if (op.valid && op.rd_pair && reg_unsafe(
              reg_open_q[reg_idx(reg_next(op.reg_idx))], depth, 1'b0, '0
          ))
        bad_read = 1'b1;
    end
    if (c_bundle.bop.valid && c_bundle.bop.rd_reg && reg_unsafe(
            reg_open_q[reg_idx(c_bundle.bop.rs)], depth, 1'b0, '0
        ))
      bad_read = 1'b1;
  end

  // Closes first, then opens, so an entry reopened in one bundle stays open.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_open_q <= '0;
      acc_open_q <= '0;
    end else if (c_commit) begin
      for (int unsigned s = 0; s < NumAslots; s++) begin
        aop_t op;
        op = c_bundle.aop[s];
        if (pair_dup[s] && op.wr_reg) reg_open_q[reg_idx(op.dst)] <= '0;
        if (pair_dup[s] && op.wr_acc) acc_open_q[acc_idx(op.dst)] <= '0;
      end
      if (c_bundle.bop.valid && c_bundle.bop.opcode == OpTrfdrop) begin
        for (int unsigned r = 0; r < NumRegs; r++) begin
          if (reg_open_q[r].depth == c_bundle.bop.offset[DepthW-1:0]) reg_open_q[r] <= '0;
        end
        for (int unsigned a = 0; a < NumAcc; a++) begin
          if (acc_open_q[a].depth == c_bundle.bop.offset[DepthW-1:0]) acc_open_q[a] <= '0;
        end
      end
      for (int unsigned s = 0; s < NumAslots; s++) begin
        aop_t op;
        op = c_bundle.aop[s];
        if (pair_orig[s] && op.wr_reg && reg_idx(op.dst) != '0) begin
          reg_open_q[reg_idx(op.dst)] <= '{open: 1'b1, depth: depth, entry: op.refreg};
        end
        if (pair_orig[s] && op.wr_acc) begin
          acc_open_q[acc_idx(op.dst)] <= '{open: 1'b1, depth: depth, entry: op.refreg};
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_read_checked : assert (!(c_commit && bad_read));
      c_read_trapped :
      cover (c_valid && c_trap && bad_read && dut.commit_bus.trap_cause == CauseSchedule);
      c_read_closer : cover (c_commit && |pair_dup && reg_open_q != '0);
    end
  end
`endif

endmodule
