-F ../../../rtl/pkg.f
../../../rtl/issue/nd_core_pkg.sv
-F ../../../rtl/debug.f
../../../rtl/debug/nd_debug_checker.sv
../../../rtl/debug/nd_debug_bind.sv
tb_debug_pkg.sv
tb_debug_tcm.sv
tb_debug_core.sv
tb_debug.sv
