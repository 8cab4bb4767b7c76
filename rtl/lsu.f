lsu/nd_lsu_pkg.sv
lsu/nd_agu.sv
lsu/nd_lsu_gen_decode.sv
lsu/nd_lsu_gen_ops.sv
lsu/nd_ptrfile.sv
lsu/nd_lsu.sv
lsu/nd_stbuf.sv
lsu/nd_dtcm_bank.sv
lsu/nd_scrub.sv
lsu/nd_dtcm_rsp.sv
lsu/nd_dtcm.sv
lsu/nd_mem.sv
