-F ../../../rtl/pkg.f
-F ../../../rtl/lib.f
../../../rtl/irq/nd_irq_pkg.sv
../../../rtl/mpu/nd_mpu_pkg.sv
-F ../../../rtl/vote.f
-F ../../../rtl/commit.f
-F checkers.f
-F ../vote/checkers.f
tb_commit_model_pkg.sv
tb_commit.sv
