-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
-F ../../../rtl/irq.f
-F ../../../rtl/mpu.f
-F ../../../rtl/aslot.f
-F ../../../rtl/vote.f
-F ../../../rtl/commit.f
-F ../../../rtl/issue.f
-F ../../../rtl/lsu.f
tb_miter.sv
tb_miter_checker.sv
tb_miter_sim.sv
