// Protocol checker for one AXI4 port, bound to the module that owns the port.
module nd_axi_checker #(
    parameter bit DutIsSlave = 1'b1,  // the bound module is the slave side
    parameter int unsigned IdW = 4,
    parameter int unsigned AddrW = 32,
    parameter int unsigned DataW = 64,
    parameter int unsigned MaxPerId = 16,  // tracked bursts per ID
    localparam int unsigned StrbW = DataW / 8,
    localparam int unsigned NumIds = 1 << IdW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [  IdW-1:0] awid,
    input logic [AddrW-1:0] awaddr,
    input logic [      7:0] awlen,
    input logic [      2:0] awsize,
    input logic [      1:0] awburst,
    input logic             awlock,
    input logic [      3:0] awcache,
    input logic [      2:0] awprot,
    input logic             awvalid,
    input logic             awready,
    input logic [DataW-1:0] wdata,
    input logic [StrbW-1:0] wstrb,
    input logic             wlast,
    input logic             wvalid,
    input logic             wready,
    input logic [  IdW-1:0] bid,
    input logic [      1:0] bresp,
    input logic             bvalid,
    input logic             bready,
    input logic [  IdW-1:0] arid,
    input logic [AddrW-1:0] araddr,
    input logic [      7:0] arlen,
    input logic [      2:0] arsize,
    input logic [      1:0] arburst,
    input logic             arlock,
    input logic [      3:0] arcache,
    input logic [      2:0] arprot,
    input logic             arvalid,
    input logic             arready,
    input logic [  IdW-1:0] rid,
    input logic [DataW-1:0] rdata,
    input logic [      1:0] rresp,
    input logic             rlast,
    input logic             rvalid,
    input logic             rready
);

  localparam int unsigned MaxBytes = DataW / 8;
  localparam int unsigned QueueDepth = 16;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  int unsigned failures = 0;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // BURST LEGALITY
  function automatic bit legal_burst(logic [AddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
    int unsigned bytes;
    int unsigned span;
    bytes = 1 << size;
    if (bytes > MaxBytes) begin
      return 1'b0;
    end
    case (burst)
      BurstFixed: return len < 16;
      BurstWrap: begin
        if (!(len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
          return 1'b0;
        end
        return (addr % bytes) == 0;
      end
      BurstIncr: begin
        span = (int'(addr[11:0]) & ~(bytes - 1)) + (int'(len) + 1) * bytes;
        return span <= 4096;
      end
      default: return 1'b0;
    endcase
  endfunction

  // WRITE BURST LENGTHS
  // Address and data bursts pair up in order, so the length of each
  // finished data burst is compared with the AW of the same rank.
  logic        [7:0] aw_len_q    [QueueDepth];
  logic        [8:0] w_beats_q   [QueueDepth];
  int unsigned       aw_rank_q;
  int unsigned       w_rank_q;
  int unsigned       pair_rank_q;
  int unsigned       b_count_q;
  logic        [8:0] w_beat_q;
  logic              wlen_bad;
  logic              pair_now;

  assign pair_now = (pair_rank_q < aw_rank_q) && (pair_rank_q < w_rank_q);
  assign wlen_bad = pair_now &&
      ({1'b0, aw_len_q[pair_rank_q % QueueDepth]} + 9'd1 != w_beats_q[pair_rank_q % QueueDepth]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_rank_q   <= 0;
      w_rank_q    <= 0;
      pair_rank_q <= 0;
      b_count_q   <= 0;
      w_beat_q    <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_rank_q%QueueDepth] <= awlen;
        aw_rank_q <= aw_rank_q + 1;
      end
      if (w_fire) begin
        if (wlast) begin
          w_beats_q[w_rank_q%QueueDepth] <= w_beat_q + 9'd1;
          w_rank_q <= w_rank_q + 1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 9'd1;
        end
      end
      if (pair_now) begin
        pair_rank_q <= pair_rank_q + 1;
      end
      if (b_fire) begin
        b_count_q <= b_count_q + 1;
      end
    end
  end

  // OUTSTANDING BURSTS PER ID
  logic        [7:0] ar_len_q    [NumIds]                               [MaxPerId];
  int unsigned       ar_head_q   [NumIds];
  int unsigned       ar_tail_q   [NumIds];
  logic        [7:0] r_beat_q    [NumIds];
  int unsigned       aw_open_q   [NumIds];  // AW taken, B not yet given
  logic              ar_overflow;
  logic              aw_overflow;

  assign ar_overflow = ar_fire && (ar_tail_q[arid] - ar_head_q[arid] >= MaxPerId);
  assign aw_overflow = aw_fire && (aw_open_q[awid] >= 1024);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        ar_head_q[id] <= 0;
        ar_tail_q[id] <= 0;
        r_beat_q[id]  <= '0;
        aw_open_q[id] <= 0;
      end
    end else begin
      if (ar_fire) begin
        ar_len_q[arid][ar_tail_q[arid]%MaxPerId] <= arlen;
        ar_tail_q[arid] <= ar_tail_q[arid] + 1;
      end
      if (r_fire) begin
        if (rlast) begin
          ar_head_q[rid] <= ar_head_q[rid] + 1;
          r_beat_q[rid]  <= '0;
        end else begin
          r_beat_q[rid] <= r_beat_q[rid] + 8'd1;
        end
      end
      if (aw_fire && !(b_fire && bid == awid)) begin
        aw_open_q[awid] <= aw_open_q[awid] + 1;
      end
      if (b_fire && !(aw_fire && bid == awid)) begin
        aw_open_q[bid] <= aw_open_q[bid] - 1;
      end
    end
  end

  // HANDSHAKE RULES
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid && !awready |=> awvalid)
  else begin
    failures++;
    $error("AXI: awvalid dropped before awready");
  end
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else begin
    failures++;
    $error("AXI: AW payload changed while waiting");
  end
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid)
  else begin
    failures++;
    $error("AXI: wvalid dropped before wready");
  end
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else begin
    failures++;
    $error("AXI: W payload changed while waiting");
  end
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid)
  else begin
    failures++;
    $error("AXI: bvalid dropped before bready");
  end
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> $stable(
      {bid, bresp}
  ))
  else begin
    failures++;
    $error("AXI: B payload changed while waiting");
  end
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid && !arready |=> arvalid)
  else begin
    failures++;
    $error("AXI: arvalid dropped before arready");
  end
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else begin
    failures++;
    $error("AXI: AR payload changed while waiting");
  end
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid)
  else begin
    failures++;
    $error("AXI: rvalid dropped before rready");
  end
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ))
  else begin
    failures++;
    $error("AXI: R payload changed while waiting");
  end

  // BURSTS AND RESPONSES
  a_aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> legal_burst(
      awaddr, awlen, awsize, awburst
  ))
  else begin
    failures++;
    $error("AXI: illegal write burst addr %h len %0d size %0d burst %0d", awaddr, awlen, awsize,
           awburst);
  end
  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> legal_burst(
      araddr, arlen, arsize, arburst
  ))
  else begin
    failures++;
    $error("AXI: illegal read burst addr %h len %0d size %0d burst %0d", araddr, arlen, arsize,
           arburst);
  end
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wlen_bad)
  else begin
    failures++;
    $error("AXI: wlast does not close the write burst of awlen %0d",
           aw_len_q[pair_rank_q%QueueDepth]);
  end
  a_w_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_rank_q - pair_rank_q <= QueueDepth) && (w_rank_q - pair_rank_q <= QueueDepth))
  else begin
    failures++;
    $error("AXI checker: more than %0d unpaired write bursts", QueueDepth);
  end
  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid |-> (aw_open_q[bid] != 0) && (b_count_q < aw_rank_q) && (b_count_q < w_rank_q))
  else begin
    failures++;
    $error("AXI: B for ID %0d without a finished write burst", bid);
  end
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid |-> ar_tail_q[rid] != ar_head_q[rid])
  else begin
    failures++;
    $error("AXI: R for ID %0d without an outstanding read", rid);
  end
  a_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid && (ar_tail_q[rid] != ar_head_q[rid]) |->
      rlast == (r_beat_q[rid] == ar_len_q[rid][ar_head_q[rid]%MaxPerId]))
  else begin
    failures++;
    $error("AXI: rlast wrong on beat %0d of ID %0d", r_beat_q[rid], rid);
  end
  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ar_overflow && !aw_overflow)
  else begin
    failures++;
    $error("AXI checker: more than %0d reads outstanding on one ID", MaxPerId);
  end

  // KNOWN VALUES AND RESET
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awvalid, wvalid, bvalid, arvalid, rvalid}
  ))
  else begin
    failures++;
    $error("AXI: unknown valid after reset");
  end
  a_known_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awready, wready, bready, arready, rready}
  ))
  else begin
    failures++;
    $error("AXI: unknown ready after reset");
  end

  if (DutIsSlave) begin : g_slave_reset
    a_reset_quiet :
    assert property (@(posedge clk_i)
        !rst_ni |-> !awready && !wready && !arready && !bvalid && !rvalid)
    else begin
      failures++;
      $error("AXI: slave ready or valid high during reset");
    end
  end else begin : g_master_reset
    a_reset_quiet :
    assert property (@(posedge clk_i)
        !rst_ni |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
    else begin
      failures++;
      $error("AXI: master valid or ready high during reset");
    end
  end

  logic unused_payload;
  assign unused_payload = ^{bresp, rresp};

endmodule
