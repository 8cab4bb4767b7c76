// Top-level testbench: one directed program on nd_top, checked against the reference model.
module tb_top;
  import nd_pkg::*;

  localparam time ClockPeriod = 3ns;
  localparam int unsigned ItcmWords = ItcmBytes / 8;
  localparam int unsigned DtcmWords = DtcmBytes / 8;
  localparam int unsigned LoadBeats = 16;

  // PORTS OF THE DESIGN
  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  logic        fetch_enable_i = 1'b0;
  logic        core_halted_o;
  logic        machine_check_o;
  logic        fault_event_o;
  logic [63:0] irq_i;

  logic [ 3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 3:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic [ 3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [ 3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [ 1:0] m_axi_rresp;
  logic        m_axi_rlast;
  logic        m_axi_rvalid;
  logic        m_axi_rready;

  logic [ 3:0] s_axi_awid;
  logic [31:0] s_axi_awaddr;
  logic [ 7:0] s_axi_awlen;
  logic [ 2:0] s_axi_awsize;
  logic [ 1:0] s_axi_awburst;
  logic        s_axi_awlock;
  logic [ 3:0] s_axi_awcache;
  logic [ 2:0] s_axi_awprot;
  logic        s_axi_awvalid;
  logic        s_axi_awready;
  logic [63:0] s_axi_wdata;
  logic [ 7:0] s_axi_wstrb;
  logic        s_axi_wlast;
  logic        s_axi_wvalid;
  logic        s_axi_wready;
  logic [ 3:0] s_axi_bid;
  logic [ 1:0] s_axi_bresp;
  logic        s_axi_bvalid;
  logic        s_axi_bready;
  logic [ 3:0] s_axi_arid;
  logic [31:0] s_axi_araddr;
  logic [ 7:0] s_axi_arlen;
  logic [ 2:0] s_axi_arsize;
  logic [ 1:0] s_axi_arburst;
  logic        s_axi_arlock;
  logic [ 3:0] s_axi_arcache;
  logic [ 2:0] s_axi_arprot;
  logic        s_axi_arvalid;
  logic        s_axi_arready;
  logic [ 3:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [ 1:0] s_axi_rresp;
  logic        s_axi_rlast;
  logic        s_axi_rvalid;
  logic        s_axi_rready;

  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  always #(ClockPeriod / 2) clk_i = !clk_i;

  // DESIGN
  nd_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_enable_i (fetch_enable_i),
      .core_halted_o  (core_halted_o),
      .machine_check_o(machine_check_o),
      .fault_event_o  (fault_event_o),
      .irq_i          (irq_i),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr)
  );

  // BUS-FUNCTIONAL MODELS
  nd_axi_dma_bfm u_dma (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready)
  );

  logic supervisor_expected;

  nd_axi_mem_bfm u_memory (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .supervisor_i (supervisor_expected)
  );

  nd_apb_bfm u_apb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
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
      .clk_i(clk_i),
      .irq_o(irq_i)
  );

  // CHECKERS
  logic running = 1'b0;

  tb_commit_monitor u_monitor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (running),
      .fault_event_i(fault_event_o),
      .trace_i      (u_dut.u_core.trace)
  );

  tb_watchdog u_watchdog (
      .clk_i   (clk_i),
      .enable_i(1'b1)
  );

  tb_fault u_fault (.clk_i(clk_i));

  tb_ecc u_ecc ();

  bit script_go = 1'b0;  // the program is loaded and the debug script may start

  tb_debug u_debug (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .core_halted_i(core_halted_o)
  );

  // The model's STATUS is current whenever the master is busy, because
  // STATUS changes only in bundles that restart fetch.
  always @(negedge clk_i) supervisor_expected <= tb_pkg::nd_model_get_csr(int'(CsrStatus)) % 2 == 1;

  // SETTINGS
  string test_name = "unnamed";
  string image_file = "";
  string dump_file = "";
  string readback = "";  // +READBACK=axi or backdoor, empty for the default
  int unsigned seed = 1;
  bit end_on_trap = 1'b0;
  int unsigned max_traps = 0;
  int unsigned reset_at = 0;  // cycles after fetch_enable_i, 0 for none
  int unsigned reset_cycles = 4;
  logic [31:0] traffic_base = '0;  // DTCM words the DMA owns during the run
  int unsigned traffic_words = 0;
  logic [31:0] snoop_addr = '0;  // DTCM word read by DMA right after each store to it
  bit snoop_enable = 1'b0;
  logic [7:0] snoop_strobe = '0;  // bytes the DMA writes on top, none by default
  int unsigned snoops = 0;
  logic [31:0] doorbell_addr = '0;  // external word whose write triggers a descriptor read
  logic [31:0] descriptor_addr = '0;
  bit doorbell_enable = 1'b0;
  int unsigned doorbells = 0;
  logic [63:0] irq_mask = '0;
  bit apb_traffic = 1'b0;
  bit hold_fetch = 1'b0;  // fetch_enable_i is left to the debug script

  // IMAGE
  logic [63:0] itcm_image[ItcmWords];
  logic [63:0] dtcm_image[DtcmWords];
  logic [31:0] external_addr[$];
  logic [63:0] external_data[$];

  task automatic read_image();
    int fd;
    int fields;
    logic [31:0] addr;
    logic [63:0] data;
    for (int i = 0; i < ItcmWords; i++) itcm_image[i] = '0;
    for (int i = 0; i < DtcmWords; i++) dtcm_image[i] = {$urandom(), $urandom()};
    external_addr.delete();
    external_data.delete();
    if (image_file == "") $fatal(1, "no +IMAGE given");
    fd = $fopen(image_file, "r");
    if (fd == 0) $fatal(1, "cannot open image %s", image_file);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h\n", addr, data);
      if (fields != 2) begin
        if (!$feof(fd)) $fatal(1, "image %s: unreadable line", image_file);
        break;
      end
      if (addr[2:0] != 3'b000)
        $fatal(1, "image %s: address %h not 8-byte aligned", image_file, addr);
      if (addr < ItcmBase + ItcmBytes) begin
        itcm_image[(addr-ItcmBase)>>3] = data;
      end else if (addr >= DtcmBase && addr < DtcmBase + DtcmBytes) begin
        dtcm_image[(addr-DtcmBase)>>3] = data;
      end else begin
        external_addr.push_back(addr);
        external_data.push_back(data);
      end
    end
    $fclose(fd);
  endtask

  // Loads both TCMs whole, so that no word has stale check bits from the
  // random start state, and mirrors them into the model. The macros are
  // written directly unless +LOAD=axi asks for the AXI slave, which takes
  // 34,000 to 69,000 cycles.
  tb_loader u_loader ();

  task automatic load_image();
    if (u_loader.through_slave) begin
      load_through_slave();
    end else begin
      @(negedge clk_i);
      u_loader.write_tcms(itcm_image, dtcm_image);
    end
    for (int word = 0; word < ItcmWords; word++)
      tb_pkg::nd_model_mem_write(ItcmBase + 32'(word * 8), itcm_image[word], 'hff);
    for (int word = 0; word < DtcmWords; word++)
      tb_pkg::nd_model_mem_write(DtcmBase + 32'(word * 8), dtcm_image[word], 'hff);
    foreach (external_addr[i]) begin
      u_memory.poke(external_addr[i], external_data[i], 8'hff);
      tb_pkg::nd_model_mem_write(external_addr[i], external_data[i], 'hff);
    end
  endtask

  task automatic load_through_slave();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    logic [1:0] resp;
    bit ok;
    for (int word = 0; word < ItcmWords; word += LoadBeats) begin
      for (int beat = 0; beat < LoadBeats; beat++) begin
        data[beat] = itcm_image[word+beat];
        strb[beat] = 8'hff;
      end
      u_dma.write_burst(ItcmBase + 32'(word * 8), LoadBeats, 3'd3, data, strb, resp, ok);
      tb_pkg::check(ok && resp == 2'b00, $sformatf(
                    "load: ITCM burst at %h answered %0d", ItcmBase + 32'(word * 8), resp));
    end
    for (int word = 0; word < DtcmWords; word += LoadBeats) begin
      for (int beat = 0; beat < LoadBeats; beat++) begin
        data[beat] = dtcm_image[word+beat];
        strb[beat] = 8'hff;
      end
      u_dma.write_burst(DtcmBase + 32'(word * 8), LoadBeats, 3'd3, data, strb, resp, ok);
      tb_pkg::check(ok && resp == 2'b00, $sformatf(
                    "load: DTCM burst at %h answered %0d", DtcmBase + 32'(word * 8), resp));
    end
  endtask

  // END-OF-TEST COMPARE
  // The DTCM as read back from the core goes to +DUMP, in the image format.
  // Only tests with +LOAD=axi read it back with the DMA model's random
  // delays, which would otherwise triple the time of a short test.
  task automatic compare_dtcm();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_resp_t resp;
    int unsigned wrong = 0;
    int dump_fd = 0;
    bit ok;
    if (!u_loader.through_slave) u_dma.max_delay = 0;
    if (dump_file != "") begin
      dump_fd = $fopen(dump_file, "w");
      if (dump_fd == 0) $fatal(1, "cannot write %s", dump_file);
    end

    // The macros are read by backdoor, with their check bits checked, unless
    // the run loads through the slave or leaves DTCM check-bit errors, whose
    // answers only the slave gives. Reading 16,384 words through the slave
    // took most of the time of a short test. +READBACK=axi or backdoor forces
    // either way.
    if (readback == "backdoor" || (readback == "" && !u_loader.through_slave && !u_ecc.names_dtcm()))
    begin
      logic [63:0] macros[DtcmWords];
      int unsigned bad_halves;
      u_loader.read_dtcm(macros, bad_halves);
      tb_pkg::check(bad_halves == 0, $sformatf(
                    "readback: %0d DTCM halves with bad check bits", bad_halves));
      for (int word = 0; word < DtcmWords; word++) begin
        logic [31:0] addr = DtcmBase + 32'(word * 8);
        if (dump_fd != 0) $fdisplay(dump_fd, "%08x %016x", addr, macros[word]);
        if (macros[word] !== tb_pkg::nd_model_mem_read(addr)) begin
          wrong++;
          if (wrong <= 16)
            $display(
                "DTCM %h: %h, expected %h", addr, macros[word], tb_pkg::nd_model_mem_read(addr)
            );
        end
      end
      tb_pkg::check(wrong == 0, $sformatf("readback: %0d DTCM words differ from the model", wrong));
      if (dump_fd != 0) $fclose(dump_fd);
      return;
    end

    for (int word = 0; word < DtcmWords; word += LoadBeats) begin
      u_dma.read_burst(DtcmBase + 32'(word * 8), LoadBeats, 3'd3, data, resp, ok);
      tb_pkg::check(ok, $sformatf("readback: DTCM burst at %h broken", DtcmBase + 32'(word * 8)));
      for (int beat = 0; beat < LoadBeats; beat++) begin
        logic [31:0] addr = DtcmBase + 32'((word + beat) * 8);
        logic [63:0] expected = tb_pkg::nd_model_mem_read(addr);
        if (dump_fd != 0) $fdisplay(dump_fd, "%08x %016x", addr, data[beat]);
        if (resp[beat] == 2'b10 && u_ecc.uncorrectable_dtcm(addr)) continue;
        if (resp[beat] !== 2'b00 || data[beat] !== expected) begin
          wrong++;
          if (wrong <= 16)
            $display("DTCM %h: %h resp %0d, expected %h", addr, data[beat], resp[beat], expected);
        end
      end
    end
    tb_pkg::check(wrong == 0, $sformatf("readback: %0d DTCM words differ from the model", wrong));
    if (dump_fd != 0) $fclose(dump_fd);
  endtask

  function automatic void compare_external();
    int unsigned wrong = 0;
    foreach (u_memory.memory[key]) begin
      logic [31:0] addr = key << 3;
      logic [63:0] expected = tb_pkg::nd_model_mem_read(addr);
      if (u_memory.memory[key] !== expected) begin
        wrong++;
        if (wrong <= 16)
          $display("external %h: %h, expected %h", addr, u_memory.memory[key], expected);
      end
    end
    tb_pkg::check(wrong == 0, $sformatf("readback: %0d external words differ from the model", wrong
                  ));
  endfunction

  // RESET
  // Checks every cycle in which the block is held in reset that no port
  // accepts a transfer and no valid output is high.
  function automatic void check_quiet_in_reset();
    tb_pkg::check(!s_axi_awready && !s_axi_wready && !s_axi_arready && !pready, $sformatf(
                  "reset: ready high (aw %0b w %0b ar %0b apb %0b)",
                  s_axi_awready,
                  s_axi_wready,
                  s_axi_arready,
                  pready
                  ));
    tb_pkg::check(
        !s_axi_bvalid && !s_axi_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid,
        $sformatf(
        "reset: valid high (b %0b r %0b aw %0b w %0b ar %0b)",
        s_axi_bvalid,
        s_axi_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid
        ));
  endfunction

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    running = 1'b0;
    fetch_enable_i = 1'b0;
    tb_pkg::nd_model_fetch_enable(0);
    @(posedge clk_i);
    for (int cycle = 1; cycle < cycles; cycle++) begin
      @(posedge clk_i);
      check_quiet_in_reset();
    end
  endtask

  // The first cycle after a reset carries a DMA write and an APB read, and
  // the write is read back.
  task automatic release_reset_with_access();
    logic [63:0] pattern = {$urandom(), $urandom()};
    logic [31:0] addr = DtcmBase + 32'($urandom_range(DtcmWords - 1, 0) * 8);
    logic [63:0] data;
    logic [1:0] resp;
    logic [31:0] apb_data;
    logic apb_error;
    bit apb_timeout;
    int unsigned saved_delay = u_dma.max_delay;

    u_dma.max_delay = 0;
    @(negedge clk_i);
    rst_ni = 1'b1;

    // Let the BFMs see the reset end before they drive, still well ahead of
    // the first rising edge.
    #1ps;
    u_dma.drive_now = 1'b1;
    u_apb.drive_now = 1'b1;
    fork
      u_dma.write_word(addr, pattern, 8'hff, resp);
      u_apb.read(12'h000, apb_data, apb_error, apb_timeout);
    join
    tb_pkg::check(resp == 2'b00, $sformatf("reset: first DMA write answered %0d", resp));
    tb_pkg::check(!apb_timeout && !apb_error && apb_data == '0, $sformatf(
                  "reset: first APB read (DCTRL) gave data %h error %0b timeout %0b",
                  apb_data,
                  apb_error,
                  apb_timeout
                  ));
    u_dma.read_word(addr, data, resp);
    tb_pkg::check(resp == 2'b00 && data == pattern, $sformatf(
                  "reset: DMA word %h reads %h resp %0d after writing %h", addr, data, resp, pattern
                  ));
    tb_pkg::nd_model_mem_write(addr, pattern, 'hff);
    u_dma.max_delay = saved_delay;
  endtask

  // BACKGROUND TRAFFIC
  bit traffic_stop = 1'b0;
  int unsigned traffic_bursts = 0;

  // A burst cut by a reset leaves its range unknown until the image is
  // loaded again, so traffic pauses from the reset to the end of the load.
  bit reloading = 1'b0;

  // Random DMA bursts into a DTCM range that the program does not touch. The
  // model is updated with every write, and every read is compared with it.
  task automatic dma_traffic();
    int unsigned cut;
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    tb_pkg::burst_resp_t read_resp;
    logic [1:0] resp;
    bit ok;
    while (!traffic_stop) begin
      int unsigned beats = $urandom_range(8, 1);
      int unsigned first = $urandom_range(traffic_words - beats, 0);
      logic [31:0] addr = traffic_base + 32'(first * 8);
      if ((addr & 32'hfff) + beats * 8 > 32'h1000) continue;
      if (!rst_ni || reloading) begin
        @(posedge clk_i);
        continue;
      end
      cut = u_dma.bursts_aborted;
      if ($urandom_range(1, 0) == 1) begin
        for (int beat = 0; beat < beats; beat++) begin
          data[beat] = {$urandom(), $urandom()};
          strb[beat] = 8'($urandom());
        end
        u_dma.write_burst(addr, beats, 3'd3, data, strb, resp, ok);
        if (u_dma.bursts_aborted == cut) begin
          tb_pkg::check(ok && resp == 2'b00, $sformatf(
                        "traffic: write at %h answered %0d", addr, resp));
          for (int beat = 0; beat < beats; beat++)
          tb_pkg::nd_model_mem_write(addr + 32'(beat * 8), data[beat], 32'(strb[beat]));
        end
      end else begin
        u_dma.read_burst(addr, beats, 3'd3, data, read_resp, ok);
        if (u_dma.bursts_aborted == cut) begin
          tb_pkg::check(ok, $sformatf("traffic: read at %h broken", addr));
          for (int beat = 0; beat < beats; beat++) begin
            logic [63:0] expected = tb_pkg::nd_model_mem_read(addr + 32'(beat * 8));
            tb_pkg::check(read_resp[beat] == 2'b00 && data[beat] == expected, $sformatf(
                          "traffic: %h reads %h resp %0d, expected %h",
                          addr + 32'(beat * 8),
                          data[beat],
                          read_resp[beat],
                          expected
                          ));
          end
        end
      end
      traffic_bursts++;
    end
  endtask

  // Store-buffer visibility from the AXI slave: a DMA read right after a
  // committed store must see it, and a DMA write right after it lands on top.
  task automatic snoop_stores();
    forever begin
      @(u_monitor.committed);
      for (int port = 0; port < NumLslots; port++) begin
        if (u_dut.u_core.trace.store[port].valid &&
            u_dut.u_core.trace.store[port].addr == snoop_addr) begin
          fork
            snoop_once();
          join_none
        end
      end
    end
  endtask

  // The DMA read may overtake a later store or follow it, so either model
  // image, from the commit or from the end of the read, is accepted.
  task automatic snoop_once();
    logic [63:0] data;
    logic [63:0] at_commit;
    logic [63:0] at_read;
    logic [63:0] pattern;
    logic [ 1:0] resp;
    at_commit = tb_pkg::nd_model_mem_read(snoop_addr);
    u_dma.read_word(snoop_addr, data, resp);
    at_read = tb_pkg::nd_model_mem_read(snoop_addr);
    tb_pkg::check(resp == 2'b00 && (data == at_commit || data == at_read), $sformatf(
                  "snoop: DMA read of %h after the store gave %h, expected %h or %h",
                  snoop_addr,
                  data,
                  at_commit,
                  at_read
                  ));
    if (snoop_strobe != '0) begin
      pattern = {$urandom(), $urandom()};
      u_dma.write_word(snoop_addr, pattern, snoop_strobe, resp);
      tb_pkg::check(resp == 2'b00, $sformatf("snoop: DMA write of %h answered %0d", snoop_addr, resp
                    ));
      tb_pkg::nd_model_mem_write(snoop_addr, pattern, 32'(snoop_strobe));
    end
    snoops++;
  endtask

  // A doorbell write on the AXI master must find the descriptor already
  // visible to the DMA.
  task automatic watch_doorbell();
    logic [63:0] data;
    logic [63:0] expected;
    logic [ 1:0] resp;
    forever begin
      @(u_memory.write_seen);
      if (u_memory.last_write_addr[31:3] == doorbell_addr[31:3]) begin
        expected = tb_pkg::nd_model_mem_read(descriptor_addr);
        u_dma.read_word(descriptor_addr, data, resp);
        tb_pkg::check(
            resp == 2'b00 && data == expected, $sformatf(
            "doorbell: descriptor %h reads %h, expected %h", descriptor_addr, data, expected));
        doorbells++;
      end
    end
  endtask

  // APB transfers while the program runs. Reads go anywhere but to the core
  // state and TCMDATA, writes only where they get pslverr, so that the run
  // is not disturbed. The response is compared with the model, and the data
  // too where nothing is mapped.
  function automatic bit apb_traffic_address(logic [11:0] addr, bit write);
    int unsigned value;
    int unsigned mask;
    if (addr >= 12'h400 && addr < 12'hc00) return 1'b0;
    if (addr == 12'h104) return 1'b0;
    if (!write) return 1'b1;
    return addr == 12'h004 || (addr >= 12'h200 && addr < 12'h280) || addr >= 12'he00 ||
           tb_pkg::nd_model_dbg_read(
        32'(addr), value, mask
    ) == 1;
  endfunction

  task automatic apb_traffic_run();
    logic [31:0] data;
    logic error;
    bit timeout;
    while (!traffic_stop) begin
      logic [11:0] addr = 12'($urandom()) & 12'hffc;
      bit write = $urandom_range(1, 0) == 1;
      int code;
      int unsigned value;
      int unsigned mask;
      if (!apb_traffic_address(addr, write)) continue;
      repeat ($urandom_range(20, 0)) @(posedge clk_i);
      if (!rst_ni) continue;
      if (write) begin
        u_apb.write(addr, $urandom(), error, timeout);
        data = '0;
        code = 1;
      end else begin
        u_apb.read(addr, data, error, timeout);
        code = tb_pkg::nd_model_dbg_read(32'(addr), value, mask);
      end
      if (rst_ni && code != 2)
        tb_pkg::check(!timeout && error === (code == 1) && (code == 0 || data == '0), $sformatf(
                      "apb: %s at %h gave data %h error %0b timeout %0b",
                      write ? "write" : "read",
                      addr,
                      data,
                      error,
                      timeout
                      ));
    end
  endtask

  // RUN
  task automatic start_core();
    @(negedge clk_i);
    running = 1'b1;
    if (!hold_fetch) begin
      fetch_enable_i = 1'b1;
      tb_pkg::nd_model_fetch_enable(1);
      u_debug.expect_run();
    end
    script_go = 1'b1;
  endtask

  task automatic drive_fetch_enable(bit level);
    @(negedge clk_i);
    fetch_enable_i = level;
    tb_pkg::nd_model_fetch_enable(int'(level));
    u_debug.expect_run();
  endtask

  // rst_ni in mid-run, then the whole program again from a fresh image
  task automatic reset_and_reload(int unsigned cycles);
    reloading = 1'b1;
    apply_reset(cycles);
    $display("%s: reset in cycle %0d after %0d commits", test_name, u_watchdog.cycles,
             u_monitor.commits);
    release_reset_with_access();
    run_program();
    reloading = 1'b0;
  endtask

  // A test without +MAX_TRAPS takes no trap, so a stray trap ends it at once
  // instead of at the watchdog.
  task automatic wait_for_end();
    if (u_debug.active) wait (u_debug.done);
    forever begin
      @(posedge clk_i);
      if (u_monitor.halted) break;
      if (end_on_trap && u_monitor.traps > 0) break;
      if (u_monitor.traps > max_traps) begin
        tb_pkg::check(1'b0, $sformatf(
                      "end: trap %0d (cause %0h) over the %0d expected",
                      u_monitor.traps,
                      u_monitor.last_cause,
                      max_traps
                      ));
        break;
      end
    end
  endtask

  task automatic read_settings();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("IMAGE=%s", image_file));
    void'($value$plusargs("DUMP=%s", dump_file));
    if ($value$plusargs("READBACK=%s", readback) && readback != "axi" && readback != "backdoor")
      $fatal(1, "+READBACK=%s is neither axi nor backdoor", readback);
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TIMEOUT=%d", u_watchdog.limit));
    void'($value$plusargs("DMA_DELAY=%d", u_dma.max_delay));
    void'($value$plusargs("MEM_READY=%d", u_memory.ready_percent));
    void'($value$plusargs("MEM_LATENCY=%d", u_memory.max_latency));
    void'($value$plusargs("APB_GAP=%d", u_apb.max_gap));
    void'($value$plusargs("RESET_AT=%d", reset_at));
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    if ($value$plusargs("TRAFFIC_BASE=%h", traffic_base))
      void'($value$plusargs("TRAFFIC_WORDS=%d", traffic_words));
    if ($value$plusargs("SNOOP=%h", snoop_addr)) snoop_enable = 1'b1;
    void'($value$plusargs("SNOOP_STROBE=%h", snoop_strobe));
    if ($value$plusargs("DOORBELL=%h", doorbell_addr)) begin
      doorbell_enable = 1'b1;
      void'($value$plusargs("DESCRIPTOR=%h", descriptor_addr));
    end
    void'($value$plusargs("IRQ_MASK=%h", irq_mask));
    apb_traffic = $test$plusargs("APB_TRAFFIC");
    hold_fetch  = $test$plusargs("HOLD_FETCH");
    end_on_trap = $test$plusargs("END_ON_TRAP");
    void'($value$plusargs("MAX_TRAPS=%d", max_traps));
    begin
      logic [31:0] base;
      logic [31:0] limit;
      int resp = 2;
      if ($value$plusargs("BUS_ERROR_BASE=%h", base)) begin
        limit = base + 7;
        void'($value$plusargs("BUS_ERROR_LIMIT=%h", limit));
        void'($value$plusargs("BUS_ERROR_RESP=%d", resp));
        u_memory.add_error_range(base, limit, 2'(resp));
        tb_pkg::nd_model_ext_error(base, limit, resp);
      end
    end
  endtask

  task automatic run_program();
    read_image();
    load_image();
    tb_pkg::nd_model_reset();
    u_ecc.inject_all();
    u_monitor.restart();
    u_fault.arm();
    start_core();
    $display("%s: fetch enabled in cycle %0d", test_name, u_watchdog.cycles);
  endtask

  task automatic finish_test();
    traffic_stop = 1'b1;
    @(negedge clk_i);
    running = 1'b0;
    wait (!u_dma.locked);

    // The core reports halted once the store buffer has drained.
    if (u_monitor.halted) begin
      int unsigned waited = 0;
      while (!core_halted_o && waited < 1000) begin
        @(posedge clk_i);
        waited++;
      end
      tb_pkg::check(core_halted_o, "end: core_halted_o low 1000 cycles after HALT");
    end
    if (u_monitor.model_off) begin
      tb_pkg::check(machine_check_o == (u_monitor.machine_checks != 0), $sformatf(
                    "end: machine_check_o %0b after %0d machine checks",
                    machine_check_o,
                    u_monitor.machine_checks
                    ));
    end else begin
      tb_pkg::check(machine_check_o == (tb_pkg::nd_model_machine_check() != 0), $sformatf(
                    "end: machine_check_o %0b after %0d machine checks",
                    machine_check_o,
                    u_monitor.machine_checks
                    ));
      compare_dtcm();
      compare_external();
    end
    tb_pkg::check(u_fault.expected_fired(), "fault: the injection never fired");
    if (snoop_enable) tb_pkg::check(snoops > 0, "snoop: no store to the snooped word");
    if (doorbell_enable) tb_pkg::check(doorbells > 0, "doorbell: never rung");

    $display("%s: %0d commits, %0d traps, %0d DMA bursts, %0d external writes, %0d reads",
             test_name, u_monitor.commits, u_monitor.traps, u_dma.bursts_done,
             u_memory.writes_done, u_memory.reads_done);
    $display("%s: first commit in cycle %0d, last in cycle %0d", test_name,
             u_monitor.first_commit_cycle, u_monitor.last_commit_cycle);
    $display("%s: %0d passed, %0d failed", test_name, tb_pkg::checks_passed, tb_pkg::checks_failed);
    if (tb_pkg::checks_failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  initial begin
    read_settings();
    void'($urandom(seed));
    u_apb.seed_gaps(seed);
    $display("%s: seed %0d, image %s", test_name, seed, image_file);

    // Power-on reset
    apply_reset(8);
    release_reset_with_access();

    run_program();
    if (snoop_enable)
      fork
        snoop_stores();
      join_none
    if (doorbell_enable)
      fork
        watch_doorbell();
      join_none
    if (traffic_words != 0)
      fork
        dma_traffic();
      join_none
    if (apb_traffic)
      fork
        apb_traffic_run();
      join_none
    if (irq_mask != '0)
      fork
        u_irq.storm(irq_mask, 1_000_000);
      join_none

    // Reset in mid-traffic, then the whole program again from a fresh image
    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk_i);
      reset_and_reload(reset_cycles);
    end

    wait_for_end();
    finish_test();
  end

endmodule
