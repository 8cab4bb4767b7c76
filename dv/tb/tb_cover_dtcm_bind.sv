// Binds the bank conflict cover points into nd_dtcm.
bind nd_dtcm tb_cover_dtcm u_cover_dtcm (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_i      (ld_req_i),
    .load_bank_i (ld_bank_i),
    .load_row_i  (ld_row_i),
    .dma_i       (dma_ready),
    .dma_bank_i  (dma_bank),
    .debug_i     (dbg_ready),
    .debug_bank_i(dbg_bank),
    .store_i     (sb_req_i),
    .store_bank_i(sb_bank_i),
    .scrub_i     (sc_req),
    .scrub_bank_i(sc_bank)
);
