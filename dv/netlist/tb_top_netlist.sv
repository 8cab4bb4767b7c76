// Reset, idle-run and program test of nd_top that checks every output is known, on the RTL or the netlist.
`timescale 1ns / 1ps

module tb_top_netlist;

  localparam int unsigned IdleCycles = 200;
  localparam int unsigned RunCycles = 2000;
  localparam int unsigned LoadBeats = 16;
  localparam int unsigned DtcmWords = nd_pkg::DtcmBytes / 8;

  // PORTS
  logic clk_i;
  logic rst_ni;
  logic fetch_enable_i;
  logic [63:0] irq_i;
  logic m_axi_awready;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic [3:0] s_axi_awid;
  logic [31:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [3:0] s_axi_awcache;
  logic [2:0] s_axi_awprot;
  logic s_axi_awvalid;
  logic [63:0] s_axi_wdata;
  logic [7:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_bready;
  logic [3:0] s_axi_arid;
  logic [31:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [3:0] s_axi_arcache;
  logic [2:0] s_axi_arprot;
  logic s_axi_arvalid;
  logic s_axi_rready;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic core_halted_o;
  logic machine_check_o;
  logic fault_event_o;
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic s_axi_awready;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // CLOCK AND DUT
  always #5 clk_i = ~clk_i;

  // The program is loaded and the DTCM read back through the AXI slave, because
  // the netlist has no RTL memory arrays to write.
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

  nd_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_enable_i (fetch_enable_i),
      .irq_i          (irq_i),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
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
      .s_axi_rready   (s_axi_rready),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .core_halted_o  (core_halted_o),
      .machine_check_o(machine_check_o),
      .fault_event_o  (fault_event_o),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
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
      .m_axi_rready   (m_axi_rready),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr)
  );

  // RESULTS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned awvalid_cycles = 0;
  int unsigned arvalid_cycles = 0;

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      if (errors < 20) begin
        $display("%0t ERROR %s", $time, what);
      end
    end
  endfunction

  // OUTPUTS KNOWN
  // Handshake and status outputs must be known on every cycle from the second clock after reset
  // ends. Payloads must be known while their valid is high.
  logic [1:0] out_of_reset_q = '0;

  always @(posedge clk_i) begin
    out_of_reset_q <= {out_of_reset_q[0], rst_ni};
    if (out_of_reset_q[1] && rst_ni) begin
      check(!$isunknown(
            {
              core_halted_o,
              machine_check_o,
              fault_event_o,
              m_axi_awvalid,
              m_axi_wvalid,
              m_axi_bready,
              m_axi_arvalid,
              m_axi_rready,
              s_axi_awready,
              s_axi_wready,
              s_axi_bvalid,
              s_axi_arready,
              s_axi_rvalid,
              pready,
              pslverr
            }
            ), $sformatf(
            "status or handshake unknown: halted %b mcheck %b fault %b m_aw %b m_w %b m_b %b m_ar %b m_r %b s_aw %b s_w %b s_b %b s_ar %b s_r %b pready %b pslverr %b",
            core_halted_o,
            machine_check_o,
            fault_event_o,
            m_axi_awvalid,
            m_axi_wvalid,
            m_axi_bready,
            m_axi_arvalid,
            m_axi_rready,
            s_axi_awready,
            s_axi_wready,
            s_axi_bvalid,
            s_axi_arready,
            s_axi_rvalid,
            pready,
            pslverr
            ));
      if (m_axi_awvalid === 1'b1) begin
        awvalid_cycles++;
        check(!$isunknown(
              {
                m_axi_awid,
                m_axi_awaddr,
                m_axi_awlen,
                m_axi_awsize,
                m_axi_awburst,
                m_axi_awlock,
                m_axi_awcache,
                m_axi_awprot
              }
              ), "AW payload unknown");
      end
      if (m_axi_wvalid === 1'b1) begin
        check(!$isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast}), "W payload unknown");
      end
      if (m_axi_arvalid === 1'b1) begin
        arvalid_cycles++;
        check(!$isunknown(
              {
                m_axi_arid,
                m_axi_araddr,
                m_axi_arlen,
                m_axi_arsize,
                m_axi_arburst,
                m_axi_arlock,
                m_axi_arcache,
                m_axi_arprot
              }
              ), "AR payload unknown");
      end
      if (s_axi_bvalid === 1'b1) begin
        check(!$isunknown({s_axi_bid, s_axi_bresp}), "B response unknown");
      end
      if (s_axi_rvalid === 1'b1) begin
        check(!$isunknown({s_axi_rid, s_axi_rresp, s_axi_rlast}), "R response unknown");
      end
    end
  end

  // PROGRAM
  // +IMAGE names a program image (address and 64-bit word a line) for the TCMs. Its words are
  // written through the slave in bursts of consecutive words, and the rest of both TCMs keeps
  // the zero start state of the memory model. +DUMP receives the first +DUMP_BYTES of the DTCM
  // as read back after the halt, in the same format.
  string image_file = "";
  string dump_file = "";
  int unsigned dump_bytes = nd_pkg::DtcmBytes;
  int unsigned timeout = 200000;
  logic [31:0] image_addr[$];
  logic [63:0] image_data[$];

  task automatic read_image();
    int fd;
    logic [31:0] addr;
    logic [63:0] data;
    fd = $fopen(image_file, "r");
    if (fd == 0) $fatal(1, "cannot open image %s", image_file);
    while ($fscanf(
        fd, "%h %h\n", addr, data
    ) == 2) begin
      if (addr[2:0] != 3'b000 || addr >= nd_pkg::DtcmBase + nd_pkg::DtcmBytes) begin
        $fatal(1, "image %s: address %h outside the TCMs or not 8-byte aligned", image_file, addr);
      end
      image_addr.push_back(addr);
      image_data.push_back(data);
    end
    if (!$feof(fd)) $fatal(1, "image %s: unreadable line", image_file);
    $fclose(fd);
  endtask

  task automatic load_image();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    logic [1:0] resp;
    bit ok;
    int unsigned first = 0;
    int unsigned beats;
    u_dma.max_delay = 0;
    while (first < image_addr.size()) begin
      beats = 1;
      while (first + beats < image_addr.size() && beats < LoadBeats &&
             image_addr[first+beats] == image_addr[first] + 32'(beats * 8) &&
             image_addr[first+beats][10:3] != 8'd0) begin
        beats++;
      end
      for (int beat = 0; beat < beats; beat++) begin
        data[beat] = image_data[first+beat];
        strb[beat] = 8'hff;
      end
      u_dma.write_burst(image_addr[first], beats, 3'd3, data, strb, resp, ok);
      check(ok && resp == 2'b00, $sformatf("load: burst at %h answered %0d", image_addr[first], resp
            ));
      first += beats;
    end
  endtask

  task automatic dump_dtcm();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_resp_t resp;
    bit ok;
    int fd;
    fd = $fopen(dump_file, "w");
    if (fd == 0) $fatal(1, "cannot write %s", dump_file);
    for (int unsigned word = 0; word < dump_bytes / 8; word += LoadBeats) begin
      u_dma.read_burst(nd_pkg::DtcmBase + 32'(word * 8), LoadBeats, 3'd3, data, resp, ok);
      check(ok, $sformatf("readback: burst at %h broken", nd_pkg::DtcmBase + 32'(word * 8)));
      for (int beat = 0; beat < LoadBeats; beat++) begin
        check(
            resp[beat] === 2'b00, $sformatf(
            "readback: word %h answered %0d", nd_pkg::DtcmBase + 32'((word + beat) * 8), resp[beat]
            ));
        $fdisplay(fd, "%08x %016x", nd_pkg::DtcmBase + 32'((word + beat) * 8), data[beat]);
      end
    end
    $fclose(fd);
  endtask

  // TEST SEQUENCE
  // Without +IMAGE the ITCM holds zeros, so the core runs whatever that code does, and only the
  // known outputs are checked. With it the program must halt before the timeout.
  initial begin
    void'($value$plusargs("IMAGE=%s", image_file));
    void'($value$plusargs("DUMP=%s", dump_file));
    void'($value$plusargs("DUMP_BYTES=%h", dump_bytes));
    void'($value$plusargs("TIMEOUT=%d", timeout));
    clk_i = 1'b0;
    rst_ni = 1'b0;
    fetch_enable_i = 1'b0;
    irq_i = '0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    repeat (8) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    repeat (IdleCycles) @(posedge clk_i);
    if (image_file != "") begin
      int unsigned cycles;
      cycles = 0;
      read_image();
      load_image();
      @(negedge clk_i);
      fetch_enable_i = 1'b1;
      // core_halted_o is high until fetch starts
      while (core_halted_o !== 1'b0 && cycles < timeout) begin
        @(posedge clk_i);
        cycles++;
      end
      while (core_halted_o !== 1'b1 && cycles < timeout) begin
        @(posedge clk_i);
        cycles++;
      end
      check(core_halted_o === 1'b1, $sformatf("program: no halt in %0d cycles", timeout));
      $display("program halted after %0d cycles, machine check %b", cycles, machine_check_o);
      check(machine_check_o === 1'b0, "program: machine check");
      if (dump_file != "") dump_dtcm();
    end else begin
      @(negedge clk_i);
      fetch_enable_i = 1'b1;
      repeat (RunCycles) @(posedge clk_i);
    end

    $display("%0d checks, %0d errors, %0d AW and %0d AR valid cycles, halted %b, machine check %b",
             checks, errors, awvalid_cycles, arvalid_cycles, core_halted_o, machine_check_o);
    if (errors != 0) $error("tb_top_netlist: %0d errors", errors);
    $finish;
  end

endmodule
