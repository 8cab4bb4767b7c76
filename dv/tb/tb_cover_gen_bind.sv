// Binds the generator vote cover points into nd_vote.
bind nd_vote tb_cover_gen u_cover_gen (
    .clk_i   (clk_i),
    .rst_ni  (core_rst_ni),
    .start_i (u_seq.start_i),
    .pairs_i (u_seq.pairs_i),
    .gen_i   (u_gen.gen_i),
    .vote_i  (u_gen.vote_o),
    .record_i(u_gen.record_o)
);
