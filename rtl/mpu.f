mpu/nd_mpu_pkg.sv
mpu/nd_mpu_check.sv
mpu/nd_mpu.sv
