-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
../../../rtl/issue/nd_regfile.sv
tb_core_regfile.sv
