// Directed testbench of the commit unit, driving bundles at C.
module tb_commit;
  import nd_pkg::*;
  import tb_commit_model_pkg::*;

  localparam logic [31:0] Tvec = 32'h80;
  localparam logic [FlagW-1:0] FlagSat = 8'h01;

  logic clk;
  logic rst_n;
  logic core_rst_n = 1'b1;  // soft reset on top of rst_n
  int passed = 0;
  int failed = 0;
  loop_snap_t snap = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  nd_commit_if io ();
  nd_vote_if vio ();

  nd_commit u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .core_rst_ni(rst_n && core_rst_n),
      .io         (io),
      .vote       (vio)
  );

  // SLOT STAND-IN FOR THIRD EXECUTIONS
  // A third execution comes back three cycles after E1 at the C input of its
  // slots. Its value is picked by the test: the duplicate's result, the
  // original's, or one that equals neither.
  typedef enum int {
    ThirdDup,
    ThirdOrig,
    ThirdOther
  } third_e;

  typedef struct packed {
    logic [NumAslots-1:0] slots;
    logic [AccW-1:0]      value;
    logic [FlagW-1:0]     flags;
  } third_run_t;

  third_e third_mode = ThirdDup;
  third_run_t runs_q[3];
  logic [NumAslots-1:0] unissued = '0;  // pairs of the vote, in issue order

  // Pairs issue in ascending order of the duplicate's slot.
  function automatic int issued_pair();
    for (int s = 0; s < NumAslots; s++) begin
      if (unissued[s]) return s;
    end
    return -1;
  endfunction

  function automatic third_run_t third_result();
    third_run_t run;
    int p;
    run = '0;
    run.slots = vio.issue_slots;
    p = issued_pair();
    for (int s = 0; s < NumAslots; s++) begin
      if (vio.issue_slots != '0 && s == p) begin
        unique case (third_mode)
          ThirdDup: begin
            run.value = io.c_ares[s];
            run.flags = io.c_aflags[s];
          end
          ThirdOrig: begin
            run.value = u_dut.ref_value[s];
            run.flags = u_dut.ref_flags[s];
          end
          default: begin
            run.value = io.c_ares[s] + AccW'(1);
            if (run.value == u_dut.ref_value[s]) run.value = io.c_ares[s] + AccW'(2);
            run.flags = io.c_aflags[s];
          end
        endcase
      end
    end
    return run;
  endfunction

  always @(posedge clk) begin
    runs_q[2] <= runs_q[1];
    runs_q[1] <= runs_q[0];
    runs_q[0] <= third_result();
    if (u_dut.vote_start) begin
      unissued <= u_dut.mismatch;
    end else if (vio.issue_slots != '0 && issued_pair() >= 0) begin
      unissued[issued_pair()] <= 1'b0;
    end
  end

  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      vio.res_next[s]   = runs_q[2].slots[s] ? runs_q[2].value : AccW'('hdead);
      vio.flags_next[s] = runs_q[2].flags;
    end
  end

  assign vio.hold_a = '0;
  assign vio.hold_b = '0;
  assign vio.hold_c = '0;
  assign vio.hold_acc = '0;
  assign vio.replay_empty = 1'b1;
  logic trap_req = 1'b0;
  // As in nd_core, a debug halt joins the trap request of the vote boundary.
  assign vio.trap_req = trap_req || io.halt_pending;
  assign vio.trap_req_cause = io.halt_pending ? CauseNone : CauseTrap;

  // DEBUG UNIT STAND-IN
  logic                 halt_req = 1'b0;
  logic                 resume = 1'b0;
  logic                 step = 1'b0;
  logic                 dpc_we = 1'b0;
  logic [         31:0] dpc_wdata = '0;
  logic                 sb_empty = 1'b1;
  logic                 dbg_csr_req = 1'b0;
  logic                 dbg_csr_we = 1'b0;
  logic [ CsrAddrW-1:0] dbg_csr_addr = '0;
  logic [     Xlen-1:0] dbg_csr_wdata = '0;
  logic [FaultSelW-1:0] fault_sel = '0;
  logic                 ground_req = 1'b0;
  logic                 ground_set = 1'b0;
  logic [GroundOpW-1:0] ground_op = '0;

  assign io.halt_req      = halt_req;
  assign io.resume        = resume;
  assign io.step          = step;
  assign io.dpc_we        = dpc_we;
  assign io.dpc_wdata     = dpc_wdata;
  assign io.sb_empty      = sb_empty;
  assign io.dbg_csr_req   = dbg_csr_req;
  assign io.dbg_csr_we    = dbg_csr_we;
  assign io.dbg_csr_addr  = dbg_csr_addr;
  assign io.dbg_csr_wdata = dbg_csr_wdata;
  assign io.fault_sel     = fault_sel;
  assign io.ground_req    = ground_req;
  assign io.ground_set    = ground_set;
  assign io.ground_op     = ground_op;

  // CHECKING
  task automatic check(input string name, input logic ok);
    if (ok === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s", $time, name);
    end
  endtask

  task automatic check_eq(input string name, input logic [63:0] seen, input logic [63:0] expected);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s: seen %h expected %h", $time, name, seen, expected);
    end
  endtask

  function automatic logic [63:0] xmask(input logic [63:0] value);
    return value & ((64'd1 << Xlen) - 64'd1);
  endfunction

  // STIMULUS
  // verilator lint_off UNUSEDSIGNAL
  // The helpers take int and 64-bit arguments wider than the fields they fill.
  task automatic settle();
    #1;
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_vote_phase();
    for (int cycles = 0; !u_dut.vote_phase && cycles < 40; cycles++) tick();
    check("vote phase reached", u_dut.vote_phase === 1'b1);
  endtask

  // WATCHDOG
  // A run takes about 8,000 cycles, so a wait that never ends stops here.
  localparam int unsigned WatchdogCycles = 100000;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "commit unit testbench failed");
    end
  end

  task automatic idle();
    io.c_valid       = 1'b0;
    io.c_pc          = '0;
    io.c_fall_pc     = '0;
    io.c_next_pc     = '0;
    io.c_loop_cnt    = snap;
    io.c_exc         = '0;
    io.c_aop         = '0;
    io.c_ares        = '0;
    io.c_aflags      = '0;
    io.c_lop         = '0;
    io.c_lexc        = '0;
    io.c_gen         = '0;
    io.c_bop         = '0;
    io.c_bsrc        = '0;
    io.c_hold        = 1'b0;
    io.c_ext_pending = 1'b0;
    io.c_ext_issued  = 1'b0;
    io.ecc_fix       = '0;
    io.bank_stall    = 1'b0;
    io.async_mcheck  = 1'b0;
    io.irq_req       = 1'b0;
    io.irq_src       = '0;
    io.csr_ext_rdata = '0;
    io.c_break       = '0;
    io.c_watch       = '0;
  endtask

  task automatic bundle(input logic [31:0] pc);
    idle();
    io.c_valid   = 1'b1;
    io.c_pc      = pc;
    io.c_fall_pc = pc + 32'd12;
    io.c_next_pc = pc + 32'd12;
  endtask

  function automatic aop_t alu(input int dst, input int src1, input int src2, input bit mod,
                               input int refreg, input int reffu, input bit same,
                               input bit marked = 1'b0);
    aop_t op;
    op             = '0;
    op.valid       = 1'b1;
    op.opcode      = OpAdd;
    op.opclass     = OpcAlu;
    op.dst         = RegFieldW'(dst);
    op.src1        = RegFieldW'(src1);
    op.src2        = RegFieldW'(src2);
    op.rd_src1     = 1'b1;
    op.rd_src2     = 1'b1;
    op.wr_reg      = 1'b1;
    op.mod         = mod;
    op.refreg      = TrfIdxW'(refreg);
    op.reffu       = FuIdW'(reffu);
    op.same_bundle = same;
    op.err_opc     = marked;
    op.latency     = 3'd1;
    return op;
  endfunction

  function automatic aop_t mac(input int acc, input int src1, input int src2, input bit mod,
                               input int refreg, input int reffu, input bit same,
                               input bit marked = 1'b0);
    aop_t op;
    op         = alu(0, src1, src2, mod, refreg, reffu, same, marked);
    op.opcode  = OpMac;
    op.opclass = OpcMac;
    op.dst     = RegFieldW'(acc);
    op.wr_reg  = 1'b0;
    op.wr_acc  = 1'b1;
    op.rd_acc  = 1'b1;
    op.acc_src = AccIdxW'(acc);
    op.latency = 3'd3;
    return op;
  endfunction

  task automatic set_aop(input int slot, input aop_t op, input logic [63:0] result = 0,
                         input logic [FlagW-1:0] flags = '0);
    io.c_aop[slot]    = op;
    io.c_ares[slot]   = AccW'(result);
    io.c_aflags[slot] = flags;
  endtask

  task automatic set_bop(input bop_e opcode, input logic [23:0] offset = '0);
    io.c_bop        = '0;
    io.c_bop.valid  = 1'b1;
    io.c_bop.opcode = opcode;
    io.c_bop.offset = offset;
  endtask


  // EXPECTATIONS
  task automatic expect_commit(input string name);
    settle();
    check({name, ": commit"}, io.c_commit === 1'b1 && io.c_trap === 1'b0);
  endtask

  task automatic expect_trap(input string name, input cause_e cause, input logic [31:0] tval,
                             input logic [31:0] epc, input mcause_e mcause = McNone);
    settle();
    check({name, ": trap"}, io.c_trap === 1'b1 && io.c_commit === 1'b0);
    check_eq({name, ": cause"}, 64'(io.trap_cause), 64'(cause));
    check_eq({name, ": tval"}, 64'(io.trap_tval), 64'(tval));
    check_eq({name, ": epc"}, 64'(io.trap_epc), 64'(epc));
    check({name, ": redirect to TVEC"}, io.redirect === 1'b1 && io.redirect_pc === Tvec);
    if (cause == CauseMcheck) check_eq({name, ": mcause"}, 64'(io.trap_mcause), 64'(mcause));
  endtask

  // A vote holds the bundle at C until its third executions are voted.
  task automatic expect_vote(input string name, input third_e mode);
    int cycles = 0;
    settle();
    check({name, ": held for a vote"},
          io.c_commit === 1'b0 && io.c_trap === 1'b0 &&
          io.c_ext_go === 1'b0 && u_dut.vote_start === 1'b1);
    third_mode = mode;
    do begin
      tick();
      cycles++;
    end while (!u_dut.vote_phase && cycles < 40);
    check({name, ": vote ends within 7 cycles a pair"}, cycles <= 7 * NumAslots);
    if (cycles > 7 * NumAslots) begin
      $display("  vote state %0d, mismatch %b, fixed %b, hold %b", u_dut.u_vote.state,
               u_dut.mismatch, u_dut.fix, io.c_hold);
    end
  endtask

  task automatic expect_wb(input string name, input logic [NumAslots-1:0] enables,
                           input int slot = -1, input logic [63:0] value = '0);
    check_eq({name, ": wb_en"}, 64'(io.c_wb_en & {NumAslots{io.c_commit}}), 64'(enables));
    if (slot >= 0) check_eq({name, ": wb_val"}, 64'(io.c_wb_val[slot]), 64'(AccW'(value)));
  endtask

  // CSR ACCESS
  task automatic csr_read(input logic [CsrAddrW-1:0] addr, output logic [63:0] value);
    bundle(32'h10);
    set_bop(OpCsrr);
    io.c_bop.csr    = addr;
    io.c_bop.wr_reg = 1'b1;
    io.c_bop.rd     = 6'd1;
    expect_commit($sformatf("CSRR %h", addr));
    value = 64'(io.c_csr_rdata);
    tick();
    idle();
  endtask

  task automatic csr_write(input logic [CsrAddrW-1:0] addr, input logic [63:0] value);
    bundle(32'h20);
    set_bop(OpCsrw);
    io.c_bop.csr    = addr;
    io.c_bop.rd_reg = 1'b1;
    io.c_bop.rs     = 6'd2;
    io.c_bsrc       = Xlen'(value);
    expect_commit($sformatf("CSRW %h", addr));
    check($sformatf("CSRW %h: fall-through redirect", addr),
          io.redirect === 1'b1 && io.redirect_pc === 32'h2c);
    tick();
    idle();
  endtask

  task automatic expect_csr(input string name, input logic [CsrAddrW-1:0] addr,
                            input logic [63:0] expected);
    logic [63:0] value;
    csr_read(addr, value);
    check_eq(name, value, xmask(expected));
  endtask

  // verilator lint_on UNUSEDSIGNAL

  // TRAPS AND RETURN
  task automatic trap_instr(input logic [15:0] code);
    bundle(32'h30);
    io.c_next_pc = 32'h36;
    set_bop(OpTrap, 24'(code));
    expect_trap("TRAP", CauseTrap, 32'(code), 32'h36);
    tick();
    idle();
  endtask

  task automatic rte(input logic [31:0] epc);
    bundle(32'h90);
    set_bop(OpRte);
    expect_commit("RTE");
    check_eq("RTE redirect to EPC", {31'(0), io.redirect, io.redirect_pc}, {31'(0), 1'b1, epc});
    tick();
    idle();
  endtask

  task automatic reset_dut();
    idle();
    io.fetch_enable = 1'b0;
    rst_n = 1'b0;
    tick();
    tick();
    rst_n = 1'b1;
    tick();
  endtask

  // Brings up the core with TVEC set, at trap depth 0 and in supervisor mode.
  task automatic start();
    reset_dut();
    io.fetch_enable = 1'b1;
    tick();
    csr_write(CsrTvec, 64'(Tvec));
  endtask

  // TESTS
  task automatic test_reset();
    logic [63:0] first;
    logic [63:0] second;
    reset_dut();
    check("reset: run low", io.run === 1'b0 && io.halted === 1'b1);
    check("reset: supervisor", io.supervisor === 1'b1);
    check("reset: no machine check", io.machine_check === 1'b0);
    check_eq("reset: fault vectors", 64'(io.fault_vec), 0);
    tick();
    check("reset: waits for fetch_enable", io.run === 1'b0);
    io.fetch_enable = 1'b1;
    tick();
    check("fetch_enable starts the core", io.run === 1'b1 && io.halted === 1'b0);
    expect_csr("STATUS after reset", CsrStatus, 64'h1);
    expect_csr("TVEC after reset", CsrTvec, 0);
    expect_csr("EPC after reset", CsrEpc, 0);
    expect_csr("HARTID", CsrHartId, 0);
    csr_read(CsrCycle, first);
    csr_read(CsrCycle, second);
    check_eq("CYCLE counts cycles", second - first, 1);
    csr_read(CsrRetired, first);
    csr_read(CsrRetired, second);
    check_eq("RETIRED counts bundles", second - first, 1);
  endtask

  task automatic test_same_bundle();
    start();

    bundle(32'h100);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5a);
    expect_commit("same-bundle agree");
    expect_wb("same-bundle agree", 'b10, 1, 64'h5a);
    check("no marked compare without a mark", u_dut.single_marked === '0);
    tick();
    expect_csr("same-bundle pair leaves no TRF entry", CsrTrfOpen, 0);

    bundle(32'h106);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1, 1), 64'h77);
    expect_commit("same-bundle duplicate marked, mismatch");
    expect_wb("same-bundle duplicate marked", 'b01, 0, 64'h5a);
    tick();

    // The compare of a pair with one member marked is read inside.
    bundle(32'h10a);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1, 1), 64'h5a);
    expect_commit("same-bundle duplicate marked, agree");
    check("agreeing compare for the marked duplicate",
          u_dut.single_marked[1] === 1'b1 && u_dut.agree[1] === 1'b1 &&
          u_dut.marked_slot[1] === 2'd1);
    tick();

    bundle(32'h10c);
    set_aop(1, alu(3, 1, 2, 0, 4, 2, 1, 1), 64'h13);
    set_aop(2, alu(3, 1, 2, 1, 4, 1, 1), 64'h31);
    expect_commit("same-bundle original marked, mismatch");
    expect_wb("same-bundle original marked", 'b100, 2, 64'h31);
    tick();

    bundle(32'h112);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a, FlagSat);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5a, 8'h00);
    expect_vote("same-bundle flag mismatch", ThirdDup);
    expect_commit("same-bundle flag mismatch, original outvoted");
    expect_wb("duplicate writes the majority", 'b10, 1, 64'h5a);
    check_eq("majority flags collected", 64'(u_dut.bundle_flags), 64'h0);
    tick();
    idle();
    check("no machine check for a voted mismatch", io.machine_check === 1'b0);
    expect_csr("original's ALU marked", CsrFaultVec, 64'h1);
    expect_csr("one record", CsrFlogStat, 64'h0 | 64'd1);
    expect_csr("bucket of A0 charged", CsrBucket0, 64'h8);
    expect_csr("fault counter of A0 ALU", CsrFaultCount0, 64'd1);
    csr_write(CsrFlogSel, 64'd0);
    expect_csr("record: PC", CsrFlogWord0 + 12'd1, xmask(64'h112) | (64'h112 & 64'hffff_ff00));
    expect_csr("record: slots and outcome", CsrFlogWord0 + 12'd2, xmask(64'h210000));
    expect_csr("record: flags of original, duplicate, third", CsrFlogWord0 + 12'd7, xmask(64'h000001
               ));
    csr_write(CsrFaultVec, 64'h0);

    bundle(32'h118);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5b);
    expect_vote("same-bundle mismatch", ThirdOrig);
    expect_commit("same-bundle mismatch, duplicate outvoted");
    expect_wb("duplicate writes the majority", 'b10, 1, 64'h5a);
    tick();
    idle();
    expect_csr("duplicate's ALU marked", CsrFaultVec, 64'h10);
    csr_write(CsrFaultVec, 64'h0);

    // A trap request still standing when k commits is taken right after.
    bundle(32'h114);
    io.c_next_pc = 32'h140;
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5b);
    trap_req = 1'b1;
    expect_vote("mismatch with a trap request", ThirdOrig);
    expect_commit("voted bundle commits before the request");
    tick();
    idle();
    settle();
    check("request taken at the boundary",
          io.c_trap === 1'b1 && io.trap_epc === 32'h140 &&
          io.trap_cause === CauseTrap && io.redirect === 1'b1 && io.redirect_pc === Tvec);
    trap_req = 1'b0;
    tick();
    settle();
    check("one boundary trap", io.c_trap === 1'b0);
    rte(32'h140);
    csr_write(CsrFaultVec, 64'h0);

    // A request withdrawn during the vote is not taken.
    bundle(32'h114);
    io.c_next_pc = 32'h140;
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5b);
    trap_req = 1'b1;
    expect_vote("mismatch with a withdrawn request", ThirdOrig);
    trap_req = 1'b0;
    expect_commit("voted bundle commits");
    tick();
    idle();
    settle();
    check("withdrawn request not taken", io.c_trap === 1'b0);
    csr_write(CsrFaultVec, 64'h0);

    bundle(32'h11a);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5b);
    expect_vote("same-bundle mismatch without a majority", ThirdOther);
    expect_trap("no majority", CauseMcheck, 32'd11, 32'h11a, McNoMajority);
    tick();
    check("machine_check raised", io.machine_check === 1'b1);
    idle();
    expect_csr("no mark without a majority", CsrFaultVec, 64'h0);
    rte(32'h11a);

    bundle(32'h11e);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1, 1), 64'h5a);
    expect_trap("same-bundle both marked", CauseMcheck, 32'd2, 32'h11e, McBothMarked);
    tick();
    check("machine_check held", io.machine_check === 1'b1);
    rte(32'h11e);
  endtask

  task automatic test_split();
    start();

    bundle(32'h200);
    set_aop(0, alu(7, 1, 2, 0, 5, 2, 0), 64'h1234);
    expect_commit("split original");
    expect_wb("split original writes nothing", 'b000);
    tick();
    expect_csr("split original opens its entry", CsrTrfOpen, 64'h20);

    bundle(32'h206);
    set_aop(2, alu(7, 1, 2, 1, 5, 0, 0), 64'h1234);
    expect_commit("split duplicate agree");
    expect_wb("split duplicate agree", 'b100, 2, 64'h1234);
    tick();
    expect_csr("split duplicate frees its entry", CsrTrfOpen, 0);

    bundle(32'h20c);
    set_aop(1, alu(6, 1, 2, 0, 9, 0, 0), 64'h10);
    expect_commit("split original 2");
    tick();
    bundle(32'h212);
    set_aop(0, alu(6, 1, 2, 1, 9, 1, 0), 64'h11);
    expect_vote("split mismatch", ThirdOrig);
    expect_commit("split mismatch, duplicate outvoted");
    expect_wb("split duplicate writes the majority", 'b001, 0, 64'h10);
    tick();
    idle();
    expect_csr("voted split pair frees its entry", CsrTrfOpen, 0);
    expect_csr("split duplicate's ALU marked", CsrFaultVec, 64'h1);
    csr_write(CsrFaultVec, 64'h0);

    bundle(32'h220);
    set_aop(0, alu(5, 1, 2, 0, 2, 1, 0, 1), 64'hdead);
    expect_commit("split original marked");
    tick();
    bundle(32'h226);
    set_aop(1, alu(5, 1, 2, 1, 2, 0, 0), 64'h42);
    expect_commit("split duplicate after marked original");
    expect_wb("fault bit: own result written", 'b010, 1, 64'h42);
    tick();

    bundle(32'h228);
    set_aop(0, mac(1, 1, 2, 0, 2, 1, 0, 1), 64'h42);
    expect_commit("split MAC original marked");
    tick();
    bundle(32'h22c);
    set_aop(1, mac(1, 1, 2, 1, 2, 0, 0), 64'h42);
    expect_commit("split MAC duplicate agrees with a marked original");
    check("agreeing compare names the marked original",
          u_dut.single_marked === NumAslots'(2) && u_dut.agree[1] === 1'b1 &&
          u_dut.marked_slot[1] === 2'd0);
    tick();

    bundle(32'h22e);
    set_aop(0, alu(0, 1, 2, 0, 10, 1, 0), 64'h42);
    expect_commit("split original to r0");
    tick();
    bundle(32'h230);
    set_aop(1, alu(0, 1, 2, 1, 10, 0, 0), 64'h42);
    set_aop(2, alu(1, 0, 0, 0, 11, 0, 1), 64'h0);
    set_aop(0, alu(1, 0, 0, 1, 11, 2, 1), 64'h0);
    expect_commit("r0 is never unchecked");
    tick();

    bundle(32'h230);
    set_aop(0, alu(5, 1, 2, 0, 2, 1, 0), 64'h42);
    expect_commit("split original, partner marked");
    tick();
    bundle(32'h236);
    set_aop(1, alu(5, 1, 2, 1, 2, 0, 0, 1), 64'hbad);
    expect_commit("split duplicate marked");
    expect_wb("marked duplicate takes the TRF value", 'b010, 1, 64'h42);
    tick();

    bundle(32'h240);
    set_aop(0, alu(5, 1, 2, 0, 2, 1, 0, 1), 64'h42);
    expect_commit("split original marked 2");
    tick();
    bundle(32'h246);
    set_aop(1, alu(5, 1, 2, 1, 2, 0, 0, 1), 64'h42);
    expect_trap("split both marked", CauseMcheck, 32'd2, 32'h246, McBothMarked);
    tick();
    rte(32'h246);
    bundle(32'h246);
    set_aop(1, alu(5, 1, 2, 1, 2, 0, 0), 64'h42);
    expect_commit("split pair closed by a healthy duplicate");
    tick();

    // In-place add: both halves read the old r5.
    bundle(32'h250);
    set_aop(0, alu(5, 5, 1, 0, 3, 1, 0), 64'h9);
    expect_commit("in-place original");
    tick();
    bundle(32'h256);
    set_aop(1, alu(5, 5, 1, 1, 3, 0, 0), 64'h9);
    expect_commit("in-place duplicate reads its own unchecked register");
    expect_wb("in-place duplicate", 'b010, 1, 64'h9);
    tick();

    bundle(32'h260);
    set_aop(0, mac(2, 1, 2, 0, 6, 2, 0), 64'h1_0000_0001);
    expect_commit("accumulating MAC original");
    tick();
    bundle(32'h266);
    set_aop(2, mac(2, 1, 2, 1, 6, 0, 0), 64'h1_0000_0001);
    expect_commit("accumulating MAC duplicate");
    expect_wb("accumulating MAC duplicate", 'b100, 2, 64'h1_0000_0001);
    tick();

    // One-bundle loop: the duplicate of one iteration and the original of
    // the next share the entry and the destination.
    bundle(32'h270);
    set_aop(0, alu(4, 1, 2, 0, 7, 1, 0), 64'h1);
    expect_commit("loop original");
    tick();
    bundle(32'h276);
    set_aop(0, alu(4, 1, 2, 0, 7, 1, 0), 64'h2);
    set_aop(1, alu(4, 1, 2, 1, 7, 0, 0), 64'h1);
    expect_commit("entry freed and reopened in one bundle");
    expect_wb("reopened entry", 'b010, 1, 64'h1);
    tick();
    bundle(32'h27c);
    set_aop(1, alu(4, 1, 2, 1, 7, 0, 0), 64'h2);
    expect_commit("reopened entry holds the new value");
    tick();
    // ACCW writes an accumulator without reading it, so it can loop like an ALU op.
    bundle(32'h280);
    set_aop(0, mac(5, 1, 2, 0, 4, 1, 0), 64'h1);
    io.c_aop[0].opcode = OpAccw;
    io.c_aop[0].rd_acc = 1'b0;
    expect_commit("ACCW original");
    tick();
    bundle(32'h286);
    set_aop(0, mac(5, 1, 2, 0, 4, 1, 0), 64'h2);
    set_aop(1, mac(5, 1, 2, 1, 4, 0, 0), 64'h1);
    io.c_aop[0].opcode = OpAccw;
    io.c_aop[0].rd_acc = 1'b0;
    io.c_aop[1].opcode = OpAccw;
    io.c_aop[1].rd_acc = 1'b0;
    expect_commit("accumulator entry freed and reopened in one bundle");
    tick();
    bundle(32'h28c);
    set_aop(1, mac(5, 1, 2, 1, 4, 0, 0), 64'h2);
    io.c_aop[1].opcode = OpAccw;
    io.c_aop[1].rd_acc = 1'b0;
    expect_commit("second ACCW duplicate");
    tick();
    expect_csr("all pairs closed", CsrTrfOpen, 0);
  endtask

  task automatic test_schedule();
    start();

    bundle(32'h300);
    set_aop(0, alu(7, 1, 2, 0, 5, 2, 0), 64'h77);
    set_aop(1, mac(3, 1, 2, 0, 6, 2, 0), 64'h33);
    expect_commit("open r7 and a3");
    tick();

    bundle(32'h306);
    set_aop(2, alu(1, 2, 7, 0, 8, 0, 1));
    set_aop(0, alu(1, 2, 7, 1, 8, 2, 1));
    expect_trap("read of an unchecked register", CauseSchedule, 32'd7, 32'h306);
    tick();
    rte(32'h306);

    bundle(32'h30a);
    set_aop(0, alu(1, 7, 2, 0, 5, 1, 1));
    set_aop(1, alu(1, 7, 2, 1, 5, 0, 1));
    expect_trap("same-bundle duplicate is not exempt", CauseSchedule, 32'd7, 32'h30a);
    tick();
    rte(32'h30a);

    bundle(32'h30c);
    set_aop(2, mac(3, 4, 5, 0, 8, 0, 1));
    set_aop(0, mac(3, 4, 5, 1, 8, 2, 1));
    expect_trap("accumulator read", CauseSchedule, TvalAcc | 32'd3, 32'h30c);
    tick();
    rte(32'h30c);

    bundle(32'h312);
    io.c_lop[1]         = '0;
    io.c_lop[1].valid   = 1'b1;
    io.c_lop[1].opcode  = OpLd;
    io.c_lop[1].reg_idx = 6'd6;
    io.c_lop[1].wr_reg  = 1'b1;
    io.c_lop[1].wr_pair = 1'b1;
    expect_trap("doubleword load into an unchecked pair", CauseSchedule, 32'd7, 32'h312);
    tick();
    rte(32'h312);

    bundle(32'h318);
    set_bop(OpBr);
    io.c_bop.rs     = 6'd7;
    io.c_bop.rd_reg = 1'b1;
    expect_trap("branch on an unchecked register", CauseSchedule, 32'd7, 32'h318);
    tick();
    rte(32'h318);

    bundle(32'h31e);
    set_aop(2, alu(6, 1, 2, 0, 5, 1, 0));
    expect_trap("original on a live entry", CauseSchedule, TvalEntry | 32'd5, 32'h31e);
    tick();
    rte(32'h31e);

    bundle(32'h324);
    set_aop(2, alu(6, 1, 2, 1, 11, 0, 0));
    expect_trap("duplicate on a free entry", CauseSchedule, TvalEntry | 32'd11, 32'h324);
    tick();
    rte(32'h324);

    bundle(32'h32a);
    set_aop(2, alu(7, 1, 2, 1, 5, 1, 0));
    expect_trap("duplicate names the wrong writer", CauseSchedule, TvalEntry | 32'd5, 32'h32a);
    tick();
    rte(32'h32a);

    bundle(32'h330);
    set_aop(2, mac(7, 1, 2, 1, 5, 0, 0));
    io.c_aop[2].dst = 6'd7;
    expect_trap("duplicate of another operator class", CauseSchedule, TvalEntry | 32'd5, 32'h330);
    tick();
    rte(32'h330);

    bundle(32'h336);
    set_aop(1, alu(2, 1, 1, 0, 12, 1, 0));
    expect_trap("RefFU names its own slot", CauseSchedule, TvalEntry | 32'd12, 32'h336);
    tick();
    rte(32'h336);

    if (NumAslots == 4) begin
      bundle(32'h33c);
      set_aop(0, alu(2, 1, 1, 0, 12, 3, 0));
      io.c_aop[0].opcode  = OpFadd;
      io.c_aop[0].opclass = OpcFma;
      expect_trap("RefFU names A3 for the FMA", CauseSchedule, TvalEntry | 32'd12, 32'h33c);
      tick();
      rte(32'h33c);
    end else begin
      bundle(32'h33c);
      set_aop(0, alu(2, 1, 1, 0, 12, 3, 0));
      expect_trap("RefFU names a slot the build lacks", CauseSchedule, TvalEntry | 32'd12, 32'h33c);
      tick();
      rte(32'h33c);
    end

    bundle(32'h342);
    set_aop(1, alu(2, 1, 1, 0, 13, 2, 0));
    set_aop(2, alu(2, 1, 1, 0, 13, 1, 0));
    io.c_aop[2].dst = 6'd4;
    expect_trap("two originals on one entry", CauseSchedule, TvalEntry | 32'd13, 32'h342);
    tick();
    rte(32'h342);

    bundle(32'h348);
    set_bop(OpRte);
    expect_trap("RTE with a pair open", CauseSchedule, TvalEntry | 32'd5, 32'h348);
    tick();
    rte(32'h348);

    // A load reading the register that a duplicate closes in the same
    // bundle still sees the unchecked value.
    bundle(32'h34e);
    set_aop(2, alu(7, 1, 2, 1, 5, 0, 0), 64'h77);
    io.c_lop[0]         = '0;
    io.c_lop[0].valid   = 1'b1;
    io.c_lop[0].opcode  = OpSt;
    io.c_lop[0].reg_idx = 6'd7;
    io.c_lop[0].rd_reg  = 1'b1;
    expect_trap("store of a register closed in its bundle", CauseSchedule, 32'd7, 32'h34e);
    tick();
    rte(32'h34e);

    bundle(32'h354);
    set_aop(2, alu(7, 1, 2, 1, 5, 0, 0), 64'h77);
    set_aop(0, mac(3, 1, 2, 1, 6, 1, 0), 64'h33);
    expect_commit("close both pairs");
    tick();
    expect_csr("no pair open", CsrTrfOpen, 0);

    bundle(32'h35a);
    set_aop(0, alu(1, 7, 7, 0, 8, 1, 1));
    set_aop(1, alu(1, 7, 7, 1, 8, 0, 1));
    io.c_aop[0].rd_src3 = 1'b1;
    expect_commit("r7 checked again");
    tick();
  endtask

  task automatic test_traps_with_pairs();
    logic [63:0] value;
    start();

    bundle(32'h400);
    set_aop(0, alu(7, 1, 2, 0, 5, 2, 0), 64'h71);
    expect_commit("open a pair at depth 0");
    tick();

    trap_instr(16'h00ab);
    expect_csr("CAUSE of TRAP", CsrCause, 64'h07);
    expect_csr("TVAL of TRAP", CsrTval, 64'hab);
    expect_csr("EPC of TRAP is the next bundle", CsrEpc, 64'h36);
    expect_csr("STATUS in the handler", CsrStatus, 64'h11);
    expect_csr("ESTATUS in the handler", CsrEstatus, 64'h01);

    bundle(32'h84);
    set_aop(0, alu(7, 7, 7, 0, 5, 1, 1), 64'h3);
    set_aop(1, alu(7, 7, 7, 1, 5, 0, 1), 64'h3);
    expect_commit("handler reads and writes a depth-0 unchecked register");
    tick();

    bundle(32'h8a);
    set_aop(2, alu(6, 1, 2, 0, 5, 0, 0));
    expect_trap("handler original on a depth-0 entry", CauseSchedule, TvalEntry | 32'd5, 32'h8a);
    tick();
    rte(32'h8a);

    bundle(32'h8a);
    set_aop(2, alu(7, 1, 2, 0, 9, 0, 0));
    expect_trap("handler original on a register unchecked at depth 0", CauseSchedule,
                TvalEntry | 32'd9, 32'h8a);
    tick();
    rte(32'h8a);

    bundle(32'h8a);
    set_aop(2, alu(7, 1, 2, 1, 5, 0, 0), 64'h71);
    expect_trap("handler duplicate on a depth-0 entry", CauseSchedule, TvalEntry | 32'd5, 32'h8a);
    tick();
    rte(32'h8a);

    // A split pair of the handler closed in the RTE bundle itself
    bundle(32'h8c);
    set_aop(0, alu(2, 1, 1, 0, 14, 1, 0), 64'h6);
    expect_commit("handler opens a split pair on a free entry");
    tick();
    bundle(32'h8e);
    set_bop(OpRte);
    set_aop(1, alu(2, 1, 1, 1, 14, 0, 0), 64'h6);
    expect_commit("RTE with the duplicate of the last open pair");
    tick();
    trap_instr(16'h2);

    // The nested traps above overwrote EPC, so the handler restores it.
    csr_write(CsrEpc, 64'h36);
    rte(32'h36);
    expect_csr("STATUS after RTE", CsrStatus, 64'h01);
    bundle(32'h36);
    set_aop(2, alu(7, 1, 2, 1, 5, 0, 0), 64'h71);
    expect_commit("pair completed after RTE");
    expect_wb("pair completed after RTE", 'b100, 2, 64'h71);
    tick();

    // TRFDROP for a handler that does not return
    bundle(32'h440);
    set_aop(0, alu(7, 1, 2, 0, 5, 2, 0), 64'h71);
    set_aop(1, mac(3, 1, 2, 0, 6, 2, 0), 64'h33);
    expect_commit("open two pairs");
    tick();
    trap_instr(16'h1);
    bundle(32'h84);
    set_bop(OpTrfdrop, 24'd0);
    expect_commit("TRFDROP 0");
    tick();
    expect_csr("TRFDROP freed the entries", CsrTrfOpen, 0);
    rte(32'h36);
    bundle(32'h36);
    set_aop(0, alu(1, 7, 2, 0, 8, 1, 1));
    set_aop(1, mac(3, 7, 2, 1, 8, 0, 1));
    expect_commit("TRFDROP cleared the unchecked bits");
    tick();

    csr_write(CsrStatus, 64'h0);
    check("CSRW STATUS enters user mode", io.supervisor === 1'b0);
    // Decode raises the privilege cases and clears the syllable valid bits.
    bundle(32'h50);
    io.c_exc = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'h8c00_0000};
    expect_trap("illegal syllable from decode in user mode", CauseIllegal, 32'h8c00_0000, 32'h50);
    tick();
    check("trap enters supervisor mode", io.supervisor === 1'b1);
    csr_read(CsrStatus, value);
    check_eq("depth 1 in the handler", value, 64'h11);
  endtask

  task automatic test_ranking();
    start();

    bundle(32'h500);
    io.c_exc = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'h1234};
    set_aop(0, alu(1, 2, 3, 0, 8, 1, 1), 64'h1);
    set_aop(1, alu(1, 2, 3, 1, 8, 0, 1), 64'h2);
    expect_trap("illegal outranks a mismatch", CauseIllegal, 32'h1234, 32'h500);
    tick();
    rte(32'h500);

    bundle(32'h506);
    io.c_exc = '{valid: 1'b1, cause: CauseFetchAccess, mcause: McNone, tval: 32'h506};
    set_bop(OpTrap, 24'd3);
    expect_trap("fetch access over trap", CauseFetchAccess, 32'h506, 32'h506);
    tick();
    rte(32'h506);

    bundle(32'h50c);
    io.c_exc = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'hbeef};
    set_aop(0, alu(1, 2, 3, 0, 8, 0, 0));
    expect_trap("illegal over schedule", CauseIllegal, 32'hbeef, 32'h50c);
    tick();
    rte(32'h50c);

    bundle(32'h512);
    io.c_lexc[0] = '{valid: 1'b1, cause: CauseAccess, mcause: McNone, tval: 32'h4000};
    io.c_lexc[1] = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: 32'h2_0001};
    set_aop(2, alu(1, 2, 3, 0, 8, 2, 0));
    expect_trap("schedule over misaligned", CauseSchedule, TvalEntry | 32'd8, 32'h512);
    tick();
    rte(32'h512);

    bundle(32'h518);
    io.c_lexc[0] = '{valid: 1'b1, cause: CauseAccess, mcause: McNone, tval: 32'h4000};
    io.c_lexc[1] = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: 32'h2_0001};
    expect_trap("misaligned over access", CauseMisaligned, 32'h2_0001, 32'h518);
    tick();
    rte(32'h518);

    bundle(32'h51e);
    io.c_lexc[0] = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: 32'h2_0003};
    io.c_lexc[1] = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: 32'h2_0005};
    expect_trap("lowest slot decides TVAL", CauseMisaligned, 32'h2_0003, 32'h51e);
    tick();
    rte(32'h51e);

    bundle(32'h524);
    io.c_lexc[1] = '{valid: 1'b1, cause: CauseBusError, mcause: McNone, tval: 32'h9000_0000};
    set_bop(OpTrap, 24'd3);
    expect_trap("bus error over trap", CauseBusError, 32'h9000_0000, 32'h524);
    tick();
    rte(32'h524);

    bundle(32'h52a);
    io.c_lexc[1] = '{valid: 1'b1, cause: CauseMcheck, mcause: McLoadEcc, tval: 32'h0};
    io.c_lexc[0] = '{valid: 1'b1, cause: CauseAccess, mcause: McNone, tval: 32'h4000};
    expect_trap("load machine check", CauseMcheck, 32'd6, 32'h52a, McLoadEcc);
    tick();
    rte(32'h52a);
    expect_csr("MCAUSE", CsrMcause, 64'd6);

    bundle(32'h530);
    set_aop(0, alu(7, 1, 2, 0, 5, 2, 0));
    expect_commit("open r7");
    tick();
    bundle(32'h536);
    set_aop(2, alu(1, 7, 2, 0, 9, 1, 1));
    set_aop(1, alu(1, 7, 2, 1, 9, 2, 1));
    io.c_lop[0]         = '0;
    io.c_lop[0].valid   = 1'b1;
    io.c_lop[0].opcode  = OpLd;
    io.c_lop[0].reg_idx = 6'd7;
    io.c_lop[0].wr_reg  = 1'b1;
    io.c_aop[1].src1    = 6'd2;
    io.c_aop[1].src2    = 6'd7;
    io.c_aop[2].src1    = 6'd1;
    io.c_aop[2].dst     = 6'd7;
    expect_trap("lowest slot and first operand decide TVAL", CauseSchedule, 32'd7, 32'h536);
    tick();
    rte(32'h536);
  endtask

  task automatic test_depth_overflow();
    logic [63:0] value;
    start();
    for (int level = 1; level <= MaxDepth; level++) begin
      trap_instr(16'(level));
    end
    csr_read(CsrStatus, value);
    check_eq("depth 7", value, 64'h71);
    bundle(32'h600);
    set_bop(OpTrap, 24'd9);
    expect_trap("trap at depth 7", CauseMcheck, 32'd9, 32'h600, McDepth);
    tick();
    csr_read(CsrStatus, value);
    check_eq("depth stays 7", value, 64'h71);
    check("depth overflow raises machine_check", io.machine_check === 1'b1);
    // Nested handlers that do not save EPC all return to the last trap.
    for (int level = 0; level < MaxDepth; level++) rte(32'h600);
    csr_read(CsrStatus, value);
    check_eq("back to depth 0", value, 64'h01);
    rte(32'h600);
    csr_read(CsrStatus, value);
    check_eq("RTE at depth 0 keeps depth 0", value, 64'h01);
  endtask

  task automatic test_csr();
    logic [63:0] value;
    start();

    csr_write(CsrScratch, 64'h5c);
    expect_csr("SCRATCH", CsrScratch, 64'h5c);
    csr_write(CsrTvec, 64'h85);
    expect_csr("TVEC bit 0 reads zero", CsrTvec, 64'h84);
    csr_write(CsrTvec, 64'(Tvec));
    csr_write(CsrEpc, 64'h45);
    expect_csr("EPC bit 0 reads zero", CsrEpc, 64'h44);
    csr_write(CsrEstatus, 64'hff);
    expect_csr("ESTATUS fields", CsrEstatus, 64'h73);
    csr_write(CsrEstatus, 64'h01);
    csr_write(CsrFaultVec, 64'h24);
    check_eq("FAULTVEC drives the errOpc lookup", 64'(io.fault_vec), 64'h24);
    expect_csr("FAULTVEC read", CsrFaultVec, 64'h24);
    csr_write(CsrFaultVec, 64'h0);

    // Nothing of an illegal bundle takes effect, even with its B syllable left valid.
    bundle(32'h700);
    set_bop(OpCsrw);
    io.c_bop.csr = CsrScratch;
    io.c_bsrc    = Xlen'(8'h3c);
    io.c_exc     = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'h1de};
    expect_trap("illegal CSRW", CauseIllegal, 32'h1de, 32'h700);
    tick();
    rte(32'h700);
    expect_csr("illegal CSRW wrote nothing", CsrScratch, 64'h5c);

    bundle(32'h70c);
    set_aop(0, alu(1, 2, 3, 0, 8, 1, 1), 64'h7fff_ffff, FlagSat);
    set_aop(1, alu(1, 2, 3, 1, 8, 0, 1), 64'h7fff_ffff, FlagSat);
    expect_commit("saturating pair");
    tick();
    expect_csr("FLAGS sticky saturation", CsrFlags, 64'h1);
    csr_write(CsrFlags, 64'h0);
    expect_csr("FLAGS cleared", CsrFlags, 64'h0);

    bundle(32'h712);
    set_aop(0, alu(1, 2, 3, 0, 8, 1, 1), 64'h7fff_ffff, 8'h00);
    set_aop(1, alu(1, 2, 3, 1, 8, 0, 1, 1), 64'h7fff_ffff, FlagSat);
    expect_commit("pair with a marked duplicate that saturates");
    tick();
    expect_csr("FLAGS ignore the marked member", CsrFlags, 64'h0);

    io.ecc_fix    = 3'b101;
    io.bank_stall = 1'b1;
    tick();
    io.ecc_fix    = 3'b010;
    io.bank_stall = 1'b1;
    tick();
    idle();
    expect_csr("ECCCOUNT", CsrEccCount, 64'd3);
    expect_csr("BANKSTALL", CsrStallBank, 64'd2);

    csr_write(CsrStatus, 64'h0);
    check("CSRW STATUS enters user mode", io.supervisor === 1'b0);
    csr_read(CsrCycle, value);
    check("user read of CYCLE", value !== 'x);
    csr_read(CsrRetired, value);
    check("user read of RETIRED", value !== 'x);
    csr_write(CsrFlags, 64'h8);
    expect_csr("user FLAGS", CsrFlags, 64'h8);
  endtask

  task automatic test_loops();
    start();

    bundle(32'h800);
    set_bop(OpLoop);
    io.c_bop.loop_idx   = 1'b1;
    io.c_bop.loop_end   = 12'd9;
    io.c_bop.loop_count = 16'd5;
    expect_commit("LOOP 1 setup");
    tick();
    snap[1] = 16'd5;
    expect_csr("LS1", CsrLs1, 64'h80c);
    expect_csr("LE1", CsrLe1, 64'h812);
    expect_csr("LC1", CsrLc1, 64'd5);

    snap[1] = 16'd4;
    bundle(32'h812);
    expect_commit("loop-end bundle");
    tick();
    expect_csr("LC1 follows the committed snapshot", CsrLc1, 64'd4);

    bundle(32'h840);
    set_bop(OpLoop);
    io.c_bop.loop_idx = 1'b0;
    io.c_bop.loop_reg = 1'b1;
    io.c_bop.loop_end = 12'd3;
    io.c_bsrc         = '0;
    expect_commit("LOOP 0 with a zero count");
    tick();
    snap[0] = 16'd1;
    expect_csr("count zero is taken as one", CsrLc0, 64'd1);
    expect_csr("LC1 kept", CsrLc1, 64'd4);

    bundle(32'h812);
    io.c_loop_cnt[1] = 16'd3;
    io.c_exc = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'h77};
    settle();
    check("trap restores the architectural loop state",
          io.redirect_loop.count[1] === 16'd4 && io.redirect_loop.count[0] === 16'd1 &&
          io.redirect_loop.load_bounds === 2'b11 && io.redirect_loop.start_pc[1] === 32'h80c &&
          io.redirect_loop.end_pc[1] === 32'h812 && io.redirect_loop.start_pc[0] === 32'h84c);
    expect_trap("trap in the last bundle of a loop", CauseIllegal, 32'h77, 32'h812);
    tick();
    rte(32'h812);

    bundle(32'h812);
    io.c_loop_cnt[1] = 16'd3;
    set_aop(0, alu(1, 2, 3, 0, 8, 1, 1), 64'h1);
    set_aop(1, alu(1, 2, 3, 1, 8, 0, 1), 64'h2);
    expect_vote("mismatch in the last bundle of a loop", ThirdDup);
    expect_commit("voted loop-end bundle");
    tick();
    idle();
    expect_csr("voted bundle keeps its own loop snapshot", CsrLc1, 64'd3);
    csr_write(CsrFaultVec, 64'h0);

    bundle(32'h20);
    set_bop(OpCsrw);
    io.c_bop.csr = CsrLc1;
    io.c_bsrc    = Xlen'(9);
    settle();
    check("CSRW LC1 reloads fetch", io.redirect === 1'b1 && io.redirect_loop.count[1] === 16'd9);
    expect_commit("CSRW LC1");
    tick();
    snap[1] = 16'd9;
    expect_csr("LC1 written", CsrLc1, 64'd9);

    bundle(32'h812);
    io.c_next_pc     = 32'h80c;
    io.c_loop_cnt[1] = 16'd8;
    set_bop(OpSync);
    expect_commit("SYNC ending a loop iteration");
    check(
        "SYNC follows the loop-back",
        io.redirect === 1'b1 && io.redirect_pc === 32'h80c && io.redirect_loop.count[1] === 16'd8);
    tick();
    snap[1] = 16'd8;

    bundle(32'h900);
    set_bop(OpSync);
    expect_commit("SYNC");
    check(
        "SYNC redirects to the fall-through PC",
        io.redirect === 1'b1 && io.redirect_pc === 32'h90c && io.redirect_loop.count[1] === 16'd8);
    tick();
  endtask

  task automatic test_async_and_ext();
    start();

    io.async_mcheck = 1'b1;
    tick();
    io.async_mcheck = 1'b0;
    tick();
    check("machine check waits for a bundle", io.machine_check === 1'b0);
    bundle(32'ha00);
    expect_trap("imprecise machine check", CauseMcheck, 32'd8, 32'ha00, McStoreEcc);
    tick();
    rte(32'ha00);
    bundle(32'ha00);
    expect_commit("imprecise machine check taken once");
    tick();

    bundle(32'ha10);
    io.c_ext_pending = 1'b1;
    io.c_hold        = 1'b1;
    settle();
    check("external access released",
          io.c_ext_go === 1'b1 && io.c_commit === 1'b0 && io.c_trap === 1'b0);
    io.c_ext_issued = 1'b1;
    tick();
    io.c_ext_issued = 1'b0;
    io.async_mcheck = 1'b1;
    tick();
    io.async_mcheck = 1'b0;
    settle();
    check("access on the bus is not interrupted", io.c_trap === 1'b0 && io.c_commit === 1'b0);
    tick();
    io.c_ext_pending = 1'b0;
    io.c_hold        = 1'b0;
    expect_commit("bundle commits after the response");
    tick();
    bundle(32'ha16);
    expect_trap("machine check at the next boundary", CauseMcheck, 32'd8, 32'ha16, McStoreEcc);
    tick();
    rte(32'ha16);

    // released but still waiting for the store buffer, so not on the bus yet
    bundle(32'ha18);
    io.c_ext_pending = 1'b1;
    io.c_hold        = 1'b1;
    settle();
    check("external access released before the drain", io.c_ext_go === 1'b1);
    tick();
    io.async_mcheck = 1'b1;
    tick();
    io.async_mcheck = 1'b0;
    settle();
    check("no release once the machine check is pending", io.c_ext_go === 1'b0);
    expect_trap("machine check before the access goes out", CauseMcheck, 32'd8, 32'ha18,
                McStoreEcc);
    io.c_ext_pending = 1'b0;
    io.c_hold        = 1'b0;
    tick();
    rte(32'ha18);

    bundle(32'ha20);
    io.c_ext_pending = 1'b1;
    io.c_hold        = 1'b1;
    io.c_lexc[0]     = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: 32'h3};
    settle();
    check("no external access for a trapping bundle", io.c_ext_go === 1'b0);
    expect_trap("trap while the access waits", CauseMisaligned, 32'h3, 32'ha20);
    tick();
    rte(32'ha20);

    bundle(32'ha30);
    io.c_hold = 1'b1;
    set_aop(0, alu(1, 2, 3, 0, 8, 1, 1), 64'h1);
    set_aop(1, alu(1, 2, 3, 1, 8, 0, 1), 64'h1);
    settle();
    check("held bundle does not commit", io.c_commit === 1'b0 && io.c_trap === 1'b0);
    tick();
    io.c_hold = 1'b0;
    expect_commit("bundle commits once released");
    tick();
  endtask

  task automatic test_halt();
    start();
    bundle(32'hb00);
    set_bop(OpHalt);
    expect_commit("HALT");
    check("HALT redirects to the fall-through PC",
          io.redirect === 1'b1 && io.redirect_pc === 32'hb0c);
    check("run high during the HALT bundle", io.run === 1'b1);
    tick();
    idle();
    check("run low after HALT, not halted with the bundle at W",
          io.run === 1'b0 && io.halted === 1'b0);
    tick();
    check("halted once the HALT bundle left W", io.halted === 1'b1);
    tick();
    tick();
    check("fetch_enable does not restart a halted core", io.run === 1'b0);
    reset_dut();
    io.fetch_enable = 1'b1;
    tick();
    check("reset and fetch_enable restart the core", io.run === 1'b1);
  endtask

  // DEBUG RUN CONTROL
  task automatic command(input bit stepping);
    idle();
    if (stepping) step = 1'b1;
    else resume = 1'b1;
    tick();
    step   = 1'b0;
    resume = 1'b0;
  endtask

  task automatic expect_halt(input string name, input logic [31:0] pc, input halt_reason_e reason,
                             input logic [NumBreak-1:0] breaks = '0,
                             input logic [NumWatch-1:0] watches = '0);
    settle();
    check({name, ": halt taken"},
          io.c_halt === 1'b1 && io.c_commit === 1'b0 && io.c_trap === 1'b0 && io.c_ext_go === 1'b0);
    check({name, ": fetch points at DPC"}, io.redirect === 1'b1 && io.redirect_pc === pc);
    tick();
    idle();
    check({name, ": stopped"}, io.run === 1'b0 && io.halted === 1'b1);
    check_eq({name, ": DPC"}, 64'(io.dpc), 64'(pc));
    check_eq({name, ": reason"}, 64'(io.reason), 64'(reason));
    check_eq({name, ": breakpoint hits"}, 64'(io.break_hit), 64'(breaks));
    check_eq({name, ": watchpoint hits"}, 64'(io.watch_hit), 64'(watches));
  endtask

  task automatic dbg_csr(input bit we, input logic [CsrAddrW-1:0] addr, input logic [63:0] value,
                         output logic [31:0] rdata, output logic err);
    dbg_csr_req   = 1'b1;
    dbg_csr_we    = we;
    dbg_csr_addr  = addr;
    dbg_csr_wdata = Xlen'(value);
    settle();
    check($sformatf("debug CSR %h: no bundle decision", addr),
          io.c_commit === 1'b0 && io.c_trap === 1'b0);
    tick();
    check($sformatf("debug CSR %h: done after one cycle", addr), io.dbg_csr_done === 1'b1);
    rdata = io.dbg_csr_rdata;
    err = io.dbg_csr_err;
    dbg_csr_req = 1'b0;
    dbg_csr_we = 1'b0;
    tick();
    check($sformatf("debug CSR %h: done for one cycle", addr), io.dbg_csr_done === 1'b0);
  endtask

  task automatic dbg_read(input string name, input logic [CsrAddrW-1:0] addr,
                          input logic [63:0] expected);
    logic [31:0] rdata;
    logic err;
    dbg_csr(1'b0, addr, 0, rdata, err);
    check({name, ": no error"}, err === 1'b0);
    check_eq(name, 64'(rdata), xmask(expected));
  endtask

  task automatic dbg_write(input string name, input logic [CsrAddrW-1:0] addr,
                           input logic [63:0] value, input bit refused = 1'b0);
    logic [31:0] rdata;
    logic err;
    dbg_csr(1'b1, addr, value, rdata, err);
    check({name, refused ? ": refused" : ": accepted"}, err === refused);
  endtask

  task automatic fault_read(input string name, input logic [FaultSelW-1:0] sel,
                            input logic [63:0] expected);
    fault_sel = sel;
    tick();
    check_eq(name, 64'(io.fault_rdata), 64'(expected));
  endtask

  // Drives a same-bundle pair whose members disagree.
  task automatic mismatch_bundle(input logic [31:0] pc, input logic [31:0] next_pc);
    bundle(pc);
    io.c_next_pc = next_pc;
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5b);
  endtask

  task automatic test_run_control();
    reset_dut();
    check("reset state",
          io.halted === 1'b1 && io.run === 1'b0 && io.reset_state === 1'b1 &&
          io.reason === HaltReset && io.dpc === 32'h0);

    // CSR writes and DPC while halted
    dbg_csr_req   = 1'b1;
    dbg_csr_we    = 1'b1;
    dbg_csr_addr  = CsrTvec;
    dbg_csr_wdata = Xlen'(Tvec);
    settle();
    check("debug CSR write reloads fetch at DPC", io.redirect === 1'b1 && io.redirect_pc === 0);
    tick();
    dbg_csr_req = 1'b0;
    tick();
    dbg_read("TVEC written over the debug port", CsrTvec, 64'(Tvec));

    halt_req = 1'b1;
    tick();
    check("halt request in the reset state",
          io.reset_state === 1'b0 && io.reason === HaltRequest && io.halted === 1'b1);
    halt_req = 1'b0;
    io.fetch_enable = 1'b1;
    tick();
    tick();
    check("fetch_enable does not start a request halt", io.run === 1'b0);
    io.fetch_enable = 1'b0;

    dpc_we    = 1'b1;
    dpc_wdata = 32'h201;
    settle();
    check("DPC write reloads fetch", io.redirect === 1'b1 && io.redirect_pc === 32'h200);
    tick();
    dpc_we = 1'b0;
    check_eq("DPC written, bit 0 reads zero", 64'(io.dpc), 64'h200);

    command(1'b0);
    check("resume runs the core", io.run === 1'b1 && io.halted === 1'b0);
    bundle(32'h200);
    expect_commit("first bundle after resume");
    tick();

    // the halt outranks every cause and changes no CSR
    halt_req = 1'b1;
    bundle(32'h20c);
    io.c_next_pc = 32'h212;
    set_bop(OpTrap, 24'd5);
    expect_halt("halt over TRAP", 32'h20c, HaltRequest);
    halt_req = 1'b0;
    dbg_read("halt leaves CAUSE", CsrCause, 0);
    dbg_read("halt leaves STATUS and the depth", CsrStatus, 64'h1);
    command(1'b0);
    bundle(32'h20c);
    io.c_next_pc = 32'h212;
    set_bop(OpTrap, 24'd5);
    expect_trap("TRAP after resume", CauseTrap, 32'd5, 32'h212);
    tick();
    rte(32'h212);

    // halted waits for the store buffer
    sb_empty = 1'b0;
    halt_req = 1'b1;
    bundle(32'h300);
    settle();
    check("halt with stores buffered", io.c_halt === 1'b1);
    tick();
    idle();
    check("not halted before the drain", io.run === 1'b0 && io.halted === 1'b0);
    sb_empty = 1'b1;
    settle();
    check("halted after the drain", io.halted === 1'b1);
    halt_req = 1'b0;

    // a bundle with its access on the bus completes first
    command(1'b0);
    bundle(32'h300);
    io.c_ext_pending = 1'b1;
    io.c_hold        = 1'b1;
    settle();
    check("access released", io.c_ext_go === 1'b1);
    io.c_ext_issued = 1'b1;
    tick();
    io.c_ext_issued = 1'b0;
    halt_req = 1'b1;
    settle();
    check("no halt on a bundle with its access on the bus",
          io.c_halt === 1'b0 && io.c_commit === 1'b0 && io.c_trap === 1'b0);
    tick();
    io.c_ext_pending = 1'b0;
    io.c_hold        = 1'b0;
    expect_commit("bundle with its access commits under a halt request");
    tick();
    bundle(32'h30c);
    expect_halt("halt at the next bundle", 32'h30c, HaltRequest);

    // RESUME with the request still high halts the first bundle again
    command(1'b0);
    bundle(32'h30c);
    expect_halt("resume with a halt request pending", 32'h30c, HaltRequest);
    halt_req = 1'b0;

    // the halt wins over a mismatch, which is voted after resume
    command(1'b0);
    halt_req = 1'b1;
    mismatch_bundle(32'h320, 32'h32c);
    settle();
    check("halt over a mismatch starts no vote", u_dut.vote_start === 1'b0);
    expect_halt("halt over a mismatch", 32'h320, HaltRequest);
    halt_req = 1'b0;

    // HALT instruction and resume at DPC
    command(1'b0);
    bundle(32'h330);
    set_bop(OpHalt);
    expect_commit("HALT bundle");
    tick();
    idle();
    check("HALT bundle at W", io.halted === 1'b0 && io.run === 1'b0);
    tick();
    check("HALT stops the core",
          io.halted === 1'b1 && io.reason === HaltInstr &&
          io.dpc === 32'h33c && io.reset_state === 1'b0);
    command(1'b0);
    check("resume after HALT", io.run === 1'b1);
    bundle(32'h33c);
    expect_commit("bundle after HALT");
    tick();
    idle();
  endtask

  task automatic test_halt_in_vote();
    start();
    mismatch_bundle(32'h600, 32'h60c);
    settle();
    check("vote started", u_dut.vote_start === 1'b1);
    third_mode = ThirdOrig;
    tick();
    halt_req = 1'b1;
    trap_req = 1'b1;
    wait_vote_phase();
    expect_commit("voted bundle commits under a halt request");
    tick();
    idle();
    settle();
    check("halt at the vote boundary",
          io.c_halt === 1'b1 && io.c_trap === 1'b0 &&
          io.redirect === 1'b1 && io.redirect_pc === 32'h60c);
    tick();
    check("halted after the vote",
          io.halted === 1'b1 && io.reason === HaltRequest &&
          io.dpc === 32'h60c && io.break_hit === '0 && io.watch_hit === '0);
    halt_req = 1'b0;
    trap_req = 1'b0;
    dbg_write("clear the vote's mark", CsrFaultVec, 0);
    command(1'b0);
    bundle(32'h60c);
    expect_commit("next bundle after the vote halt");
    tick();

    // a vote that ends in a machine check enters it before the halt
    mismatch_bundle(32'h610, 32'h61c);
    settle();
    check("vote started", u_dut.vote_start === 1'b1);
    third_mode = ThirdOther;
    tick();
    halt_req = 1'b1;
    wait_vote_phase();
    expect_trap("machine check of the vote under a halt request", CauseMcheck, 32'd11, 32'h610,
                McNoMajority);
    tick();
    idle();
    settle();
    check("no halt at the boundary after a machine check", io.c_halt === 1'b0);
    bundle(Tvec);
    expect_halt("halt before the machine-check handler", Tvec, HaltRequest);
    halt_req = 1'b0;
    idle();
  endtask

  task automatic test_step();
    start();
    halt_req = 1'b1;
    bundle(32'h400);
    expect_halt("halt before the step", 32'h400, HaltRequest);
    halt_req = 1'b0;

    command(1'b1);
    bundle(32'h400);
    expect_commit("stepped bundle commits");
    tick();
    bundle(32'h40c);
    expect_halt("step after a commit", 32'h40c, HaltStep);

    command(1'b1);
    bundle(32'h40c);
    io.c_next_pc = 32'h412;
    set_bop(OpTrap, 24'd9);
    expect_trap("stepped TRAP", CauseTrap, 32'd9, 32'h412);
    tick();
    bundle(Tvec);
    expect_halt("step halts before the handler", Tvec, HaltStep);
    dbg_read("stepped trap entered", CsrStatus, 64'h11);

    command(1'b1);
    bundle(Tvec);
    io.irq_req = 1'b1;
    io.irq_src = 6'd5;
    expect_trap("interrupt taken by the stepped bundle", CauseInterrupt, 32'd5, Tvec);
    tick();
    bundle(Tvec);
    expect_halt("step halts after the interrupt entry", Tvec, HaltStep);

    command(1'b1);
    mismatch_bundle(Tvec, Tvec + 32'h20);
    settle();
    check("stepped mismatch is voted", u_dut.vote_start === 1'b1);
    third_mode = ThirdOrig;
    wait_vote_phase();
    expect_commit("stepped bundle commits with the majority");
    tick();
    idle();
    settle();
    check("step halts at the vote boundary",
          io.c_halt === 1'b1 && io.c_trap === 1'b0 && io.redirect_pc === Tvec + 32'h20);
    tick();
    check("step reason after the vote",
          io.halted === 1'b1 && io.reason === HaltStep && io.dpc === Tvec + 32'h20);
    dbg_write("clear the vote's mark", CsrFaultVec, 0);

    command(1'b1);
    bundle(Tvec + 32'h20);
    set_bop(OpHalt);
    expect_commit("stepped HALT");
    tick();
    idle();
    tick();
    check("stepped HALT gives reason HALT",
          io.halted === 1'b1 && io.reason === HaltInstr && io.dpc === Tvec + 32'h2c);
  endtask

  task automatic test_break_watch();
    start();
    bundle(32'h500);
    io.c_break = 4'b0100;
    expect_halt("breakpoint", 32'h500, HaltBreak, 4'b0100);

    command(1'b0);
    bundle(32'h500);
    io.c_break = 4'b0100;
    expect_commit("first bundle after resume ignores its breakpoint");
    tick();
    bundle(32'h50c);
    io.c_break = 4'b0001;
    expect_halt("next breakpoint", 32'h50c, HaltBreak, 4'b0001);

    command(1'b0);
    bundle(32'h50c);
    io.c_break = 4'b0001;
    expect_commit("breakpoint skipped after resume");
    tick();
    bundle(32'h518);
    io.c_watch[1][0] = 1'b1;
    expect_halt("watchpoint", 32'h518, HaltWatch, '0, 2'b01);

    command(1'b0);
    bundle(32'h518);
    io.c_watch[1][0] = 1'b1;
    expect_commit("watchpoint skipped after resume");
    tick();
    bundle(32'h520);
    io.c_break = 4'b1000;
    io.c_watch[0][1] = 1'b1;
    expect_halt("breakpoint and watchpoint", 32'h520, HaltBreak, 4'b1000, 2'b10);

    command(1'b1);
    bundle(32'h520);
    io.c_break = 4'b1000;
    io.c_watch[0][1] = 1'b1;
    expect_commit("step from a breakpoint");
    tick();
    bundle(32'h52c);
    io.c_break = 4'b0010;
    expect_halt("breakpoint ranks above step", 32'h52c, HaltBreak, 4'b0010);

    command(1'b1);
    bundle(32'h52c);
    io.c_break = 4'b0010;
    expect_commit("stepped bundle");
    tick();
    halt_req = 1'b1;
    bundle(32'h538);
    expect_halt("step ranks above request", 32'h538, HaltStep);

    command(1'b0);
    bundle(32'h538);
    expect_halt("request on the first bundle", 32'h538, HaltRequest);

    halt_req = 1'b0;
    command(1'b0);
    bundle(32'h538);
    io.c_watch[0][0] = 1'b1;
    expect_commit("first bundle ignores its watchpoint");
    tick();
    halt_req = 1'b1;
    bundle(32'h544);
    io.c_watch[0][0] = 1'b1;
    expect_halt("watchpoint ranks above request", 32'h544, HaltWatch, '0, 2'b01);
    halt_req = 1'b0;

    command(1'b0);
    bundle(32'h544);
    expect_commit("bundle after the watchpoint");
    tick();
    bundle(32'h52c);
    io.c_watch[0][0] = 1'b1;
    io.c_break = 4'b0010;
    expect_halt("breakpoint ranks above watchpoint", 32'h52c, HaltBreak, 4'b0010, 2'b01);

    // a trapping first bundle leaves the handler's breakpoint armed
    command(1'b0);
    bundle(32'h52c);
    io.c_break = 4'b0010;
    io.c_exc   = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'h1234};
    expect_trap("first bundle traps", CauseIllegal, 32'h1234, 32'h52c);
    tick();
    bundle(Tvec);
    io.c_break = 4'b0001;
    expect_halt("handler breakpoint", Tvec, HaltBreak, 4'b0001);
  endtask

  task automatic test_debug_csr();
    logic [31:0] rdata;
    logic [31:0] retired;
    logic err;
    start();
    dbg_csr(1'b0, CsrStatus, 0, rdata, err);
    check("debug CSR read while running refused", err === 1'b1 && rdata === '0);

    // a refused debug write must leave the CSR port to a committing CSRW
    dbg_csr_req   = 1'b1;
    dbg_csr_we    = 1'b1;
    dbg_csr_addr  = CsrScratch;
    dbg_csr_wdata = Xlen'(8'h77);
    csr_write(CsrScratch, 64'h5c);
    dbg_csr_req = 1'b0;
    dbg_csr_we  = 1'b0;
    tick();
    expect_csr("CSRW beside a debug write while running", CsrScratch, 64'h5c);
    halt_req = 1'b1;
    bundle(32'h800);
    expect_halt("halt for CSR access", 32'h800, HaltRequest);
    halt_req = 1'b0;

    dbg_read("STATUS", CsrStatus, 64'h1);
    dbg_write("SCRATCH", CsrScratch, 64'h5a5a_1234);
    dbg_read("SCRATCH read back", CsrScratch, 64'h5a5a_1234);
    dbg_csr(1'b0, CsrRetired, 0, retired, err);
    dbg_write("MCAUSE is read-only", CsrMcause, 64'h3, 1'b1);
    dbg_read("MCAUSE unchanged", CsrMcause, 0);
    dbg_write("CYCLE is read-only", CsrCycle, 0, 1'b1);
    dbg_csr(1'b0, 12'h07e, 0, rdata, err);
    check("undefined CSR refused", err === 1'b1 && rdata === '0);
    dbg_write("undefined CSR write refused", 12'h083 + 12'd4, 64'h1, 1'b1);
    dbg_write("FLAGS", CsrFlags, 64'hff);
    dbg_read("FLAGS keeps the sticky bits", CsrFlags, 64'hf9);
    dbg_read("debug accesses do not retire", CsrRetired, 64'(retired));
    dbg_write("FAULTVEC as a ground command", CsrFaultVec, 64'h21);
    check_eq("FAULTVEC written", 64'(io.fault_vec), 64'h21);
    dbg_read("FAULTPERM set by the write", CsrFaultPerm, 64'h21);
    dbg_write("FAULTVEC cleared", CsrFaultVec, 0);
    dbg_write("EPC", CsrEpc, 64'h777);
    dbg_read("EPC bit 0 reads zero", CsrEpc, 64'h776);
    command(1'b0);
    bundle(32'h800);
    expect_commit("bundle after the CSR accesses");
    tick();
    idle();
  endtask

  task automatic test_ground();
    start();

    // while running: applied with the next committing bundle
    ground_req = 1'b1;
    ground_set = 1'b1;
    ground_op  = 5'd4;
    settle();
    check("ground waits for a bundle", io.ground_done === 1'b0);
    bundle(32'h700);
    io.c_next_pc = 32'h70c;
    expect_commit("bundle carrying the ground command");
    check("ground applied with the bundle",
          io.ground_done === 1'b1 && io.c_ground === 1'b1 &&
          io.redirect === 1'b1 && io.redirect_pc === 32'h70c);
    tick();
    ground_req = 1'b0;
    idle();
    check_eq("ground retires A1 ALU", 64'(io.fault_vec), 64'h10);
    fault_read("FAULTVEC readout", 8'h00, 64'h10);
    fault_read("FAULTPERM readout", 8'h01, 64'h10);
    fault_read("unused select reads zero", 8'h03, 0);

    // on top of a FAULTVEC write of the same bundle
    ground_req = 1'b1;
    ground_set = 1'b0;
    ground_op  = 5'd1;
    csr_write(CsrFaultVec, 64'h3);
    ground_req = 1'b0;
    check_eq("ground on top of FAULTVEC", 64'(io.fault_vec), 64'h1);
    csr_write(CsrFaultVec, 0);

    // not with the voted bundle
    mismatch_bundle(32'h710, 32'h71c);
    settle();
    check("vote started", u_dut.vote_start === 1'b1);
    third_mode = ThirdOrig;
    ground_req = 1'b1;
    ground_set = 1'b1;
    ground_op  = 5'd2;
    for (int cycles = 0; !u_dut.vote_phase && cycles < 40; cycles++) begin
      check("no ground during the vote", io.ground_done === 1'b0);
      tick();
    end
    check("vote phase reached", u_dut.vote_phase === 1'b1);
    expect_commit("voted bundle");
    check("no ground with the voted bundle", io.ground_done === 1'b0);
    tick();
    bundle(32'h71c);
    expect_commit("bundle after the vote");
    check("ground with the bundle after the vote", io.ground_done === 1'b1);
    tick();
    ground_req = 1'b0;
    idle();
    check_eq("vote mark and ground", 64'(io.fault_vec), 64'h14);
    fault_read("bucket of A1 charged", 8'h05, 64'h8);
    fault_read("FAULTCOUNT1_0", 8'h14, 64'h1);
    fault_read("FLOGSTAT", 8'h02, 64'h1);
    fault_read("record 0 word 1, PC", 8'h81, xmask(64'h710) | 64'h700);

    // while halted: in the next cycle
    halt_req = 1'b1;
    bundle(32'h728);
    expect_halt("halt for ground", 32'h728, HaltRequest);
    halt_req   = 1'b0;
    ground_req = 1'b1;
    ground_set = 1'b0;
    ground_op  = 5'd4;
    settle();
    check("ground applied while halted", io.ground_done === 1'b1 && io.c_ground === 1'b0);
    tick();
    ground_req = 1'b0;
    check_eq("ground clears A1 ALU", 64'(io.fault_vec), 64'h4);
    fault_read("bucket of A1 cleared", 8'h05, 0);
    dbg_write("clear the marks", CsrFaultVec, 0);
  endtask

  task automatic test_soft_reset();
    start();
    csr_write(CsrFaultVec, 64'h2);
    bundle(32'h900);
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1, 1), 64'h5a);
    expect_trap("machine check before the soft reset", CauseMcheck, 32'd2, 32'h900, McBothMarked);
    tick();
    idle();
    check("machine_check raised", io.machine_check === 1'b1);
    io.fetch_enable = 1'b0;
    core_rst_n = 1'b0;
    tick();
    tick();
    core_rst_n = 1'b1;
    settle();
    check("soft reset clears machine_check", io.machine_check === 1'b0);
    check("soft reset gives the reset state",
          io.reset_state === 1'b1 &&
          io.reason === HaltReset && io.dpc === 32'h0 && io.halted === 1'b1);
    check_eq("soft reset keeps the fault vector", 64'(io.fault_vec), 64'h2);
    dbg_read("soft reset clears TVEC", CsrTvec, 0);
    dbg_write("clear the marks", CsrFaultVec, 0);
    io.fetch_enable = 1'b1;
    tick();
    check("fetch_enable starts the core after a soft reset", io.run === 1'b1);
  endtask


  // RANDOM BUNDLES AGAINST THE MODEL
  function automatic int pick(input int limit);
    return int'($urandom % limit);
  endfunction

  function automatic bit chance(input int percent);
    return pick(100) < percent;
  endfunction

  function automatic int other_slot(input int slot);
    int partner;
    partner = pick(NumAslots - 1);
    if (partner >= slot) partner++;
    return partner;
  endfunction

  function automatic aop_t random_op(input bit accumulate, input int dst, input bit mod,
                                     input int refreg, input int reffu, input bit same);
    aop_t op;
    if (accumulate) op = mac(dst, pick(NumRegs), pick(NumRegs), mod, refreg, reffu, same);
    else op = alu(dst, pick(NumRegs), pick(NumRegs), mod, refreg, reffu, same);
    if (accumulate) op.rd_acc = chance(70);
    op.rd_src1 = chance(80);
    op.rd_src2 = chance(60);
    op.rd_src3 = chance(10);
    op.err_opc = chance(8);
    if (chance(3)) op.reffu = FuIdW'(pick(4));
    if (chance(3)) op.refreg = TrfIdxW'(pick(TrfEntries));
    return op;
  endfunction

  task automatic random_bundle(input pair_model model, input logic [31:0] pc);
    bit used[NumAslots];
    logic [AccW-1:0] value;
    foreach (used[s]) used[s] = 1'b0;
    bundle(pc);
    io.c_next_pc = pc + 32'd12 + (chance(20) ? 32'h40 : 32'h0);
    io.c_valid   = chance(92);
    io.c_hold    = chance(5);

    // same-bundle pair
    if (chance(35)) begin
      int   first = pick(NumAslots);
      int   second = other_slot(first);
      bit   accumulate = chance(30);
      int   dst = accumulate ? pick(NumAcc) : pick(NumRegs);
      int   refreg = pick(TrfEntries);
      aop_t op = random_op(accumulate, dst, 1'b0, refreg, second, 1'b1);
      value = AccW'({$urandom, $urandom});
      set_aop(first, op, 64'(value));
      op.mod = 1'b1;
      op.reffu = FuIdW'(first);
      op.err_opc = chance(8);
      set_aop(second, op, chance(90) ? 64'(value) : 64'({$urandom, $urandom}));
      used[first]  = 1'b1;
      used[second] = 1'b1;
    end

    // split halves on the other slots
    for (int s = 0; s < NumAslots; s++) begin
      if (!used[s] && chance(45)) begin
        int open = -1;
        for (int tries = 0; tries < 4 && open < 0; tries++) begin
          int e = pick(TrfEntries);
          if (model.trf[e].live && model.trf[e].slot != s && model.trf[e].depth == model.depth)
            open = e;
        end
        if (open >= 0 && chance(60)) begin
          entry_t entry = model.trf[open];
          aop_t   op = random_op(entry.dst_acc, entry.dst, 1'b1, open, entry.slot, 1'b0);
          if (entry.opclass != int'(OpcAlu) && entry.opclass != int'(OpcMac)) op.opclass = OpcShf;
          set_aop(s, op, chance(90) ? 64'(entry.value) : 64'({$urandom, $urandom}), chance(95
                  ) ? entry.flags : 8'h01);
        end else begin
          bit accumulate = chance(30);
          int dst = accumulate ? pick(NumAcc) : pick(NumRegs);
          int refreg = pick(TrfEntries);
          for (int tries = 0; tries < 4 && model.trf[refreg].live; tries++) begin
            refreg = pick(TrfEntries);
          end
          set_aop(s, random_op(accumulate, dst, 1'b0, refreg, other_slot(s), 1'b0), 64'({
                  $urandom, $urandom}), chance(10) ? 8'h01 : 8'h00);
        end
      end
    end

    // load-store and branch slots
    if (chance(20)) begin
      int l = pick(NumLslots);
      io.c_lop[l] = '0;
      io.c_lop[l].valid = 1'b1;
      io.c_lop[l].reg_idx = RegFieldW'(pick(NumRegs));
      if (chance(50)) begin
        io.c_lop[l].opcode  = OpLd;
        io.c_lop[l].wr_reg  = 1'b1;
        io.c_lop[l].wr_pair = chance(30);
      end else begin
        io.c_lop[l].opcode  = OpSt;
        io.c_lop[l].rd_reg  = 1'b1;
        io.c_lop[l].rd_pair = chance(30);
      end
      if (io.c_lop[l].wr_pair || io.c_lop[l].rd_pair) io.c_lop[l].reg_idx[0] = 1'b0;
    end
    // Handlers mostly return at once, or drop their own pairs first.
    if (model.depth > 0 && chance(60)) begin
      bit open = 1'b0;
      for (int e = 0; e < TrfEntries; e++) begin
        if (model.trf[e].live && model.trf[e].depth == model.depth) open = 1'b1;
      end
      for (int s = 0; s < NumAslots; s++) begin
        if (io.c_aop[s].valid && !io.c_aop[s].same_bundle && chance(90)) io.c_aop[s] = '0;
      end
      if (open && chance(70)) set_bop(OpTrfdrop, 24'(model.depth));
      else set_bop(OpRte);
    end else if (chance(4)) begin
      set_bop(OpTrap, 24'(pick(65536)));
    end else if (chance(3)) begin
      set_bop(OpTrfdrop, 24'(pick(model.depth + 1)));
    end else if (chance(10)) begin
      set_bop(OpBr);
      io.c_bop.rs = RegFieldW'(pick(NumRegs));
      io.c_bop.rd_reg = 1'b1;
    end
    if (chance(2))
      io.c_exc = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: $urandom};
  endtask

  task automatic test_random(input int unsigned seed, input int count);
    pair_model model;
    int commits = 0;
    int traps = 0;
    int schedule = 0;
    int mismatches = 0;
    int depth_overflows = 0;
    int marked_pairs = 0;
    int votes = 0;
    model = new();
    void'($urandom(seed));
    start();
    for (int n = 0; n < count; n++) begin
      logic [31:0] pc;
      pc = 32'h1000 + 32'(n) * 32'd16;
      random_bundle(model, pc);
      settle();
      model.predict(io.c_valid, io.c_hold, io.c_exc, io.c_aop, io.c_ares, io.c_aflags, io.c_lop,
                    io.c_bop);
      if (model.vote) begin
        expect_vote($sformatf("random %0d", n), ThirdDup);
        votes++;
        // A voted bundle held by the load-store unit waits at C, then commits.
        if (io.c_hold) begin
          check($sformatf("random %0d: voted bundle waits for the hold", n),
                io.c_commit === 1'b0 && io.c_trap === 1'b0);
          tick();
          io.c_hold = 1'b0;
          settle();
          model.predict(io.c_valid, io.c_hold, io.c_exc, io.c_aop, io.c_ares, io.c_aflags, io.c_lop,
                        io.c_bop);
        end
      end
      check_eq($sformatf("random %0d: commit", n), 64'(io.c_commit), 64'(model.commit));
      check_eq($sformatf("random %0d: trap", n), 64'(io.c_trap), 64'(model.trap));
      if (model.trap) begin
        check_eq($sformatf("random %0d: cause", n), 64'(io.trap_cause), 64'(model.cause));
        check_eq($sformatf("random %0d: tval", n), 64'(io.trap_tval), 64'(model.tval));
        check_eq($sformatf("random %0d: epc", n), 64'(io.trap_epc),
                 64'(model.cause == CauseTrap ? io.c_next_pc : pc));
        if (model.cause == CauseMcheck) begin
          check_eq($sformatf("random %0d: mcause", n), 64'(io.trap_mcause), 64'(model.mcause));
        end
        traps++;
        if (model.cause == CauseSchedule) schedule++;
        if (model.cause == CauseMcheck && model.mcause == McMismatch) mismatches++;
        if (model.cause == CauseMcheck && model.mcause == McBothMarked) marked_pairs++;
        if (model.cause == CauseMcheck && model.mcause == McDepth) depth_overflows++;
      end
      if (model.commit) commits++;
      check_eq($sformatf("random %0d: wb_en", n), 64'(io.c_wb_en & {NumAslots{io.c_commit}}),
               64'(model.wb_en));
      for (int s = 0; s < NumAslots; s++) begin
        if (model.wb_en[s]) begin
          check_eq($sformatf("random %0d: wb_val %0d", n, s), 64'(io.c_wb_val[s]),
                   64'(model.wb_val[s]));
        end
      end
      tick();
      model.update();
      check_eq($sformatf("random %0d: TRF live", n), 64'(u_dut.trf_live), 64'(model.live_vector()));
      check_eq($sformatf("random %0d: unchecked registers", n), 64'(u_dut.reg_unchecked),
               64'(model.reg_vector()));
      check_eq($sformatf("random %0d: trap depth", n), 64'(u_dut.depth), 64'(model.depth));
    end
    idle();
    $display("random seed %0d: %0d bundles, %0d commits, %0d traps", seed, count, commits, traps);
    $display("  traps: %0d schedule, %0d mismatch, %0d both marked, %0d depth overflow", schedule,
             mismatches, marked_pairs, depth_overflows);
    $display("  votes: %0d", votes);
  endtask

  // GENERATOR VOTES
  // The load-store stand-in answers a third request two cycles later with
  // the AGU copy, the checker copy or a value that equals neither.
  typedef enum int {
    GenThirdAgu,
    GenThirdChk,
    GenThirdOther
  } gen_third_e;

  gen_third_e gen_mode = GenThirdAgu;
  logic [1:0] third_ask_q = '0;
  logic [1:0][LsIdxW-1:0] third_access_q = '0;
  int third_asks[$];  // generator index 2l+g of every request
  int third_access_seen[$];
  nd_vote_pkg::flog_record_t gen_records[$];

  always @(posedge clk) begin
    third_ask_q[1] <= third_ask_q[0];
    third_access_q[1] <= third_access_q[0];
    third_ask_q[0] <= io.third_req === 1'b1;
    third_access_q[0] <= io.third_access;
    if (io.third_req === 1'b1) begin
      third_asks.push_back(2 * int'(io.third_slot) + int'(io.third_chk));
      third_access_seen.push_back(int'(io.third_access));
    end
    if (u_dut.u_vote.gen_vote === 1'b1) gen_records.push_back(u_dut.u_vote.gen_record);
  end

  always_comb begin
    gen_c_t copies;
    copies = io.c_gen[third_access_q[1]];
    io.third_valid = third_ask_q[1];
    unique case (gen_mode)
      GenThirdAgu: io.third_value = copies.agu_value;
      GenThirdChk: io.third_value = copies.chk_value;
      default: io.third_value = copies.agu_value ^ copies.chk_value ^ 64'h1_0000_0004;
    endcase
  end

  function automatic int next_slot(int l);
    return (l + 1) % NumLslots;
  endfunction

  function automatic int marks_of_gens();
    int marks;
    marks = 0;
    for (int l = 0; l < NumLslots; l++) marks |= int'(io.gen_vec[l]) << (2 * l);
    return marks;
  endfunction

  // Third generator as the generator rules give it: the AGU of the slot
  // outside the pair, else the lowest healthy generator outside every voted pair.
  function automatic int ref_third(int access, int marks, int voted);
    int busy;
    int own;
    busy = 0;
    for (int l = 0; l < NumLslots; l++) begin
      if (voted[l]) busy |= (1 << (2 * l)) | (1 << (2 * next_slot(l) + 1));
    end
    own = 2 * next_slot(next_slot(access));
    if (!marks[own] && !busy[own]) return own;
    for (int g = 0; g < 2 * NumLslots; g++) begin
      if (!marks[g] && !busy[g]) return g;
    end
    return 7;
  endfunction

  task automatic set_gen(input int l, input logic [63:0] agu, input logic [63:0] chk,
                         input bit agu_err = 1'b0, input bit chk_err = 1'b0);
    io.c_gen[l] = '{
        valid: 1'b1,
        diff: agu != chk,
        agu_err: agu_err,
        chk_err: chk_err,
        agu_value: agu,
        chk_value: chk
    };
  endtask

  // Runs the vote of the bundle at C and stops in its last cycle at C:
  // the rewind to k, the boundary trap before k or the machine check.
  task automatic expect_gen_vote(input string name, input gen_third_e mode, input int bound,
                                 output int cycles, input bit raise_irq = 1'b0,
                                 input bit raise_halt = 1'b0);
    settle();
    check({name, ": held for a generator vote"},
          io.c_commit === 1'b0 && io.c_trap === 1'b0 && io.c_halt === 1'b0 &&
          io.c_ext_go === 1'b0 && u_dut.vote_start === 1'b1);
    gen_mode = mode;
    third_asks.delete();
    third_access_seen.delete();
    gen_records.delete();
    cycles = 0;
    do begin
      tick();
      cycles++;
      if (cycles == 1 && raise_irq) begin
        io.irq_req = 1'b1;
        io.irq_src = 6'd3;
      end
      if (cycles == 1 && raise_halt) halt_req = 1'b1;
      settle();
      if (!u_dut.vote_phase && !u_dut.boundary) begin
        check({name, ": k neither commits nor traps during the vote"},
              io.c_commit === 1'b0 && io.c_trap === 1'b0 && io.c_ext_go === 1'b0);
      end
    end while (!u_dut.vote_phase && cycles < 40);
    check({name, $sformatf(": votes end within %0d cycles", bound)}, cycles <= bound);
    check({name, ": k does not commit after a generator vote"}, io.c_commit === 1'b0);
  endtask

  task automatic expect_rewind(input string name);
    settle();
    check({name, ": replay restarts at k"},
          vio.rewind_k === 1'b1 && io.c_commit === 1'b0 && io.c_trap === 1'b0 &&
          io.c_halt === 1'b0 && vio.replay === 1'b0);
    tick();
    idle();
    settle();
    check({name, ": replay after the rewind"}, vio.replay === 1'b1 && vio.rewind_k === 1'b0);
  endtask

  task automatic check_gen_record(input string name, input int access, input int third,
                                  input int marked, input vote_outcome_e outcome,
                                  input logic [63:0] agu, input logic [63:0] chk,
                                  input logic [63:0] third_value);
    nd_vote_pkg::flog_record_t r;
    check({name, ": one generator record"}, gen_records.size() == 1);
    if (gen_records.size() == 0) return;
    r = gen_records[0];
    check({name, ": record names generators"}, r.gen === 1'b1);
    check_eq({name, ": record PC"}, 64'(r.pc), 64'(io.c_pc));
    check_eq({name, ": record AGU"}, 64'(r.orig_slot), 64'(2 * access));
    check_eq({name, ": record checker"}, 64'(r.dup_slot), 64'(2 * next_slot(access) + 1));
    check_eq({name, ": record third"}, 64'(r.third_slot), 64'(third));
    check_eq({name, ": record marked"}, 64'(r.marked), 64'(marked));
    check_eq({name, ": record outcome"}, 64'(r.outcome), 64'(outcome));
    check_eq({name, ": record AGU address"}, 64'(r.orig_value), 64'(AccW'(agu[31:0])));
    check_eq({name, ": record checker address"}, 64'(r.dup_value), 64'(AccW'(chk[31:0])));
    check_eq({name, ": record third address"}, 64'(r.third_value), 64'(AccW'(third_value[31:0])));
    check_eq({name, ": record AGU pointer"}, 64'(r.orig_ptr), agu[63:32]);
    check_eq({name, ": record checker pointer"}, 64'(r.dup_ptr), chk[63:32]);
    check_eq({name, ": record third pointer"}, 64'(r.third_ptr), third_value[63:32]);
    check_eq({name, ": record flags"}, 64'({r.orig_flags, r.dup_flags, r.third_flags}), 0);
  endtask

  task automatic test_gen_vote();
    int cycles;
    int third;
    logic [63:0] agu;
    logic [63:0] chk;
    start();

    // third agrees with the AGU: the checker of L0, in slot L1, is outvoted
    agu = 64'h0000_1008_0000_1000;
    chk = 64'h0000_1008_0000_1400;
    bundle(32'h1000);
    io.c_next_pc = 32'h100c;
    set_gen(0, agu, chk);
    io.c_ext_pending = 1'b1;
    io.c_lexc[1] = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: 32'h33};
    io.c_exc = '{valid: 1'b1, cause: CauseIllegal, mcause: McNone, tval: 32'h5};
    third = ref_third(0, marks_of_gens(), 'b001);
    expect_gen_vote("generator vote, AGU kept", GenThirdAgu, 10, cycles);
    check_eq("one third request", 64'(third_asks.size()), 1);
    if (third_asks.size() == 1) begin
      check_eq("third generator", 64'(third_asks[0]), 64'(third));
      check_eq("third access", 64'(third_access_seen[0]), 0);
    end
    check_gen_record("AGU kept, values", 0, third, 3, VoteMarked, agu, chk, agu);
    expect_rewind("AGU kept");
    check_eq("checker of L0 marked", 64'(io.gen_vec[1]), 64'b10);
    expect_csr("FAULTVEC generator bit 19", CsrFaultVec, 64'h8_0000);
    expect_csr("LSBUCKET1 checker level", CsrLsBucket0 + 12'd1, 64'h0800);
    fault_read("LSBUCKET1 readout", 8'h09, 64'h0800);
    fault_read("FAULTVEC readout", 8'h00, 64'h8_0000);

    // the replayed k sees the checker marked and commits without a vote
    bundle(32'h1000);
    io.c_next_pc = 32'h100c;
    set_gen(0, agu, chk, 1'b0, 1'b1);
    expect_commit("replayed k with the checker marked");
    check("no vote for one marked generator", u_dut.vote_start === 1'b0);
    tick();

    // clear run of a marked checker: eight agreeing compares clear the mark
    for (int n = 0; n < int'(ClearRunReset); n++) begin
      bundle(32'h1010 + 32'(n) * 32'h10);
      set_gen(0, agu, agu, 1'b0, 1'b1);
      expect_commit($sformatf("agreeing compare %0d", n));
      tick();
    end
    idle();
    check_eq("clear run clears the checker", 64'(io.gen_vec[1]), 0);

    // third agrees with the checker: the AGU of L2 is outvoted
    agu = 64'h0000_2000_0000_3ff0;
    chk = 64'h0000_2000_0000_2ff0;
    bundle(32'h1100);
    set_gen(2, agu, chk);
    third = ref_third(2, marks_of_gens(), 'b100);
    expect_gen_vote("generator vote, checker kept", GenThirdChk, 10, cycles);
    check("third of L2 is the AGU of L1",
          third == 2 && third_asks.size() == 1 && third_asks[0] == third);
    check_gen_record("checker kept", 2, third, 4, VoteMarked, agu, chk, chk);
    expect_rewind("checker kept");
    check_eq("AGU of L2 marked", 64'(io.gen_vec[2]), 64'b01);
    expect_csr("FAULTVEC generator bit 20", CsrFaultVec, 64'h10_0000);
    csr_write(CsrFaultVec, 0);

    // no majority: machine check at k
    bundle(32'h1200);
    set_gen(1, 64'h10, 64'h20);
    expect_gen_vote("generator vote without a majority", GenThirdOther, 10, cycles);
    expect_trap("generator no majority", CauseMcheck, 32'd11, 32'h1200, McNoMajority);
    check_eq("no generator marked", 64'(marks_of_gens()), 0);
    check("record of the failed vote",
          gen_records.size() == 1 && gen_records[0].outcome == VoteMcheck &&
          gen_records[0].marked == 3'd7);
    tick();
    idle();
    rte(32'h1200);

    // two accesses and an arithmetic pair in one episode
    agu = 64'h0000_0040_0000_0040;
    bundle(32'h1300);
    io.c_next_pc = 32'h130c;
    set_aop(0, alu(3, 1, 2, 0, 4, 1, 1), 64'h5a);
    set_aop(1, alu(3, 1, 2, 1, 4, 0, 1), 64'h5b);
    set_gen(0, agu, agu + 64'h4);
    set_gen(1, agu + 64'h8, agu + 64'hc);
    third_mode = ThirdOrig;
    check_eq("third of L0 beside a voted L1", 64'(ref_third(0, 0, 'b011)), 4);
    check_eq("third of L1 beside a voted L0", 64'(ref_third(1, 0, 'b011)), 1);
    expect_gen_vote("two accesses and a pair", GenThirdAgu, 14, cycles);
    check("two third requests, L0 first",
          third_asks.size() == 2 && third_asks[0] == 4 && third_asks[1] == 1 &&
          third_access_seen[0] == 0 && third_access_seen[1] == 1);
    check_eq("two generator records", 64'(gen_records.size()), 2);
    check_eq("no majority value kept", 64'(u_dut.fix), 0);
    expect_rewind("two accesses and a pair");
    check_eq("checkers of L0 and L1 marked", 64'(marks_of_gens()), 64'b10_1000);
    expect_csr("duplicate's ALU and both checkers", CsrFaultVec, 64'h28_0010);
    csr_write(CsrFaultVec, 0);

    // no eligible third: transient, replay, and machine check on a repeat
    csr_write(CsrFaultVec, 64'h36_0000);
    agu = 64'h0000_0100_0000_0100;
    bundle(32'h1400);
    set_gen(0, agu, agu + 64'h10);
    check_eq("no third left", 64'(ref_third(0, marks_of_gens(), 'b001)), 7);
    expect_gen_vote("no eligible third", GenThirdAgu, 8, cycles);
    check_eq("no third request", 64'(third_asks.size()), 0);
    check_gen_record("no eligible third", 0, 7, 7, VoteTransient, agu, agu + 64'h10, 0);
    expect_rewind("no eligible third");
    bundle(32'h1400);
    set_gen(0, agu, agu + 64'h10);
    expect_trap("mismatch again after the replay", CauseMcheck, 32'd7, 32'h1400, McAgu);
    tick();
    idle();
    rte(32'h1400);

    bundle(32'h1500);
    set_gen(0, agu, agu + 64'h10);
    expect_gen_vote("no eligible third, second time", GenThirdAgu, 8, cycles);
    expect_rewind("no eligible third, second time");
    bundle(32'h1500);
    set_gen(0, agu, agu);
    expect_commit("replayed k agrees");
    tick();
    bundle(32'h1500);
    set_gen(0, agu, agu + 64'h10);
    settle();
    check("retry ends with the commit of k", u_dut.vote_start === 1'b1 && u_dut.gen_retry === 1'b0);
    expect_gen_vote("later mismatch of the same bundle is voted", GenThirdAgu, 8, cycles);
    expect_rewind("later mismatch of the same bundle");
    csr_write(CsrFaultVec, 0);

    // both generators marked, with or without a difference
    csr_write(CsrFaultVec, 64'h1_0000 | 64'h8_0000);
    bundle(32'h1600);
    set_gen(0, agu, agu, 1'b1, 1'b1);
    expect_trap("both generators marked", CauseMcheck, 32'd2, 32'h1600, McBothMarked);
    tick();
    idle();
    rte(32'h1600);
    csr_write(CsrFaultVec, 0);

    // a breakpoint keeps its precedence, a watchpoint of k is dropped
    bundle(32'h1700);
    set_gen(0, agu, agu + 64'h10);
    io.c_watch[0] = 2'b01;
    settle();
    check("watchpoint of a mismatching k dropped", io.c_halt === 1'b0 && u_dut.vote_start === 1'b1);
    expect_gen_vote("vote beside a watchpoint", GenThirdAgu, 10, cycles);
    expect_rewind("vote beside a watchpoint");
    csr_write(CsrFaultVec, 0);
  endtask

  // Trap requests and steps around a generator vote.
  task automatic test_gen_requests();
    int cycles;
    logic [63:0] agu;
    agu = 64'h0000_0200_0000_0200;
    start();

    // an interrupt waiting at the end of the votes is taken before k
    bundle(32'h1800);
    io.c_next_pc = 32'h180c;
    set_gen(1, agu, agu + 64'h20);
    expect_gen_vote("generator vote under an interrupt", GenThirdChk, 10, cycles, 1'b1);
    settle();
    check("no rewind under a request", vio.rewind_k === 1'b0 && io.c_trap === 1'b0);
    tick();
    expect_trap("interrupt before the voted bundle", CauseInterrupt, 32'd3, 32'h1800);
    check("no replay after the boundary trap", vio.replay === 1'b0);
    tick();
    idle();
    settle();
    check("one boundary trap", io.c_trap === 1'b0);
    rte(32'h1800);
    csr_write(CsrFaultVec, 0);

    // a debug halt waiting at the end of the votes halts before k
    bundle(32'h1900);
    set_gen(1, agu, agu + 64'h20);
    expect_gen_vote("generator vote under a halt request", GenThirdChk, 10, cycles, 1'b0, 1'b1);
    tick();
    settle();
    check("halt before the voted bundle",
          io.c_halt === 1'b1 && io.c_trap === 1'b0 && io.redirect_pc === 32'h1900);
    tick();
    idle();
    check("halted before k",
          io.halted === 1'b1 && io.dpc === 32'h1900 && io.reason === HaltRequest);
    halt_req = 1'b0;
    dbg_write("clear the generator mark", CsrFaultVec, 0);
    command(1'b0);

    // a step of k: voted, replayed, committed, then the halt
    halt_req = 1'b1;
    bundle(32'h1a00);
    expect_halt("halt before the stepped vote", 32'h1a00, HaltRequest);
    halt_req = 1'b0;
    command(1'b1);
    bundle(32'h1a00);
    io.c_next_pc = 32'h1a0c;
    set_gen(2, agu, agu + 64'h20);
    expect_gen_vote("stepped generator vote", GenThirdAgu, 10, cycles);
    expect_rewind("stepped generator vote");
    bundle(32'h1a00);
    io.c_next_pc = 32'h1a0c;
    set_gen(2, agu, agu + 64'h20, 1'b0, 1'b1);
    expect_commit("stepped k commits after its replay");
    tick();
    bundle(32'h1a0c);
    expect_halt("step halts after the replayed k", 32'h1a0c, HaltStep);
    dbg_write("clear the generator mark", CsrFaultVec, 0);
    command(1'b0);

    // ground commands name generators from 16 on
    ground_req = 1'b1;
    ground_set = 1'b1;
    ground_op  = 5'd21;
    bundle(32'h1b00);
    expect_commit("bundle carrying a generator ground command");
    check("generator ground applied", io.ground_done === 1'b1);
    tick();
    ground_req = 1'b0;
    idle();
    check_eq("ground retires the checker of L2", 64'(io.gen_vec[2]), 64'b10);
    fault_read("FAULTPERM generator bit 21", 8'h01, 64'h20_0000);
    ground_req = 1'b1;
    ground_set = 1'b0;
    ground_op  = 5'd21;
    bundle(32'h1b10);
    expect_commit("bundle carrying a generator clear");
    tick();
    ground_req = 1'b0;
    idle();
    check_eq("ground clears the checker of L2", 64'(io.gen_vec[2]), 0);
  endtask

  initial begin
    $display("build: %0d arithmetic slots, %0d-bit data, %0d registers", NumAslots, Xlen, NumRegs);
    idle();
    io.fetch_enable = 1'b0;
    rst_n = 1'b0;
    test_reset();
    test_same_bundle();
    test_split();
    test_schedule();
    test_traps_with_pairs();
    test_ranking();
    test_depth_overflow();
    test_csr();
    test_loops();
    test_async_and_ext();
    test_random(1, 3000);
    test_random(7, 3000);
    test_halt();
    test_run_control();
    test_halt_in_vote();
    test_step();
    test_break_watch();
    test_debug_csr();
    test_ground();
    test_soft_reset();
    test_gen_vote();
    test_gen_requests();
    $display("%0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("commit unit testbench failed");
    $finish;
  end

endmodule
