// AXI4 master that plays the system DMA on the core's AXI slave port.
module nd_axi_dma_bfm (
    input logic clk_i,
    input logic rst_ni,

    output logic [ 3:0] s_axi_awid,
    output logic [31:0] s_axi_awaddr,
    output logic [ 7:0] s_axi_awlen,
    output logic [ 2:0] s_axi_awsize,
    output logic [ 1:0] s_axi_awburst,
    output logic        s_axi_awlock,
    output logic [ 3:0] s_axi_awcache,
    output logic [ 2:0] s_axi_awprot,
    output logic        s_axi_awvalid,
    input  logic        s_axi_awready,
    output logic [63:0] s_axi_wdata,
    output logic [ 7:0] s_axi_wstrb,
    output logic        s_axi_wlast,
    output logic        s_axi_wvalid,
    input  logic        s_axi_wready,
    input  logic [ 3:0] s_axi_bid,
    input  logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_bvalid,
    output logic        s_axi_bready,
    output logic [ 3:0] s_axi_arid,
    output logic [31:0] s_axi_araddr,
    output logic [ 7:0] s_axi_arlen,
    output logic [ 2:0] s_axi_arsize,
    output logic [ 1:0] s_axi_arburst,
    output logic        s_axi_arlock,
    output logic [ 3:0] s_axi_arcache,
    output logic [ 2:0] s_axi_arprot,
    output logic        s_axi_arvalid,
    input  logic        s_axi_arready,
    input  logic [ 3:0] s_axi_rid,
    input  logic [63:0] s_axi_rdata,
    input  logic [ 1:0] s_axi_rresp,
    input  logic        s_axi_rlast,
    input  logic        s_axi_rvalid,
    output logic        s_axi_rready
);

  import tb_pkg::burst_data_t;
  import tb_pkg::burst_strb_t;
  import tb_pkg::burst_resp_t;

  localparam logic [1:0] BurstIncr = 2'b01;

  // SETTINGS
  int unsigned max_delay = 3;  // idle cycles before a valid or ready, drawn per beat
  logic [3:0] next_id = '0;

  // Bursts take tickets, so that loader, background traffic and snoops
  // share the port in the order they asked for it. With split_channels set,
  // reads take tickets of their own and run beside a write burst.
  localparam int WriteQueue = 0;
  localparam int ReadQueue = 1;

  bit split_channels = 1'b0;
  int unsigned next_ticket[2] = '{0, 0};
  int unsigned serving[2] = '{0, 0};
  bit queue_busy[2] = '{1'b0, 1'b0};
  bit locked = 1'b0;

  function automatic int queue_for(bit read);
    return (read && split_channels) ? ReadQueue : WriteQueue;
  endfunction

  // A burst is cut by any reset edge after it started, even one that is
  // over by the time the burst looks, so that no wait outlives a reset.
  int unsigned reset_edges = 0;
  int unsigned start_edges[2] = '{0, 0};

  always @(posedge clk_i) if (!rst_ni) reset_edges++;

  function automatic bit aborted(int queue);
    return !rst_ni || reset_edges != start_edges[queue];
  endfunction

  // Inputs of the core change on the falling edge and outputs are sampled
  // on the rising edge. A caller already at a falling edge sets drive_now,
  // so that the next burst starts in the following rising edge.
  bit drive_now = 1'b0;

  int unsigned bursts_done = 0;
  int unsigned bursts_aborted = 0;

  initial idle_all();

  function automatic void idle_all();
    s_axi_awid    = '0;
    s_axi_awaddr  = '0;
    s_axi_awlen   = '0;
    s_axi_awsize  = '0;
    s_axi_awburst = BurstIncr;
    s_axi_awlock  = 1'b0;
    s_axi_awcache = 4'b0011;
    s_axi_awprot  = 3'b001;
    s_axi_awvalid = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_wlast   = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axi_bready  = 1'b0;
    s_axi_arid    = '0;
    s_axi_araddr  = '0;
    s_axi_arlen   = '0;
    s_axi_arsize  = '0;
    s_axi_arburst = BurstIncr;
    s_axi_arlock  = 1'b0;
    s_axi_arcache = 4'b0011;
    s_axi_arprot  = 3'b001;
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b0;
  endfunction

  // Random idle cycles, counted in falling edges.
  task automatic idle_cycles(input int queue);
    int unsigned cycles;
    cycles = (max_delay == 0) ? 0 : $urandom_range(max_delay, 0);
    repeat (cycles) begin
      if (aborted(queue)) return;
      @(negedge clk_i);
    end
  endtask

  // Wait for the port and go to a falling edge.
  task automatic acquire(input int queue);
    int unsigned ticket = next_ticket[queue];
    bit now = drive_now;
    next_ticket[queue]++;
    drive_now = 1'b0;
    while (serving[queue] != ticket) begin
      now = 1'b0;
      @(posedge clk_i);
    end
    queue_busy[queue] = 1'b1;
    locked = 1'b1;
    start_edges[queue] = reset_edges;
    if (!now) @(negedge clk_i);
  endtask

  task automatic release_port(input int queue);
    queue_busy[queue] = 1'b0;
    locked = queue_busy[WriteQueue] || queue_busy[ReadQueue];
    serving[queue]++;
  endtask

  // A burst cut by a reset idles only its own channels, because a read may
  // still be running beside it.
  function automatic void idle_write();
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axi_wlast   = 1'b0;
    s_axi_bready  = 1'b0;
  endfunction

  function automatic void idle_read();
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b0;
  endfunction

  // WRITE BURST
  // AW and W run in parallel, with W allowed to lead AW as AXI permits.
  task automatic write_burst(input logic [31:0] addr, input int beats, input logic [2:0] size,
                             input burst_data_t data, input burst_strb_t strb,
                             output logic [1:0] resp, output bit ok);
    logic [3:0] id;
    int queue = queue_for(1'b0);
    acquire(queue);
    id = next_id;
    next_id = next_id + 4'd1;
    ok = 1'b0;
    resp = 2'b00;
    fork
      begin : address_phase
        idle_cycles(queue);
        if (!aborted(queue)) begin
          s_axi_awid    = id;
          s_axi_awaddr  = addr;
          s_axi_awlen   = 8'(beats - 1);
          s_axi_awsize  = size;
          s_axi_awburst = BurstIncr;
          s_axi_awvalid = 1'b1;
          do @(posedge clk_i); while (!s_axi_awready && !aborted(queue));
          @(negedge clk_i);
          s_axi_awvalid = 1'b0;
        end
      end
      begin : data_phase
        for (int beat = 0; beat < beats && !aborted(queue); beat++) begin
          idle_cycles(queue);
          if (aborted(queue)) break;
          s_axi_wdata  = data[beat];
          s_axi_wstrb  = strb[beat];
          s_axi_wlast  = (beat == beats - 1);
          s_axi_wvalid = 1'b1;
          do @(posedge clk_i); while (!s_axi_wready && !aborted(queue));
          @(negedge clk_i);
          s_axi_wvalid = 1'b0;
          s_axi_wlast  = 1'b0;
        end
      end
    join

    // Response
    if (!aborted(queue)) begin
      idle_cycles(queue);
      s_axi_bready = 1'b1;
      do @(posedge clk_i); while (!s_axi_bvalid && !aborted(queue));
      if (!aborted(queue)) begin
        resp = s_axi_bresp;
        ok   = (s_axi_bid == id);
        tb_pkg::check(ok, $sformatf("dma: write response id %0h, expected %0h", s_axi_bid, id));
      end
      @(negedge clk_i);
      s_axi_bready = 1'b0;
    end
    if (aborted(queue)) begin
      idle_write();
      bursts_aborted++;
    end else begin
      bursts_done++;
    end
    release_port(queue);
  endtask

  // READ BURST
  task automatic read_burst(input logic [31:0] addr, input int beats, input logic [2:0] size,
                            output burst_data_t data, output burst_resp_t resp, output bit ok);
    logic [3:0] id;
    int beat;
    int queue = queue_for(1'b1);
    acquire(queue);
    id = next_id;
    next_id = next_id + 4'd1;
    ok = 1'b0;

    idle_cycles(queue);
    if (!aborted(queue)) begin
      s_axi_arid    = id;
      s_axi_araddr  = addr;
      s_axi_arlen   = 8'(beats - 1);
      s_axi_arsize  = size;
      s_axi_arburst = BurstIncr;
      s_axi_arvalid = 1'b1;
      do @(posedge clk_i); while (!s_axi_arready && !aborted(queue));
      @(negedge clk_i);
      s_axi_arvalid = 1'b0;
    end

    // Beats
    beat = 0;
    ok   = 1'b1;
    while (beat < beats && !aborted(
        queue
    )) begin
      idle_cycles(queue);
      if (aborted(queue)) break;
      s_axi_rready = 1'b1;
      do @(posedge clk_i); while (!s_axi_rvalid && !aborted(queue));
      if (!aborted(queue)) begin
        data[beat] = s_axi_rdata;
        resp[beat] = s_axi_rresp;
        if (s_axi_rid != id) begin
          tb_pkg::check(1'b0, $sformatf(
                        "dma: read beat %0d id %0h, expected %0h", beat, s_axi_rid, id));
          ok = 1'b0;
        end
        if (s_axi_rlast != (beat == beats - 1)) begin
          tb_pkg::check(1'b0, $sformatf(
                        "dma: read beat %0d of %0d has rlast %0b", beat, beats, s_axi_rlast));
          ok = 1'b0;
        end
      end
      beat++;
      @(negedge clk_i);
      s_axi_rready = 1'b0;
    end
    if (aborted(queue)) begin
      ok = 1'b0;
      idle_read();
      bursts_aborted++;
    end else begin
      bursts_done++;
    end
    release_port(queue);
  endtask

  // BACK-TO-BACK READS
  // The second AR is raised in the cycle after the first AR's handshake, so
  // both bursts are in the slave at once. gap is the number of cycles from
  // the first handshake to the second, 1 when the slave took them back to
  // back. R beats are taken in order, first burst first.
  int unsigned edges = 0;

  always @(posedge clk_i) edges++;

  task automatic read_pair(input logic [31:0] first_addr, input int first_beats,
                           input logic [2:0] first_size, input logic [31:0] second_addr,
                           input int second_beats, input logic [2:0] second_size,
                           output burst_data_t first_data, output burst_resp_t first_resp,
                           output burst_data_t second_data, output burst_resp_t second_resp,
                           output int unsigned gap, output bit ok);
    logic [3:0] first_id;
    logic [3:0] second_id;
    int unsigned first_edge;
    int queue = queue_for(1'b1);
    acquire(queue);
    first_id = next_id;
    second_id = next_id + 4'd1;
    next_id = next_id + 4'd2;
    ok = 1'b1;
    gap = 0;

    fork
      begin : address_phase
        idle_cycles(queue);
        if (!aborted(queue)) begin
          s_axi_arid    = first_id;
          s_axi_araddr  = first_addr;
          s_axi_arlen   = 8'(first_beats - 1);
          s_axi_arsize  = first_size;
          s_axi_arburst = BurstIncr;
          s_axi_arvalid = 1'b1;
          do @(posedge clk_i); while (!s_axi_arready && !aborted(queue));
          first_edge = edges;
          @(negedge clk_i);
          s_axi_arid   = second_id;
          s_axi_araddr = second_addr;
          s_axi_arlen  = 8'(second_beats - 1);
          s_axi_arsize = second_size;
          do @(posedge clk_i); while (!s_axi_arready && !aborted(queue));
          gap = edges - first_edge;
          @(negedge clk_i);
          s_axi_arvalid = 1'b0;
        end
      end
      begin : data_phase
        for (int beat = 0; beat < first_beats + second_beats && !aborted(queue); beat++) begin
          bit second;
          int index;
          int beats;
          second = beat >= first_beats;
          index  = second ? beat - first_beats : beat;
          beats  = second ? second_beats : first_beats;
          idle_cycles(queue);
          if (aborted(queue)) break;
          s_axi_rready = 1'b1;
          do @(posedge clk_i); while (!s_axi_rvalid && !aborted(queue));
          if (!aborted(queue)) begin
            if (second) begin
              second_data[index] = s_axi_rdata;
              second_resp[index] = s_axi_rresp;
            end else begin
              first_data[index] = s_axi_rdata;
              first_resp[index] = s_axi_rresp;
            end
            if (s_axi_rid != (second ? second_id : first_id) ||
                s_axi_rlast != (index == beats - 1)) begin
              tb_pkg::check(1'b0, $sformatf(
                            "dma: beat %0d of read %0d has id %0h rlast %0b, expected %0h %0b",
                            index,
                            second ? 2 : 1,
                            s_axi_rid,
                            s_axi_rlast,
                            second ? second_id : first_id,
                            index == beats - 1
                            ));
              ok = 1'b0;
            end
          end
          @(negedge clk_i);
          s_axi_rready = 1'b0;
        end
      end
    join

    if (aborted(queue)) begin
      ok = 1'b0;
      idle_read();
      bursts_aborted++;
    end else begin
      bursts_done += 2;
    end
    release_port(queue);
  endtask

  // SINGLE WORDS
  task automatic write_word(input logic [31:0] addr, input logic [63:0] data,
                            input logic [7:0] strb, output logic [1:0] resp);
    burst_data_t beat_data;
    burst_strb_t beat_strb;
    bit ok;
    beat_data[0] = data;
    beat_strb[0] = strb;
    write_burst(addr, 1, 3'd3, beat_data, beat_strb, resp, ok);
  endtask

  task automatic read_word(input logic [31:0] addr, output logic [63:0] data,
                           output logic [1:0] resp);
    burst_data_t beat_data;
    burst_resp_t beat_resp;
    bit ok;
    read_burst(addr, 1, 3'd3, beat_data, beat_resp, ok);
    data = beat_data[0];
    resp = beat_resp[0];
  endtask

  // RESPONSE CHANNEL RULES
  // The core's B and R payloads must stay put while they wait for ready.
  logic [ 6:0] b_held;
  logic [71:0] r_held;
  logic        b_waiting;
  logic        r_waiting;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      b_waiting <= 1'b0;
      r_waiting <= 1'b0;
    end else begin
      if (b_waiting && b_held != {s_axi_bid, s_axi_bresp, s_axi_bvalid}) begin
        tb_pkg::check(1'b0, "dma: slave changed B while waiting for bready");
      end
      if (r_waiting && r_held != {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_rvalid})
      begin
        tb_pkg::check(1'b0, "dma: slave changed R while waiting for rready");
      end
      b_waiting <= s_axi_bvalid && !s_axi_bready;
      r_waiting <= s_axi_rvalid && !s_axi_rready;
      b_held    <= {s_axi_bid, s_axi_bresp, s_axi_bvalid};
      r_held    <= {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_rvalid};
    end
  end

endmodule
