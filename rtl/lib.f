lib/nd_ram_sp.sv
lib/nd_secded_enc.sv
lib/nd_secded_dec.sv
lib/nd_sync.sv
lib/nd_clock_gate.sv
lib/nd_tmr_reg.sv
