-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
-F ../../../rtl/mpu.f
-F ../../../rtl/lsu.f
../../tb/tb_bank_monitor.sv
tb_banks.sv
