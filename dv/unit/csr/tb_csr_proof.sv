// Proof-build CSR writes from a program and from the debug unit, checked at the ports of nd_top.
module tb_csr_proof;

  // APB OFFSETS
  localparam logic [11:0] Dctrl = 12'h000;
  localparam logic [11:0] Dstatus = 12'h004;
  localparam logic [11:0] Dpc = 12'h008;
  localparam logic [11:0] TcmAddr = 12'h100;
  localparam logic [11:0] TcmData = 12'h104;
  localparam logic [11:0] FaultVec = 12'h200;
  localparam logic [11:0] FaultPerm = 12'h204;
  localparam logic [11:0] Bucket1 = 12'h214;
  localparam logic [11:0] Bucket2 = 12'h218;
  localparam logic [11:0] Ground = 12'h280;
  localparam logic [11:0] Reg1 = 12'h404;
  localparam logic [11:0] Reg2 = 12'h408;

  // CSR ADDRESSES
  localparam int unsigned CsrStatus = 'h000;
  localparam int unsigned CsrCause = 'h002;
  localparam int unsigned CsrTvec = 'h003;
  localparam int unsigned CsrTval = 'h004;
  localparam int unsigned CsrEstatus = 'h005;
  localparam int unsigned CsrFaultVec = 'h020;
  localparam int unsigned CsrVoteCfg = 'h023;
  localparam int unsigned CsrLeakPeriod = 'h024;
  localparam int unsigned CsrIrqEn0 = 'h070;
  localparam int unsigned CsrIrqEn1 = 'h071;
  localparam int unsigned CsrIrqPrio0 = 'h072;
  localparam int unsigned CsrIrqPrio4 = 'h076;

  localparam logic [31:0] CmdHalt = 32'h1;
  localparam logic [31:0] CmdResume = 32'h2;
  localparam logic [31:0] GroundRetire = 32'h100;
  localparam int unsigned ReasonHalt = 1;
  localparam int unsigned ReasonRequest = 2;
  localparam int unsigned CauseInterrupt = 9;
  localparam int unsigned LeakPeriod = 1024;
  localparam int unsigned RunLimit = 4000;
  localparam int unsigned CycleLimit = 200000;

  // CLOCK, RESET AND DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [63:0] irq;
  logic        core_halted;
  logic        machine_check;
  logic        fault_event;

  always #5 clk = !clk;

  nd_apb_bfm u_apb (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  nd_irq_bfm u_irq (
      .clk_i(clk),
      .irq_o(irq)
  );

  nd_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_enable_i (1'b0),
      .core_halted_o  (core_halted),
      .machine_check_o(machine_check),
      .fault_event_o  (fault_event),
      .irq_i          (irq),
      .m_axi_awid     (),
      .m_axi_awaddr   (),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awlock   (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awvalid  (),
      .m_axi_awready  (1'b0),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_wvalid   (),
      .m_axi_wready   (1'b0),
      .m_axi_bid      ('0),
      .m_axi_bresp    ('0),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arvalid  (),
      .m_axi_arready  (1'b0),
      .m_axi_rid      ('0),
      .m_axi_rdata    ('0),
      .m_axi_rresp    ('0),
      .m_axi_rlast    (1'b0),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (),
      .s_axi_awid     ('0),
      .s_axi_awaddr   ('0),
      .s_axi_awlen    ('0),
      .s_axi_awsize   ('0),
      .s_axi_awburst  ('0),
      .s_axi_awlock   (1'b0),
      .s_axi_awcache  ('0),
      .s_axi_awprot   ('0),
      .s_axi_awvalid  (1'b0),
      .s_axi_awready  (),
      .s_axi_wdata    ('0),
      .s_axi_wstrb    ('0),
      .s_axi_wlast    (1'b0),
      .s_axi_wvalid   (1'b0),
      .s_axi_wready   (),
      .s_axi_bid      (),
      .s_axi_bresp    (),
      .s_axi_bvalid   (),
      .s_axi_bready   (1'b1),
      .s_axi_arid     ('0),
      .s_axi_araddr   ('0),
      .s_axi_arlen    ('0),
      .s_axi_arsize   ('0),
      .s_axi_arburst  ('0),
      .s_axi_arlock   (1'b0),
      .s_axi_arcache  ('0),
      .s_axi_arprot   ('0),
      .s_axi_arvalid  (1'b0),
      .s_axi_arready  (),
      .s_axi_rid      (),
      .s_axi_rdata    (),
      .s_axi_rresp    (),
      .s_axi_rlast    (),
      .s_axi_rvalid   (),
      .s_axi_rready   (1'b1),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr)
  );

  // MONITORS
  int unsigned records = 0;
  int unsigned starts = 0;
  logic halted_q = 1'b1;

  always @(posedge clk) begin
    if (rst_n && fault_event) records <= records + 1;
    if (rst_n && halted_q && !core_halted) starts <= starts + 1;
    halted_q <= core_halted;
  end

  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "tb_csr_proof: no end after %0d cycles", CycleLimit);
  end

  // CHECKS
  int    passed = 0;
  int    failed = 0;
  string scope = "";

  function automatic void check_true(string what, bit condition);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", scope, what);
    end
  endfunction

  function automatic void check_equal(string what, logic [31:0] seen, logic [31:0] expected);
    check_true($sformatf("%s reads 0x%0h, expected 0x%0h", what, seen, expected),
               seen === expected);
  endfunction

  // APB
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic error;
    bit   timed_out;
    u_apb.write(addr, data, error, timed_out);
    check_true($sformatf("APB write of 0x%0h to 0x%03h answered", data, addr),
               !error && !timed_out);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    logic error;
    bit   timed_out;
    u_apb.read(addr, data, error, timed_out);
    check_true($sformatf("APB read of 0x%03h answered", addr), !error && !timed_out);
  endtask

  task automatic read_check(string what, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    check_equal(what, data, expected);
  endtask

  function automatic logic [11:0] csr(int unsigned address);
    return 12'h800 + 12'(4 * address);
  endfunction

  // PROGRAM
  string outdir = ".";
  int unsigned labels[string];

  function automatic int unsigned label(string name);
    if (!labels.exists(name)) $fatal(1, "tb_csr_proof: no label %s in csr_proof.map", name);
    return labels[name];
  endfunction

  task automatic load_program();
    int file;
    int unsigned address;
    logic [63:0] data;
    string name;
    int words = 0;
    file = $fopen({outdir, "/csr_proof.img"}, "r");
    if (file == 0) $fatal(1, "tb_csr_proof: no %s/csr_proof.img", outdir);
    while ($fscanf(
        file, "%h %h\n", address, data
    ) == 2) begin
      apb_write(TcmAddr, address);
      apb_write(TcmData, data[31:0]);
      apb_write(TcmData, data[63:32]);
      words++;
    end
    $fclose(file);
    if (words == 0) $fatal(1, "tb_csr_proof: csr_proof.img is empty");
    file = $fopen({outdir, "/csr_proof.map"}, "r");
    if (file == 0) $fatal(1, "tb_csr_proof: no %s/csr_proof.map", outdir);
    while ($fscanf(file, "%s %h\n", name, address) == 2) labels[name] = address;
    $fclose(file);
  endtask

  // RUN CONTROL
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    u_irq.drive('0);
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // An empty name resumes at DPC as the halt left it.
  task automatic resume_at(string name);
    int unsigned started = starts;
    int unsigned cycles = 0;
    if (name != "") apb_write(Dpc, label(name));
    apb_write(Dctrl, CmdResume);
    while (starts == started && cycles < 50) begin
      @(negedge clk);
      cycles++;
    end
    check_true({"the core starts at ", name == "" ? "DPC" : name}, starts != started);
  endtask

  task automatic wait_halted(string what, int unsigned expected_reason);
    logic [31:0] status;
    int unsigned cycles = 0;
    while (!core_halted && cycles < RunLimit) begin
      @(negedge clk);
      cycles++;
    end
    check_true({what, " halts"}, core_halted);
    apb_read(Dstatus, status);
    check_equal({"halt reason after ", what}, 32'(status[6:4]), expected_reason);
  endtask

  task automatic run_from(string name);
    resume_at(name);
    wait_halted(name, ReasonHalt);
  endtask

  task automatic halt_request(string what);
    apb_write(Dctrl, CmdHalt);
    wait_halted(what, ReasonRequest);
  endtask

  task automatic start_case(string name, bit by_debug);
    scope = {name, by_debug ? ", debug CSR write" : ", CSRW"};
    reset_dut();
  endtask

  // The debug unit writes the CSR while the core is halted, and a program
  // writes r1 to it.
  task automatic write_csr(bit by_debug, int unsigned address, logic [31:0] value, string bundles);
    if (by_debug) begin
      apb_write(csr(address), value);
    end else begin
      apb_write(Reg1, value);
      run_from(bundles);
    end
  endtask

  // VOTECFG
  task automatic check_vote_config(bit by_debug);
    logic [31:0] level;
    int unsigned records_before;

    start_case("VOTECFG 0x08", by_debug);
    records_before = records;
    if (by_debug) begin
      apb_write(csr(CsrVoteCfg), 32'h08);
      run_from("vote_a1");
    end else begin
      apb_write(Reg1, 32'h08);
      run_from("votecfg_write");
    end
    check_equal("fault-log records of the vote", records - records_before, 1);
    read_check("r2, the majority", Reg2, 32'h05);
    read_check("FAULTVEC after one vote", FaultVec, 32'h10);
    read_check("FAULTPERM after one vote", FaultPerm, 32'h0);
    apb_read(Bucket1, level);
    check_true($sformatf("BUCKET1 reads 0x%0h after one charge of 8", level),
               level == 32'h8 || level == 32'h7);
    read_check("CSR VOTECFG", csr(CsrVoteCfg), 32'h08);
    check_true("no machine check", !machine_check);

    // clear run of 8
    run_from("agree_a1");
    read_check("FAULTVEC after seven agreeing compares", FaultVec, 32'h10);
    run_from("agree_a1_last");
    read_check("FAULTVEC after eight agreeing compares", FaultVec, 32'h0);

    // threshold of 12
    run_from("vote_a1");
    read_check("FAULTVEC after the second vote", FaultVec, 32'h10);
    read_check("FAULTPERM after the second vote", FaultPerm, 32'h10);
  endtask

  // LEAKPERIOD
  // The reset value 1024 has no bit below bit 8, so a write of 0 leaves it.
  task automatic check_leak_period(bit by_debug);
    logic [31:0] first;
    logic [31:0] second;

    start_case("LEAKPERIOD 0", by_debug);
    write_csr(by_debug, CsrLeakPeriod, 32'h0, "leak_write");
    read_check("CSR LEAKPERIOD", csr(CsrLeakPeriod), 32'h0);
    run_from("vote_a1");
    apb_read(Bucket1, first);
    check_true($sformatf("BUCKET1 reads 0x%0h after one charge of 8", first),
               first == 32'h8 || first == 32'h7);

    repeat (LeakPeriod + LeakPeriod / 16) @(negedge clk);
    apb_read(Bucket1, second);
    check_true($sformatf(
               "BUCKET1 leaks once or twice in 1088 cycles, 0x%0h then 0x%0h", first, second),
               second < first && first - second <= 2);

    repeat (8 * LeakPeriod) @(negedge clk);
    read_check("BUCKET1 after eight more leak periods", Bucket1, 32'h0);
  endtask

  // FAULTVEC
  // Bits 11:8 (A2) and 21:16 (generators) lie above the proof build's CSR.
  task automatic check_fault_vector(bit by_debug);
    logic [31:0] level;
    logic [31:0] after;

    start_case("FAULTVEC 0x10", by_debug);
    apb_write(Ground, GroundRetire | 32'd1);
    apb_write(Ground, GroundRetire | 32'd16);
    apb_write(Ground, GroundRetire | 32'd21);
    read_check("FAULTVEC after the ground commands", FaultVec, 32'h0021_0002);
    read_check("FAULTPERM after the ground commands", FaultPerm, 32'h0021_0002);

    run_from("vote_a2");
    read_check("FAULTVEC after the vote against A2", FaultVec, 32'h0021_0102);
    read_check("FAULTPERM after the vote against A2", FaultPerm, 32'h0021_0002);
    apb_read(Bucket2, level);
    check_true($sformatf("BUCKET2 reads 0x%0h after one charge of 8", level),
               level == 32'h8 || level == 32'h7);

    write_csr(by_debug, CsrFaultVec, 32'h10, "faultvec_write");
    read_check("FAULTVEC after the write", FaultVec, 32'h0021_0110);
    read_check("FAULTPERM after the write", FaultPerm, 32'h0021_0010);
    apb_read(Bucket2, after);
    check_true($sformatf("BUCKET2 keeps its level over the write, 0x%0h then 0x%0h", level, after),
               after != 0 && (after == level || after == level - 1));
    read_check("CSR FAULTVEC", csr(CsrFaultVec), 32'h10);

    // The A2 mark is still transient, so a clear run removes it.
    run_from("agree_a2");
    read_check("FAULTVEC after eight agreeing compares on A2", FaultVec, 32'h0021_0010);
    read_check("FAULTPERM after eight agreeing compares on A2", FaultPerm, 32'h0021_0010);
  endtask

  // INTERRUPT LEVEL
  task automatic check_trap(string what, logic [31:0] source);
    read_check({"CAUSE after ", what}, csr(CsrCause), CauseInterrupt);
    read_check({"TVAL after ", what}, csr(CsrTval), source);
  endtask

  task automatic expect_running(string what);
    repeat (200) @(negedge clk);
    check_true({what, ", the core still runs"}, !core_halted);
  endtask

  task automatic check_level(bit by_debug);
    start_case("interrupt level", by_debug);
    apb_write(csr(CsrTvec), label("handler"));
    apb_write(csr(CsrIrqEn0), 32'h03);
    apb_write(csr(CsrIrqPrio0), 32'h23);
    apb_write(csr(CsrIrqEn1), 32'h03);
    apb_write(csr(CsrIrqPrio4), 32'h45);
    read_check("CSR IRQPRIO0", csr(CsrIrqPrio0), 32'h23);
    read_check("CSR IRQPRIO4", csr(CsrIrqPrio4), 32'h45);

    // source 0 at priority 3 sets the level
    u_irq.set_lines(64'h1);
    if (by_debug) begin
      apb_write(csr(CsrStatus), 32'h03);
      run_from("spin");
    end else begin
      apb_write(Reg1, 32'h03);
      run_from("status_write");
    end
    check_trap("source 0", 0);

    // source 1 at priority 2 waits under level 3 after a STATUS write
    u_irq.set_lines(64'h2);
    if (by_debug) begin
      apb_write(csr(CsrStatus), 32'h03);
      resume_at("spin");
    end else begin
      resume_at("status_write");
    end
    expect_running("source 1 after the STATUS write");
    halt_request("source 1 after the STATUS write");
    check_trap("source 1 after the STATUS write", 0);

    // source 32 at priority 5 is taken, and ESTATUS saves level 3
    u_irq.set_lines(64'h1_0000_0002);
    resume_at("");
    wait_halted("source 32", ReasonHalt);
    check_trap("source 32", 32);
    u_irq.set_lines(64'h2);

    // RTE restores level 3 after an ESTATUS write
    if (by_debug) begin
      apb_write(csr(CsrEstatus), 32'h03);
      resume_at("estatus_return");
    end else begin
      resume_at("estatus_write");
    end
    expect_running("source 1 after the ESTATUS write and RTE");
    halt_request("source 1 after the ESTATUS write and RTE");
    check_trap("source 1 after the ESTATUS write and RTE", 32);

    // source 33 at priority 4 lies above level 3
    u_irq.set_lines(64'h2_0000_0002);
    resume_at("");
    wait_halted("source 33", ReasonHalt);
    check_trap("source 33", 33);
    u_irq.set_lines('0);
    check_true("no machine check", !machine_check);
  endtask

  // RUN
  initial begin
    void'($value$plusargs("OUTDIR=%s", outdir));
    u_apb.seed_gaps($urandom);
    reset_dut();
    load_program();

    for (int path = 0; path < 2; path++) begin
      check_vote_config(path == 1);
      check_leak_period(path == 1);
      check_fault_vector(path == 1);
      check_level(path == 1);
    end

    $display("tb_csr_proof: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_csr_proof: %0d checks failed", failed);
    $finish;
  end

endmodule
