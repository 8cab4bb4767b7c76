// Register header against the RTL: package constants, unit parameters and the units driven over APB.
module tb_header;
  import nd_pkg::*;

  localparam int unsigned MaxWaits = 200;
  localparam int unsigned HaltLimit = 2000;
  localparam int unsigned WatchData = 32'h0002_0100;  // DTCM word that header_prog.s loads

  // Every name the header must define, and this testbench checks. The list is compared
  // with the names parsed from the header, so a new #define fails the run until it is
  // checked here.
  string checked_names[$] = '{
      "ND_ITCM_BASE",
      "ND_ITCM_SIZE",
      "ND_DTCM_BASE",
      "ND_DTCM_SIZE",
      "ND_DTCM_BANKS",
      "ND_DTCM_BANK",
      "ND_SLV_ITCM_OFFSET",
      "ND_SLV_DTCM_OFFSET",
      "ND_SLV_DECODE_MASK",
      "ND_CSR_STATUS",
      "ND_CSR_EPC",
      "ND_CSR_CAUSE",
      "ND_CSR_TVEC",
      "ND_CSR_TVAL",
      "ND_CSR_ESTATUS",
      "ND_CSR_MCAUSE",
      "ND_CSR_FLAGS",
      "ND_CSR_SCRATCH",
      "ND_CSR_FRM",
      "ND_CSR_LS0",
      "ND_CSR_LE0",
      "ND_CSR_LC0",
      "ND_CSR_LS1",
      "ND_CSR_LE1",
      "ND_CSR_LC1",
      "ND_CSR_FAULTVEC",
      "ND_CSR_FAULTPERM",
      "ND_CSR_TRFOPEN",
      "ND_CSR_VOTECFG",
      "ND_CSR_LEAKPERIOD",
      "ND_CSR_LSBUCKET",
      "ND_CSR_BUCKET",
      "ND_CSR_FLOGSTAT",
      "ND_CSR_FLOGSEL",
      "ND_CSR_CYCLE",
      "ND_CSR_CYCLEH",
      "ND_CSR_RETIRED",
      "ND_CSR_BANKSTALL",
      "ND_CSR_ECCCOUNT",
      "ND_CSR_FAULTCOUNT",
      "ND_CSR_FLOGWORD",
      "ND_CSR_IRQEN",
      "ND_CSR_IRQPRIO",
      "ND_CSR_IRQPEND",
      "ND_CSR_IRQACT",
      "ND_CSR_MPUBASE",
      "ND_CSR_MPULIMIT",
      "ND_CSR_MPUCFG",
      "ND_CSR_MPUCTL",
      "ND_CSR_GENCOUNT",
      "ND_CSR_HARTID",
      "ND_STATUS_SUPERVISOR",
      "ND_STATUS_IRQ_ENABLE",
      "ND_STATUS_DEPTH_SHIFT",
      "ND_STATUS_DEPTH_MASK",
      "ND_STATUS_LEVEL_SHIFT",
      "ND_STATUS_LEVEL_MASK",
      "ND_IRQ_SOURCES",
      "ND_IRQ_PRIO_SHIFT",
      "ND_IRQ_PRIO_CSR",
      "ND_MPU_REGIONS",
      "ND_MPU_GRANULE",
      "ND_MPU_ADDR_MASK",
      "ND_MPU_UR",
      "ND_MPU_UW",
      "ND_MPU_UX",
      "ND_MPU_SR",
      "ND_MPU_SW",
      "ND_MPU_SX",
      "ND_MPU_ENABLE",
      "ND_MPUCTL_ENABLE",
      "ND_FLAGS_SATURATION",
      "ND_FLAGS_FP_SHIFT",
      "ND_FLAGS_FP_MASK",
      "ND_FLAGS_NX",
      "ND_FLAGS_UF",
      "ND_FLAGS_OF",
      "ND_FLAGS_DZ",
      "ND_FLAGS_NV",
      "ND_FRM_RNE",
      "ND_FRM_RTZ",
      "ND_FRM_RDN",
      "ND_FRM_RUP",
      "ND_FRM_DYN",
      "ND_FP_CANONICAL_NAN",
      "ND_OP_ALU",
      "ND_OP_SHIFTER",
      "ND_OP_MAC",
      "ND_OP_FMA",
      "ND_FAULTVEC_BIT",
      "ND_LS_SLOTS",
      "ND_GEN_AGU",
      "ND_GEN_CHK",
      "ND_GENS",
      "ND_GEN",
      "ND_GEN_CHK_SLOT",
      "ND_FAULTVEC_GEN_SHIFT",
      "ND_FAULTVEC_GEN_MASK",
      "ND_FAULTVEC_GEN_BIT",
      "ND_LSBUCKET_AGU",
      "ND_LSBUCKET_CHK",
      "ND_CAUSE_ILLEGAL",
      "ND_CAUSE_SCHEDULE",
      "ND_CAUSE_MISALIGNED",
      "ND_CAUSE_ACCESS",
      "ND_CAUSE_BUS_ERROR",
      "ND_CAUSE_MCHECK",
      "ND_CAUSE_TRAP",
      "ND_CAUSE_FETCH_ACCESS",
      "ND_CAUSE_INTERRUPT",
      "ND_TVAL_ACC",
      "ND_TVAL_TRF",
      "ND_MC_MISMATCH",
      "ND_MC_BOTH_MARKED",
      "ND_MC_FETCH_ECC",
      "ND_MC_REG_ECC",
      "ND_MC_ACC_ECC",
      "ND_MC_LOAD_ECC",
      "ND_MC_AGU",
      "ND_MC_STORE_ECC",
      "ND_MC_DEPTH",
      "ND_MC_PTR_ECC",
      "ND_MC_NO_MAJORITY",
      "ND_VOTECFG_WEIGHT_SHIFT",
      "ND_VOTECFG_THRESHOLD_SHIFT",
      "ND_VOTECFG_CLEARRUN_SHIFT",
      "ND_VOTECFG_RESET",
      "ND_LEAKPERIOD_RESET",
      "ND_VOTE_MARKED",
      "ND_VOTE_PERMANENT",
      "ND_VOTE_TRANSIENT",
      "ND_VOTE_MCHECK",
      "ND_FLOGSTAT_COUNT",
      "ND_FLOGSTAT_NEWEST",
      "ND_FLOGSTAT_OVERFLOW",
      "ND_FLOG_RECORDS",
      "ND_FLOG_WORDS",
      "ND_FLOG_MARKED",
      "ND_FLOG_CLASS",
      "ND_FLOG_OUTCOME",
      "ND_FLOG_ORIG_SLOT",
      "ND_FLOG_DUP_SLOT",
      "ND_FLOG_THIRD_SLOT",
      "ND_FLOG_NO_SLOT",
      "ND_FLOG_GEN",
      "ND_FLOG_GEN_WORDS",
      "ND_FLOG_BYTE",
      "ND_DBG_DCTRL",
      "ND_DBG_DSTATUS",
      "ND_DBG_DPC",
      "ND_DBG_BP",
      "ND_DBG_WPADDR",
      "ND_DBG_WPMASK",
      "ND_DBG_WPCTRL",
      "ND_DBG_TCMADDR",
      "ND_DBG_TCMDATA",
      "ND_DBG_FAULTVEC",
      "ND_DBG_FAULTPERM",
      "ND_DBG_FLOGSTAT",
      "ND_DBG_BUCKET",
      "ND_DBG_LSBUCKET",
      "ND_DBG_FAULTCOUNT",
      "ND_DBG_GROUND",
      "ND_DBG_GENCOUNT",
      "ND_DBG_REG",
      "ND_DBG_ACC_LO",
      "ND_DBG_ACC_HI",
      "ND_DBG_PTR",
      "ND_DBG_CSR",
      "ND_DBG_FLOG",
      "ND_DCTRL_HALT",
      "ND_DCTRL_RESUME",
      "ND_DCTRL_STEP",
      "ND_DCTRL_SOFTRESET",
      "ND_DSTATUS_HALTED",
      "ND_DSTATUS_REASON",
      "ND_DSTATUS_BREAK",
      "ND_DSTATUS_WATCH",
      "ND_DSTATUS_MCHECK",
      "ND_DSTATUS_GROUND",
      "ND_DSTATUS_SOFTRESET",
      "ND_BP_ENABLE",
      "ND_WPCTRL_LOAD",
      "ND_WPCTRL_STORE",
      "ND_TCMADDR_MASK",
      "ND_GROUND_OP",
      "ND_GROUND_GEN",
      "ND_GROUND_RETIRE",
      "ND_GROUND_WAITING",
      "ND_HALT_RESET",
      "ND_HALT_INSTR",
      "ND_HALT_REQUEST",
      "ND_HALT_STEP",
      "ND_HALT_BREAK",
      "ND_HALT_WATCH",
      "ND_PTR_P",
      "ND_PTR_M",
      "ND_PTR_B",
      "ND_PTR_L"
  };

  // HEADER THROUGH DPI-C
  import "DPI-C" function int hdr_count();
  import "DPI-C" function string hdr_name(input int index);
  import "DPI-C" function int unsigned hdr_value(input int index);
  import "DPI-C" function int unsigned hdr_extract(
    input string name,
    input int unsigned arg,
    input int unsigned word,
    output int known
  );

  int unsigned header[string];  // value of each entry of the C table
  bit used[string];  // entries and field macros that a check took

  // CHECKS
  int passed = 0;
  int failed = 0;
  int unsigned last_offset = 0;  // of the last APB transfer

  function automatic void compare(string name, longint unsigned header_value,
                                  longint unsigned rtl_value);
    if (header_value == rtl_value) begin
      passed++;
    end else begin
      failed++;
      $display("MISMATCH %s: header 0x%0h, RTL 0x%0h", name, header_value, rtl_value);
    end
  endfunction

  // checks of a driven unit, printed with the offset of the last transfer
  function automatic void driven(string name, longint unsigned observed, longint unsigned expected);
    if (observed == expected) begin
      passed++;
    end else begin
      failed++;
      $display("MISMATCH %s: RTL 0x%0h after the transfer at header offset 0x%03h, expected 0x%0h",
               name, observed, last_offset, expected);
    end
  endfunction

  function automatic void bit_set(string name, int unsigned header_bit, int unsigned word);
    if (header_bit != 0 && (word & header_bit) == header_bit) begin
      passed++;
    end else begin
      failed++;
      $display("MISMATCH %s: header bit 0x%0h, not set in the RTL word 0x%0h", name, header_bit,
               word);
    end
  endfunction

  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic string key1(string name, int unsigned arg);
    return $sformatf("%s(%0d)", name, arg);
  endfunction

  function automatic string key2(string name, int unsigned first, int unsigned second);
    return $sformatf("%s(%0d,%0d)", name, first, second);
  endfunction

  // A key that the C table lacks cannot be checked, so it fails.
  function automatic int unsigned hv(string key);
    if (!header.exists(key)) begin
      failed++;
      $display("FAIL %s: no such entry in the C table", key);
      return 32'hdead_beef;
    end
    used[key] = 1'b1;
    return header[key];
  endfunction

  function automatic void check_value(string key, longint unsigned rtl_value);
    compare(key, hv(key), rtl_value);
  endfunction

  function automatic int unsigned field(string name, int unsigned word, int unsigned arg = 0);
    int known;
    int unsigned value;
    value = hdr_extract(name, arg, word, known);
    if (known == 0) begin
      failed++;
      $display("FAIL %s: not a field macro of the C file", name);
    end
    used[name] = 1'b1;
    return value;
  endfunction

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [63:0] irq = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  nd_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_enable_i (1'b0),
      .core_halted_o  (),
      .machine_check_o(),
      .fault_event_o  (),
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
  int resume_pulses = 0;
  int step_pulses = 0;
  int soft_reset_cycles = 0;
  logic [2:0] dtcm_bank;  // bank of the last debug DTCM request
  bit dtcm_seen = 1'b0;
  logic [FaultSelW-1:0] fault_sel_seen;  // in the setup phase of the last transfer
  logic [GroundOpW:0] ground_seen;  // set and operator of the last ground command

  always @(posedge clk) begin
    if (psel && !penable) fault_sel_seen <= dut.debug_bus.fault_sel;
    if (dut.debug_bus.ground_req)
      ground_seen <= {dut.debug_bus.ground_set, dut.debug_bus.ground_op};
    if (dut.debug_bus.resume) resume_pulses++;
    if (dut.debug_bus.step) step_pulses++;
    if (rst_n && !dut.soft_rst_n) soft_reset_cycles++;
    if (dut.u_mem.u_dtcm.dbg_ready) begin
      dtcm_bank <= dut.u_mem.u_dtcm.dbg_bank;
      dtcm_seen <= 1'b1;
    end
  end

  // APB
  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     output int unsigned rdata, output bit error);
    int waits;
    last_offset = addr;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < MaxWaits) begin
      @(negedge clk);
      waits++;
    end
    expect_true(pready, $sformatf("APB transfer at 0x%03h completes", addr));
    expect_true(addr < 4096, $sformatf("APB offset 0x%0h fits paddr", addr));
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(string what, int unsigned addr, int unsigned data);
    int unsigned rdata;
    bit error;
    apb(1'b1, addr, data, rdata, error);
    expect_true(!error, $sformatf("%s: write at 0x%03h without pslverr", what, addr));
  endtask

  task automatic apb_read(string what, int unsigned addr, output int unsigned data);
    bit error;
    apb(1'b0, addr, 0, data, error);
    expect_true(!error, $sformatf("%s: read at 0x%03h without pslverr", what, addr));
  endtask

  task automatic wait_halted(string what);
    int cycles = 0;
    while (!dut.debug_bus.halted && cycles < HaltLimit) begin
      @(negedge clk);
      cycles++;
    end
    expect_true(dut.debug_bus.halted, $sformatf("%s: core halts", what));
  endtask

  // HEADER TABLE AND NAMES
  string parsed [$];
  string outdir;

  task automatic load_header();
    int count;
    string name;
    int file;
    count = hdr_count();
    if (count <= 0) $fatal(1, "tb_header: the C table is empty or overflows (%0d)", count);
    for (int i = 0; i < count; i++) begin
      if (header.exists(hdr_name(i))) $fatal(1, "tb_header: %s twice in the C table", hdr_name(i));
      header[hdr_name(i)] = hdr_value(i);
    end
    if (!$value$plusargs("OUTDIR=%s", outdir)) outdir = ".";
    file = $fopen({outdir, "/header_names.txt"}, "r");
    if (file == 0) $fatal(1, "tb_header: no %s/header_names.txt", outdir);
    while ($fscanf(file, "%s\n", name) == 1) parsed.push_back(name);
    $fclose(file);
    if (parsed.size() == 0) $fatal(1, "tb_header: no names parsed from the header");
    $display("tb_header: %0d table entries, %0d names in the header", count, parsed.size());
  endtask

  // MEMORY MAP
  task automatic check_memory_map();
    logic [31:0] first_itcm;
    logic [31:0] first_dtcm;
    logic [31:0] window;
    bit found_itcm;
    bit found_dtcm;

    check_value("ND_ITCM_BASE", ItcmBase);
    check_value("ND_ITCM_SIZE", ItcmBytes);
    check_value("ND_DTCM_BASE", DtcmBase);
    check_value("ND_DTCM_SIZE", DtcmBytes);
    check_value("ND_DTCM_BANKS", DtcmBanks);
    check_value("ND_SLV_DECODE_MASK", (64'd1 << dut.u_axi_slv.WinW) - 1);

    // the lowest slave address that the slave's own decode maps to word 0 of each TCM
    found_itcm = 1'b0;
    found_dtcm = 1'b0;
    for (int unsigned high = 0; high < 4; high++) begin
      window = high << 16;
      if (!found_itcm && dut.u_axi_slv.decode_region(
              window[17:16]
          ) == dut.u_axi_slv.RegionItcm && dut.u_axi_slv.tcm_offset(
              window[16:3], dut.u_axi_slv.RegionItcm
          ) == 0) begin
        first_itcm = window;
        found_itcm = 1'b1;
      end
      if (!found_dtcm && dut.u_axi_slv.decode_region(
              window[17:16]
          ) == dut.u_axi_slv.RegionDtcm && dut.u_axi_slv.tcm_offset(
              window[16:3], dut.u_axi_slv.RegionDtcm
          ) == 0) begin
        first_dtcm = window;
        found_dtcm = 1'b1;
      end
    end
    expect_true(found_itcm && found_dtcm, "the AXI slave decodes both TCMs");
    check_value("ND_SLV_ITCM_OFFSET", first_itcm);
    check_value("ND_SLV_DTCM_OFFSET", first_dtcm);
  endtask

  // CSR ADDRESSES
  string csr_keys[$];  // every CSR address of the header, for the sweep

  function automatic void csr(string key, longint unsigned rtl_value);
    check_value(key, rtl_value);
    csr_keys.push_back(key);
  endfunction

  task automatic check_csr_addresses();
    csr("ND_CSR_STATUS", CsrStatus);
    csr("ND_CSR_EPC", CsrEpc);
    csr("ND_CSR_CAUSE", CsrCause);
    csr("ND_CSR_TVEC", CsrTvec);
    csr("ND_CSR_TVAL", CsrTval);
    csr("ND_CSR_ESTATUS", CsrEstatus);
    csr("ND_CSR_MCAUSE", CsrMcause);
    csr("ND_CSR_FLAGS", CsrFlags);
    csr("ND_CSR_SCRATCH", CsrScratch);
    csr("ND_CSR_FRM", CsrFrm);
    csr("ND_CSR_LS0", CsrLs0);
    csr("ND_CSR_LE0", CsrLe0);
    csr("ND_CSR_LC0", CsrLc0);
    csr("ND_CSR_LS1", CsrLs1);
    csr("ND_CSR_LE1", CsrLe1);
    csr("ND_CSR_LC1", CsrLc1);
    csr("ND_CSR_FAULTVEC", CsrFaultVec);
    csr("ND_CSR_FAULTPERM", CsrFaultPerm);
    csr("ND_CSR_TRFOPEN", CsrTrfOpen);
    csr("ND_CSR_VOTECFG", CsrVoteCfg);
    csr("ND_CSR_LEAKPERIOD", CsrLeakPeriod);
    csr("ND_CSR_FLOGSTAT", CsrFlogStat);
    csr("ND_CSR_FLOGSEL", CsrFlogSel);
    csr("ND_CSR_CYCLE", CsrCycle);
    csr("ND_CSR_CYCLEH", CsrCycleh);
    csr("ND_CSR_RETIRED", CsrRetired);
    csr("ND_CSR_BANKSTALL", CsrStallBank);
    csr("ND_CSR_ECCCOUNT", CsrEccCount);
    csr("ND_CSR_HARTID", CsrHartId);
    for (int unsigned slot = 0; slot < 4; slot++) begin
      csr(key1("ND_CSR_BUCKET", slot), CsrBucket0 + slot);
      for (int unsigned op = 0; op < NumOpClass; op++) begin
        csr(key2("ND_CSR_FAULTCOUNT", slot, op), CsrFaultCount0 + NumOpClass * slot + op);
      end
    end
    for (int unsigned word = 0; word < FlogWords; word++) begin
      csr(key1("ND_CSR_FLOGWORD", word), CsrFlogWord0 + word);
    end

    for (int unsigned word = 0; word < FlogPtrWords; word++) begin
      csr(key1("ND_CSR_FLOGWORD", FlogWords + word), CsrFlogWord8 + word);
    end
    for (int unsigned ls = 0; ls < NumLslots; ls++) begin
      csr(key1("ND_CSR_LSBUCKET", ls), CsrLsBucket0 + ls);
    end
    for (int unsigned gen = 0; gen < NumGens; gen++) begin
      csr(key1("ND_CSR_GENCOUNT", gen), CsrGenCount0 + gen);
    end

    // interrupt controller
    csr(key1("ND_CSR_IRQEN", 0), nd_irq_pkg::CsrIrqEn0);
    csr(key1("ND_CSR_IRQEN", 1), nd_irq_pkg::CsrIrqEn1);
    csr(key1("ND_CSR_IRQPEND", 0), nd_irq_pkg::CsrIrqPend0);
    csr(key1("ND_CSR_IRQPEND", 1), nd_irq_pkg::CsrIrqPend1);
    csr(key1("ND_CSR_IRQACT", 0), nd_irq_pkg::CsrIrqAct0);
    csr(key1("ND_CSR_IRQACT", 1), nd_irq_pkg::CsrIrqAct1);
    for (int unsigned group = 0; group < nd_irq_pkg::NumGroups; group++) begin
      csr(key1("ND_CSR_IRQPRIO", group), nd_irq_pkg::CsrIrqPrio0 + group);
    end

    // MPU
    for (int unsigned region = 0; region < nd_mpu_pkg::NumRegions; region++) begin
      csr(key1("ND_CSR_MPUBASE", region),
          nd_mpu_pkg::CsrMpuFirst + 4 * region + nd_mpu_pkg::MpuRegBase);
      csr(key1("ND_CSR_MPULIMIT", region),
          nd_mpu_pkg::CsrMpuFirst + 4 * region + nd_mpu_pkg::MpuRegLimit);
      csr(key1("ND_CSR_MPUCFG", region),
          nd_mpu_pkg::CsrMpuFirst + 4 * region + nd_mpu_pkg::MpuRegCfg);
    end
    csr("ND_CSR_MPUCTL", nd_mpu_pkg::CsrMpuCtl);
  endtask

  // FIELDS, CODES AND CONSTANTS
  task automatic check_constants();
    // STATUS
    check_value("ND_STATUS_SUPERVISOR", 64'd1 << StSupervisor);
    check_value("ND_STATUS_IRQ_ENABLE", 64'd1 << StIrqEnable);
    check_value("ND_STATUS_DEPTH_SHIFT", StDepthLsb);
    check_value("ND_STATUS_DEPTH_MASK", ((64'd1 << DepthW) - 1) << StDepthLsb);
    check_value("ND_STATUS_LEVEL_SHIFT", nd_irq_pkg::StLevelLsb);
    check_value("ND_STATUS_LEVEL_MASK",
                ((64'd1 << nd_irq_pkg::PrioW) - 1) << nd_irq_pkg::StLevelLsb);

    // interrupts
    check_value("ND_IRQ_SOURCES", nd_irq_pkg::NumIrq);
    for (int unsigned source = 0; source < nd_irq_pkg::NumIrq; source++) begin
      check_value(key1("ND_IRQ_PRIO_SHIFT", source),
                  nd_irq_pkg::PrioFieldW * (source % nd_irq_pkg::GroupSize));
      check_value(key1("ND_IRQ_PRIO_CSR", source),
                  nd_irq_pkg::CsrIrqPrio0 + source / nd_irq_pkg::GroupSize);
    end

    // MPU
    check_value("ND_MPU_REGIONS", nd_mpu_pkg::NumRegions);
    check_value("ND_MPU_GRANULE", 64'd1 << nd_mpu_pkg::GranuleLsb);
    check_value("ND_MPU_ADDR_MASK", 32'(32'hffff_ffff << nd_mpu_pkg::GranuleLsb));
    check_value("ND_MPU_UR", 64'd1 << (nd_mpu_pkg::CfgUserLsb + nd_mpu_pkg::AccRead));
    check_value("ND_MPU_UW", 64'd1 << (nd_mpu_pkg::CfgUserLsb + nd_mpu_pkg::AccWrite));
    check_value("ND_MPU_UX", 64'd1 << (nd_mpu_pkg::CfgUserLsb + nd_mpu_pkg::AccExec));
    check_value("ND_MPU_SR", 64'd1 << (nd_mpu_pkg::CfgSupLsb + nd_mpu_pkg::AccRead));
    check_value("ND_MPU_SW", 64'd1 << (nd_mpu_pkg::CfgSupLsb + nd_mpu_pkg::AccWrite));
    check_value("ND_MPU_SX", 64'd1 << (nd_mpu_pkg::CfgSupLsb + nd_mpu_pkg::AccExec));
    check_value("ND_MPU_ENABLE", 64'd1 << nd_mpu_pkg::CfgEnableBit);

    // flags and rounding
    check_value("ND_FLAGS_SATURATION", 64'd1 << FlagSat);
    check_value("ND_FLAGS_FP_SHIFT", FlagNx);
    check_value("ND_FLAGS_FP_MASK",
                (64'd1 << FlagNx) | (64'd1 << FlagUf) | (64'd1 << FlagOf) |
                (64'd1 << FlagDz) | (64'd1 << FlagNv));
    check_value("ND_FLAGS_NX", 64'd1 << FlagNx);
    check_value("ND_FLAGS_UF", 64'd1 << FlagUf);
    check_value("ND_FLAGS_OF", 64'd1 << FlagOf);
    check_value("ND_FLAGS_DZ", 64'd1 << FlagDz);
    check_value("ND_FLAGS_NV", 64'd1 << FlagNv);
    check_value("ND_FRM_RNE", FrmRne);
    check_value("ND_FRM_RTZ", FrmRtz);
    check_value("ND_FRM_RDN", FrmRdn);
    check_value("ND_FRM_RUP", FrmRup);
    check_value("ND_FRM_DYN", FrmDyn);
    check_value("ND_FP_CANONICAL_NAN", FpCanonicalNan);

    // operators and fault vector bits, slot n in bits 4n+3:4n
    check_value("ND_OP_ALU", OpcAlu);
    check_value("ND_OP_SHIFTER", OpcShf);
    check_value("ND_OP_MAC", OpcMac);
    check_value("ND_OP_FMA", OpcFma);
    for (int unsigned slot = 0; slot < 4; slot++) begin
      for (int unsigned op = 0; op < NumOpClass; op++) begin
        check_value(key2("ND_FAULTVEC_BIT", slot, op), 64'd1 << (NumOpClass * slot + op));
        check_value(key2("ND_GROUND_OP", slot, op), NumOpClass * slot + op);
      end
    end

    // address generators, generator 2l+g in FAULTVEC bit GenFaultLsb + 2l + g
    check_value("ND_LS_SLOTS", NumLslots);
    check_value("ND_GEN_AGU", GenAgu);
    check_value("ND_GEN_CHK", GenChk);
    check_value("ND_GENS", NumGens);
    check_value("ND_FAULTVEC_GEN_SHIFT", GenFaultLsb);
    check_value("ND_FAULTVEC_GEN_MASK", ((64'd1 << NumGens) - 1) << GenFaultLsb);
    for (int unsigned ls = 0; ls < NumLslots; ls++) begin
      check_value(key1("ND_GEN_CHK_SLOT", ls), chk_slot(LsIdxW'(ls)));
      for (int unsigned kind = 0; kind < NumGenKinds; kind++) begin
        check_value(key2("ND_GEN", ls, kind), NumGenKinds * ls + kind);
        check_value(key2("ND_FAULTVEC_GEN_BIT", ls, kind),
                    64'd1 << (GenFaultLsb + NumGenKinds * ls + kind));
        check_value(key2("ND_GROUND_GEN", ls, kind), GenFaultLsb + NumGenKinds * ls + kind);
        expect_true(hv(key2("ND_GROUND_GEN", ls, kind)) < (1 << GroundOpW), key2(
                    "ND_GROUND_GEN fits the ground operator field", ls, kind));
      end
    end

    // causes and machine checks
    check_value("ND_CAUSE_ILLEGAL", CauseIllegal);
    check_value("ND_CAUSE_SCHEDULE", CauseSchedule);
    check_value("ND_CAUSE_MISALIGNED", CauseMisaligned);
    check_value("ND_CAUSE_ACCESS", CauseAccess);
    check_value("ND_CAUSE_BUS_ERROR", CauseBusError);
    check_value("ND_CAUSE_MCHECK", CauseMcheck);
    check_value("ND_CAUSE_TRAP", CauseTrap);
    check_value("ND_CAUSE_FETCH_ACCESS", CauseFetchAccess);
    check_value("ND_CAUSE_INTERRUPT", CauseInterrupt);
    check_value("ND_TVAL_ACC", 64'd1 << nd_commit_pkg::TvalAccBit);
    check_value("ND_TVAL_TRF", 64'd1 << nd_commit_pkg::TvalTrfBit);
    check_value("ND_MC_MISMATCH", McMismatch);
    check_value("ND_MC_BOTH_MARKED", McBothMarked);
    check_value("ND_MC_FETCH_ECC", McFetchEcc);
    check_value("ND_MC_REG_ECC", McRegEcc);
    check_value("ND_MC_ACC_ECC", McAccEcc);
    check_value("ND_MC_LOAD_ECC", McLoadEcc);
    check_value("ND_MC_AGU", McAgu);
    check_value("ND_MC_STORE_ECC", McStoreEcc);
    check_value("ND_MC_DEPTH", McDepth);
    check_value("ND_MC_PTR_ECC", McPtrEcc);
    check_value("ND_MC_NO_MAJORITY", McNoMajority);

    // voting
    check_value("ND_VOTECFG_RESET", dut.u_core.u_commit.u_vote.CfgReset);
    check_value("ND_LEAKPERIOD_RESET", LeakPeriodReset);
    check_value("ND_VOTE_MARKED", VoteMarked);
    check_value("ND_VOTE_PERMANENT", VotePermanent);
    check_value("ND_VOTE_TRANSIENT", VoteTransient);
    check_value("ND_VOTE_MCHECK", VoteMcheck);
    check_value("ND_FLOG_RECORDS", FlogEntries);
    check_value("ND_FLOG_WORDS", FlogWords);
    check_value("ND_FLOG_NO_SLOT", nd_vote_pkg::NoSlot);
    check_value("ND_FLOG_GEN", 64'd1 << dut.u_core.u_commit.u_vote.u_log.GenBit);
    check_value("ND_FLOG_GEN_WORDS", FlogWords + FlogPtrWords);

    // debug unit: register words of its decode and DCTRL command bits
    check_value("ND_DBG_DCTRL", 4 * dut.u_debug.WordDctrl);
    check_value("ND_DBG_DSTATUS", 4 * dut.u_debug.WordDstatus);
    check_value("ND_DBG_DPC", 4 * dut.u_debug.WordDpc);
    for (int unsigned i = 0; i < NumBreak; i++) begin
      check_value(key1("ND_DBG_BP", i), 4 * (dut.u_debug.WordBp + i));
    end
    for (int unsigned j = 0; j < NumWatch; j++) begin
      check_value(key1("ND_DBG_WPADDR", j), 4 * (dut.u_debug.WordWp + 4 * j));
      check_value(key1("ND_DBG_WPMASK", j), 4 * (dut.u_debug.WordWp + 4 * j + 1));
      check_value(key1("ND_DBG_WPCTRL", j), 4 * (dut.u_debug.WordWp + 4 * j + 2));
    end
    check_value("ND_DBG_TCMADDR", 4 * dut.u_debug.WordTcmAddr);
    check_value("ND_DBG_TCMDATA", 4 * dut.u_debug.WordTcmData);
    check_value("ND_DBG_GROUND", 4 * dut.u_debug.WordGround);
    for (int unsigned ls = 0; ls < NumLslots; ls++) begin
      check_value(key1("ND_DBG_LSBUCKET", ls),
                  4 * (dut.u_debug.WordFault + dut.u_debug.FaultLsBucket0 + ls));
    end
    check_value("ND_DCTRL_HALT", 64'd1 << dut.u_debug.DctrlHalt);
    check_value("ND_DCTRL_RESUME", 64'd1 << dut.u_debug.DctrlResume);
    check_value("ND_DCTRL_STEP", 64'd1 << dut.u_debug.DctrlStep);
    check_value("ND_DCTRL_SOFTRESET", 64'd1 << dut.u_debug.DctrlSoftReset);

    // halt reasons and pointer kinds
    check_value("ND_HALT_RESET", HaltReset);
    check_value("ND_HALT_INSTR", HaltInstr);
    check_value("ND_HALT_REQUEST", HaltRequest);
    check_value("ND_HALT_STEP", HaltStep);
    check_value("ND_HALT_BREAK", HaltBreak);
    check_value("ND_HALT_WATCH", HaltWatch);
    check_value("ND_PTR_P", PkPtr);
    check_value("ND_PTR_M", PkMod);
    check_value("ND_PTR_B", PkBase);
    check_value("ND_PTR_L", PkLen);
  endtask

  // CSRS AFTER RESET
  // CYCLE counts, so only its decode is checked.
  task automatic check_csr_reset();
    int unsigned address;
    int unsigned value;
    int unsigned expected;
    foreach (csr_keys[k]) begin
      address = hv(csr_keys[k]);
      apb_read(csr_keys[k], hv(key1("ND_DBG_CSR", address)), value);
      compare({csr_keys[k], " space"}, DbgCsr, dut.debug_bus.state_space);
      compare({csr_keys[k], " index"}, address, dut.debug_bus.state_idx);
      if (csr_keys[k] == "ND_CSR_CYCLE") continue;
      expected = 0;
      if (csr_keys[k] == "ND_CSR_STATUS") expected = hv("ND_STATUS_SUPERVISOR");
      if (csr_keys[k] == "ND_CSR_VOTECFG") expected = hv("ND_VOTECFG_RESET");
      if (csr_keys[k] == "ND_CSR_LEAKPERIOD") expected = hv("ND_LEAKPERIOD_RESET");
      if (csr_keys[k] == "ND_CSR_FLOGSTAT") begin
        compare("ND_FLOGSTAT_NEWEST after reset", field("ND_FLOGSTAT_NEWEST", value),
                FlogEntries - 1);
        compare("ND_FLOGSTAT_COUNT after reset", field("ND_FLOGSTAT_COUNT", value), 0);
        expected = 32'hf00;
      end
      driven({csr_keys[k], " after reset"}, value, expected);
    end
  endtask

  // CORE STATE WINDOW
  // The decode of each window is read on the debug bus to the core, and the values written
  // are read back over APB.
  task automatic check_core_state();
    int unsigned value;
    logic [31:0] written;

    for (int unsigned i = 0; i < NumRegs; i++) begin
      apb_write("ND_DBG_REG", hv(key1("ND_DBG_REG", i)), 32'h1357_0000 + i);
      compare(key1("ND_DBG_REG space", i), DbgReg, dut.debug_bus.state_space);
      compare(key1("ND_DBG_REG index", i), i, dut.debug_bus.state_idx);
    end
    for (int unsigned i = 1; i < NumRegs; i++) begin
      apb_read("ND_DBG_REG", hv(key1("ND_DBG_REG", i)), value);
      driven(key1("ND_DBG_REG read back", i), value, 32'h1357_0000 + i);
    end

    for (int unsigned a = 0; a < NumAcc; a++) begin
      apb_write("ND_DBG_ACC_LO", hv(key1("ND_DBG_ACC_LO", a)), 32'h2468_0000 + a);
      compare(key1("ND_DBG_ACC_LO space", a), DbgAccLow, dut.debug_bus.state_space);
      compare(key1("ND_DBG_ACC_LO index", a), a, dut.debug_bus.state_idx);
      apb_write("ND_DBG_ACC_HI", hv(key1("ND_DBG_ACC_HI", a)), 32'h0000_00a0 + a);
      compare(key1("ND_DBG_ACC_HI space", a), DbgAccHigh, dut.debug_bus.state_space);
      compare(key1("ND_DBG_ACC_HI index", a), a, dut.debug_bus.state_idx);
    end
    for (int unsigned a = 0; a < NumAcc; a++) begin
      apb_read("ND_DBG_ACC_LO", hv(key1("ND_DBG_ACC_LO", a)), value);
      driven(key1("ND_DBG_ACC_LO read back", a), value, 32'h2468_0000 + a);
      apb_read("ND_DBG_ACC_HI", hv(key1("ND_DBG_ACC_HI", a)), value);
      driven(key1("ND_DBG_ACC_HI read back", a), value, 32'h0000_00a0 + a);
    end

    // pointer file: the register of kind k and index p is the RTL's ptr_reg(k, p)
    for (int unsigned kind = 0; kind < 4; kind++) begin
      for (int unsigned p = 0; p < NumPtr; p++) begin
        written = 32'h0002_0000 + 64 * kind + 4 * p;
        apb_write("ND_DBG_PTR", hv(key2("ND_DBG_PTR", kind, p)), written);
        compare(key2("ND_DBG_PTR space", kind, p), DbgPtr, dut.debug_bus.state_space);
        compare(key2("ND_DBG_PTR index", kind, p), nd_lsu_pkg::ptr_reg(pkind_e'(kind), p),
                dut.debug_bus.state_idx);
      end
    end
    for (int unsigned kind = 0; kind < 4; kind++) begin
      for (int unsigned p = 0; p < NumPtr; p++) begin
        apb_read("ND_DBG_PTR", hv(key2("ND_DBG_PTR", kind, p)), value);
        driven(key2("ND_DBG_PTR read back", kind, p), value, 32'h0002_0000 + 64 * kind + 4 * p);
      end
    end

    // CSR window over the whole 0x000 to 0x0ff range, undefined CSRs included
    for (int unsigned a = 0; a < 256; a++) begin
      bit error;
      apb(1'b0, hv(key1("ND_DBG_CSR", a)), 0, value, error);
      compare(key1("ND_DBG_CSR space", a), DbgCsr, dut.debug_bus.state_space);
      compare(key1("ND_DBG_CSR index", a), a, dut.debug_bus.state_idx);
    end
  endtask

  // DEBUG REGISTERS
  task automatic check_debug_registers();
    int unsigned value;
    int unsigned offset;
    int unsigned core_address;

    // DPC, bit 0 reads zero
    apb_write("ND_DBG_DPC", hv("ND_DBG_DPC"), 32'h0000_1235);
    apb_read("ND_DBG_DPC", hv("ND_DBG_DPC"), value);
    driven("ND_DBG_DPC read back", value, 32'h0000_1234);
    driven("ND_DBG_DPC in the core", value, dut.debug_bus.dpc);
    apb_write("ND_DBG_DPC", hv("ND_DBG_DPC"), 0);

    // breakpoints
    for (int unsigned i = 0; i < NumBreak; i++) begin
      apb_write("ND_DBG_BP", hv(key1("ND_DBG_BP", i)), (32'h100 * (i + 1)) | hv("ND_BP_ENABLE"));
      compare(key1("ND_DBG_BP enable", i), 1, dut.debug_bus.break_en[i]);
      compare(key1("ND_DBG_BP pc", i), 32'h100 * (i + 1), dut.debug_bus.break_pc[i]);
      compare(key1("ND_BP_ENABLE enables only breakpoint", i), 1 << i, dut.debug_bus.break_en);
      apb_write("ND_DBG_BP", hv(key1("ND_DBG_BP", i)), 32'h100 * (i + 1));
      compare(key1("ND_BP_ENABLE cleared", i), 0, dut.debug_bus.break_en);
    end

    // watchpoints
    for (int unsigned j = 0; j < NumWatch; j++) begin
      apb_write("ND_DBG_WPADDR", hv(key1("ND_DBG_WPADDR", j)), 32'h0002_1000 + j);
      apb_write("ND_DBG_WPMASK", hv(key1("ND_DBG_WPMASK", j)), 32'hffff_fff0 - j);
      apb_write("ND_DBG_WPCTRL", hv(key1("ND_DBG_WPCTRL", j)), hv("ND_WPCTRL_LOAD"));
      compare(key1("ND_DBG_WPADDR", j), 32'h0002_1000 + j, dut.debug_bus.watch[j].addr);
      compare(key1("ND_DBG_WPMASK", j), 32'hffff_fff0 - j, dut.debug_bus.watch[j].mask);
      compare(key1("ND_WPCTRL_LOAD on watchpoint", j), 2'b10, {
              dut.debug_bus.watch[j].load, dut.debug_bus.watch[j].store});
      apb_write("ND_DBG_WPCTRL", hv(key1("ND_DBG_WPCTRL", j)), hv("ND_WPCTRL_STORE"));
      compare(key1("ND_WPCTRL_STORE on watchpoint", j), 2'b01, {
              dut.debug_bus.watch[j].load, dut.debug_bus.watch[j].store});
      apb_write("ND_DBG_WPCTRL", hv(key1("ND_DBG_WPCTRL", j)), 0);
    end

    // TCM window: TCMADDR keeps bits 17:2
    apb_write("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), 32'hffff_ffff);
    apb_read("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), value);
    compare("ND_TCMADDR_MASK", hv("ND_TCMADDR_MASK"), value);

    // one word in each DTCM doubleword of two rows: the bank the DTCM arbiters see
    for (int unsigned dword = 0; dword < 2 * DtcmBanks; dword++) begin
      offset = 8 * dword + 4 * (dword % 2);
      core_address = hv("ND_DTCM_BASE") + offset;
      apb_write("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), hv("ND_SLV_DTCM_OFFSET") + offset);
      dtcm_seen = 1'b0;
      apb_write("ND_DBG_TCMDATA", hv("ND_DBG_TCMDATA"), 32'hd7c0_0000 + offset);
      expect_true(dtcm_seen, $sformatf("TCMDATA at DTCM offset 0x%0h reaches the DTCM", offset));
      compare($sformatf("ND_DTCM_BANK(0x%08h)", core_address), field("ND_DTCM_BANK", core_address),
              dtcm_bank);
      apb_read("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), value);
      driven("TCMADDR after a TCMDATA write", value, hv("ND_SLV_DTCM_OFFSET") + offset + 4);
    end
    for (int unsigned dword = 0; dword < 2 * DtcmBanks; dword++) begin
      offset = 8 * dword + 4 * (dword % 2);
      apb_write("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), hv("ND_SLV_DTCM_OFFSET") + offset);
      apb_read("ND_DBG_TCMDATA", hv("ND_DBG_TCMDATA"), value);
      driven($sformatf("TCMDATA read back at DTCM offset 0x%0h", offset), value,
             32'hd7c0_0000 + offset);
    end

    // the first ITCM bundle is cleared, so that STEP below runs a known word
    apb_write("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), hv("ND_SLV_ITCM_OFFSET"));
    for (int unsigned word = 0; word < 16; word++) begin
      apb_write("ND_DBG_TCMDATA", hv("ND_DBG_TCMDATA"), 0);
    end
  endtask

  // FAULT STATE
  nd_vote_pkg::flog_record_t [FlogEntries-1:0] records;
  logic [NumAslots-1:0][NumOpClass-1:0][FaultCountW-1:0] counts;
  logic [NumGens-1:0][FaultCountW-1:0] gen_counts;
  logic [NumGens-1:0][BucketW-1:0] gen_levels;
  logic [NumAslots-1:0][NumOpClass-1:0][BucketW-1:0] levels;

  // Expected record words. A generator record reads zero in words 6 and 7, an
  // arithmetic record in words 8 to 10.
  function automatic logic [31:0] record_word(int unsigned r, int unsigned w);
    nd_vote_pkg::flog_record_t rec;
    rec = records[r];
    unique case (w)
      0: return rec.cycle;
      1: return rec.pc;
      2:
      return {
        7'h0,
        rec.gen,
        1'b0,
        rec.third_slot,
        1'b0,
        rec.dup_slot,
        1'b0,
        rec.orig_slot,
        2'b0,
        rec.outcome,
        2'b0,
        rec.opclass,
        1'b0,
        rec.marked
      };
      3: return rec.orig_value[31:0];
      4: return rec.dup_value[31:0];
      5: return rec.third_value[31:0];
      6:
      return rec.gen ? 32'h0 : {
        8'h0, rec.third_value[39:32], rec.dup_value[39:32], rec.orig_value[39:32]
      };
      7: return rec.gen ? 32'h0 : {8'h0, rec.third_flags, rec.dup_flags, rec.orig_flags};
      8: return rec.gen ? rec.orig_ptr : 32'h0;
      9: return rec.gen ? rec.dup_ptr : 32'h0;
      default: return rec.gen ? rec.third_ptr : 32'h0;
    endcase
  endfunction

  task automatic check_record_word(int unsigned r, int unsigned w, int unsigned value, string path);
    nd_vote_pkg::flog_record_t rec;
    rec = records[r];
    driven($sformatf("%s record %0d word %0d", path, r, w), value, record_word(r, w));
    if (w == 2) begin
      compare("ND_FLOG_MARKED", field("ND_FLOG_MARKED", value), rec.marked);
      compare("ND_FLOG_CLASS", field("ND_FLOG_CLASS", value), rec.opclass);
      compare("ND_FLOG_OUTCOME", field("ND_FLOG_OUTCOME", value), rec.outcome);
      compare("ND_FLOG_ORIG_SLOT", field("ND_FLOG_ORIG_SLOT", value), rec.orig_slot);
      compare("ND_FLOG_DUP_SLOT", field("ND_FLOG_DUP_SLOT", value), rec.dup_slot);
      compare("ND_FLOG_THIRD_SLOT", field("ND_FLOG_THIRD_SLOT", value), rec.third_slot);
      compare("ND_FLOG_GEN", (value & hv("ND_FLOG_GEN")) != 0, rec.gen);
    end
    if (w == 6 && !rec.gen) begin
      compare("ND_FLOG_BYTE(w6,0)", field("ND_FLOG_BYTE", value, 0), rec.orig_value[39:32]);
      compare("ND_FLOG_BYTE(w6,1)", field("ND_FLOG_BYTE", value, 1), rec.dup_value[39:32]);
      compare("ND_FLOG_BYTE(w6,2)", field("ND_FLOG_BYTE", value, 2), rec.third_value[39:32]);
    end
    if (w == 7 && !rec.gen) begin
      compare("ND_FLOG_BYTE(w7,0)", field("ND_FLOG_BYTE", value, 0), rec.orig_flags);
      compare("ND_FLOG_BYTE(w7,1)", field("ND_FLOG_BYTE", value, 1), rec.dup_flags);
      compare("ND_FLOG_BYTE(w7,2)", field("ND_FLOG_BYTE", value, 2), rec.third_flags);
    end
  endtask

  task automatic check_fault_state();
    int unsigned value;
    int unsigned command;
    int unsigned rdata;
    int unsigned previous;
    bit error;
    logic [15:0] marks;

    // ground commands: retire, read the fault vector both ways, then clear
    for (int unsigned slot = 0; slot < NumAslots; slot++) begin
      for (int unsigned op = 0; op < NumOpClass; op++) begin
        command = hv(key2("ND_GROUND_OP", slot, op)) | hv("ND_GROUND_RETIRE");
        if (slot == 3 && op == OpcFma) begin
          apb(1'b1, hv("ND_DBG_GROUND"), command, rdata, error);
          expect_true(error, "GROUND naming the FMA of A3 gets pslverr");
          continue;
        end
        apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), command);
        repeat (2) @(negedge clk);
        marks = 16'(dut.u_core.u_commit.u_vote.fault_vec_o);
        driven(key2("ND_GROUND_OP retires the RTL's slot and class", slot, op), {
               dut.u_core.u_commit.u_vote.fault_vec_o[slot][op], 4'($countones(marks))}, 5'h11);
        apb_read("ND_DBG_FAULTVEC", hv("ND_DBG_FAULTVEC"), value);
        compare(key2("ND_FAULTVEC_BIT over ND_DBG_FAULTVEC", slot, op), hv(
                key2("ND_FAULTVEC_BIT", slot, op)), value);
        apb_read("ND_DBG_FAULTPERM", hv("ND_DBG_FAULTPERM"), value);
        compare(key2("ND_FAULTVEC_BIT over ND_DBG_FAULTPERM", slot, op), hv(
                key2("ND_FAULTVEC_BIT", slot, op)), value);
        apb_read("ND_CSR_FAULTVEC", hv(key1("ND_DBG_CSR", hv("ND_CSR_FAULTVEC"))), value);
        compare(key2("ND_FAULTVEC_BIT over ND_CSR_FAULTVEC", slot, op), hv(
                key2("ND_FAULTVEC_BIT", slot, op)), value);
        apb_read("ND_CSR_FAULTPERM", hv(key1("ND_DBG_CSR", hv("ND_CSR_FAULTPERM"))), value);
        compare(key2("ND_FAULTVEC_BIT over ND_CSR_FAULTPERM", slot, op), hv(
                key2("ND_FAULTVEC_BIT", slot, op)), value);
        apb_read("ND_DBG_GROUND", hv("ND_DBG_GROUND"), value);
        driven(key2("ND_DBG_GROUND last command", slot, op), value, command);
        apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_OP", slot, op)));
        repeat (2) @(negedge clk);
        compare(key2("ND_GROUND_OP clears operator", slot, op), 0,
                dut.u_core.u_commit.u_vote.fault_vec_o);
      end
    end

    // generator ground commands as the debug unit hands them to the core
    for (int unsigned ls = 0; ls < NumLslots; ls++) begin
      for (int unsigned kind = 0; kind < NumGenKinds; kind++) begin
        command = hv(key2("ND_GROUND_GEN", ls, kind)) | hv("ND_GROUND_RETIRE");
        apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), command);
        repeat (2) @(negedge clk);
        driven(key2("ND_GROUND_GEN retires the RTL's generator", ls, kind), ground_seen, {
               1'b1, GroundOpW'(GenFaultLsb + NumGenKinds * ls + kind)});
        driven(key2("ND_GROUND_GEN marks the RTL's generator", ls, kind),
               dut.u_core.u_commit.u_vote.gen_marks, 1 << (NumGenKinds * ls + kind));
        apb_read("ND_DBG_FAULTVEC", hv("ND_DBG_FAULTVEC"), value);
        compare(key2("ND_FAULTVEC_GEN_BIT over ND_DBG_FAULTVEC", ls, kind), hv(
                key2("ND_FAULTVEC_GEN_BIT", ls, kind)), value);
        apb_read("ND_DBG_FAULTPERM", hv("ND_DBG_FAULTPERM"), value);
        compare(key2("ND_FAULTVEC_GEN_BIT over ND_DBG_FAULTPERM", ls, kind), hv(
                key2("ND_FAULTVEC_GEN_BIT", ls, kind)), value);
        apb_read("ND_CSR_FAULTVEC", hv(key1("ND_DBG_CSR", hv("ND_CSR_FAULTVEC"))), value);
        compare(key2("ND_FAULTVEC_GEN_BIT over ND_CSR_FAULTVEC", ls, kind), hv(
                key2("ND_FAULTVEC_GEN_BIT", ls, kind)), value);
        compare(key2("ND_FAULTVEC_GEN_MASK holds", ls, kind), value & hv("ND_FAULTVEC_GEN_MASK"),
                value);
        apb_read("ND_DBG_GROUND", hv("ND_DBG_GROUND"), value);
        driven(key2("ND_DBG_GROUND last generator command", ls, kind), value, command);
        apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_GEN", ls, kind)));
        repeat (2) @(negedge clk);
        driven(key2("ND_GROUND_GEN clears the RTL's generator", ls, kind), ground_seen, {
               1'b0, GroundOpW'(GenFaultLsb + NumGenKinds * ls + kind)});
        driven(key2("ND_GROUND_GEN clears the generator mark", ls, kind),
               dut.u_core.u_commit.u_vote.gen_marks, 0);
      end
    end

    // generator marks written as FAULTVEC
    for (int unsigned ls = 0; ls < NumLslots; ls++) begin
      for (int unsigned kind = 0; kind < NumGenKinds; kind++) begin
        apb_write("ND_CSR_FAULTVEC", hv(key1("ND_DBG_CSR", hv("ND_CSR_FAULTVEC"))), hv(
                  key2("ND_FAULTVEC_GEN_BIT", ls, kind)));
        repeat (2) @(negedge clk);
        driven(key2("ND_FAULTVEC_GEN_BIT as the RTL's generator", ls, kind),
               dut.u_core.u_commit.u_vote.gen_marks, 1 << (NumGenKinds * ls + kind));
        driven(key2("ND_FAULTVEC_GEN_BIT marks no operator", ls, kind),
               dut.u_core.u_commit.u_vote.fault_vec_o, 0);
      end
    end
    apb(1'b1, hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_GEN", NumLslots - 1, NumGenKinds - 1)) + 1,
        rdata, error);
    expect_true(error, "GROUND naming the code after the last generator gets pslverr");

    // FAULTVEC written as a CSR, one bit at a time
    for (int unsigned slot = 0; slot < NumAslots; slot++) begin
      for (int unsigned op = 0; op < NumOpClass; op++) begin
        if (slot == 3 && op == OpcFma) continue;
        apb_write("ND_CSR_FAULTVEC", hv(key1("ND_DBG_CSR", hv("ND_CSR_FAULTVEC"))), hv(
                  key2("ND_FAULTVEC_BIT", slot, op)));
        repeat (2) @(negedge clk);
        marks = 16'(dut.u_core.u_commit.u_vote.fault_vec_o);
        driven(key2("ND_FAULTVEC_BIT as the RTL's slot and class", slot, op), {
               dut.u_core.u_commit.u_vote.fault_vec_o[slot][op], 4'($countones(marks))}, 5'h11);
      end
    end
    apb_write("ND_CSR_FAULTVEC", hv(key1("ND_DBG_CSR", hv("ND_CSR_FAULTVEC"))), 0);

    // a ground command that waits: the core side is held from completing it
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), previous);
    force dut.debug_bus.ground_done = 1'b0;
    command = hv(key2("ND_GROUND_OP", 1, 2)) | hv("ND_GROUND_RETIRE");
    apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), command);
    apb_read("ND_DBG_GROUND", hv("ND_DBG_GROUND"), value);
    compare("ND_GROUND_WAITING", command | hv("ND_GROUND_WAITING"), value);
    expect_true(dut.debug_bus.ground_req, "the ground command waits");
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare("ND_DSTATUS_GROUND", hv("ND_DSTATUS_GROUND"), value ^ previous);
    release dut.debug_bus.ground_done;
    repeat (4) @(negedge clk);
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    driven("ND_DSTATUS_GROUND after the command", value & hv("ND_DSTATUS_GROUND"), 0);
    apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_OP", 1, 2)));

    // VOTECFG fields as the buckets receive them
    apb_write("ND_CSR_VOTECFG", hv(key1("ND_DBG_CSR", hv("ND_CSR_VOTECFG"))), (32'h11 << hv(
              "ND_VOTECFG_WEIGHT_SHIFT")) | (32'h22 << hv("ND_VOTECFG_THRESHOLD_SHIFT"
              )) | (32'h33 << hv("ND_VOTECFG_CLEARRUN_SHIFT")));
    repeat (2) @(negedge clk);
    compare("ND_VOTECFG_WEIGHT_SHIFT", 32'h11,
            dut.u_core.u_commit.u_vote.g_slot[0].g_class[0].u_bucket.weight_i);
    compare("ND_VOTECFG_THRESHOLD_SHIFT", 32'h22,
            dut.u_core.u_commit.u_vote.g_slot[0].g_class[0].u_bucket.threshold_i);
    compare("ND_VOTECFG_CLEARRUN_SHIFT", 32'h33,
            dut.u_core.u_commit.u_vote.g_slot[0].g_class[0].u_bucket.run_length_i);
    apb_write("ND_CSR_VOTECFG", hv(key1("ND_DBG_CSR", hv("ND_CSR_VOTECFG"))), hv("ND_VOTECFG_RESET"
              ));

    // buckets and fault counters, planted where the vote keeps them
    for (int unsigned slot = 0; slot < NumAslots; slot++) begin
      for (int unsigned op = 0; op < NumOpClass; op++) begin
        levels[slot][op] = 8'h10 * slot + op + 8'h81;
        counts[slot][op] = 16'h1000 * (slot + 1) + 16'h100 * op + 16'h5a;
      end
    end
    for (int unsigned gen = 0; gen < NumGens; gen++) begin
      gen_counts[gen] = 16'h0c00 + 16'h111 * gen;
    end
    force dut.u_core.u_commit.u_vote.level = levels;
    force dut.u_core.u_commit.u_vote.u_log.faults_q = counts;
    force dut.u_core.u_commit.u_vote.u_log.gen_faults_q = gen_counts;
    for (int unsigned gen = 0; gen < NumGens; gen++) gen_levels[gen] = 8'h21 + 8'h13 * gen;
    force dut.u_core.u_commit.u_vote.gen_level = gen_levels;
    for (int unsigned gen = 0; gen < NumGens; gen++) begin
      apb_read("ND_DBG_GENCOUNT", hv(key1("ND_DBG_GENCOUNT", gen)), value);
      driven(key1("ND_DBG_GENCOUNT", gen), value, gen_counts[gen]);
    end
    for (int unsigned gen = 0; gen < NumGens; gen++) begin
      apb_read("ND_CSR_GENCOUNT", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_GENCOUNT", gen)))), value);
      driven(key1("ND_CSR_GENCOUNT", gen), value, gen_counts[gen]);
    end
    for (int unsigned ls = 0; ls < NumLslots; ls++) begin
      apb_read("ND_DBG_LSBUCKET", hv(key1("ND_DBG_LSBUCKET", ls)), value);
      driven(key1("fault select of ND_DBG_LSBUCKET", ls), fault_sel_seen, 8'h08 + ls);
      compare(key1("ND_LSBUCKET_AGU over ND_DBG_LSBUCKET", ls), field("ND_LSBUCKET_AGU", value),
              gen_levels[NumGenKinds*ls+GenAgu]);
      compare(key1("ND_LSBUCKET_CHK over ND_DBG_LSBUCKET", ls), field("ND_LSBUCKET_CHK", value),
              gen_levels[NumGenKinds*ls+GenChk]);
      apb_read("ND_CSR_LSBUCKET", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_LSBUCKET", ls)))), rdata);
      driven(key1("ND_CSR_LSBUCKET against ND_DBG_LSBUCKET", ls), rdata, value);
    end
    for (int unsigned slot = 0; slot < NumAslots; slot++) begin
      apb_read("ND_DBG_BUCKET", hv(key1("ND_DBG_BUCKET", slot)), value);
      driven(key1("ND_DBG_BUCKET", slot), value, levels[slot]);
      apb_read("ND_CSR_BUCKET", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_BUCKET", slot)))), value);
      driven(key1("ND_CSR_BUCKET", slot), value, levels[slot]);
      for (int unsigned op = 0; op < NumOpClass; op++) begin
        apb_read("ND_DBG_FAULTCOUNT", hv(key2("ND_DBG_FAULTCOUNT", slot, op)), value);
        driven(key2("ND_DBG_FAULTCOUNT", slot, op), value, counts[slot][op]);
        apb_read("ND_CSR_FAULTCOUNT", hv(key1("ND_DBG_CSR", hv(key2("ND_CSR_FAULTCOUNT", slot, op)))
                 ), value);
        driven(key2("ND_CSR_FAULTCOUNT", slot, op), value, counts[slot][op]);
      end
    end
    release dut.u_core.u_commit.u_vote.level;
    release dut.u_core.u_commit.u_vote.u_log.faults_q;
    release dut.u_core.u_commit.u_vote.u_log.gen_faults_q;
    release dut.u_core.u_commit.u_vote.gen_level;

    // FLOGSTAT fields
    force dut.u_core.u_commit.u_vote.u_log.count_q = 8'ha5;
    force dut.u_core.u_commit.u_vote.u_log.newest_q = 4'h9;
    force dut.u_core.u_commit.u_vote.u_log.overflow_q = 1'b1;
    apb_read("ND_DBG_FLOGSTAT", hv("ND_DBG_FLOGSTAT"), value);
    compare("ND_FLOGSTAT_COUNT", field("ND_FLOGSTAT_COUNT", value), 8'ha5);
    compare("ND_FLOGSTAT_NEWEST", field("ND_FLOGSTAT_NEWEST", value), 4'h9);
    apb_read("ND_CSR_FLOGSTAT", hv(key1("ND_DBG_CSR", hv("ND_CSR_FLOGSTAT"))), rdata);
    driven("ND_CSR_FLOGSTAT against ND_DBG_FLOGSTAT", rdata, value);
    force dut.u_core.u_commit.u_vote.u_log.overflow_q = 1'b0;
    apb_read("ND_DBG_FLOGSTAT", hv("ND_DBG_FLOGSTAT"), previous);
    compare("ND_FLOGSTAT_OVERFLOW", hv("ND_FLOGSTAT_OVERFLOW"), value ^ previous);
    release dut.u_core.u_commit.u_vote.u_log.count_q;
    release dut.u_core.u_commit.u_vote.u_log.newest_q;
    release dut.u_core.u_commit.u_vote.u_log.overflow_q;

    // fault-log records, every field distinct across the ring
    for (int unsigned r = 0; r < FlogEntries; r++) begin
      records[r] = '{
          cycle: 32'h0c00_0000 + r,
          pc: 32'h0000_1000 + 16 * r,
          marked: 3'(r),
          opclass: opclass_e'(r % 4),
          outcome: vote_outcome_e'((r / 4) % 4),
          orig_slot: 3'(r + 1),
          dup_slot: 3'(r + 2),
          third_slot: 3'(r + 3),
          orig_value: {8'(8'h10 + r), 32'h3000_0000 + r},
          dup_value: {8'(8'h30 + r), 32'h4000_0000 + r},
          third_value: {8'(8'h50 + r), 32'h5000_0000 + r},
          orig_flags: 8'(8'h80 + r),
          dup_flags: 8'(8'ha0 + r),
          third_flags: 8'(8'hc0 + r),
          gen: r % 2 == 1,
          orig_ptr: 32'h6000_0000 + r,
          dup_ptr: 32'h7000_0000 + r,
          third_ptr: 32'h8000_0000 + r
      };
    end
    force dut.u_core.u_commit.u_vote.u_log.records_q = records;
    for (int unsigned r = 0; r < FlogEntries; r++) begin
      for (int unsigned w = 0; w < FlogWords + FlogPtrWords; w++) begin
        apb_read("ND_DBG_FLOG", hv(key2("ND_DBG_FLOG", r, w)), value);
        check_record_word(r, w, value, "ND_DBG_FLOG");
      end
      apb_write("ND_CSR_FLOGSEL", hv(key1("ND_DBG_CSR", hv("ND_CSR_FLOGSEL"))), r);
      for (int unsigned w = 0; w < FlogWords + FlogPtrWords; w++) begin
        apb_read("ND_CSR_FLOGWORD", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_FLOGWORD", w)))), value);
        check_record_word(r, w, value, "ND_CSR_FLOGWORD");
      end
    end
    release dut.u_core.u_commit.u_vote.u_log.records_q;
  endtask

  // MPU CSRS AS THE CHECKS RECEIVE THEM
  task automatic check_mpu();
    int unsigned cfg;
    for (int unsigned region = 0; region < nd_mpu_pkg::NumRegions; region++) begin
      cfg = hv("ND_MPU_ENABLE") |
          (region % 2 ? hv("ND_MPU_UX") | hv("ND_MPU_SW") : hv("ND_MPU_UR") | hv("ND_MPU_SX"));
      apb_write("ND_CSR_MPUBASE", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_MPUBASE", region)))),
                (32'h0002_0000 + 32'h400 * region) & hv("ND_MPU_ADDR_MASK"));
      apb_write("ND_CSR_MPULIMIT", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_MPULIMIT", region)))),
                (32'h0002_03e0 + 32'h400 * region) & hv("ND_MPU_ADDR_MASK"));
      apb_write("ND_CSR_MPUCFG", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_MPUCFG", region)))), cfg);
      repeat (2) @(negedge clk);
      compare(key1("ND_CSR_MPUBASE", region), (32'h0002_0000 + 32'h400 * region) >> 5,
              dut.mpu_cfg.region[region].base);
      compare(key1("ND_CSR_MPULIMIT", region), (32'h0002_03e0 + 32'h400 * region) >> 5,
              dut.mpu_cfg.region[region].limit);
      compare(key1("ND_CSR_MPUCFG enable", region), 1, dut.mpu_cfg.region[region].enable);
      compare(key1("ND_CSR_MPUCFG user", region), region % 2 ? 3'b100 : 3'b001,
              dut.mpu_cfg.region[region].user);
      compare(key1("ND_CSR_MPUCFG supervisor", region), region % 2 ? 3'b010 : 3'b100,
              dut.mpu_cfg.region[region].sup);
    end
    apb_write("ND_CSR_MPUCTL", hv(key1("ND_DBG_CSR", hv("ND_CSR_MPUCTL"))), hv("ND_MPUCTL_ENABLE"));
    repeat (2) @(negedge clk);
    compare("ND_MPUCTL_ENABLE", 1, dut.mpu_cfg.enable);
    apb_write("ND_CSR_MPUCTL", hv(key1("ND_DBG_CSR", hv("ND_CSR_MPUCTL"))), 0);
    repeat (2) @(negedge clk);
    compare("ND_MPUCTL_ENABLE cleared", 0, dut.mpu_cfg.enable);
  endtask

  // INTERRUPT CSRS AS THE CONTROLLER RECEIVES THEM
  task automatic check_irq();
    int unsigned value;
    int unsigned group;

    for (int unsigned source = 0; source < nd_irq_pkg::NumIrq; source++) begin
      apb_write("ND_IRQ_PRIO_CSR", hv(key1("ND_DBG_CSR", hv(key1("ND_IRQ_PRIO_CSR", source)))),
                (source % 7 + 1) << hv(key1("ND_IRQ_PRIO_SHIFT", source)));
      repeat (2) @(negedge clk);
      compare(key1("ND_IRQ_PRIO_CSR and ND_IRQ_PRIO_SHIFT", source), source % 7 + 1,
              dut.u_core.u_irq.prio_q[source]);
      group = source / nd_irq_pkg::GroupSize * nd_irq_pkg::GroupSize;
      for (int unsigned other = group; other < group + nd_irq_pkg::GroupSize; other++) begin
        if (other != source) begin
          driven($sformatf("priority of source %0d after the write for source %0d", other, source),
                 dut.u_core.u_irq.prio_q[other], 0);
        end
      end
    end
    for (int unsigned group_csr = 0; group_csr < nd_irq_pkg::NumGroups; group_csr++) begin
      apb_write("ND_CSR_IRQPRIO", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_IRQPRIO", group_csr)))), 0);
    end

    // enables, source 32w+n in bit n of IRQENw
    for (int unsigned word = 0; word < 2; word++) begin
      apb_write("ND_CSR_IRQEN", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_IRQEN", word)))),
                32'h0000_0021 << (3 * word));
      repeat (2) @(negedge clk);
      compare(key1("ND_CSR_IRQEN", word), 64'(32'h0000_0021 << (3 * word)) << (32 * word),
              dut.u_core.u_irq.enable_q);
      apb_write("ND_CSR_IRQEN", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_IRQEN", word)))), 0);
    end

    // pending requests, sources 3 and 37 raised on irq_i
    irq = (64'd1 << 3) | (64'd1 << 37);
    repeat (8) @(negedge clk);
    apb_read("ND_CSR_IRQPEND", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_IRQPEND", 0)))), value);
    driven("ND_CSR_IRQPEND(0) with sources 3 and 37 raised", value, irq[31:0]);
    apb_read("ND_CSR_IRQPEND", hv(key1("ND_DBG_CSR", hv(key1("ND_CSR_IRQPEND", 1)))), value);
    driven("ND_CSR_IRQPEND(1) with sources 3 and 37 raised", value, irq[63:32]);
    irq = '0;
    repeat (8) @(negedge clk);
  endtask

  // PROGRAM RUNS
  int unsigned labels[string];

  function automatic int unsigned label(string name);
    if (!labels.exists(name)) begin
      failed++;
      $display("FAIL no label %s in header_prog.map", name);
      return 0;
    end
    return labels[name];
  endfunction

  task automatic load_program();
    int file;
    int unsigned address;
    logic [63:0] data;
    string name;
    int words = 0;
    file = $fopen({outdir, "/header_prog.img"}, "r");
    if (file == 0) $fatal(1, "tb_header: no %s/header_prog.img", outdir);
    while ($fscanf(
        file, "%h %h\n", address, data
    ) == 2) begin
      apb_write("ND_DBG_TCMADDR", hv("ND_DBG_TCMADDR"), hv("ND_SLV_ITCM_OFFSET") + address - hv(
                "ND_ITCM_BASE"));
      apb_write("ND_DBG_TCMDATA", hv("ND_DBG_TCMDATA"), data[31:0]);
      apb_write("ND_DBG_TCMDATA", hv("ND_DBG_TCMDATA"), data[63:32]);
      words++;
    end
    $fclose(file);
    if (words == 0) $fatal(1, "tb_header: header_prog.img is empty");
    file = $fopen({outdir, "/header_prog.map"}, "r");
    if (file == 0) $fatal(1, "tb_header: no %s/header_prog.map", outdir);
    while ($fscanf(file, "%s %h\n", name, address) == 2) labels[name] = address;
    $fclose(file);
  endtask

  task automatic run_from(string name);
    int cycles = 0;
    apb_write("ND_DBG_DPC", hv("ND_DBG_DPC"), label(name));
    apb_write("ND_DCTRL_RESUME", hv("ND_DBG_DCTRL"), hv("ND_DCTRL_RESUME"));
    while (dut.debug_bus.halted && cycles < 50) begin
      @(negedge clk);
      cycles++;
    end
    expect_true(!dut.debug_bus.halted, {name, ": the core starts"});
    wait_halted(name);
  endtask

  // a trap that ended in the handler's HALT
  task automatic check_trap(string name, string cause_key, output int unsigned tval);
    int unsigned value;
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare({"ND_HALT_INSTR after ", name}, hv("ND_HALT_INSTR"), dut.debug_bus.reason);
    compare({"ND_DSTATUS_REASON after ", name}, field("ND_DSTATUS_REASON", value),
            dut.debug_bus.reason);
    apb_read("ND_CSR_CAUSE", hv(key1("ND_DBG_CSR", hv("ND_CSR_CAUSE"))), value);
    compare({cause_key, " from ", name}, hv(cause_key), value);
    apb_read("ND_CSR_TVAL", hv(key1("ND_DBG_CSR", hv("ND_CSR_TVAL"))), tval);
  endtask

  task automatic check_programs();
    int unsigned value;
    int unsigned tval;

    load_program();
    apb_write("ND_CSR_TVEC", hv(key1("ND_DBG_CSR", hv("ND_CSR_TVEC"))), label("handler"));

    // schedule violations: register r10, accumulator a2 and TRF entry 4
    run_from("sched_reg");
    check_trap("sched_reg", "ND_CAUSE_SCHEDULE", tval);
    driven("TVAL of the violation on r10", tval, 10);
    run_from("sched_acc");
    check_trap("sched_acc", "ND_CAUSE_SCHEDULE", tval);
    compare("ND_TVAL_ACC with accumulator a2", hv("ND_TVAL_ACC") | 2, tval);
    run_from("sched_trf");
    check_trap("sched_trf", "ND_CAUSE_SCHEDULE", tval);
    compare("ND_TVAL_TRF with TRF entry 4", hv("ND_TVAL_TRF") | 4, tval);

    // breakpoints, on the second bundle because the first one after RESUME ignores them
    for (int unsigned i = 0; i < NumBreak; i++) begin
      apb_write("ND_DBG_BP", hv(key1("ND_DBG_BP", i)), label("bp_target") | hv("ND_BP_ENABLE"));
      run_from("bp_start");
      apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
      compare(key1("ND_DSTATUS_BREAK at breakpoint", i), field("ND_DSTATUS_BREAK", value), 1 << i);
      compare(key1("ND_HALT_BREAK at breakpoint", i), hv("ND_HALT_BREAK"), dut.debug_bus.reason);
      compare(key1("ND_DSTATUS_REASON at breakpoint", i), field("ND_DSTATUS_REASON", value),
              dut.debug_bus.reason);
      apb_read("ND_DBG_DPC", hv("ND_DBG_DPC"), value);
      driven(key1("DPC at breakpoint", i), value, label("bp_target"));
      apb_write("ND_DBG_BP", hv(key1("ND_DBG_BP", i)), 0);
    end

    // watchpoints on a load and a store through p2
    apb_write("ND_DBG_PTR", hv(key2("ND_DBG_PTR", hv("ND_PTR_P"), 2)), WatchData);
    for (int unsigned j = 0; j < NumWatch; j++) begin
      apb_write("ND_DBG_WPADDR", hv(key1("ND_DBG_WPADDR", j)), WatchData);
      apb_write("ND_DBG_WPMASK", hv(key1("ND_DBG_WPMASK", j)), 32'hffff_ffff);
      apb_write("ND_DBG_WPCTRL", hv(key1("ND_DBG_WPCTRL", j)), hv("ND_WPCTRL_LOAD"));
      run_from("wp_start");
      apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
      compare(key1("ND_DSTATUS_WATCH at a load", j), field("ND_DSTATUS_WATCH", value), 1 << j);
      compare(key1("ND_HALT_WATCH at a load", j), hv("ND_HALT_WATCH"), dut.debug_bus.reason);
      compare(key1("ND_DSTATUS_REASON at a load", j), field("ND_DSTATUS_REASON", value),
              dut.debug_bus.reason);
      apb_read("ND_DBG_DPC", hv("ND_DBG_DPC"), value);
      driven(key1("DPC at the watched load", j), value, label("wp_load"));

      apb_write("ND_DBG_WPADDR", hv(key1("ND_DBG_WPADDR", j)), WatchData + 8);
      apb_write("ND_DBG_WPCTRL", hv(key1("ND_DBG_WPCTRL", j)), hv("ND_WPCTRL_STORE"));
      run_from("wp_start");
      apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
      compare(key1("ND_DSTATUS_WATCH at a store", j), field("ND_DSTATUS_WATCH", value), 1 << j);
      compare(key1("ND_HALT_WATCH at a store", j), hv("ND_HALT_WATCH"), dut.debug_bus.reason);
      apb_read("ND_DBG_DPC", hv("ND_DBG_DPC"), value);
      driven(key1("DPC at the watched store", j), value, label("wp_store"));
      apb_write("ND_DBG_WPCTRL", hv(key1("ND_DBG_WPCTRL", j)), 0);
    end

    // machine check: both members of an A0 and A1 pair marked for the ALU
    apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_OP", 0, hv("ND_OP_ALU"))
              ) | hv("ND_GROUND_RETIRE"));
    apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_OP", 1, hv("ND_OP_ALU"))
              ) | hv("ND_GROUND_RETIRE"));
    run_from("mc_start");
    check_trap("mc_start", "ND_CAUSE_MCHECK", tval);
    apb_read("ND_CSR_MCAUSE", hv(key1("ND_DBG_CSR", hv("ND_CSR_MCAUSE"))), value);
    compare("ND_MC_BOTH_MARKED from mc_start", hv("ND_MC_BOTH_MARKED"), value);
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    expect_true(dut.machine_check_o, "machine_check_o after mc_start");
    bit_set("ND_DSTATUS_MCHECK after mc_start", hv("ND_DSTATUS_MCHECK"), value);
    apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_OP", 0, hv("ND_OP_ALU"))));
    apb_write("ND_DBG_GROUND", hv("ND_DBG_GROUND"), hv(key2("ND_GROUND_OP", 1, hv("ND_OP_ALU"))));
  endtask

  // RUN CONTROL AND DSTATUS
  task automatic check_run_control();
    int unsigned value;
    int unsigned previous;
    int unsigned control;
    int pulses;

    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    // halted, reason reset and nothing else
    compare("ND_DSTATUS_HALTED in the reset state", hv("ND_DSTATUS_HALTED"), value);
    compare("ND_DSTATUS_REASON in the reset state", field("ND_DSTATUS_REASON", value),
            dut.debug_bus.reason);
    compare("ND_HALT_RESET as the reason after reset", hv("ND_HALT_RESET"), dut.debug_bus.reason);

    // DCTRL.HALT in the reset state turns the reason into request
    apb_write("ND_DCTRL_HALT", hv("ND_DBG_DCTRL"), hv("ND_DCTRL_HALT"));
    repeat (4) @(negedge clk);
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare("ND_DSTATUS_REASON after DCTRL.HALT", field("ND_DSTATUS_REASON", value),
            dut.debug_bus.reason);
    compare("ND_HALT_REQUEST after DCTRL.HALT", hv("ND_HALT_REQUEST"), dut.debug_bus.reason);

    // STEP runs one event at C and halts with reason step
    pulses = step_pulses;
    apb_write("ND_DCTRL_STEP", hv("ND_DBG_DCTRL"), hv("ND_DCTRL_STEP"));
    driven("ND_DCTRL_STEP gives one step pulse", step_pulses - pulses, 1);
    repeat (4) @(negedge clk);
    wait_halted("STEP");
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare("ND_DSTATUS_REASON after STEP", field("ND_DSTATUS_REASON", value),
            dut.debug_bus.reason);
    compare("ND_HALT_STEP after STEP", hv("ND_HALT_STEP"), dut.debug_bus.reason);

    // RESUME, then DCTRL.HALT while the core runs
    pulses = resume_pulses;
    apb_write("ND_DCTRL_RESUME", hv("ND_DBG_DCTRL"), hv("ND_DCTRL_RESUME"));
    driven("ND_DCTRL_RESUME gives one resume pulse", resume_pulses - pulses, 1);
    apb_write("ND_DCTRL_HALT", hv("ND_DBG_DCTRL"), hv("ND_DCTRL_HALT"));
    wait_halted("DCTRL.HALT after RESUME");
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    bit_set("ND_DSTATUS_HALTED when halted", hv("ND_DSTATUS_HALTED"), value);
    compare("ND_DSTATUS_REASON after DCTRL.HALT", field("ND_DSTATUS_REASON", value),
            dut.debug_bus.reason);

    // hit bits and the machine check, driven into the debug unit
    force dut.debug_bus.break_hit = 4'b1010;
    force dut.debug_bus.watch_hit = 2'b10;
    force dut.u_debug.machine_check_i = 1'b1;
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare("ND_DSTATUS_BREAK", field("ND_DSTATUS_BREAK", value), 4'b1010);
    compare("ND_DSTATUS_WATCH", field("ND_DSTATUS_WATCH", value), 2'b10);
    force dut.u_debug.machine_check_i = 1'b0;
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), previous);
    compare("ND_DSTATUS_MCHECK", hv("ND_DSTATUS_MCHECK"), value ^ previous);
    force dut.debug_bus.break_hit = 4'b0101;
    force dut.debug_bus.watch_hit = 2'b01;
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare("ND_DSTATUS_BREAK", field("ND_DSTATUS_BREAK", value), 4'b0101);
    compare("ND_DSTATUS_WATCH", field("ND_DSTATUS_WATCH", value), 2'b01);
    release dut.debug_bus.break_hit;
    release dut.debug_bus.watch_hit;
    release dut.u_debug.machine_check_i;

    // a soft reset held waiting for the store buffer
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), previous);
    apb_read("ND_DBG_DCTRL", hv("ND_DBG_DCTRL"), control);
    force dut.u_debug.sb_empty_i = 1'b0;
    apb_write("ND_DCTRL_SOFTRESET", hv("ND_DBG_DCTRL"), hv("ND_DCTRL_SOFTRESET"));
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    compare("ND_DSTATUS_SOFTRESET", hv("ND_DSTATUS_SOFTRESET"), value ^ previous);
    apb_read("ND_DBG_DCTRL", hv("ND_DBG_DCTRL"), value);
    compare("ND_DCTRL_SOFTRESET read while waiting", hv("ND_DCTRL_SOFTRESET"), value ^ control);
    expect_true(soft_reset_cycles == 0, "the soft reset waits for the store buffer");
    release dut.u_debug.sb_empty_i;
    repeat (10) @(negedge clk);
    driven("ND_DCTRL_SOFTRESET resets the core", soft_reset_cycles, SoftResetCycles);
    apb_read("ND_DBG_DSTATUS", hv("ND_DBG_DSTATUS"), value);
    driven("ND_DSTATUS_SOFTRESET after the soft reset", value & hv("ND_DSTATUS_SOFTRESET"), 0);
    compare("ND_DSTATUS_REASON after the soft reset", field("ND_DSTATUS_REASON", value), hv(
            "ND_HALT_RESET"));
  endtask

  // NAMES
  // Every name of the header is in the checked list and the other way round, every entry
  // of the C table was compared, and every name of the list was taken by some check.
  task automatic check_names();
    bit listed[string];
    bit in_header[string];
    bit taken[string];
    string base;
    foreach (checked_names[i]) listed[checked_names[i]] = 1'b1;
    foreach (parsed[i]) begin
      in_header[parsed[i]] = 1'b1;
      if (!listed.exists(parsed[i])) begin
        failed++;
        $display("UNCHECKED %s: defined in the header, not checked by tb_header", parsed[i]);
      end
    end
    foreach (checked_names[i]) begin
      if (!in_header.exists(checked_names[i])) begin
        failed++;
        $display("FAIL %s: checked by tb_header, not defined in the header", checked_names[i]);
      end
    end
    foreach (header[key]) begin
      if (!used.exists(key)) begin
        failed++;
        $display("UNCHECKED %s: in the C table, compared by no check", key);
      end
    end
    foreach (used[key]) begin
      base = key;
      for (int i = 0; i < key.len(); i++) begin
        if (key[i] == "(") begin
          base = key.substr(0, i - 1);
          break;
        end
      end
      taken[base] = 1'b1;
    end
    foreach (checked_names[i]) begin
      if (!taken.exists(checked_names[i])) begin
        failed++;
        $display("UNCHECKED %s: listed, but no check took it", checked_names[i]);
      end
    end
  endtask

  // RUN
  initial begin
    load_header();
    check_memory_map();
    check_csr_addresses();
    check_constants();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    expect_true(dut.debug_bus.halted && dut.debug_bus.reset_state, "the core waits in reset");

    check_csr_reset();
    check_core_state();
    check_debug_registers();
    check_fault_state();
    check_mpu();
    check_irq();
    check_run_control();
    check_programs();
    check_names();

    $display("tb_header: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_header: %0d checks failed", failed);
    $finish;
  end

endmodule
