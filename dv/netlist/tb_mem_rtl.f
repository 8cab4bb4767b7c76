-F ../../rtl/pkg.f
-F ../../rtl/lib.f
-F ../../rtl/mpu.f
-F ../../rtl/lsu.f
tb_mem_netlist.sv
