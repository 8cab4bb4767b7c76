-F ../../../rtl/pkg.f
../../../rtl/aslot/nd_fma_class.sv
../../../rtl/aslot/nd_fma_mul.sv
../../../rtl/aslot/nd_fma_align.sv
../../../rtl/aslot/nd_fma_lzc.sv
../../../rtl/aslot/nd_fma_adder.sv
../../../rtl/aslot/nd_fma_add.sv
../../../rtl/aslot/nd_fma_round.sv
../../../rtl/aslot/nd_fma.sv
../../../rtl/aslot/nd_fma_checker.sv
../../../rtl/aslot/nd_fma_bind.sv
tb_fma.sv
