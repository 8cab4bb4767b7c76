-F ../../../rtl/pkg.f
-F ../../../rtl/debug.f
../../../rtl/debug/nd_debug_checker.sv
../../../rtl/debug/nd_debug_bind.sv
../../../rtl/debug/nd_tcm_mux_checker.sv
../../../rtl/debug/nd_tcm_mux_bind.sv
tb_debug_pkg.sv
tb_debug_tcm.sv
tb_debug_host.sv
tb_debug_core.sv
tb_debug.sv
