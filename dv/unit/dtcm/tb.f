-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
-F ../../../rtl/mpu.f
-F ../../../rtl/lsu.f
-F checkers.f
tb_dtcm.sv
