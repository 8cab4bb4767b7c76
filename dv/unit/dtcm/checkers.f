../../../rtl/lsu/nd_mem_checker.sv
../../../rtl/lsu/nd_mem_bind.sv
../../../rtl/mpu/nd_mpu_lsu_checker.sv
../../../rtl/mpu/nd_mpu_lsu_bind.sv
