aslot/nd_aslot_pkg.sv
aslot/nd_alu.sv
aslot/nd_shifter.sv
aslot/nd_mac_lane.sv
aslot/nd_sat.sv
aslot/nd_round_shift.sv
aslot/nd_satround.sv
aslot/nd_fma_class.sv
aslot/nd_fma_mul.sv
aslot/nd_fma_align.sv
aslot/nd_fma_lzc.sv
aslot/nd_fma_adder.sv
aslot/nd_fma_add.sv
aslot/nd_fma_round.sv
aslot/nd_fma.sv
aslot/nd_aslot.sv
