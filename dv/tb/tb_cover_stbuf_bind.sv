// Binds the three-store cover points into nd_stbuf.
bind nd_stbuf tb_cover_stbuf u_cover_stbuf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ins_i      (ins_i),
    .ins_dword_i(ins_dword_i),
    .ins_strb_i (ins_strb_i)
);
