-F ../../../rtl/pkg.f
-F ../../../rtl/aslot.f
-F checkers.f
tb_aslot.sv
