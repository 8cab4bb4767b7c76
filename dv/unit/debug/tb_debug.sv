// Self-checking testbench of nd_debug with a behavioural core and two TCM port models.
module tb_debug;
  import nd_pkg::*;
  import tb_debug_pkg::*;

  localparam int unsigned MaxWaits = 200;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // DESIGN UNDER TEST
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic sb_empty = 1'b1;
  logic ext_idle = 1'b1;
  logic machine_check = 1'b0;
  logic soft_rst_n;
  logic core_rst_n;

  nd_debug_if dbg_bus ();
  nd_tcm_if itcm_dbg ();
  nd_tcm_if dtcm_dbg ();

  assign core_rst_n = rst_n && soft_rst_n;

  nd_debug u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .dbg            (dbg_bus.debug),
      .itcm           (itcm_dbg.host),
      .dtcm           (dtcm_dbg.host),
      .sb_empty_i     (sb_empty),
      .ext_idle_i     (ext_idle),
      .machine_check_i(machine_check),
      .soft_rst_no    (soft_rst_n)
  );

  // MODELS
  tb_debug_core u_core (
      .clk_i      (clk),
      .core_rst_ni(core_rst_n),
      .dbg        (dbg_bus.core)
  );

  tb_debug_tcm #(
      .Words(ItcmWords),
      .Tag  (32'h1100)
  ) u_itcm (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (itcm_dbg.mem)
  );

  tb_debug_tcm #(
      .Words(DtcmWords),
      .Tag  (32'h2200)
  ) u_dtcm (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (dtcm_dbg.mem)
  );

  // APB MASTER
  // Signals change on the falling edge, and pready is sampled there.
  logic [31:0] rdata;
  bit err;
  int waits;

  int gap_max = 0;  // idle cycles before a transfer, drawn from 0 to gap_max

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata);
    repeat ($urandom_range(
        gap_max
    )) begin
      @(negedge clk);
      paddr  = 12'($urandom());
      pwrite = $urandom_range(1);
    end
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < MaxWaits) begin
      @(negedge clk);
      waits++;
    end
    check(pready, $sformatf("transfer at %h completes", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic write_ok(logic [11:0] addr, logic [31:0] wdata);
    apb(1'b1, addr, wdata);
    check(!err, $sformatf("write %h to %h answers OKAY", wdata, addr));
  endtask

  task automatic write_err(logic [11:0] addr, logic [31:0] wdata);
    apb(1'b1, addr, wdata);
    check(err, $sformatf("write %h to %h answers pslverr", wdata, addr));
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected);
    apb(1'b0, addr, 32'h0);
    check(!err, $sformatf("read of %h answers OKAY", addr));
    check(rdata === expected, $sformatf("read of %h: %h, expected %h", addr, rdata, expected));
  endtask

  task automatic read_err(logic [11:0] addr);
    apb(1'b0, addr, 32'h0);
    check(err, $sformatf("read of %h answers pslverr", addr));
    check(rdata === 32'h0, $sformatf("read of %h with pslverr returns %h, not zero", addr, rdata));
  endtask

  // REGISTER MAP
  localparam logic [11:0] Dctrl = 12'h000;
  localparam logic [11:0] Dstatus = 12'h004;
  localparam logic [11:0] Dpc = 12'h008;
  localparam logic [11:0] Bp0 = 12'h040;
  localparam logic [11:0] WpAddr0 = 12'h060;
  localparam logic [11:0] WpMask0 = 12'h064;
  localparam logic [11:0] WpCtrl0 = 12'h068;
  localparam logic [11:0] TcmAddr = 12'h100;
  localparam logic [11:0] TcmData = 12'h104;
  localparam logic [11:0] Ground = 12'h280;
  localparam logic [31:0] CmdHalt = 32'h1;
  localparam logic [31:0] CmdResume = 32'h2;
  localparam logic [31:0] CmdStep = 32'h4;
  localparam logic [31:0] CmdSoftReset = 32'h8;

  function automatic logic [31:0] dstatus_of(bit halted, halt_reason_e reason, bit ground = 0,
                                             bit soft_wait = 0);
    return {13'h0, soft_wait, ground, 1'b0, 2'b00, 2'b00, 4'h0, 1'b0, reason, 3'b000, halted};
  endfunction

  // MONITORS
  // Values are sampled at the rising edge. The drain edge is the first one
  // after a SOFTRESET setup phase at which the core is halted, the store
  // buffer empty and the AXI master idle, and the core reset must be seen
  // low at the next SoftResetCycles edges.
  longint edge_count = 0;
  int resume_pulses = 0;
  int step_pulses = 0;
  int soft_falls = 0;
  int soft_low_run = 0;
  bit soft_asked = 1'b0;
  longint drained_edge = -1;
  longint soft_fall_edge = -1;
  bit halt_req_gap = 1'b0;  // halt_req dropped while a DCTRL halt waits on a running core
  bit watch_halt = 1'b0;

  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      soft_asked   = 1'b0;
      soft_low_run = 0;
    end else begin
      resume_pulses += int'(dbg_bus.resume);
      step_pulses += int'(dbg_bus.step);
      if (dbg_bus.resume || dbg_bus.step) begin
        check(dbg_bus.halted, "resume or step only while halted");
      end

      if (soft_rst_n === 1'b0) begin
        soft_low_run++;
        if (soft_low_run == 1) begin
          soft_falls++;
          soft_fall_edge = edge_count;
          soft_asked = 1'b0;
        end
      end else begin
        if (soft_low_run != 0) begin
          check(soft_low_run == SoftResetCycles, $sformatf(
                "soft reset held %0d cycles, expected %0d", soft_low_run, SoftResetCycles));
        end
        soft_low_run = 0;
      end

      if (soft_asked && soft_rst_n && dbg_bus.halted && sb_empty && ext_idle &&
          drained_edge < 0) begin
        drained_edge = edge_count;
      end
      if (psel && !penable && pwrite && paddr[11:2] == 10'h0 && pwdata[3:0] == 4'h8) begin
        soft_asked = 1'b1;
      end

      if (watch_halt && !dbg_bus.halted && !dbg_bus.halt_req) halt_req_gap = 1'b1;
    end
  end

  // TESTS
  task automatic test_reset_values();
    read_expect(Dctrl, 32'h0);
    check(waits == 0, "DCTRL read takes no wait state");
    read_expect(Dstatus, 32'h0000_0001);
    check(waits == 0, "DSTATUS read takes no wait state");
    read_expect(Dpc, 32'h0);
    for (int i = 0; i < NumBreak; i++) read_expect(Bp0 + 12'(4 * i), 32'h0);
    for (int j = 0; j < NumWatch; j++) begin
      read_expect(WpAddr0 + 12'(16 * j), 32'h0);
      read_expect(WpMask0 + 12'(16 * j), 32'h0);
      read_expect(WpCtrl0 + 12'(16 * j), 32'h0);
    end
    read_expect(TcmAddr, 32'h0);
    read_expect(Ground, 32'h0);
    check(dbg_bus.break_en == '0, "breakpoints disabled after reset");
    check(!dbg_bus.halt_req && soft_rst_n, "no halt request or soft reset after reset");
  endtask

  task automatic test_break_watch();
    logic [31:0] values[NumBreak];
    for (int i = 0; i < NumBreak; i++) begin
      values[i] = $urandom();
      write_ok(Bp0 + 12'(4 * i), values[i]);
      check(waits == 0, "BP write takes no wait state");
    end
    for (int i = 0; i < NumBreak; i++) begin
      read_expect(Bp0 + 12'(4 * i), values[i]);
      check(dbg_bus.break_en[i] == values[i][0], $sformatf("BP%0d enable", i));
      check(dbg_bus.break_pc[i][31:1] == values[i][31:1], $sformatf("BP%0d PC bits 31:1", i));
    end
    for (int j = 0; j < NumWatch; j++) begin
      logic [31:0] addr_value;
      logic [31:0] mask_value;
      logic [31:0] ctrl_value;
      addr_value = $urandom();
      mask_value = $urandom();
      ctrl_value = $urandom();
      write_ok(WpAddr0 + 12'(16 * j), addr_value);
      write_ok(WpMask0 + 12'(16 * j), mask_value);
      write_ok(WpCtrl0 + 12'(16 * j), ctrl_value);
      read_expect(WpAddr0 + 12'(16 * j), addr_value);
      read_expect(WpMask0 + 12'(16 * j), mask_value);
      read_expect(WpCtrl0 + 12'(16 * j), {30'h0, ctrl_value[1:0]});
      check(dbg_bus.watch[j].addr == addr_value, $sformatf("WP%0d address", j));
      check(dbg_bus.watch[j].mask == mask_value, $sformatf("WP%0d mask", j));
      check(dbg_bus.watch[j].load == ctrl_value[0], $sformatf("WP%0d loads", j));
      check(dbg_bus.watch[j].store == ctrl_value[1], $sformatf("WP%0d stores", j));
    end
  endtask

  task automatic test_unlisted();
    logic [11:0] holes[] = '{
        12'h00c,
        12'h010,
        12'h03c,
        12'h050,
        12'h05c,
        12'h06c,
        12'h07c,
        12'h080,
        12'h0fc,
        12'h108,
        12'h1fc,
        12'h20c,
        12'h22c,
        12'h230,
        12'h23c,
        12'h284,
        12'h2bc,
        12'h2d8,
        12'h2fc,
        12'h300,
        12'h3fc,
        12'h540,
        12'h57c,
        12'h600,
        12'h7fc,
        12'hc00,
        12'hcfc,
        12'hd0c,
        12'hd5c,
        12'hdfc
    };
    logic [31:0] bp_before;
    apb(1'b0, Bp0, 32'h0);
    bp_before = rdata;
    foreach (holes[k]) begin
      read_err(holes[k]);
      check(waits == 0, $sformatf("unlisted %h answers at once", holes[k]));
      write_err(holes[k], 32'hffff_ffff);
      // bits 1:0 of paddr are ignored
      read_err(holes[k] | 12'h003);
    end
    read_expect(Bp0, bp_before);
    read_expect(Dctrl, 32'h0);

    // read-only registers
    write_err(Dstatus, 32'hffff_ffff);
    write_err(12'h200, 32'h1);
    write_err(12'h21c, 32'h1);
    write_err(12'h27c, 32'h1);
    write_err(12'h220, 32'h1);
    write_err(12'h228, 32'h1);
    write_err(12'h2c0, 32'h1);
    write_err(12'h2d4, 32'h1);
    write_err(12'hd00, 32'h1);
    write_err(12'hdf8, 32'h1);
    write_err(12'he00, 32'h1);
    write_err(12'hffc, 32'h1);

    // paddr bits 1:0 are ignored on listed registers too
    write_ok(Bp0 | 12'h002, 32'h1234_5679);
    read_expect(Bp0 | 12'h001, 32'h1234_5679);
  endtask

  task automatic test_fault_window();
    logic [11:0] addrs[$];
    addrs = '{12'h200, 12'h204, 12'h208};
    for (int n = 0; n < 4; n++) addrs.push_back(12'h210 + 12'(4 * n));
    for (int l = 0; l < 3; l++) addrs.push_back(12'h220 + 12'(4 * l));
    for (int n = 0; n < 4; n++) begin
      for (int c = 0; c < 4; c++) addrs.push_back(12'h240 + 12'(16 * n + 4 * c));
    end
    for (int k = 0; k < 6; k++) addrs.push_back(12'h2c0 + 12'(4 * k));
    for (int r = 0; r < 16; r++) begin
      for (int w = 0; w < 8; w++) addrs.push_back(12'he00 + 12'(32 * r + 4 * w));
      for (int j = 0; j < 3; j++) addrs.push_back(12'hd00 + 12'(16 * r + 4 * j));
    end
    foreach (addrs[k]) begin
      read_expect(addrs[k], fault_value(fault_sel_of(addrs[k])));
      check(waits == 0, $sformatf("fault read at %h takes no wait state", addrs[k]));
    end
    // back to back, with the select of the next address in the setup cycle
    for (int k = 0; k < 8; k++) begin
      logic [11:0] addr;
      addr = addrs[$urandom_range(addrs.size()-1)];
      read_expect(addr, fault_value(fault_sel_of(addr)));
    end
  endtask

  task automatic test_dctrl_rules();
    logic [31:0] multiple[] = '{32'h3, 32'h5, 32'h9, 32'h6, 32'ha, 32'hc, 32'hf};
    int resumes_before;
    int steps_before;
    resumes_before = resume_pulses;
    steps_before   = step_pulses;

    // more than one command bit
    foreach (multiple[k]) write_err(Dctrl, multiple[k]);
    idle(2);
    check(resume_pulses == resumes_before && step_pulses == steps_before,
          "a refused DCTRL write gives no pulse");
    check(!u_dut.soft_pending, "a refused DCTRL write starts no soft reset");
    read_expect(Dctrl, 32'h0);
    write_ok(Dctrl, 32'h0);
  endtask

  task automatic test_run_control();
    int resumes_before;
    // HALT in the reset state turns it into a request halt
    check(dbg_bus.reset_state, "core in the reset state");
    write_ok(Dctrl, CmdHalt);
    idle(3);
    read_expect(Dstatus, dstatus_of(1'b1, HaltRequest));
    read_expect(Dctrl, 32'h0);

    // DPC while halted, bit 0 reads zero
    write_ok(Dpc, 32'h0000_1235);
    check(u_core.dpc_log.size() != 0 && u_core.dpc_log[$] == 32'h0000_1234,
          "DPC write reaches the core with bit 0 clear");
    read_expect(Dpc, 32'h0000_1234);

    // RESUME: one pulse, the core runs
    resumes_before = resume_pulses;
    write_ok(Dctrl, CmdResume);
    idle(2);
    check(resume_pulses == resumes_before + 1, "RESUME gives one pulse");
    read_expect(Dstatus, dstatus_of(1'b0, HaltRequest));

    // the TCM window works while the core runs
    tcm_read(18'h2_0008);
    tcm_write(18'h0_0204, 32'h600d_f00d);

    // refused while running
    write_err(Dctrl, CmdResume);
    write_err(Dctrl, CmdStep);
    write_err(Dpc, 32'h100);
    read_err(Dpc);
    read_err(12'h404);
    write_err(12'h404, 32'h1);
    read_err(12'h500);
    read_err(12'h580);
    read_err(12'h800);
    write_err(12'h8fc, 32'h1);
    check(u_core.state_log.size() == 0, "no state request while running");
    check(resume_pulses == resumes_before + 1, "refused RESUME gives no pulse");

    // HALT held until the core halts
    u_core.halt_delay = 20;
    watch_halt = 1'b0;
    write_ok(Dctrl, CmdHalt);
    watch_halt = 1'b1;
    read_expect(Dctrl, 32'h1);
    wait (dbg_bus.halted);
    watch_halt = 1'b0;
    check(!halt_req_gap, "halt request held until the halt");
    idle(2);
    check(!dbg_bus.halt_req, "halt request dropped once halted");
    read_expect(Dctrl, 32'h0);
    read_expect(Dstatus, dstatus_of(1'b1, HaltRequest));

    // HALT while halted has no effect
    write_ok(Dctrl, CmdHalt);
    idle(1);
    check(!dbg_bus.halt_req && !u_dut.halt_cmd_q, "HALT while halted has no effect");
    read_expect(Dctrl, 32'h0);

    // STEP
    write_ok(Dctrl, CmdStep);
    check(step_pulses == 1, "STEP gives one pulse");
    wait (dbg_bus.halted);
    idle(1);
    read_expect(Dstatus, dstatus_of(1'b1, HaltStep));

    // status bits of the core
    machine_check = 1'b1;
    u_core.dbg.break_hit = 4'b1010;
    u_core.dbg.watch_hit = 2'b01;
    read_expect(Dstatus, 32'h0001_1a31);
    machine_check = 1'b0;
    u_core.dbg.break_hit = '0;
    u_core.dbg.watch_hit = '0;
  endtask

  task automatic state_expect(logic [11:0] addr, dbg_space_e space, logic [11:0] index);
    int logged;
    logic [31:0] value;
    logged = u_core.state_log.size();
    value  = $urandom();
    write_ok(addr, value);
    check(waits > u_core.state_delay, $sformatf("state write at %h waits for state_done", addr));
    check(u_core.state_log.size() == logged + 1, $sformatf("one state request for %h", addr));
    if (u_core.state_log.size() == logged + 1) begin
      check(
          u_core.state_log[$].we && u_core.state_log[$].space == space &&
            u_core.state_log[$].index == index && u_core.state_log[$].wdata == value,
          $sformatf("state write at %h: space %0d index %h", addr, space, index));
    end
    apb(1'b0, addr, 32'h0);
    check(!err, $sformatf("state read at %h answers OKAY", addr));
    if (space == DbgReg && index == 0) begin
      check(rdata == 32'h0, "R0 reads zero");
    end else begin
      check(rdata == value, $sformatf("state read at %h returns the written value", addr));
    end
    if (u_core.state_log.size() == logged + 2) begin
      check(
          !u_core.state_log[$].we && u_core.state_log[$].space == space &&
            u_core.state_log[$].index == index,
          $sformatf("state read at %h: space %0d index %h", addr, space, index));
    end else begin
      check(1'b0, $sformatf("one state request for the read of %h", addr));
    end
  endtask

  task automatic test_core_state();
    check(dbg_bus.halted, "core halted for the state tests");
    for (int d = 0; d < 4; d++) begin
      u_core.state_delay = d;
      state_expect(12'h400, DbgReg, 12'd0);
      state_expect(12'h404, DbgReg, 12'd1);
    end
    u_core.state_delay = 2;
    state_expect(12'h400 + 12'(4 * (NumRegs - 1)), DbgReg, 12'(NumRegs - 1));
    state_expect(12'h500, DbgAccLow, 12'd0);
    state_expect(12'h504, DbgAccHigh, 12'd0);
    state_expect(12'h538, DbgAccLow, 12'd7);
    state_expect(12'h53c, DbgAccHigh, 12'd7);
    state_expect(12'h580, DbgPtr, 12'd0);
    state_expect(12'h5a4, DbgPtr, 12'd9);  // M1
    state_expect(12'h5fc, DbgPtr, 12'd31);  // L7
    state_expect(12'h800, DbgCsr, 12'h000);
    state_expect(12'h8b4, DbgCsr, 12'h02d);
    state_expect(12'hbf4, DbgCsr, 12'h0fd);

    // registers beyond NumRegs do not exist
    for (int i = NumRegs; i < 64; i += 7) read_err(12'h400 + 12'(4 * i));

    // errors from the core: undefined and read-only CSRs, a double error
    write_err(12'h800 + 12'(4 * 12'h0ff), 32'h1);
    read_err(12'h800 + 12'(4 * 12'h0fe));
    u_core.bad_reg = 12'd3;
    apb(1'b0, 12'h40c, 32'h0);
    check(err, "double error read answers pslverr");
    check(rdata == state_value(DbgReg, 12'd3), "double error read returns the raw data bits");
    u_core.bad_reg = 12'hfff;
  endtask

  task automatic test_ground();
    int logged;
    logged = u_core.ground_log.size();
    // halted: applied in the next cycle
    write_ok(Ground, 32'h0000_0105);
    check(waits == 0, "GROUND write takes no wait state");
    idle(2);
    read_expect(Ground, 32'h0000_0105);
    check(u_core.ground_log.size() == logged + 1 && u_core.ground_log[$] == 6'h25,
          "ground retire of operator 5 reaches the core");

    // running: the command waits, and a second write gets pslverr
    write_ok(Dctrl, CmdResume);
    u_core.ground_delay = 30;
    write_ok(Ground, 32'hffff_fe0a);
    read_expect(Ground, 32'h8000_000a);
    read_expect(Dstatus, dstatus_of(1'b0, HaltStep, 1'b1));
    write_err(Ground, 32'h0000_0101);
    read_expect(Ground, 32'h8000_000a);
    wait (!dbg_bus.ground_req);
    idle(1);
    read_expect(Ground, 32'h0000_000a);
    check(u_core.ground_log.size() == logged + 2 && u_core.ground_log[$] == 6'h0a,
          "one ground clear of operator 10 reaches the core");

    // a generator, with bits 7:5 of the write ignored
    write_ok(Ground, 32'h0000_01f2);
    read_expect(Ground, 32'h8000_0112);
    wait (!dbg_bus.ground_req);
    idle(1);
    read_expect(Ground, 32'h0000_0112);
    check(u_core.ground_log.size() == logged + 3 && u_core.ground_log[$] == 6'h32,
          "ground retire of generator 2 reaches the core");
    write_ok(Ground, 32'h0000_0015);
    wait (!dbg_bus.ground_req);
    idle(1);
    read_expect(Ground, 32'h0000_0015);
    check(u_core.ground_log.size() == logged + 4 && u_core.ground_log[$] == 6'h15,
          "ground clear of generator 5 reaches the core");

    // Operators that do not exist: the A3 FMA, slot 3 in the proof build and
    // the codes after the six generators. Every other code reaches the core.
    for (int op = 0; op < 32; op++) begin
      bit missing;
      missing = op >= 22 || (op < 16 && (op == 15 || op / 4 >= NumAslots));
      apb(1'b1, Ground, 32'(op) | (32'(op % 2) << 8));
      check(err == missing, $sformatf("GROUND naming operator %0d", op));
      if (!missing) begin
        wait (!dbg_bus.ground_req);
        check(u_core.ground_log[$] == {1'(op % 2), 5'(op)}, $sformatf(
              "GROUND operator %0d reaches the core", op));
      end
    end
    check(u_core.ground_log.size() == logged + 4 + (NumAslots == 4 ? 15 : 12) + 6,
          "a GROUND write naming a missing operator has no effect");

    // halt again for the later tests
    u_core.halt_delay = 3;
    write_ok(Dctrl, CmdHalt);
    wait (dbg_bus.halted);
  endtask

  function automatic logic [31:0] tcm_half(bit dtcm, int unsigned offset);
    logic [63:0] word;
    word = dtcm ? u_dtcm.mem[offset/8] : u_itcm.mem[offset/8];
    return offset[2] ? word[63:32] : word[31:0];
  endfunction

  function automatic logic [31:0] next_tcm_addr(logic [17:0] addr);
    logic [15:0] next_word;
    next_word = addr[17:2] + 16'd1;
    return {14'h0, next_word, 2'b00};
  endfunction

  task automatic tcm_write(logic [17:0] addr, logic [31:0] value);
    bit dtcm;
    int unsigned offset;
    logic [31:0] other;
    dtcm   = addr[17];
    offset = dtcm ? addr[16:0] : addr[15:0];
    other  = tcm_half(dtcm, offset ^ 4);
    write_ok(TcmAddr, 32'(addr));
    write_ok(TcmData, value);
    check(waits >= 2, $sformatf("TCM write at %h waits for the response", addr));
    check(tcm_half(dtcm, offset) == value, $sformatf("TCM word at %h written", addr));
    check(tcm_half(dtcm, offset ^ 4) == other, $sformatf("other half of %h kept", addr));
    if (dtcm) begin
      check(
          u_dtcm.last_strb == (addr[2] ? 8'hf0 : 8'h0f) && u_dtcm.last_we &&
            u_dtcm.last_addr == {offset[31:3], 3'b000},
          $sformatf("DTCM request for %h", addr));
    end else begin
      check(
          u_itcm.last_strb == (addr[2] ? 8'hf0 : 8'h0f) && u_itcm.last_we &&
            u_itcm.last_addr == {offset[31:3], 3'b000},
          $sformatf("ITCM request for %h", addr));
    end
    read_expect(TcmAddr, next_tcm_addr(addr));
  endtask

  task automatic tcm_read(logic [17:0] addr);
    bit dtcm;
    int unsigned offset;
    dtcm   = addr[17];
    offset = dtcm ? addr[16:0] : addr[15:0];
    write_ok(TcmAddr, 32'(addr));
    read_expect(TcmData, tcm_half(dtcm, offset));
    check(waits >= 2, $sformatf("TCM read at %h waits for the response", addr));
    read_expect(TcmAddr, next_tcm_addr(addr));
  endtask

  task automatic test_tcm_window();
    int itcm_grants;
    int dtcm_grants;
    // address register
    write_ok(TcmAddr, 32'hffff_ffff);
    read_expect(TcmAddr, 32'h0003_fffc);
    write_ok(TcmAddr, 32'h0001_2347);
    read_expect(TcmAddr, 32'h0001_2344);

    // words in both TCMs, both halves
    tcm_read(18'h0_0000);
    tcm_read(18'h0_0104);
    tcm_write(18'h0_0100, 32'hdead_beef);
    tcm_write(18'h0_0104, 32'h0bad_cafe);
    tcm_read(18'h0_0100);
    tcm_read(18'h0_0104);
    tcm_read(18'h2_0000);
    tcm_write(18'h2_0010, 32'h1234_5678);
    tcm_write(18'h2_0014, 32'h9abc_def0);
    tcm_read(18'h2_0010);
    tcm_read(18'h2_0014);
    tcm_write(18'h3_fffc, 32'hcafe_f00d);
    tcm_read(18'h0_fffc);

    // auto increment across a run of words, and the wrap from the top
    write_ok(TcmAddr, 32'h0002_0100);
    for (int k = 0; k < 6; k++) write_ok(TcmData, 32'h7700_0000 + k);
    write_ok(TcmAddr, 32'h0002_0100);
    for (int k = 0; k < 6; k++) read_expect(TcmData, 32'h7700_0000 + k);
    read_expect(TcmAddr, 32'h0002_0118);
    write_ok(TcmAddr, 32'h0003_fffc);
    read_expect(TcmData, 32'hcafe_f00d);
    read_expect(TcmAddr, 32'h0000_0000);

    // the hole: pslverr, no TCM access, TCMADDR kept
    itcm_grants = u_itcm.grants;
    dtcm_grants = u_dtcm.grants;
    write_ok(TcmAddr, 32'h0000_fffc);
    read_expect(TcmData, tcm_half(1'b0, 16'hfffc));
    read_expect(TcmAddr, 32'h0001_0000);
    read_err(TcmData);
    write_err(TcmData, 32'h1);
    read_expect(TcmAddr, 32'h0001_0000);
    write_ok(TcmAddr, 32'h0001_fffc);
    read_err(TcmData);
    read_expect(TcmAddr, 32'h0001_fffc);
    check(u_itcm.grants == itcm_grants + 1 && u_dtcm.grants == dtcm_grants,
          "no TCM access for the hole");

    // uncorrectable word
    u_dtcm.poison[16'h0040/8] = 1'b1;
    write_ok(TcmAddr, 32'h0002_0040);
    read_err(TcmData);
    check(waits >= 2, "errored TCM read waits for the response");
    read_expect(TcmAddr, 32'h0002_0040);
    u_dtcm.poison[16'h0040/8] = 1'b0;
    u_itcm.poison[16'h0808/8] = 1'b1;
    write_ok(TcmAddr, 32'h0000_080c);
    read_err(TcmData);
    u_itcm.poison[16'h0808/8] = 1'b0;
  endtask

  // Random TCM traffic through the window, with grant stalls.
  task automatic test_tcm_traffic(int accesses, int gnt_pct);
    logic [31:0] shadow[bit [17:0]];
    u_itcm.gnt_pct = gnt_pct;
    u_dtcm.gnt_pct = gnt_pct;
    for (int k = 0; k < accesses; k++) begin
      logic [17:0] addr;
      bit dtcm;
      int unsigned offset;
      dtcm = $urandom_range(1);
      offset = dtcm ? $urandom_range(DtcmWords * 8 - 4) : $urandom_range(ItcmWords * 8 - 4);
      offset[1:0] = 2'b00;
      addr = dtcm ? 18'(32'h2_0000 + offset) : 18'(offset);
      write_ok(TcmAddr, 32'(addr));
      if ($urandom_range(1)) begin
        shadow[addr] = $urandom();
        write_ok(TcmData, shadow[addr]);
      end else begin
        read_expect(TcmData, shadow.exists(addr) ? shadow[addr] : tcm_half(dtcm, offset));
      end
      read_expect(TcmAddr, next_tcm_addr(addr));
    end
    u_itcm.gnt_pct = 100;
    u_dtcm.gnt_pct = 100;
  endtask

  task automatic test_soft_reset();
    int falls;
    int resumes_before;
    // from a running core, with the store buffer and the AXI master busy
    write_ok(Bp0, 32'h0000_2001);
    write_ok(Dctrl, CmdResume);
    idle(2);
    check(!dbg_bus.halted, "core runs before the soft reset");
    sb_empty = 1'b0;
    ext_idle = 1'b0;
    u_core.halt_delay = 6;
    drained_edge = -1;
    falls = soft_falls;
    write_ok(Dctrl, CmdSoftReset);
    read_expect(Dctrl, 32'h8);
    idle(1);
    check(dbg_bus.halt_req || dbg_bus.halted, "soft reset requests a halt");
    wait (dbg_bus.halted);
    read_expect(Dstatus, dstatus_of(1'b1, HaltRequest, 1'b0, 1'b1));
    // halted but not drained: halted-only registers, RESUME and STEP refused
    read_err(12'h404);
    read_err(Dpc);
    write_err(Dctrl, CmdResume);
    write_err(Dctrl, CmdStep);
    write_ok(Dctrl, CmdSoftReset);
    check(soft_rst_n, "no soft reset before the drain");
    idle(3);
    sb_empty = 1'b1;
    idle(4);
    check(soft_rst_n, "no soft reset while the AXI master is busy");
    ext_idle = 1'b1;
    wait (soft_low_run == 0 && soft_falls == falls + 1 && soft_rst_n);
    check(drained_edge > 0 && soft_fall_edge == drained_edge + 1, $sformatf(
          "soft reset starts the cycle after the drain (%0d, %0d)", soft_fall_edge, drained_edge));
    idle(1);
    check(!dbg_bus.halt_req, "the halt of the soft reset is dropped");
    read_expect(Dctrl, 32'h0);
    read_expect(Dstatus, dstatus_of(1'b1, HaltReset));
    read_expect(Dpc, 32'h0);
    read_expect(Bp0, 32'h0000_2001);
    check(soft_falls == falls + 1, "a second SOFTRESET while one waits has no effect");

    // from the reset state, with a TCM access beside it
    drained_edge = -1;
    write_ok(Dctrl, CmdSoftReset);
    tcm_read(18'h2_0010);
    wait (soft_falls == falls + 2 && soft_rst_n);
    check(drained_edge > 0 && soft_fall_edge == drained_edge + 1,
          "soft reset from the reset state");
    read_expect(Dstatus, dstatus_of(1'b1, HaltReset));

    // DCTRL.HALT written while the soft reset waits is kept: the core
    // leaves the reset as a request halt
    ext_idle = 1'b0;
    write_ok(Dctrl, CmdSoftReset);
    write_ok(Dctrl, CmdHalt);
    read_expect(Dctrl, 32'h9);
    ext_idle = 1'b1;
    wait (soft_falls == falls + 3 && soft_rst_n);
    idle(3);
    read_expect(Dstatus, dstatus_of(1'b1, HaltRequest));
    read_expect(Dctrl, 32'h0);
    check(!dbg_bus.halt_req, "kept halt request ends with the halt");

    // the same from a running core, where the halt is written after the
    // soft reset and before the core halts
    write_ok(Dctrl, CmdResume);
    u_core.halt_delay = 15;
    write_ok(Dctrl, CmdSoftReset);
    write_ok(Dctrl, CmdHalt);
    check(!dbg_bus.halted, "core still runs when DCTRL.HALT is written");
    wait (soft_falls == falls + 4 && soft_rst_n);
    idle(3);
    read_expect(Dstatus, dstatus_of(1'b1, HaltRequest));

    // a halt that the core took before the soft reset was written is not kept
    write_ok(Dctrl, CmdResume);
    write_ok(Dctrl, CmdHalt);
    wait (dbg_bus.halted);
    write_ok(Dctrl, CmdSoftReset);
    wait (soft_falls == falls + 5 && soft_rst_n);
    idle(3);
    read_expect(Dstatus, dstatus_of(1'b1, HaltReset));

    // the core resumes normally afterwards
    resumes_before = resume_pulses;
    write_ok(Dctrl, CmdResume);
    idle(1);
    check(resume_pulses == resumes_before + 1, "RESUME after the soft reset");
    u_core.halt_delay = 3;
    write_ok(Dctrl, CmdHalt);
    wait (dbg_bus.halted);
  endtask

  // An access phase whose setup phase fell into reset answers at once with
  // pslverr and has no effect.
  task automatic orphan_access(logic write, logic [11:0] addr, logic [31:0] wdata);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    check(!pready && !pslverr, "pready low while rst_ni is low");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(pready && pslverr && prdata == 32'h0, $sformatf(
          "access phase at %h without setup answers pslverr at once", addr));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_reset_in_transfer();
    int grants;
    int resumes;
    int falls;
    falls = soft_falls;
    // rst_ni while a TCM write waits: pready low at once and through the reset
    u_itcm.gnt_pct = 0;
    write_ok(TcmAddr, 32'h0000_0200);
    fork
      apb(1'b1, TcmData, 32'h5555_aaaa);
      begin
        repeat (4) @(negedge clk);
        rst_n = 1'b0;
        #1;
        check(!pready && !pslverr, "pready low as soon as rst_ni is low");
        repeat (3) begin
          @(negedge clk);
          check(!pready && !pslverr, "pready low while rst_ni is low");
        end
        u_itcm.gnt_pct = 100;
        grants = u_itcm.grants;
        rst_n = 1'b1;
        #1;
        // the access phase goes on after the reset without its setup phase
        check(pready && pslverr, "access phase continued past the reset answers pslverr");
      end
    join_any
    disable fork;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    idle(4);
    check(u_itcm.grants == grants, "no TCM access after the reset");
    test_reset_values();

    resumes = resume_pulses;
    orphan_access(1'b1, Bp0, 32'hffff_ffff);
    orphan_access(1'b1, Dctrl, CmdResume);
    orphan_access(1'b1, Dctrl, CmdSoftReset);
    orphan_access(1'b0, Dstatus, 32'h0);
    idle(4);
    check(resume_pulses == resumes && dbg_bus.halted && soft_falls == falls,
          "an orphan RESUME or SOFTRESET has no effect");
    test_reset_values();
  endtask

  initial begin
    int checker_failures;
    repeat (4) @(negedge clk);
    // pready stays low during reset, even under a transfer
    psel = 1'b1;
    repeat (2) begin
      @(negedge clk);
      penable = 1'b1;
      check(!pready && !pslverr, "pready low in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;

    test_reset_values();
    test_break_watch();
    test_unlisted();
    test_fault_window();
    test_dctrl_rules();
    test_run_control();
    test_core_state();
    test_ground();
    test_tcm_window();
    test_tcm_traffic(300, 100);
    gap_max = 3;
    test_tcm_traffic(300, 30);
    test_fault_window();
    gap_max = 0;
    test_soft_reset();
    test_reset_in_transfer();

    check(u_itcm.errors == 0 && u_dtcm.errors == 0 && u_core.errors == 0, "models saw no error");

    checker_failures = u_dut.u_checker.failures;
    check(checker_failures == 0, $sformatf("%0d checker failures", checker_failures));

    $display("tb_debug: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_debug: %0d checks failed", failed);
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_debug: time-out");
  end

endmodule
