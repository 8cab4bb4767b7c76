debug/nd_debug_tcm.sv
debug/nd_debug.sv
debug/nd_tcm_mux.sv
