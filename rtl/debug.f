debug/nd_debug_tcm.sv
debug/nd_debug.sv
