// Naha-DSP core with its TCMs, AXI master, AXI slave and APB port.
module nd_top (
    input logic clk_i,
    input logic rst_ni,

    // CONTROL AND STATUS
    input  logic        fetch_enable_i,
    output logic        core_halted_o,
    output logic        machine_check_o,
    output logic        fault_event_o,
    input  logic [63:0] irq_i,

    // AXI4 MASTER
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
    output logic        m_axi_rready,

    // AXI4 SLAVE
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
    input  logic        s_axi_rready,

    // APB3 SLAVE
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr
);

  nd_fetch_if fetch_bus ();
  nd_lsu_if lsu_bus ();
  nd_tcm_if itcm_dma ();
  nd_tcm_if dtcm_dma ();
  nd_ext_if ext_bus ();
  nd_debug_if debug_bus ();
  nd_tcm_if itcm_dbg ();
  nd_tcm_if dtcm_dbg ();

  logic fetch_ecc_fix;
  logic mem_ecc_fix;
  logic supervisor;
  nd_mpu_pkg::mpu_cfg_t mpu_cfg;

  // CORE RESET
  // The soft reset of the debug unit reaches the core, the load-store
  // pipelines and the AXI master. The TCMs, their arbiters, the store
  // buffer, the AXI slave and the fault state stay on rst_ni.
  logic soft_rst_n;
  logic core_rst_n;
  logic sb_empty;
  logic ext_idle;

  assign core_rst_n = rst_ni && soft_rst_n;

  // FETCH
  nd_fetch u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_rst_ni (core_rst_n),
      .fetch       (fetch_bus.fetch),
      .dma         (itcm_dma.mem),
      .dbg_tcm     (itcm_dbg.mem),
      .mpu_cfg_i   (mpu_cfg),
      .supervisor_i(supervisor),
      .ecc_fix_o   (fetch_ecc_fix)
  );

  // CORE PIPELINE
  nd_core u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_rst_ni    (core_rst_n),
      .fetch_enable_i (fetch_enable_i),
      .fetch          (fetch_bus.core),
      .lsu            (lsu_bus.core),
      .dbg            (debug_bus.core),
      .fetch_ecc_fix_i(fetch_ecc_fix),
      .mem_ecc_fix_i  (mem_ecc_fix),
      .irq_i          (irq_i),
      .mpu_cfg_o      (mpu_cfg),
      .supervisor_o   (supervisor),
      .core_halted_o  (core_halted_o),
      .machine_check_o(machine_check_o),
      .fault_event_o  (fault_event_o)
  );

  // LOAD-STORE AND DTCM
  nd_mem u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_rst_ni (core_rst_n),
      .lsu         (lsu_bus.lsu),
      .dma         (dtcm_dma.mem),
      .dbg_tcm     (dtcm_dbg.mem),
      .sb_empty_o  (sb_empty),
      .ext         (ext_bus.host),
      .mpu_cfg_i   (mpu_cfg),
      .supervisor_i(supervisor),
      .ecc_fix_o   (mem_ecc_fix)
  );

  // AXI SLAVE INTO BOTH TCMS
  nd_axi_slv u_axi_slv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .itcm         (itcm_dma.host),
      .dtcm         (dtcm_dma.host),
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

  // AXI MASTER FOR EXTERNAL LOADS AND STORES
  nd_axi_mst u_axi_mst (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .ext          (ext_bus.dev),
      .idle_o       (ext_idle),
      .supervisor_i (supervisor),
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
      .m_axi_rready (m_axi_rready)
  );

  // DEBUG UNIT ON THE APB PORT
  nd_debug u_debug (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .dbg            (debug_bus.debug),
      .itcm           (itcm_dbg.host),
      .dtcm           (dtcm_dbg.host),
      .sb_empty_i     (sb_empty),
      .ext_idle_i     (ext_idle),
      .machine_check_i(machine_check_o),
      .soft_rst_no    (soft_rst_n)
  );

endmodule
