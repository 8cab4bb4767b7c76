// AXI4 master that carries the external loads and stores of the core.
module nd_axi_mst
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    nd_ext_if.dev ext,
    input logic supervisor_i,
    output logic idle_o,

    output logic [ 3:0] m_axi_awid,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awlock,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 3:0] m_axi_bid,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    output logic [ 3:0] m_axi_arid,
    output logic [31:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic        m_axi_arlock,
    output logic [ 3:0] m_axi_arcache,
    output logic [ 2:0] m_axi_arprot,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [ 3:0] m_axi_rid,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufMod = 4'b0011;  // bufferable, modifiable

  // TRANSFER STATE
  logic          busy_q;  // accepted, response not yet back
  logic          aw_pend_q;
  logic          w_pend_q;
  logic          ar_pend_q;
  logic          wait_b_q;
  logic          wait_r_q;
  logic   [31:0] addr_q;
  lsize_e        size_q;
  logic   [63:0] wdata_q;
  logic   [ 7:0] strb_q;
  logic          priv_q;
  logic          rsp_valid_q;
  logic   [63:0] rsp_rdata_q;
  logic          rsp_err_q;

  logic          take;
  logic          aw_fire;
  logic          w_fire;
  logic          ar_fire;
  logic          b_fire;
  logic          r_fire;

  assign take    = rst_ni && ext.req && !busy_q;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // CONTROL
  // AW and W are raised together, so a slave that waits for write data
  // before it takes the address still makes progress.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      aw_pend_q   <= 1'b0;
      w_pend_q    <= 1'b0;
      ar_pend_q   <= 1'b0;
      wait_b_q    <= 1'b0;
      wait_r_q    <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;

      if (take) begin
        busy_q    <= 1'b1;
        aw_pend_q <= ext.we;
        w_pend_q  <= ext.we;
        wait_b_q  <= ext.we;
        ar_pend_q <= !ext.we;
        wait_r_q  <= !ext.we;
      end else begin
        if (aw_fire) begin
          aw_pend_q <= 1'b0;
        end
        if (w_fire) begin
          w_pend_q <= 1'b0;
        end
        if (ar_fire) begin
          ar_pend_q <= 1'b0;
        end
        if (b_fire || r_fire) begin
          busy_q      <= 1'b0;
          wait_b_q    <= 1'b0;
          wait_r_q    <= 1'b0;
          rsp_valid_q <= 1'b1;
        end
      end
    end
  end

  // PAYLOAD
  always_ff @(posedge clk_i) begin
    if (take) begin
      addr_q  <= ext.addr;
      size_q  <= ext.size;
      wdata_q <= ext.wdata;
      strb_q  <= ext.strb;
      priv_q  <= supervisor_i;
    end
    if (b_fire) begin
      rsp_rdata_q <= '0;
      rsp_err_q   <= m_axi_bresp[1];
    end else if (r_fire) begin
      rsp_rdata_q <= m_axi_rdata;
      rsp_err_q   <= m_axi_rresp[1];
    end
  end

  assign ext.ack       = take;
  assign ext.rsp_valid = rsp_valid_q;
  assign ext.rsp_rdata = rsp_rdata_q;
  assign ext.rsp_err   = rsp_err_q;
  assign ext.idle      = !busy_q && !rsp_valid_q;
  assign idle_o        = !busy_q && !rsp_valid_q && !ext.req;

  // WRITE CHANNELS
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = addr_q;
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = {1'b0, size_q};
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CacheBufMod;
  assign m_axi_awprot  = {2'b00, priv_q};
  assign m_axi_awvalid = rst_ni && aw_pend_q;
  assign m_axi_wdata   = wdata_q;
  assign m_axi_wstrb   = strb_q;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_wvalid  = rst_ni && w_pend_q;
  assign m_axi_bready  = rst_ni && wait_b_q;

  // READ CHANNELS
  assign m_axi_arid    = '0;
  assign m_axi_araddr  = addr_q;
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = {1'b0, size_q};
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CacheBufMod;
  assign m_axi_arprot  = {2'b00, priv_q};
  assign m_axi_arvalid = rst_ni && ar_pend_q;
  assign m_axi_rready  = rst_ni && wait_r_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid, m_axi_rid, m_axi_rlast, m_axi_bresp[0], m_axi_rresp[0]};

endmodule
