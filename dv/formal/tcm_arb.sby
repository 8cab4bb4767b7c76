[tasks]
dtcm_prove dtcm prove
itcm_prove itcm prove
dtcm_cover dtcm cover
itcm_cover itcm cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
dtcm: read_slang --top tb_dtcm_arb nd_pkg.sv nd_secded_pkg.sv nd_lsu_pkg.sv nd_secded_enc.sv nd_secded_dec.sv nd_ram_sp_free.sv nd_dtcm_bank.sv nd_scrub.sv nd_dtcm_rsp.sv nd_dtcm.sv tb_dtcm_arb.sv
dtcm: prep -top tb_dtcm_arb
itcm: read_slang --top tb_itcm_arb nd_pkg.sv nd_secded_pkg.sv nd_tcm_if.sv nd_secded_enc.sv nd_secded_dec.sv nd_ram_sp_free.sv nd_itcm.sv tb_itcm_arb.sv
itcm: prep -top tb_itcm_arb

[files]
../../rtl/pkg/nd_pkg.sv
../../rtl/pkg/nd_tcm_if.sv
../../rtl/lib/nd_secded_pkg.sv
../../rtl/lib/nd_secded_enc.sv
../../rtl/lib/nd_secded_dec.sv
../../rtl/lsu/nd_lsu_pkg.sv
../../rtl/lsu/nd_dtcm_bank.sv
../../rtl/lsu/nd_scrub.sv
../../rtl/lsu/nd_dtcm_rsp.sv
../../rtl/lsu/nd_dtcm.sv
../../rtl/fetch/nd_itcm.sv
nd_ram_sp_free.sv
tb_dtcm_arb.sv
tb_itcm_arb.sv
