../../../rtl/aslot/nd_aslot_checker.sv
../../../rtl/aslot/nd_aslot_bind.sv
