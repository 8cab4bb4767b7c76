// Self-checking testbench of nd_axi_mst against an AXI slave model.
module tb_axi_mst;
  import nd_pkg::*;

  localparam int unsigned Watchdog = 2000;
  localparam bit [3:0] CacheBufMod = 4'b0011;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic supervisor = 1'b0;
  logic idle;

  always #5 clk = ~clk;

  // AXI SIGNALS
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready = 1'b0;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready = 1'b0;
  logic [ 3:0] bid = '0;
  logic [ 1:0] bresp = '0;
  logic        bvalid = 1'b0;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arlock;
  logic [ 3:0] arcache;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready = 1'b0;
  logic [ 3:0] rid = '0;
  logic [63:0] rdata = '0;
  logic [ 1:0] rresp = '0;
  logic        rlast = 1'b0;
  logic        rvalid = 1'b0;
  logic        rready;

  nd_ext_if ext_bus ();

  // DESIGN UNDER TEST
  nd_axi_mst u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ext          (ext_bus.dev),
      .supervisor_i (supervisor),
      .idle_o       (idle),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  // REQUEST RECORD
  typedef struct {
    bit        we;
    bit [31:0] addr;
    lsize_e    size;
    bit [63:0] wdata;
    bit [7:0]  strb;
    bit        priv;
    longint    ack_cycle;
  } access_t;

  // KNOBS AND COUNTERS
  int req_pct = 50;
  int ready_pct = 60;
  int resp_delay_max = 4;
  int reset_hold = 3;
  int reset_when_open = 0;  // length of the next reset, taken with a transfer open
  int passed = 0;
  int failed = 0;
  int done_reads = 0;
  int done_writes = 0;
  int err_rsps = 0;
  int resets_outstanding = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit probe_armed = 1'b0;
  bit probe_check = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // SLAVE MEMORY
  // Unwritten bytes read as a function of their address. Addresses with
  // top nibble D answer SLVERR and E answer DECERR.
  bit [7:0] mem[bit [31:0]];

  function automatic bit [7:0] mem_byte(bit [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5a;
  endfunction

  function automatic bit [1:0] resp_for(bit [31:0] addr);
    if (addr[31:28] == 4'hd) return 2'b10;
    if (addr[31:28] == 4'he) return 2'b11;
    return 2'b00;
  endfunction

  function automatic bit [7:0] strb_for(bit [31:0] addr, lsize_e size);
    int bytes;
    bytes = 1 << size;
    return 8'(((1 << bytes) - 1) << addr[2:0]);
  endfunction

  // LOAD-STORE SIDE AND SLAVE MODEL STATE
  access_t        cur;
  bit             req_on = 1'b0;
  bit             outstanding = 1'b0;
  bit             aw_seen;
  bit             w_seen;
  bit             ar_seen;
  int             resp_wait;
  bit             resp_due = 1'b0;
  bit             responded = 1'b0;
  bit      [63:0] expect_rdata;
  bit             expect_err;
  bit             expect_rsp = 1'b0;
  bit             awvalid_prev = 1'b0;

  function automatic access_t random_access();
    access_t a;
    int pick;
    a.we   = $urandom_range(1);
    a.size = lsize_e'($urandom_range(3));
    pick   = $urandom_range(9);
    a.addr = {$urandom()};
    if (pick < 6) a.addr[31:28] = 4'h8;
    else if (pick < 8) a.addr[31:28] = 4'hd;
    else a.addr[31:28] = 4'he;
    if (pick < 3) a.addr[27:6] = '0;
    a.addr  = a.addr & ~((32'd1 << a.size) - 1);
    a.strb  = strb_for(a.addr, a.size);
    a.wdata = {$urandom(), $urandom()};
    a.priv  = $urandom_range(1);
    return a;
  endfunction

  function automatic void check_address(bit [31:0] addr, bit [7:0] len, bit [2:0] size,
                                        bit [1:0] burst, bit lock, bit [3:0] cache, bit [2:0] prot,
                                        bit [3:0] id, string channel);
    check(addr == cur.addr, $sformatf("%s address %h, expected %h", channel, addr, cur.addr));
    check(len == 0 && burst == 2'b01 && lock == 1'b0 && id == 0, $sformatf(
          "%s len %0d burst %0d lock %0b id %0d", channel, len, burst, lock, id));
    check(size == {1'b0, cur.size}, $sformatf(
          "%s size %0d for access size %0d", channel, size, cur.size));
    check(cache == CacheBufMod && prot == {2'b00, cur.priv}, $sformatf(
          "%s cache %b prot %b", channel, cache, prot));
  endfunction

  // CYCLE LOOP
  always @(posedge clk) begin
    bit rst_now;
    bit rst_next;
    bit progress;
    bit was_outstanding;
    cycle++;
    was_outstanding = outstanding;
    rst_now = rst_n;
    progress = 1'b0;

    if (rst_now) begin
      // REQUEST TAKEN
      if (ext_bus.req && ext_bus.ack) begin
        check(!outstanding, "ack while a transfer is outstanding");
        outstanding = 1'b1;
        req_on = 1'b0;
        aw_seen = 1'b0;
        w_seen = 1'b0;
        ar_seen = 1'b0;
        responded = 1'b0;
        cur.ack_cycle = cycle;
        progress = 1'b1;
      end

      // AW AND W TOGETHER
      if (awvalid && !awvalid_prev) begin
        check(wvalid, "awvalid raised without wvalid");
      end

      // SLAVE CHANNELS
      if (awvalid && awready) begin
        check(outstanding && cur.we && !aw_seen, "unexpected AW");
        check_address(awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awid, "AW");
        aw_seen  = 1'b1;
        progress = 1'b1;
      end
      if (wvalid && wready) begin
        check(outstanding && cur.we && !w_seen, "unexpected W");
        check(wdata == cur.wdata && wstrb == cur.strb && wlast, $sformatf(
              "W data %h strb %b last %b", wdata, wstrb, wlast));
        w_seen   = 1'b1;
        progress = 1'b1;
      end
      if (arvalid && arready) begin
        check(outstanding && !cur.we && !ar_seen, "unexpected AR");
        check_address(araddr, arlen, arsize, arburst, arlock, arcache, arprot, arid, "AR");
        ar_seen  = 1'b1;
        progress = 1'b1;
      end
      if (bvalid && bready) begin
        expect_rsp   = 1'b1;
        expect_err   = bresp[1];
        expect_rdata = '0;
        if (bresp == 2'b00) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (cur.strb[lane]) mem[{cur.addr[31:3], 3'b000}+lane] = cur.wdata[lane*8+:8];
          end
        end
        progress = 1'b1;
      end
      if (rvalid && rready) begin
        expect_rsp = 1'b1;
        expect_err = rresp[1];
        expect_rdata = rdata;
        progress = 1'b1;
      end

      // RESPONSE TO THE LOAD-STORE SIDE
      // The response follows the B or R handshake by one cycle.
      if (ext_bus.rsp_valid) begin
        check(outstanding && expect_rsp, "response with nothing outstanding");
        if (cur.we) begin
          check(ext_bus.rsp_err == expect_err, $sformatf(
                "store to %h: rsp_err %b, expected %b", cur.addr, ext_bus.rsp_err, expect_err));
          done_writes++;
        end else begin
          check(ext_bus.rsp_err == expect_err && ext_bus.rsp_rdata == expect_rdata, $sformatf(
                "load from %h: rsp_err %b data %h, expected %b %h",
                cur.addr,
                ext_bus.rsp_err,
                ext_bus.rsp_rdata,
                expect_err,
                expect_rdata
                ));
          done_reads++;
        end
        if (expect_err) err_rsps++;
        outstanding = 1'b0;
        expect_rsp  = 1'b0;
      end else if (expect_rsp && !(bvalid && bready) && !(rvalid && rready)) begin
        check(1'b0, "no response in the cycle after B or R");
        expect_rsp  = 1'b0;
        outstanding = 1'b0;
      end

      check(ext_bus.idle == !was_outstanding, $sformatf(
            "idle %b with a transfer open %b", ext_bus.idle, was_outstanding));
      check(idle == (!was_outstanding && !ext_bus.req), $sformatf(
            "idle_o %b with a transfer open %b and a request %b", idle, was_outstanding, ext_bus.req
            ));
    end else begin
      check(!awvalid && !wvalid && !arvalid && !bready && !rready,
            "valid or ready output high in reset");
    end

    if (probe_check) begin
      probe_check = 1'b0;
      check(ext_bus.req && ext_bus.ack, "request not taken in the first cycle after reset");
    end

    // RESET CONTROL
    if (reset_when_open > 0 && rst_now && outstanding && $urandom_range(2) == 0) begin
      reset_hold = reset_when_open;
      reset_when_open = 0;
      probe_armed = 1'b1;
    end
    rst_next = (reset_hold == 0);
    if (reset_hold > 0) reset_hold--;
    if (!rst_next && rst_now) begin
      if (outstanding) resets_outstanding++;
      outstanding = 1'b0;
      req_on = 1'b0;
      resp_due = 1'b0;
      expect_rsp = 1'b0;
    end

    // NEXT REQUEST
    if (rst_next && !outstanding && !req_on && ((!rst_now && probe_armed) || $urandom_range(
            99
        ) < req_pct)) begin
      if (!rst_now && probe_armed) begin
        probe_armed = 1'b0;
        probe_check = 1'b1;
      end
      cur = random_access();
      req_on = 1'b1;
    end
    ext_bus.req   <= rst_next && req_on;
    ext_bus.we    <= cur.we;
    ext_bus.addr  <= cur.addr;
    ext_bus.size  <= cur.size;
    ext_bus.wdata <= cur.wdata;
    ext_bus.strb  <= cur.strb;
    supervisor    <= req_on ? cur.priv : 1'($urandom());

    // SLAVE RESPONSES
    if (!rst_next) begin
      bvalid <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      if (bvalid && bready) bvalid <= 1'b0;
      if (rvalid && rready) rvalid <= 1'b0;
      if (outstanding && !resp_due && !responded && ((cur.we && aw_seen && w_seen) || (!cur.we && ar_seen))) begin
        resp_due  = 1'b1;
        resp_wait = $urandom_range(resp_delay_max);
      end
      if (resp_due) begin
        if (resp_wait == 0) begin
          resp_due  = 1'b0;
          responded = 1'b1;
          if (cur.we) begin
            bvalid <= 1'b1;
            bid    <= '0;
            bresp  <= resp_for(cur.addr);
          end else begin
            rvalid <= 1'b1;
            rid    <= '0;
            rresp  <= resp_for(cur.addr);
            rlast  <= 1'b1;
            for (int lane = 0; lane < 8; lane++) begin
              rdata[lane*8+:8] <= mem_byte({cur.addr[31:3], 3'b000} + lane);
            end
          end
        end else begin
          resp_wait--;
        end
      end
    end
    awready <= rst_next && ($urandom_range(99) < ready_pct);
    wready  <= rst_next && ($urandom_range(99) < ready_pct);
    arready <= rst_next && ($urandom_range(99) < ready_pct);
    awvalid_prev = rst_now && awvalid;
    rst_n <= rst_next;

    // WATCHDOG
    if (progress || !outstanding) last_progress = cycle;
    if (cycle - last_progress > longint'(Watchdog)) begin
      check(1'b0, "transfer made no progress");
      report();
    end
  end

  task automatic reset_outstanding(int length);
    reset_when_open = length;
    while (reset_when_open != 0 || reset_hold != 0 || !rst_n) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  function automatic void report();
    $display("loads %0d, stores %0d, error responses %0d, resets with a transfer open %0d",
             done_reads, done_writes, err_rsps, resets_outstanding);
    failed += u_dut.u_axi_checker.failures;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_axi_mst: %0d checks failed", failed);
    $finish;
  endfunction

  // WATCHDOG
  // A run takes about 6,000 cycles, so a master that never answers ends here.
  localparam int WatchdogCycles = 100000;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      failed++;
      report();
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (2000) @(posedge clk);
    ready_pct = 100;
    req_pct = 100;
    resp_delay_max = 0;
    repeat (500) @(posedge clk);
    ready_pct = 20;
    req_pct = 30;
    resp_delay_max = 8;
    repeat (2000) @(posedge clk);

    ready_pct = 30;
    for (int i = 0; i < 12; i++) reset_outstanding(1 + (i % 3));

    check(done_reads > 100 && done_writes > 100, "too few transfers completed");
    check(err_rsps > 20, "too few error responses");
    check(resets_outstanding == 12, "too few resets with a transfer open");
    report();
  end

endmodule
