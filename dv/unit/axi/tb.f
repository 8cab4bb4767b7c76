-F ../../../rtl/pkg.f
-F ../../../rtl/bus.f
-F checkers.f
tb_axi_pkg.sv
tb_axi_tcm.sv
tb_axi.sv
