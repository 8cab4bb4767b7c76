// Formal harness of the commit unit with a free bundle at C, for the bound on a vote.
module tb_vote
  import nd_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            next_valid,
    input logic [      PcW-1:0]            next_pc,
    input logic [      PcW-1:0]            next_next_pc,
    input exc_t                            next_exc,
    input aop_t [NumAslots-1:0]            next_aop,
    input logic [NumAslots-1:0][ AccW-1:0] next_ares,
    input logic [NumAslots-1:0][FlagW-1:0] next_aflags,
    input lop_t [NumLslots-1:0]            next_lop,
    input exc_t [NumLslots-1:0]            next_lexc,
    input bop_t                            next_bop,
    input logic [     Xlen-1:0]            next_bsrc,
    input logic [NumAslots-1:0][ AccW-1:0] third_res,
    input logic [NumAslots-1:0][FlagW-1:0] third_flags,
    input logic                            async_mcheck,
    input logic                            irq_req,
    input logic [          5:0]            irq_src,
    input logic                            replay_empty,
    input logic [         31:0]            csr_ext_rdata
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
  bop_t c_bop_q;
  logic [Xlen-1:0] c_bsrc_q;
  logic hold_c;

  assign hold_c = c_valid_q && !io.c_commit && !io.c_trap && !io.c_halt;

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
      c_bop_q     <= next_bop;
      c_bsrc_q    <= next_bsrc;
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
  assign io.ground_req = 1'b0;
  assign io.ground_set = 1'b0;
  assign io.ground_op = '0;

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

  // VOTING EXIT
  // Cycle 0 is the mismatch at C. The voted bundle must commit or take its
  // machine check by cycle 24.
  localparam int unsigned VoteLimit = 24;

  logic                 retire;
  logic                 vote_open_q;
  logic [          4:0] vote_cycle_q;
  logic [NumAslots-1:0] vote_pairs_q;

  assign retire = c_valid_q && (io.c_commit || (io.c_trap && !dut.boundary));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vote_open_q  <= 1'b0;
      vote_cycle_q <= '0;
      vote_pairs_q <= '0;
    end else if (dut.vote_start) begin
      vote_open_q  <= 1'b1;
      vote_cycle_q <= 5'd1;
      vote_pairs_q <= dut.mismatch;
    end else if (retire) begin
      vote_open_q <= 1'b0;
    end else if (vote_open_q && vote_cycle_q != '1) begin
      vote_cycle_q <= vote_cycle_q + 5'd1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_vote_exit : assert (!(vote_open_q && !retire && vote_cycle_q >= 5'(VoteLimit)));
      a_vote_bundle : assert (!(vote_open_q && !c_valid_q));
      c_vote_commit : cover (vote_open_q && io.c_commit);
      c_vote_mcheck : cover (vote_open_q && io.c_trap);
      c_vote_three : cover (vote_open_q && retire && vote_pairs_q == '1);
      c_vote_longest : cover (vote_open_q && retire && vote_cycle_q == 5'd12);
    end
  end

endmodule
