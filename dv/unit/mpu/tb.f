-F ../../../rtl/pkg.f
-F ../../../rtl/mpu.f
../../../rtl/mpu/nd_mpu_checker.sv
../../../rtl/mpu/nd_mpu_bind.sv
tb_mpu.sv
