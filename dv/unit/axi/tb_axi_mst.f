-F ../../../rtl/pkg.f
-F ../../../rtl/bus.f
-F checkers.f
tb_axi_mst.sv
