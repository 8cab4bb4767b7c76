// Checker binds for the two AXI ports, their queues and the slave response slots.

// SLAVE PORT
bind nd_axi_slv nd_axi_checker #(
    .DutIsSlave(1'b1)
) u_axi_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (s_axi_awid),
    .awaddr (s_axi_awaddr),
    .awlen  (s_axi_awlen),
    .awsize (s_axi_awsize),
    .awburst(s_axi_awburst),
    .awlock (s_axi_awlock),
    .awcache(s_axi_awcache),
    .awprot (s_axi_awprot),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .wdata  (s_axi_wdata),
    .wstrb  (s_axi_wstrb),
    .wlast  (s_axi_wlast),
    .wvalid (s_axi_wvalid),
    .wready (s_axi_wready),
    .bid    (s_axi_bid),
    .bresp  (s_axi_bresp),
    .bvalid (s_axi_bvalid),
    .bready (s_axi_bready),
    .arid   (s_axi_arid),
    .araddr (s_axi_araddr),
    .arlen  (s_axi_arlen),
    .arsize (s_axi_arsize),
    .arburst(s_axi_arburst),
    .arlock (s_axi_arlock),
    .arcache(s_axi_arcache),
    .arprot (s_axi_arprot),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .rid    (s_axi_rid),
    .rdata  (s_axi_rdata),
    .rresp  (s_axi_rresp),
    .rlast  (s_axi_rlast),
    .rvalid (s_axi_rvalid),
    .rready (s_axi_rready)
);

// MASTER PORT
bind nd_axi_mst nd_axi_checker #(
    .DutIsSlave(1'b0)
) u_axi_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock (m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock (m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);

// QUEUES
bind nd_axi_fifo nd_axi_fifo_checker #(
    .Depth(Depth)
) u_fifo_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .pop_i  (pop_i),
    .valid_o(valid_o),
    .full_o (full_o),
    .count_q(count_q)
);

// SLAVE INTERNALS
bind nd_axi_slv nd_axi_slv_checker #(
    .NumTcm  (NumTcm),
    .RdSlots (RdSlots),
    .WrSlots (WrSlots),
    .SlotIdxW(SlotIdxW)
) u_slv_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .tcm_req  (tcm_req),
    .rd_rsp   (rd_rsp),
    .wr_rsp   (wr_rsp),
    .rsp_slot (rsp_slot),
    .r_head_q (r_head_q),
    .r_count_q(r_count_q),
    .r_done_q (r_done_q),
    .b_head_q (b_head_q),
    .b_count_q(b_count_q),
    .b_done_q (b_done_q)
);
