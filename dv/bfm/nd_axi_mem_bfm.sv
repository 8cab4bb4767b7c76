// External memory behind the core's AXI master, with backpressure and error ranges.
module nd_axi_mem_bfm (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ 3:0] m_axi_awid,
    input  logic [31:0] m_axi_awaddr,
    input  logic [ 7:0] m_axi_awlen,
    input  logic [ 2:0] m_axi_awsize,
    input  logic [ 1:0] m_axi_awburst,
    input  logic        m_axi_awlock,
    input  logic [ 3:0] m_axi_awcache,
    input  logic [ 2:0] m_axi_awprot,
    input  logic        m_axi_awvalid,
    output logic        m_axi_awready,
    input  logic [63:0] m_axi_wdata,
    input  logic [ 7:0] m_axi_wstrb,
    input  logic        m_axi_wlast,
    input  logic        m_axi_wvalid,
    output logic        m_axi_wready,
    output logic [ 3:0] m_axi_bid,
    output logic [ 1:0] m_axi_bresp,
    output logic        m_axi_bvalid,
    input  logic        m_axi_bready,
    input  logic [ 3:0] m_axi_arid,
    input  logic [31:0] m_axi_araddr,
    input  logic [ 7:0] m_axi_arlen,
    input  logic [ 2:0] m_axi_arsize,
    input  logic [ 1:0] m_axi_arburst,
    input  logic        m_axi_arlock,
    input  logic [ 3:0] m_axi_arcache,
    input  logic [ 2:0] m_axi_arprot,
    input  logic        m_axi_arvalid,
    output logic        m_axi_arready,
    output logic [ 3:0] m_axi_rid,
    output logic [63:0] m_axi_rdata,
    output logic [ 1:0] m_axi_rresp,
    output logic        m_axi_rlast,
    output logic        m_axi_rvalid,
    input  logic        m_axi_rready,

    input logic supervisor_i  // expected awprot[0] and arprot[0]
);

  localparam int unsigned MaxErrorRanges = 8;
  localparam logic [1:0] RespOkay = 2'b00;

  // SETTINGS
  int unsigned ready_percent = 100;  // chance of ready in a cycle, per channel
  int unsigned max_latency = 0;  // cycles from request to response, drawn per access
  int unsigned error_count = 0;
  logic [31:0] error_base[MaxErrorRanges];
  logic [31:0] error_limit[MaxErrorRanges];
  logic [1:0] error_resp[MaxErrorRanges];

  // STORAGE
  // Words never written read as zero, as in the reference model.
  logic [63:0] memory[int unsigned];

  function automatic logic [63:0] peek(logic [31:0] addr);
    int unsigned key = addr >> 3;
    return memory.exists(key) ? memory[key] : 64'd0;
  endfunction

  function automatic void poke(logic [31:0] addr, logic [63:0] data, logic [7:0] strb);
    int unsigned key = addr >> 3;
    logic [63:0] word = peek(addr);
    for (int lane = 0; lane < 8; lane++) if (strb[lane]) word[8*lane+:8] = data[8*lane+:8];
    memory[key] = word;
  endfunction

  function automatic void add_error_range(logic [31:0] base, logic [31:0] limit, logic [1:0] resp);
    if (error_count < MaxErrorRanges) begin
      error_base[error_count]  = base;
      error_limit[error_count] = limit;
      error_resp[error_count]  = resp;
      error_count++;
    end else begin
      $fatal(1, "memory: more than %0d error ranges", MaxErrorRanges);
    end
  endfunction

  function automatic logic [1:0] response_for(logic [31:0] addr);
    for (int range = 0; range < error_count; range++)
    if (addr >= error_base[range] && addr <= error_limit[range]) return error_resp[range];
    return RespOkay;
  endfunction

  function automatic bit draw_ready();
    return (ready_percent >= 100) || ($urandom_range(99, 0) < ready_percent);
  endfunction

  function automatic int unsigned draw_latency();
    return (max_latency == 0) ? 0 : $urandom_range(max_latency, 0);
  endfunction

  function automatic logic [7:0] strobe_for(logic [31:0] addr, logic [2:0] size);
    return 8'(((1 << (1 << size)) - 1) << addr[2:0]);
  endfunction

  // TRAFFIC LOG
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned errors_answered = 0;
  logic [31:0] last_write_addr;
  event write_seen;  // fires when a write is answered

  // REQUEST QUEUES
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
  } request_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } beat_t;

  request_t write_requests[$];
  beat_t write_beats[$];
  request_t read_requests[$];

  // ADDRESS AND DATA CHANNELS
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_arready <= 1'b0;
      write_requests.delete();
      write_beats.delete();
      read_requests.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready)
        write_requests.push_back('{m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize});
      if (m_axi_wvalid && m_axi_wready)
        write_beats.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast});
      if (m_axi_arvalid && m_axi_arready)
        read_requests.push_back('{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize});
      m_axi_awready <= draw_ready();
      m_axi_wready  <= draw_ready();
      m_axi_arready <= draw_ready();
    end
  end

  // WRITE RESPONSES
  int unsigned write_wait;
  bit write_busy;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axi_bvalid <= 1'b0;
      m_axi_bid    <= '0;
      m_axi_bresp  <= '0;
      write_busy   <= 1'b0;
      write_wait   <= 0;
    end else if (m_axi_bvalid) begin
      if (m_axi_bready) m_axi_bvalid <= 1'b0;
    end else if (!write_busy) begin
      if (write_requests.size() > 0 && write_beats.size() > int'(write_requests[0].len)) begin
        write_busy <= 1'b1;
        write_wait <= draw_latency();
      end
    end else if (write_wait > 0) begin
      write_wait <= write_wait - 1;
    end else begin
      request_t request;
      logic [1:0] resp;
      request = write_requests.pop_front();
      resp = response_for(request.addr);
      for (int beat = 0; beat <= int'(request.len); beat++) begin
        beat_t data_beat;
        data_beat = write_beats.pop_front();
        // W may lead AW, so the strobe is checked here
        tb_pkg::check(
            data_beat.strb == strobe_for(request.addr, request.size), $sformatf(
            "memory: write to %h size %0d has strobe %b", request.addr, request.size, data_beat.strb
            ));
        if (resp == RespOkay) poke(request.addr + 32'(beat * 8), data_beat.data, data_beat.strb);
      end
      if (resp != RespOkay) errors_answered++;
      writes_done++;
      last_write_addr = request.addr;
      ->write_seen;
      m_axi_bvalid <= 1'b1;
      m_axi_bid    <= request.id;
      m_axi_bresp  <= resp;
      write_busy   <= 1'b0;
    end
  end

  // READ RESPONSES
  int unsigned read_wait;
  bit read_busy;
  int unsigned read_beat;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axi_rvalid <= 1'b0;
      m_axi_rid    <= '0;
      m_axi_rdata  <= '0;
      m_axi_rresp  <= '0;
      m_axi_rlast  <= 1'b0;
      read_busy    <= 1'b0;
      read_wait    <= 0;
      read_beat    <= 0;
    end else if (m_axi_rvalid && !m_axi_rready) begin
      // hold the beat
    end else if (m_axi_rvalid && m_axi_rlast) begin
      m_axi_rvalid <= 1'b0;
      m_axi_rlast  <= 1'b0;
      void'(read_requests.pop_front());
      read_busy <= 1'b0;
      reads_done++;
    end else if (!read_busy && !m_axi_rvalid) begin
      if (read_requests.size() > 0) begin
        read_busy <= 1'b1;
        read_wait <= draw_latency();
        read_beat <= 0;
      end
    end else if (read_wait > 0) begin
      m_axi_rvalid <= 1'b0;
      read_wait    <= read_wait - 1;
    end else begin
      request_t request;
      logic [31:0] beat_addr;
      logic [1:0] resp;
      request   = read_requests[0];
      beat_addr = request.addr + 32'(read_beat * 8);
      resp      = response_for(request.addr);
      if (resp != RespOkay && read_beat == 0) errors_answered++;
      m_axi_rvalid <= 1'b1;
      m_axi_rid    <= request.id;
      m_axi_rdata  <= (resp == RespOkay) ? peek(beat_addr) : 64'hdead_dead_dead_dead;
      m_axi_rresp  <= resp;
      m_axi_rlast  <= (read_beat == int'(request.len));
      read_beat    <= read_beat + 1;
    end
  end

  // MASTER RULES
  // The core issues single beats with ID zero, INCR, cache 4'b0011, prot[0]
  // from the privilege mode and at most one transfer outstanding.

  int outstanding;
  logic [50:0] aw_held;
  logic [73:0] w_held;
  logic [50:0] ar_held;
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= 0;
      aw_waiting  <= 1'b0;
      w_waiting   <= 1'b0;
      ar_waiting  <= 1'b0;
    end else begin
      if (aw_waiting)
        tb_pkg::check(
            aw_held == {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                  m_axi_awprot, m_axi_awvalid},
            "memory: AW changed while waiting for awready");
      if (w_waiting)
        tb_pkg::check(w_held == {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wvalid},
                      "memory: W changed while waiting for wready");
      if (ar_waiting)
        tb_pkg::check(
            ar_held == {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                  m_axi_arprot, m_axi_arvalid},
            "memory: AR changed while waiting for arready");

      if (m_axi_awvalid && m_axi_awready) begin
        tb_pkg::check(
            m_axi_awid == '0 && m_axi_awlen == '0 && m_axi_awburst == 2'b01 &&
                      !m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awsize <= 3'd3 &&
                      m_axi_awprot[0] == supervisor_i,
            $sformatf(
            "memory: AW attributes id %0h len %0d burst %0b lock %0b cache %b size %0d prot %b",
            m_axi_awid,
            m_axi_awlen,
            m_axi_awburst,
            m_axi_awlock,
            m_axi_awcache,
            m_axi_awsize,
            m_axi_awprot
            ));
        tb_pkg::check((m_axi_awaddr & ((32'd1 << m_axi_awsize) - 1)) == 0, $sformatf(
                      "memory: AW address %h not aligned to size %0d", m_axi_awaddr, m_axi_awsize));
      end
      if (m_axi_wvalid && m_axi_wready)
        tb_pkg::check(m_axi_wlast, "memory: W beat without wlast on a single-beat write");
      if (m_axi_arvalid && m_axi_arready) begin
        tb_pkg::check(
            m_axi_arid == '0 && m_axi_arlen == '0 && m_axi_arburst == 2'b01 &&
                      !m_axi_arlock && m_axi_arcache == 4'b0011 && m_axi_arsize <= 3'd3 &&
                      m_axi_arprot[0] == supervisor_i,
            $sformatf(
            "memory: AR attributes id %0h len %0d burst %0b lock %0b cache %b size %0d prot %b",
            m_axi_arid,
            m_axi_arlen,
            m_axi_arburst,
            m_axi_arlock,
            m_axi_arcache,
            m_axi_arsize,
            m_axi_arprot
            ));
        tb_pkg::check((m_axi_araddr & ((32'd1 << m_axi_arsize) - 1)) == 0, $sformatf(
                      "memory: AR address %h not aligned to size %0d", m_axi_araddr, m_axi_arsize));
      end

      // Outstanding count
      begin
        int next;
        next = outstanding + int'(m_axi_awvalid && m_axi_awready)
            + int'(m_axi_arvalid && m_axi_arready) - int'(m_axi_bvalid && m_axi_bready)
            - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
        if (next > 1) tb_pkg::check(1'b0, "memory: more than one transfer outstanding");
        outstanding <= next;
      end

      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      w_waiting <= m_axi_wvalid && !m_axi_wready;
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_held <= {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awprot, m_axi_awvalid};
      w_held <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wvalid};
      ar_held <= {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arprot, m_axi_arvalid};
    end
  end

endmodule
