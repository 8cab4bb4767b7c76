// Self-checking testbench of nd_axi_slv with two TCM models.
module tb_axi;
  import tb_axi_pkg::*;

  localparam int unsigned NumIds = 16;
  localparam int unsigned Watchdog = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // AXI SIGNALS
  logic [ 3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [ 7:0] awlen = '0;
  logic [ 2:0] awsize = '0;
  logic [ 1:0] awburst = '0;
  logic        awvalid = 1'b0;
  logic        awready;
  logic [63:0] wdata = '0;
  logic [ 7:0] wstrb = '0;
  logic        wlast = 1'b0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [ 3:0] arid = '0;
  logic [31:0] araddr = '0;
  logic [ 7:0] arlen = '0;
  logic [ 2:0] arsize = '0;
  logic [ 1:0] arburst = '0;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready = 1'b0;

  nd_tcm_if itcm_bus ();
  nd_tcm_if dtcm_bus ();

  // DESIGN UNDER TEST
  nd_axi_slv u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .itcm         (itcm_bus.host),
      .dtcm         (dtcm_bus.host),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'b0011),
      .s_axi_awprot (3'b000),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'b0011),
      .s_axi_arprot (3'b000),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  tb_axi_tcm #(
      .Base (32'h0_0000),
      .Bytes(64 * 1024)
  ) u_itcm (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (itcm_bus.mem)
  );

  tb_axi_tcm #(
      .Base (32'h2_0000),
      .Bytes(128 * 1024)
  ) u_dtcm (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port  (dtcm_bus.mem)
  );

  // REFERENCE MEMORY
  bit [7:0] ref_mem[WinBytes];
  bit ref_known[WinBytes];

  initial begin
    for (int unsigned addr = 0; addr < WinBytes; addr++) begin
      ref_mem[addr]   = init_byte(addr);
      ref_known[addr] = (region_of(addr) != RegionNone);
    end
  end

  // TESTBENCH STATE
  axi_burst todo_wr[$];
  axi_burst todo_rd[$];
  axi_burst aw_q[$];
  axi_burst w_q[$];
  axi_burst ar_q[$];
  axi_burst b_exp[NumIds][$];
  axi_burst r_exp[NumIds][$];
  axi_burst inflight[$];
  int w_beat = 0;

  int valid_pct = 70;
  int ready_pct = 70;
  int max_wr = 6;
  int max_rd = 6;
  int open_wr = 0;
  int open_rd = 0;

  longint cycle = 0;
  longint last_progress = 0;
  int reset_hold = 3;
  bit probe_armed = 1'b0;
  bit probe_check = 1'b0;
  int passed = 0;
  int failed = 0;
  int resets_mid_burst = 0;
  int reset_edges = 0;
  bit edge_wr_open;  // slave state at the last reset edge
  bit edge_rd_open;
  bit edge_tcm_due;
  axi_burst probe_wr;
  axi_burst probe_rd;
  int seen_slverr_rd = 0;
  int seen_slverr_wr = 0;
  int seen_decerr_rd = 0;
  int seen_decerr_wr = 0;
  int bursts_done[2][4];  // direction, burst type

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic string describe(axi_burst b);
    return $sformatf(
        "%s id %0d addr %h len %0d size %0d type %0d",
        b.wr ? "write" : "read",
        b.id,
        b.addr,
        b.len,
        b.size,
        b.kind
    );
  endfunction

  // BURST MAKERS
  function automatic axi_burst make_burst(bit wr, bit [1:0] kind, int beats, int size,
                                          region_e region, bit hot);
    axi_burst b;
    int unsigned page;
    int unsigned offset;
    int unsigned bytes;
    int unsigned span;
    int unsigned base;
    b = new;
    b.wr = wr;
    b.id = 4'($urandom_range(NumIds - 1));
    b.len = 8'(beats - 1);
    b.size = 3'(size);
    b.kind = kind;
    bytes = 1 << size;
    case (region)
      RegionItcm: base = 32'h0_0000;
      RegionDtcm: base = 32'h2_0000;
      default:    base = 32'h1_0000;
    endcase
    if (hot) begin
      page = 0;
    end else if (region == RegionDtcm) begin
      page = $urandom_range(31, 1);
    end else begin
      page = $urandom_range(15, 1);
    end
    case (kind)
      BurstIncr: begin
        span   = beats * bytes;
        offset = $urandom_range(4096 - span) / bytes * bytes;
        if ($urandom_range(3) == 0) offset += $urandom_range(bytes - 1);
      end
      BurstWrap: offset = $urandom_range(4095) / bytes * bytes;
      default:   offset = $urandom_range(4095 - 7);
    endcase
    b.addr = base + page * 4096 + offset;
    if ($urandom_range(3) == 0) b.addr[31:18] = 14'($urandom());
    if (wr) begin
      for (int n = 0; n < beats; n++) begin
        bit [7:0] lanes;
        bit [7:0] strb;
        lanes = lane_bits(b, n);
        strb  = ($urandom_range(3) == 0) ? (8'($urandom()) & lanes) : lanes;
        b.data.push_back({$urandom(), $urandom()});
        b.strb.push_back(strb);
      end
    end
    return b;
  endfunction

  function automatic region_e random_region();
    int pick;
    pick = $urandom_range(19);
    if (pick < 8) return RegionItcm;
    if (pick < 19) return RegionDtcm;
    return RegionNone;
  endfunction

  function automatic axi_burst random_burst(bit wr, int max_beats);
    int pick;
    int size;
    bit [1:0] kind;
    int beats;
    pick = $urandom_range(9);
    size = $urandom_range(3);
    if (pick < 6) begin
      kind  = BurstIncr;
      beats = ($urandom_range(3) == 0) ? $urandom_range(max_beats, 1) : $urandom_range(8, 1);
      if (beats * (1 << size) > 4096) beats = 4096 / (1 << size);
    end else if (pick < 8) begin
      kind  = BurstWrap;
      beats = 2 << $urandom_range(3);
    end else begin
      kind  = BurstFixed;
      beats = $urandom_range(16, 1);
    end
    return make_burst(wr, kind, beats, size, random_region(), $urandom_range(2) != 0);
  endfunction

  // REFERENCE UPDATES
  function automatic void apply_write(axi_burst b);
    int unsigned addr;
    int unsigned base;
    int lower;
    int upper;
    if (region_of(b.addr) == RegionNone) return;
    for (int n = 0; n <= b.len; n++) begin
      addr = beat_addr(b, n);
      if (poisoned(addr)) continue;
      beat_lanes(b, n, lower, upper);
      base = (addr % WinBytes) / BusBytes * BusBytes;
      for (int lane = lower; lane <= upper; lane++) begin
        if (b.strb[n][lane]) begin
          ref_mem[base+lane]   = b.data[n][lane*8+:8];
          ref_known[base+lane] = 1'b1;
        end
      end
    end
  endfunction

  function automatic void forget_write(axi_burst b);
    int unsigned base;
    for (int n = 0; n <= b.len; n++) begin
      base = (beat_addr(b, n) % WinBytes) / BusBytes * BusBytes;
      for (int lane = 0; lane < BusBytes; lane++) begin
        if (b.strb[n][lane]) ref_known[base+lane] = 1'b0;
      end
    end
  endfunction

  function automatic void retire(axi_burst b);
    for (int i = 0; i < inflight.size(); i++) begin
      if (inflight[i] == b) begin
        inflight.delete(i);
        break;
      end
    end
    if (b.wr) open_wr--;
    else open_rd--;
    bursts_done[b.wr][b.kind]++;
  endfunction

  // MONITORS
  function automatic void on_b();
    axi_burst b;
    bit [1:0] expect_resp;
    if (b_exp[bid].size() == 0) begin
      check(1'b0, $sformatf("B for ID %0d with no write outstanding", bid));
      return;
    end
    b = b_exp[bid].pop_front();
    expect_resp = write_resp(b);
    check(b.w_done, {"B before the last write beat: ", describe(b)});
    check(bresp == expect_resp, $sformatf(
          "bresp %0d, expected %0d: %s", bresp, expect_resp, describe(b)));
    if (expect_resp == RespSlvErr) seen_slverr_wr++;
    if (expect_resp == RespDecErr) seen_decerr_wr++;
    apply_write(b);
    retire(b);
  endfunction

  function automatic void on_r();
    axi_burst b;
    int n;
    int unsigned addr;
    int unsigned base;
    int lower;
    int upper;
    bit [1:0] expect_resp;
    bit data_ok;
    if (r_exp[rid].size() == 0) begin
      check(1'b0, $sformatf("R for ID %0d with no read outstanding", rid));
      return;
    end
    b = r_exp[rid][0];
    n = b.beat;
    if (n == 0) b.first_cycle = cycle;
    b.last_cycle = cycle;
    addr = beat_addr(b, n);
    expect_resp = read_resp(b, n);
    if (rresp != expect_resp) begin
      b.bad = 1'b1;
      $display("beat %0d rresp %0d, expected %0d: %s", n, rresp, expect_resp, describe(b));
    end
    if (rlast != (n == int'(b.len))) begin
      b.bad = 1'b1;
      $display("beat %0d rlast %0b: %s", n, rlast, describe(b));
    end
    if (expect_resp == RespOkay) begin
      beat_lanes(b, n, lower, upper);
      base = (addr % WinBytes) / BusBytes * BusBytes;
      data_ok = 1'b1;
      for (int lane = lower; lane <= upper; lane++) begin
        if (ref_known[base+lane] && rdata[lane*8+:8] != ref_mem[base+lane]) data_ok = 1'b0;
      end
      if (!data_ok) begin
        b.bad = 1'b1;
        $display("beat %0d at %h data %h, lanes %0d to %0d wrong: %s", n, addr, rdata, lower,
                 upper, describe(b));
      end
    end
    if (expect_resp == RespSlvErr) seen_slverr_rd++;
    if (expect_resp == RespDecErr) seen_decerr_rd++;
    b.beat++;
    if (n == int'(b.len)) begin
      void'(r_exp[rid].pop_front());
      check(!b.bad, describe(b));
      retire(b);
    end
  endfunction

  function automatic void flush_all();
    foreach (inflight[i]) begin
      if (inflight[i].wr) forget_write(inflight[i]);
    end
    inflight.delete();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    for (int id = 0; id < NumIds; id++) begin
      b_exp[id].delete();
      r_exp[id].delete();
    end
    w_beat  = 0;
    open_wr = 0;
    open_rd = 0;
  endfunction

  function automatic bit conflicts(axi_burst b);
    foreach (inflight[i]) begin
      if ((b.wr || inflight[i].wr) && overlaps(b, inflight[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void launch(axi_burst b);
    inflight.push_back(b);
    if (b.wr) begin
      aw_q.push_back(b);
      w_q.push_back(b);
      open_wr++;
    end else begin
      ar_q.push_back(b);
      open_rd++;
    end
  endfunction

  // One write to the DTCM and one read from the ITCM, sent in the first
  // cycle after reset.
  function automatic void arm_probe();
    probe_wr = make_burst(1'b1, BurstIncr, 4, 3, RegionDtcm, 1'b0);
    probe_rd = make_burst(1'b0, BurstIncr, 4, 3, RegionItcm, 1'b0);
    launch(probe_wr);
    launch(probe_rd);
  endfunction

  // TCM CONTENTS
  // Looks into the TCM models, so that a write answered OKAY but never
  // stored is caught even where no later read covers it.
  function automatic bit landed(axi_burst b);
    int unsigned addr;
    int unsigned word;
    int lower;
    int upper;
    bit [63:0] stored;
    region_e region;
    for (int n = 0; n <= b.len; n++) begin
      addr = beat_addr(b, n) % WinBytes;
      if (poisoned(addr)) continue;
      beat_lanes(b, n, lower, upper);
      word   = (addr % 32'h2_0000) / BusBytes;
      region = region_of(addr);
      case (region)
        RegionItcm: stored = u_itcm.mem[word];
        RegionDtcm: stored = u_dtcm.mem[word];
        default:    continue;
      endcase
      for (int lane = lower; lane <= upper; lane++) begin
        if (b.strb[n][lane] && stored[lane*8+:8] != b.data[n][lane*8+:8]) begin
          $display("beat %0d at %h holds %h: %s", n, addr, stored, describe(b));
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // CYCLE LOOP
  always @(posedge clk) begin
    bit rst_now;
    bit rst_next;
    bit aw_fire;
    bit w_fire;
    bit ar_fire;
    axi_burst b;

    cycle++;
    rst_now = rst_n;
    aw_fire = rst_now && awvalid && awready;
    w_fire  = rst_now && wvalid && wready;
    ar_fire = rst_now && arvalid && arready;

    // HANDSHAKES
    if (rst_now) begin
      if (aw_fire) begin
        b = aw_q.pop_front();
        b_exp[b.id].push_back(b);
      end
      if (w_fire) begin
        b = w_q[0];
        if (w_beat == 0) b.first_cycle = cycle;
        b.last_cycle = cycle;
        if (w_beat == int'(b.len)) begin
          b.w_done = 1'b1;
          void'(w_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (ar_fire) begin
        b = ar_q.pop_front();
        r_exp[b.id].push_back(b);
      end
      if (bvalid && bready) on_b();
      if (rvalid && rready) on_r();
      if (aw_fire || w_fire || ar_fire || (bvalid && bready) || (rvalid && rready)) begin
        last_progress = cycle;
      end
    end

    if (probe_check) begin
      probe_check = 1'b0;
      check(aw_fire && ar_fire && w_fire, "AW, W and AR not taken in the first cycle after reset");
    end

    // RESET CONTROL
    // The slave flops still hold their values from before this edge.
    if (!rst_now) begin
      reset_edges++;
      edge_wr_open = u_dut.wr_active_q;
      edge_rd_open = u_dut.rd_active_q;
      edge_tcm_due = (u_dut.track_valid != '0);
    end
    rst_next = (reset_hold == 0);
    if (reset_hold > 0) reset_hold--;
    if (!rst_next && rst_now) flush_all();

    if (rst_next && !rst_now && probe_armed) begin
      probe_armed = 1'b0;
      probe_check = 1'b1;
      arm_probe();
    end

    // LAUNCH
    if (rst_next) begin
      if (todo_wr.size() != 0 && open_wr < max_wr && !conflicts(todo_wr[0])) begin
        launch(todo_wr.pop_front());
      end
      if (todo_rd.size() != 0 && open_rd < max_rd && !conflicts(todo_rd[0])) begin
        launch(todo_rd.pop_front());
      end
    end

    // DRIVE
    if (!rst_next) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (!(awvalid && rst_now && !aw_fire)) begin
        if (aw_q.size() != 0 && (probe_check || $urandom_range(99) < valid_pct)) begin
          awvalid <= 1'b1;
          awid    <= aw_q[0].id;
          awaddr  <= aw_q[0].addr;
          awlen   <= aw_q[0].len;
          awsize  <= aw_q[0].size;
          awburst <= aw_q[0].kind;
        end else begin
          awvalid <= 1'b0;
          awaddr  <= {$urandom()};
        end
      end
      if (!(wvalid && rst_now && !w_fire)) begin
        if (w_q.size() != 0 && (probe_check || $urandom_range(99) < valid_pct)) begin
          wvalid <= 1'b1;
          wdata  <= w_q[0].data[w_beat];
          wstrb  <= w_q[0].strb[w_beat];
          wlast  <= (w_beat == int'(w_q[0].len));
        end else begin
          wvalid <= 1'b0;
          wdata  <= {$urandom(), $urandom()};
        end
      end
      if (!(arvalid && rst_now && !ar_fire)) begin
        if (ar_q.size() != 0 && (probe_check || $urandom_range(99) < valid_pct)) begin
          arvalid <= 1'b1;
          arid    <= ar_q[0].id;
          araddr  <= ar_q[0].addr;
          arlen   <= ar_q[0].len;
          arsize  <= ar_q[0].size;
          arburst <= ar_q[0].kind;
        end else begin
          arvalid <= 1'b0;
          araddr  <= {$urandom()};
        end
      end
      bready <= ($urandom_range(99) < ready_pct);
      rready <= ($urandom_range(99) < ready_pct);
    end
    rst_n <= rst_next;

    // WATCHDOG
    if (inflight.size() == 0) last_progress = cycle;
    if (cycle - last_progress > longint'(Watchdog)) begin
      check(1'b0, $sformatf(
            "no AXI progress for %0d cycles with %0d bursts open", Watchdog, inflight.size()));
      report();
    end
  end

  // SEQUENCES
  task automatic settle();
    while (todo_wr.size() != 0 || todo_rd.size() != 0 || inflight.size() != 0 || !rst_n) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic set_traffic(int grant_pct, int lat_min, int lat_max, int valid, int ready);
    u_itcm.gnt_pct = grant_pct;
    u_dtcm.gnt_pct = grant_pct;
    u_itcm.lat_min = lat_min;
    u_dtcm.lat_min = lat_min;
    u_itcm.lat_max = lat_max;
    u_dtcm.lat_max = lat_max;
    valid_pct = valid;
    ready_pct = ready;
  endtask

  // A read from the ITCM and a write to the DTCM stream side by side, each
  // at one beat per cycle.
  task automatic streaming();
    axi_burst rd_burst;
    axi_burst wr_burst;
    set_traffic(100, 2, 2, 100, 100);
    rd_burst = make_burst(1'b0, BurstIncr, 256, 3, RegionItcm, 1'b0);
    wr_burst = make_burst(1'b1, BurstIncr, 256, 3, RegionDtcm, 1'b0);
    rd_burst.addr = 32'h0000_3000;
    wr_burst.addr = 32'h0002_5000;
    todo_rd.push_back(rd_burst);
    todo_wr.push_back(wr_burst);
    settle();
    check(rd_burst.last_cycle - rd_burst.first_cycle == 255, $sformatf(
          "256-beat read took %0d cycles", rd_burst.last_cycle - rd_burst.first_cycle + 1));
    check(wr_burst.last_cycle - wr_burst.first_cycle == 255, $sformatf(
          "256-beat write took %0d cycles", wr_burst.last_cycle - wr_burst.first_cycle + 1));
  endtask

  task automatic sweep();
    region_e region;
    for (int size = 0; size < 4; size++) begin
      for (int beats = 1; beats <= 256; beats++) begin
        if (beats * (1 << size) > 4096) continue;
        region = ($urandom_range(1) == 0) ? RegionItcm : RegionDtcm;
        todo_wr.push_back(make_burst(1'b1, BurstIncr, beats, size, region, 1'b0));
        region = ($urandom_range(1) == 0) ? RegionItcm : RegionDtcm;
        todo_rd.push_back(make_burst(1'b0, BurstIncr, beats, size, region, 1'b0));
      end
      for (int wrap = 2; wrap <= 16; wrap *= 2) begin
        for (int pass = 0; pass < 4; pass++) begin
          todo_wr.push_back(make_burst(1'b1, BurstWrap, wrap, size, random_region(), 1'b0));
          todo_rd.push_back(make_burst(1'b0, BurstWrap, wrap, size, random_region(), 1'b0));
        end
      end
      for (int beats = 1; beats <= 16; beats++) begin
        todo_wr.push_back(make_burst(1'b1, BurstFixed, beats, size, random_region(), 1'b0));
        todo_rd.push_back(make_burst(1'b0, BurstFixed, beats, size, random_region(), 1'b0));
      end
    end
    settle();
  endtask

  task automatic errors_directed();
    for (int i = 0; i < 40; i++) begin
      todo_wr.push_back(
          make_burst(1'b1, BurstIncr, $urandom_range(16, 1), $urandom_range(3), RegionNone, 1'b0));
      todo_rd.push_back(
          make_burst(1'b0, BurstIncr, $urandom_range(16, 1), $urandom_range(3), RegionNone, 1'b0));
      todo_wr.push_back(make_burst(
                        1'b1, BurstIncr, 32, 3, (i % 2 != 0) ? RegionItcm : RegionDtcm, 1'b1));
      todo_rd.push_back(make_burst(
                        1'b0, BurstIncr, 32, 3, (i % 2 != 0) ? RegionDtcm : RegionItcm, 1'b1));
    end
    settle();
  endtask

  task automatic random_mix(int count, int max_beats);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(1) == 0) todo_wr.push_back(random_burst(1'b1, max_beats));
      else todo_rd.push_back(random_burst(1'b0, max_beats));
    end
    settle();
  endtask

  // Long bursts in both directions, and a reset once beats of each have
  // moved. Bytes of the interrupted writes become unknown to the reference.
  task automatic reset_mid_burst(int length);
    axi_burst wr_burst;
    axi_burst rd_burst;
    int wait_cycles;
    wr_burst = make_burst(1'b1, BurstIncr, 128, 3, random_region(), 1'b0);
    rd_burst = make_burst(1'b0, BurstIncr, 128, 3, random_region(), 1'b0);
    todo_wr.push_back(wr_burst);
    todo_rd.push_back(rd_burst);
    wait_cycles = 0;
    while (!(wr_burst.first_cycle != 0 && rd_burst.beat > 0) && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat ($urandom_range(6)) @(posedge clk);
    if (wr_burst.first_cycle != 0 && !wr_burst.w_done && rd_burst.beat > 0 &&
        rd_burst.beat <= rd_burst.len) begin
      resets_mid_burst++;
    end
    probe_armed = 1'b1;
    reset_hold  = length;
    settle();
  endtask

  function automatic axi_burst read_back(axi_burst wr_burst);
    axi_burst b;
    b = new;
    b.wr = 1'b0;
    b.id = 4'($urandom_range(NumIds - 1));
    b.addr = wr_burst.addr;
    b.len = wr_burst.len;
    b.size = wr_burst.size;
    b.kind = wr_burst.kind;
    return b;
  endfunction

  // A reset of exactly one edge while a write and a read burst are both
  // active in the slave and a TCM answer is still due. The writes that
  // follow go to both TCMs, must be stored, and are read back after their B.
  task automatic reset_one_edge(region_e wr_region);
    axi_burst wr_burst;
    axi_burst rd_burst;
    axi_burst after_wr[2];
    axi_burst after_rd[2];
    int wait_cycles;
    int edges;
    bit ready;
    bit complete;
    region_e region;

    wr_burst = make_burst(1'b1, BurstIncr, 128, 3, wr_region, 1'b0);
    rd_burst = make_burst(1'b0, BurstIncr, 128, 3,
                          (wr_region == RegionDtcm) ? RegionItcm : RegionDtcm, 1'b0);
    todo_wr.push_back(wr_burst);
    todo_rd.push_back(rd_burst);

    // Wait for beats of both bursts
    wait_cycles = 0;
    ready = 1'b0;
    while (!ready && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
      ready = wr_burst.first_cycle != 0 && !wr_burst.w_done && rd_burst.beat > 0 &&
          rd_burst.beat + 8 < int'(rd_burst.len);
    end
    repeat ($urandom_range(3)) @(posedge clk);

    // One reset edge, then writes to both TCMs
    edge_wr_open = 1'b0;
    edge_rd_open = 1'b0;
    edge_tcm_due = 1'b0;
    edges = reset_edges;
    probe_armed = 1'b1;
    reset_hold = 1;
    for (int tcm = 0; tcm < 2; tcm++) begin
      region = (tcm == 0) ? RegionItcm : RegionDtcm;
      after_wr[tcm] = make_burst(1'b1, BurstIncr, 16, 3, region, 1'b0);
      foreach (after_wr[tcm].strb[n]) after_wr[tcm].strb[n] = 8'hff;
      todo_wr.push_back(after_wr[tcm]);
    end
    settle();
    check(reset_edges - edges == 1, $sformatf("reset held for %0d edges", reset_edges - edges));
    check(edge_wr_open && edge_rd_open && edge_tcm_due, $sformatf(
          "one-edge reset with write %0b read %0b TCM answer due %0b",
          edge_wr_open,
          edge_rd_open,
          edge_tcm_due
          ));
    check(landed(probe_wr), {"first write after reset not stored: ", describe(probe_wr)});
    for (int tcm = 0; tcm < 2; tcm++) begin
      check(landed(after_wr[tcm]), {"write after reset not stored: ", describe(after_wr[tcm])});
    end

    // Read back after the B responses
    for (int tcm = 0; tcm < 2; tcm++) begin
      after_rd[tcm] = read_back(after_wr[tcm]);
      todo_rd.push_back(after_rd[tcm]);
    end
    settle();
    for (int tcm = 0; tcm < 2; tcm++) begin
      complete = after_rd[tcm].beat == int'(after_rd[tcm].len) + 1 && !after_rd[tcm].bad;
      check(complete, {"read back after reset: ", describe(after_rd[tcm])});
      for (int n = 0; n <= after_wr[tcm].len; n++) begin
        int unsigned base;
        int lower;
        int upper;
        bit [7:0] written;
        base = (beat_addr(after_wr[tcm], n) % WinBytes) / BusBytes * BusBytes;
        beat_lanes(after_wr[tcm], n, lower, upper);
        for (int lane = lower; lane <= upper; lane++) begin
          written = after_wr[tcm].data[n][lane*8+:8];
          if (!ref_known[base+lane] || ref_mem[base+lane] != written) begin
            check(1'b0, $sformatf("reference at %h not the written byte", base + lane));
          end
        end
      end
    end
  endtask

  function automatic void report();
    $display("bursts done: write INCR %0d WRAP %0d FIXED %0d, read INCR %0d WRAP %0d FIXED %0d",
             bursts_done[1][BurstIncr], bursts_done[1][BurstWrap], bursts_done[1][BurstFixed],
             bursts_done[0][BurstIncr], bursts_done[0][BurstWrap], bursts_done[0][BurstFixed]);
    $display("error beats: read SLVERR %0d DECERR %0d, write bursts SLVERR %0d DECERR %0d",
             seen_slverr_rd, seen_decerr_rd, seen_slverr_wr, seen_decerr_wr);
    $display("TCM grants: ITCM %0d DTCM %0d, resets inside bursts %0d", u_itcm.grants,
             u_dtcm.grants, resets_mid_burst);
    failed += u_itcm.errors + u_dtcm.errors;
    failed += u_dut.u_axi_checker.failures + u_dut.u_slv_checker.failures;
    failed += u_dut.u_aw_fifo.u_fifo_checker.failures + u_dut.u_w_fifo.u_fifo_checker.failures;
    failed += u_dut.u_ar_fifo.u_fifo_checker.failures;
    failed += u_dut.g_port[0].u_track_fifo.u_fifo_checker.failures;
    failed += u_dut.g_port[1].u_track_fifo.u_fifo_checker.failures;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_axi: %0d checks failed", failed);
    $finish;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    set_traffic(80, 1, 4, 70, 70);
    settle();

    streaming();

    set_traffic(70, 1, 5, 70, 70);
    sweep();
    errors_directed();

    set_traffic(50, 1, 8, 50, 50);
    random_mix(600, 64);
    set_traffic(90, 1, 3, 90, 90);
    random_mix(600, 256);

    set_traffic(75, 1, 5, 80, 80);
    for (int i = 0; i < 8; i++) reset_mid_burst(1 + (i % 3));
    for (int i = 0; i < 4; i++) reset_one_edge((i % 2 == 0) ? RegionDtcm : RegionItcm);
    random_mix(400, 32);

    check(seen_slverr_rd > 0 && seen_slverr_wr > 0, "no SLVERR exercised");
    check(seen_decerr_rd > 0 && seen_decerr_wr > 0, "no DECERR exercised");
    check(resets_mid_burst == 8, "not every reset landed inside a burst");
    for (int kind = 0; kind < 3; kind++) begin
      check(bursts_done[0][kind] > 0 && bursts_done[1][kind] > 0, $sformatf(
            "no completed bursts of type %0d", kind));
    end
    report();
  end

endmodule
