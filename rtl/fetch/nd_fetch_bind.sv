// Binds the fetch checker into every nd_fetch instance.
bind nd_fetch nd_fetch_checker u_fetch_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_rst_ni  (core_rst_ni),
    .itcm_req     (itcm_req),
    .valid        (fetch.valid),
    .ready        (fetch.ready),
    .run          (fetch.run),
    .redirect     (fetch.redirect),
    .pc           (fetch.pc),
    .nsyl         (fetch.nsyl),
    .syl          (fetch.syl),
    .fetch_fault  (fetch.fetch_fault),
    .dma_req      (dma.req),
    .dma_gnt      (dma.gnt),
    .dma_rsp_valid(dma.rsp_valid),
    .count        (count_q),
    .f2_valid     (f2_valid_q),
    .waiting      (out_count_q)
);
