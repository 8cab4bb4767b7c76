// AXI4 slave that lets the system DMA read and write both TCMs.
module nd_axi_slv
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    nd_tcm_if.host itcm,
    nd_tcm_if.host dtcm,

    input  logic [ 3:0] s_axi_awid,
    input  logic [31:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awlock,
    input  logic [ 3:0] s_axi_awcache,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [63:0] s_axi_wdata,
    input  logic [ 7:0] s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [ 3:0] s_axi_bid,
    output logic [ 1:0] s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [ 3:0] s_axi_arid,
    input  logic [31:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arlock,
    input  logic [ 3:0] s_axi_arcache,
    input  logic [ 2:0] s_axi_arprot,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [ 3:0] s_axi_rid,
    output logic [63:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready
);

  // WIDTHS AND CODES
  localparam int unsigned IdW = 4;
  localparam int unsigned LenW = 8;
  localparam int unsigned DataW = 64;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned WinW = 18;  // decoded window, bits 17:0
  localparam int unsigned PageW = 12;  // a burst never crosses 4 KiB
  localparam int unsigned WrapW = 7;  // largest wrap is 16 beats of 8 bytes
  localparam int unsigned NumTcm = 2;
  localparam int unsigned TcmI = 0;
  localparam int unsigned TcmD = 1;

  localparam int unsigned AxDepth = 2;
  localparam int unsigned WDepth = 4;  // covers the cycle that loads a new burst
  localparam int unsigned TrackDepth = 8;  // grants awaiting a TCM response
  localparam int unsigned RdSlots = 8;  // read beats between issue and R
  localparam int unsigned WrSlots = 8;  // write bursts between AW and B
  localparam int unsigned RdIdxW = $clog2(RdSlots);
  localparam int unsigned WrIdxW = $clog2(WrSlots);
  localparam int unsigned SlotIdxW = (RdIdxW > WrIdxW) ? RdIdxW : WrIdxW;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef enum logic [1:0] {
    RegionItcm = 2'd0,
    RegionDtcm = 2'd1,
    RegionNone = 2'd2
  } region_e;

  typedef struct packed {
    logic [IdW-1:0]  id;
    logic [WinW-1:0] addr;
    logic [LenW-1:0] len;
    logic [1:0]      size;
    logic [1:0]      burst;
  } ax_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } wbeat_t;

  typedef struct packed {
    logic                we;
    logic                last;
    logic [SlotIdxW-1:0] slot;
  } track_t;

  // BURST ARITHMETIC
  function automatic region_e decode_region(logic [1:0] window);
    if (window[1]) begin
      return RegionDtcm;
    end
    if (window[0]) begin
      return RegionNone;
    end
    return RegionItcm;
  endfunction

  // Sizes wider than the 64-bit bus are illegal, and are served as 8 bytes.
  function automatic logic [1:0] clamp_size(logic [2:0] size);
    return size[2] ? 2'd3 : size[1:0];
  endfunction

  function automatic logic [WrapW-1:0] wrap_mask(logic [3:0] len, logic [1:0] size);
    return (WrapW'(len) << size) | ((WrapW'(1) << size) - 1'b1);
  endfunction

  function automatic logic [WinW-1:0] next_addr(logic [WinW-1:0] addr, logic [1:0] size,
                                                logic [1:0] burst, logic [WrapW-1:0] wrap);
    logic [PageW-1:0] step;
    logic [PageW-1:0] incr;
    logic [PageW-1:0] mask;
    logic [PageW-1:0] low;
    step = PageW'(1) << size;
    incr = (addr[PageW-1:0] & ~(step - 1'b1)) + step;
    mask = PageW'(wrap);
    if (burst == BurstFixed) begin
      low = addr[PageW-1:0];
    end else if (burst == BurstWrap) begin
      low = (addr[PageW-1:0] & ~mask) | (incr & mask);
    end else begin
      low = incr;
    end
    return {addr[WinW-1:PageW], low};
  endfunction

  function automatic logic [AddrW-1:0] tcm_offset(logic [16:3] word, region_e region);
    if (region == RegionDtcm) begin
      return {{(AddrW - 17) {1'b0}}, word, 3'b000};
    end
    return {{(AddrW - 16) {1'b0}}, word[15:3], 3'b000};
  endfunction

  // REQUEST QUEUES
  ax_t    aw_in;
  ax_t    ar_in;
  ax_t    aw_head;
  ax_t    ar_head;
  wbeat_t w_in;
  wbeat_t w_head;
  logic   aw_valid;
  logic   aw_full;
  logic   aw_pop;
  logic   ar_valid;
  logic   ar_full;
  logic   ar_pop;
  logic   w_valid;
  logic   w_full;
  logic   w_pop;

  assign aw_in = '{
          id: s_axi_awid,
          addr: s_axi_awaddr[WinW-1:0],
          len: s_axi_awlen,
          size: clamp_size(s_axi_awsize),
          burst: s_axi_awburst
      };
  assign ar_in = '{
          id: s_axi_arid,
          addr: s_axi_araddr[WinW-1:0],
          len: s_axi_arlen,
          size: clamp_size(s_axi_arsize),
          burst: s_axi_arburst
      };
  assign w_in = '{data: s_axi_wdata, strb: s_axi_wstrb};

  assign s_axi_awready = rst_ni && !aw_full;
  assign s_axi_wready = rst_ni && !w_full;
  assign s_axi_arready = rst_ni && !ar_full;

  nd_axi_fifo #(
      .Width($bits(ax_t)),
      .Depth(AxDepth)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_awvalid && s_axi_awready),
      .data_i (aw_in),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .valid_o(aw_valid),
      .full_o (aw_full)
  );

  nd_axi_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_wvalid && s_axi_wready),
      .data_i (w_in),
      .pop_i  (w_pop),
      .data_o (w_head),
      .valid_o(w_valid),
      .full_o (w_full)
  );

  nd_axi_fifo #(
      .Width($bits(ax_t)),
      .Depth(AxDepth)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_arvalid && s_axi_arready),
      .data_i (ar_in),
      .pop_i  (ar_pop),
      .data_o (ar_head),
      .valid_o(ar_valid),
      .full_o (ar_full)
  );

  // BURST STATE
  logic                  wr_active_q;
  logic    [   WinW-1:0] wr_addr_q;
  logic    [   LenW-1:0] wr_left_q;
  logic    [        1:0] wr_size_q;
  logic    [        1:0] wr_burst_q;
  logic    [  WrapW-1:0] wr_wrap_q;
  region_e               wr_region_q;
  logic    [ WrIdxW-1:0] wr_slot_q;

  logic                  rd_active_q;
  logic    [    IdW-1:0] rd_id_q;
  logic    [   WinW-1:0] rd_addr_q;
  logic    [   LenW-1:0] rd_left_q;
  logic    [        1:0] rd_size_q;
  logic    [        1:0] rd_burst_q;
  logic    [  WrapW-1:0] rd_wrap_q;
  region_e               rd_region_q;

  // RESPONSE SLOTS
  logic    [ WrIdxW-1:0] b_head_q;
  logic    [ WrIdxW-1:0] b_tail_q;
  logic    [   WrIdxW:0] b_count_q;
  logic    [WrSlots-1:0] b_done_q;
  logic    [WrSlots-1:0] b_err_q;
  logic    [WrSlots-1:0] b_dec_q;
  logic    [    IdW-1:0] b_id_q        [WrSlots];

  logic    [ RdIdxW-1:0] r_head_q;
  logic    [ RdIdxW-1:0] r_tail_q;
  logic    [   RdIdxW:0] r_count_q;
  logic    [RdSlots-1:0] r_done_q;
  logic    [    IdW-1:0] r_id_q        [RdSlots];
  logic    [RdSlots-1:0] r_last_q;
  logic    [        1:0] r_resp_q      [RdSlots];
  logic    [  DataW-1:0] r_data_q      [RdSlots];

  // TCM PORTS
  logic    [ NumTcm-1:0] tcm_req;
  logic    [ NumTcm-1:0] tcm_we;
  logic    [  AddrW-1:0] tcm_addr      [ NumTcm];
  logic    [ NumTcm-1:0] tcm_gnt;
  logic    [ NumTcm-1:0] tcm_rsp_valid;
  logic    [  DataW-1:0] tcm_rsp_rdata [ NumTcm];
  logic    [ NumTcm-1:0] tcm_rsp_err;

  assign itcm.req = tcm_req[TcmI];
  assign itcm.we = tcm_we[TcmI];
  assign itcm.addr = tcm_addr[TcmI];
  assign itcm.wdata = w_head.data;
  assign itcm.strb = w_head.strb;
  assign tcm_gnt[TcmI] = itcm.gnt;
  assign tcm_rsp_valid[TcmI] = itcm.rsp_valid;
  assign tcm_rsp_rdata[TcmI] = itcm.rsp_rdata;
  assign tcm_rsp_err[TcmI] = itcm.rsp_err;

  assign dtcm.req = tcm_req[TcmD];
  assign dtcm.we = tcm_we[TcmD];
  assign dtcm.addr = tcm_addr[TcmD];
  assign dtcm.wdata = w_head.data;
  assign dtcm.strb = w_head.strb;
  assign tcm_gnt[TcmD] = dtcm.gnt;
  assign tcm_rsp_valid[TcmD] = dtcm.rsp_valid;
  assign tcm_rsp_rdata[TcmD] = dtcm.rsp_rdata;
  assign tcm_rsp_err[TcmD] = dtcm.rsp_err;

  // BEAT ISSUE
  // Each TCM port takes one beat per cycle. When the read and the write
  // burst both want the same TCM, the two take turns.
  logic   [NumTcm-1:0] track_full;
  logic   [NumTcm-1:0] track_valid;
  track_t              track_head   [NumTcm];
  track_t              track_in     [NumTcm];
  logic   [NumTcm-1:0] read_first_q;
  logic   [NumTcm-1:0] wr_want;
  logic   [NumTcm-1:0] rd_want;
  logic   [NumTcm-1:0] pick_read;
  logic   [NumTcm-1:0] wr_granted;
  logic   [NumTcm-1:0] rd_granted;
  logic                wr_ready;
  logic                rd_ready;
  logic                wr_dec_beat;
  logic                rd_dec_beat;
  logic                wr_beat_done;
  logic                rd_beat_done;
  logic                wr_last;
  logic                rd_last;
  logic                wr_load;
  logic                rd_load;

  logic   [ AddrW-1:0] rd_offset;
  logic   [ AddrW-1:0] wr_offset;

  assign rd_offset = tcm_offset(rd_addr_q[16:3], rd_region_q);
  assign wr_offset = tcm_offset(wr_addr_q[16:3], wr_region_q);
  assign wr_ready = wr_active_q && w_valid;
  assign rd_ready = rd_active_q && (r_count_q != (RdIdxW + 1)'(RdSlots));
  assign wr_last = (wr_left_q == '0);
  assign rd_last = (rd_left_q == '0);

  assign wr_want[TcmI] = wr_ready && (wr_region_q == RegionItcm) && !track_full[TcmI];
  assign wr_want[TcmD] = wr_ready && (wr_region_q == RegionDtcm) && !track_full[TcmD];
  assign rd_want[TcmI] = rd_ready && (rd_region_q == RegionItcm) && !track_full[TcmI];
  assign rd_want[TcmD] = rd_ready && (rd_region_q == RegionDtcm) && !track_full[TcmD];
  assign wr_dec_beat = wr_ready && (wr_region_q == RegionNone);
  assign rd_dec_beat = rd_ready && (rd_region_q == RegionNone);

  for (genvar t = 0; t < NumTcm; t++) begin : g_port
    assign pick_read[t] = rd_want[t] && (!wr_want[t] || read_first_q[t]);
    assign tcm_req[t] = rst_ni && (rd_want[t] || wr_want[t]);
    assign tcm_we[t] = !pick_read[t];
    assign tcm_addr[t] = pick_read[t] ? rd_offset : wr_offset;
    assign rd_granted[t] = tcm_gnt[t] && tcm_req[t] && pick_read[t];
    assign wr_granted[t] = tcm_gnt[t] && tcm_req[t] && !pick_read[t];

    assign track_in[t] = rd_granted[t] ?
        '{we: 1'b0, last: rd_last, slot: SlotIdxW'(r_tail_q)} :
        '{we: 1'b1, last: wr_last, slot: SlotIdxW'(wr_slot_q)};

    nd_axi_fifo #(
        .Width($bits(track_t)),
        .Depth(TrackDepth)
    ) u_track_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (rd_granted[t] || wr_granted[t]),
        .data_i (track_in[t]),
        .pop_i  (tcm_rsp_valid[t]),
        .data_o (track_head[t]),
        .valid_o(track_valid[t]),
        .full_o (track_full[t])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        read_first_q[t] <= 1'b0;
      end else if (tcm_gnt[t] && rd_want[t] && wr_want[t]) begin
        read_first_q[t] <= !pick_read[t];
      end
    end
  end

  assign wr_beat_done = wr_dec_beat || (|wr_granted);
  assign rd_beat_done = rd_dec_beat || (|rd_granted);
  assign w_pop = wr_beat_done;

  assign wr_load = (!wr_active_q || (wr_beat_done && wr_last)) && aw_valid &&
                   (b_count_q != (WrIdxW + 1)'(WrSlots));
  assign rd_load = (!rd_active_q || (rd_beat_done && rd_last)) && ar_valid;
  assign aw_pop = wr_load;
  assign ar_pop = rd_load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_active_q <= 1'b0;
      rd_active_q <= 1'b0;
    end else begin
      if (wr_load) begin
        wr_active_q <= 1'b1;
      end else if (wr_beat_done && wr_last) begin
        wr_active_q <= 1'b0;
      end
      if (rd_load) begin
        rd_active_q <= 1'b1;
      end else if (rd_beat_done && rd_last) begin
        rd_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      wr_addr_q   <= aw_head.addr;
      wr_left_q   <= aw_head.len;
      wr_size_q   <= aw_head.size;
      wr_burst_q  <= aw_head.burst;
      wr_wrap_q   <= wrap_mask(aw_head.len[3:0], aw_head.size);
      wr_region_q <= decode_region(aw_head.addr[17:16]);
      wr_slot_q   <= b_tail_q;
    end else if (wr_beat_done) begin
      wr_addr_q <= next_addr(wr_addr_q, wr_size_q, wr_burst_q, wr_wrap_q);
      wr_left_q <= wr_left_q - 1'b1;
    end
    if (rd_load) begin
      rd_id_q     <= ar_head.id;
      rd_addr_q   <= ar_head.addr;
      rd_left_q   <= ar_head.len;
      rd_size_q   <= ar_head.size;
      rd_burst_q  <= ar_head.burst;
      rd_wrap_q   <= wrap_mask(ar_head.len[3:0], ar_head.size);
      rd_region_q <= decode_region(ar_head.addr[17:16]);
    end else if (rd_beat_done) begin
      rd_addr_q <= next_addr(rd_addr_q, rd_size_q, rd_burst_q, rd_wrap_q);
      rd_left_q <= rd_left_q - 1'b1;
    end
  end

  // TCM RESPONSES
  logic [NumTcm-1:0][SlotIdxW-1:0] rsp_slot;
  logic [NumTcm-1:0] rsp_last;
  logic [NumTcm-1:0] rd_rsp;
  logic [NumTcm-1:0] wr_rsp;

  for (genvar t = 0; t < NumTcm; t++) begin : g_rsp
    assign rsp_slot[t] = track_head[t].slot;
    assign rsp_last[t] = track_head[t].last;
    assign rd_rsp[t]   = tcm_rsp_valid[t] && !track_head[t].we;
    assign wr_rsp[t]   = tcm_rsp_valid[t] && track_head[t].we;
  end

  // WRITE RESPONSE SLOTS
  logic b_fire;

  assign b_fire = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_head_q  <= '0;
      b_tail_q  <= '0;
      b_count_q <= '0;
      b_done_q  <= '0;
      b_err_q   <= '0;
      b_dec_q   <= '0;
    end else begin
      if (wr_load) begin
        b_tail_q <= b_tail_q + 1'b1;
      end
      if (b_fire) begin
        b_head_q <= b_head_q + 1'b1;
      end
      if (wr_load && !b_fire) begin
        b_count_q <= b_count_q + 1'b1;
      end else if (b_fire && !wr_load) begin
        b_count_q <= b_count_q - 1'b1;
      end

      for (int slot = 0; slot < WrSlots; slot++) begin
        if (wr_load && (b_tail_q == WrIdxW'(slot))) begin
          b_done_q[slot] <= 1'b0;
          b_err_q[slot]  <= 1'b0;
          b_dec_q[slot]  <= (decode_region(aw_head.addr[17:16]) == RegionNone);
        end else begin
          for (int t = 0; t < NumTcm; t++) begin
            if (wr_rsp[t] && (rsp_slot[t] == SlotIdxW'(slot))) begin
              if (tcm_rsp_err[t]) begin
                b_err_q[slot] <= 1'b1;
              end
              if (rsp_last[t]) begin
                b_done_q[slot] <= 1'b1;
              end
            end
          end
          if (wr_dec_beat && wr_last && (wr_slot_q == WrIdxW'(slot))) begin
            b_done_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      b_id_q[b_tail_q] <= aw_head.id;
    end
  end

  assign s_axi_bvalid = rst_ni && (b_count_q != '0) && b_done_q[b_head_q];
  assign s_axi_bid = b_id_q[b_head_q];
  assign s_axi_bresp = b_dec_q[b_head_q] ? RespDecErr : b_err_q[b_head_q] ? RespSlvErr : RespOkay;

  // READ DATA SLOTS
  // A slot is taken when its beat issues, so R leaves in issue order even
  // though the two TCMs answer with different latencies.
  logic r_fire;

  assign r_fire = s_axi_rvalid && s_axi_rready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_head_q  <= '0;
      r_tail_q  <= '0;
      r_count_q <= '0;
      r_done_q  <= '0;
    end else begin
      if (rd_beat_done) begin
        r_tail_q <= r_tail_q + 1'b1;
      end
      if (r_fire) begin
        r_head_q <= r_head_q + 1'b1;
      end
      if (rd_beat_done && !r_fire) begin
        r_count_q <= r_count_q + 1'b1;
      end else if (r_fire && !rd_beat_done) begin
        r_count_q <= r_count_q - 1'b1;
      end

      for (int slot = 0; slot < RdSlots; slot++) begin
        if (rd_beat_done && (r_tail_q == RdIdxW'(slot))) begin
          r_done_q[slot] <= rd_dec_beat;
        end else if (r_fire && (r_head_q == RdIdxW'(slot))) begin
          r_done_q[slot] <= 1'b0;
        end else begin
          for (int t = 0; t < NumTcm; t++) begin
            if (rd_rsp[t] && (rsp_slot[t] == SlotIdxW'(slot))) begin
              r_done_q[slot] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < RdSlots; slot++) begin
      if (rd_beat_done && (r_tail_q == RdIdxW'(slot))) begin
        r_id_q[slot]   <= rd_id_q;
        r_last_q[slot] <= rd_last;
        r_resp_q[slot] <= rd_dec_beat ? RespDecErr : RespOkay;
        r_data_q[slot] <= '0;
      end else begin
        for (int t = 0; t < NumTcm; t++) begin
          if (rd_rsp[t] && (rsp_slot[t] == SlotIdxW'(slot))) begin
            r_resp_q[slot] <= tcm_rsp_err[t] ? RespSlvErr : RespOkay;
            r_data_q[slot] <= tcm_rsp_rdata[t];
          end
        end
      end
    end
  end

  assign s_axi_rvalid = rst_ni && (r_count_q != '0) && r_done_q[r_head_q];
  assign s_axi_rid = r_id_q[r_head_q];
  assign s_axi_rdata = r_data_q[r_head_q];
  assign s_axi_rresp = r_resp_q[r_head_q];
  assign s_axi_rlast = r_last_q[r_head_q];

  // UNUSED INPUTS
  // Exclusive accesses are served as normal ones and answer OKAY, which
  // tells the master that the exclusive sequence failed.
  logic unused_inputs;
  assign unused_inputs = ^{
          s_axi_awaddr[31:WinW],
          s_axi_araddr[31:WinW],
          s_axi_awlock,
          s_axi_awcache,
          s_axi_awprot,
          s_axi_arlock,
          s_axi_arcache,
          s_axi_arprot,
          s_axi_wlast,
          track_valid
      };

endmodule
