// Binds the bank conflict and wait counts into nd_dtcm, counting while a program runs.
bind nd_dtcm tb_bank_monitor u_bank_monitor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .count_i     (tb_top.running),
    .load_i      (ld_req_i),
    .load_bank_i (ld_bank_i),
    .load_row_i  (ld_row_i),
    .dma_req_i   (dma_req_i),
    .dma_block_i (dma_block_i),
    .dma_we_i    (dma_we_i),
    .dma_dword_i (dma_dword_i),
    .dma_gnt_i   (dma_gnt_o),
    .debug_i     (dbg_ready),
    .debug_bank_i(dbg_bank),
    .debug_gnt_i (dbg_gnt_o),
    .store_i     (sb_req_i),
    .store_bank_i(sb_bank_i),
    .scrub_i     (sc_req),
    .scrub_bank_i(sc_bank),
    .scrub_gnt_i (sc_gnt)
);
