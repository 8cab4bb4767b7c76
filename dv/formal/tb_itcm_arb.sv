// Formal harness of the ITCM arbiter with free fetch, DMA and debug requesters.
module tb_itcm_arb
  import nd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                fetch_req,
    input logic [RamAddrW-1:0] fetch_line,
    input logic                dma_req,
    input logic                dma_we,
    input logic [   AddrW-1:0] dma_addr,
    input logic [        63:0] dma_wdata,
    input logic [         7:0] dma_strb,
    input logic                dbg_req,
    input logic                dbg_we,
    input logic [   AddrW-1:0] dbg_addr,
    input logic [        63:0] dbg_wdata,
    input logic [         7:0] dbg_strb
);

  localparam int unsigned Words = FetchW / EccDataW;
  localparam int unsigned AgeLimit = 8;
  localparam int unsigned DmaBound = 8;
  localparam int unsigned DbgBound = 10;

  // DUT
  nd_tcm_if dma ();
  nd_tcm_if dbg ();

  assign dma.req   = dma_req;
  assign dma.we    = dma_we;
  assign dma.addr  = dma_addr;
  assign dma.wdata = dma_wdata;
  assign dma.strb  = dma_strb;
  assign dbg.req   = dbg_req;
  assign dbg.we    = dbg_we;
  assign dbg.addr  = dbg_addr;
  assign dbg.wdata = dbg_wdata;
  assign dbg.strb  = dbg_strb;

  logic                           fetch_gnt;
  logic [Words-1:0][EccDataW-1:0] line_data;
  logic [Words-1:0]               line_double;
  logic                           host_write;
  logic                           ecc_fix;

  nd_itcm dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_req_i  (fetch_req),
      .fetch_line_i (fetch_line),
      .fetch_gnt_o  (fetch_gnt),
      .line_data_o  (line_data),
      .line_double_o(line_double),
      .dma          (dma),
      .dbg_tcm      (dbg),
      .dma_write_o  (host_write),
      .ecc_fix_o    (ecc_fix)
  );

  function automatic logic partial(logic [7:0] strb);
    return (strb[3:0] != 4'h0 && strb[3:0] != 4'hf) || (strb[7:4] != 4'h0 && strb[7:4] != 4'hf);
  endfunction

  // HOST PROTOCOL
  // Reset comes first, and a host holds its request and its fields until the grant.
  logic              started = 1'b0;
  logic              dma_hold_q = 1'b0;
  logic              dbg_hold_q = 1'b0;
  logic [AddrW+72:0] dma_fields_q;
  logic [AddrW+72:0] dbg_fields_q;
  logic [AddrW+72:0] dma_fields;
  logic [AddrW+72:0] dbg_fields;

  assign dma_fields = {dma_we, dma_addr, dma_wdata, dma_strb};
  assign dbg_fields = {dbg_we, dbg_addr, dbg_wdata, dbg_strb};

  always @(posedge clk_i) begin
    started <= 1'b1;
    dma_hold_q <= rst_ni && dma_req && !dma.gnt;
    dbg_hold_q <= rst_ni && dbg_req && !dbg.gnt;
    dma_fields_q <= dma_fields;
    dbg_fields_q <= dbg_fields;
  end

  always @* begin
    if (!started) assume (!rst_ni);
    if (started && dma_hold_q) assume (rst_ni && dma_req && dma_fields == dma_fields_q);
    if (started && dbg_hold_q) assume (rst_ni && dbg_req && dbg_fields == dbg_fields_q);
  end

  // WAITS
  // The merge cycle of a partial debug write, which the debug unit never sends, does not
  // count towards the DMA bound.
  logic       dma_lock_q = 1'b0;
  logic       dbg_lock_q = 1'b0;
  logic [4:0] dma_wait_q = '0;
  logic [4:0] dma_bound_wait_q = '0;
  logic [4:0] dbg_wait_q = '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_lock_q <= 1'b0;
      dbg_lock_q <= 1'b0;
      dma_wait_q <= '0;
      dma_bound_wait_q <= '0;
      dbg_wait_q <= '0;
    end else begin
      dma_lock_q <= dma.gnt && dma_we && partial(dma_strb);
      dbg_lock_q <= dbg.gnt && dbg_we && partial(dbg_strb);
      dma_wait_q <= dma_req && !dma.gnt ? dma_wait_q + 5'(dma_wait_q != '1) : '0;
      dma_bound_wait_q <= dma_req && !dma.gnt ?
          dma_bound_wait_q + 5'(dma_bound_wait_q != '1 && !dbg_lock_q) : '0;
      dbg_wait_q <= dbg_req && !dbg.gnt ? dbg_wait_q + 5'(dbg_wait_q != '1) : '0;
    end
  end

  // PROPERTIES
  logic dma_aged;
  logic dbg_aged;
  logic locked;

  assign dma_aged = dma_req && dma_wait_q >= 5'(AgeLimit);
  assign dbg_aged = dbg_req && dbg_wait_q >= 5'(AgeLimit);
  assign locked   = dma_lock_q || dbg_lock_q;

  always @* begin
    if (!rst_ni) assert (!fetch_gnt && !dma.gnt && !dbg.gnt);
    if (started && rst_ni) begin
      assert (dma_bound_wait_q <= 5'(DmaBound));
      assert (dbg_wait_q <= 5'(DbgBound));
      assert (!fetch_gnt || fetch_req);
      assert (!dma.gnt || dma_req);
      assert (!dbg.gnt || dbg_req);
      assert (!(dma.gnt && dbg.gnt) && !(fetch_gnt && (dma.gnt || dbg.gnt)));
      if (locked) assert (!fetch_gnt && !dma.gnt && !dbg.gnt);
      if (dma_aged && !locked) assert (dma.gnt);
      if (dbg_aged && !locked && !dma_aged) assert (dbg.gnt);
      cover (dbg_wait_q == 5'(DbgBound));
      cover (dma_wait_q == 5'(DmaBound + 1));
    end
  end

endmodule
