-F ../../rtl/pkg.f
+incdir+../model
../tb/tb_pkg.sv
../bfm/nd_axi_dma_bfm.sv
../../rtl/lib/nd_ram_sp.sv
nd_ram_macro_model.sv
tb_top_netlist.sv
