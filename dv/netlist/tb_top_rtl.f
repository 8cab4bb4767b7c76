-F ../../rtl/nd_top.f
+incdir+../model
../tb/tb_pkg.sv
../bfm/nd_axi_dma_bfm.sv
tb_top_netlist.sv
