../../../rtl/issue/nd_core_checker.sv
../../../rtl/issue/nd_core_bind.sv
../../../rtl/irq/nd_irq_checker.sv
../../../rtl/irq/nd_irq_bind.sv
../../../rtl/mpu/nd_mpu_checker.sv
../../../rtl/mpu/nd_mpu_bind.sv
../../../rtl/issue/nd_operands_checker.sv
../../../rtl/issue/nd_operands_bind.sv
../../../rtl/issue/nd_replay_checker.sv
../../../rtl/issue/nd_replay_bind.sv
