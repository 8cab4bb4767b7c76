../../../rtl/commit/nd_commit_checker.sv
../../../rtl/commit/nd_commit_bind.sv
../../../rtl/irq/nd_irq_trap_checker.sv
../../../rtl/irq/nd_irq_trap_bind.sv
