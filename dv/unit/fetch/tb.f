-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
-F ../../../rtl/mpu.f
-F ../../../rtl/fetch.f
-F checkers.f
tb_fetch.sv
