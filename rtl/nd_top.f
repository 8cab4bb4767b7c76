-F pkg.f
-F lib.f
-F irq.f
-F mpu.f
-F fetch.f
-F aslot.f
-F vote.f
-F commit.f
-F issue.f
-F lsu.f
-F bus.f
-F debug.f
top/nd_top.sv
