../../../rtl/aslot/nd_aslot_checker.sv
../../../rtl/aslot/nd_aslot_bind.sv
../../../rtl/aslot/nd_fma_checker.sv
../../../rtl/aslot/nd_fma_bind.sv
