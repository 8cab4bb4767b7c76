tb_cover_top.sv
tb_cover_top_bind.sv
tb_cover_commit.sv
tb_cover_commit_bind.sv
tb_cover_fma.sv
tb_cover_fma_bind.sv
tb_cover_dtcm.sv
tb_cover_dtcm_bind.sv
tb_cover_gen.sv
tb_cover_gen_bind.sv
tb_cover_stbuf.sv
tb_cover_stbuf_bind.sv
