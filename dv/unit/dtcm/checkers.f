../../../rtl/lsu/nd_mem_checker.sv
../../../rtl/lsu/nd_mem_bind.sv
