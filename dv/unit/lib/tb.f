-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
tb_lib_secded.sv
tb_lib.sv
