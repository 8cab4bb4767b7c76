../../rtl/aslot/nd_aslot_checker.sv
../../rtl/aslot/nd_aslot_bind.sv
../../rtl/aslot/nd_fma_checker.sv
../../rtl/aslot/nd_fma_bind.sv
../../rtl/bus/nd_axi_checker.sv
../../rtl/bus/nd_axi_bind.sv
../../rtl/bus/nd_axi_fifo_checker.sv
../../rtl/bus/nd_axi_slv_checker.sv
../../rtl/commit/nd_commit_checker.sv
../../rtl/commit/nd_commit_bind.sv
../../rtl/debug/nd_debug_checker.sv
../../rtl/debug/nd_debug_bind.sv
../../rtl/fetch/nd_fetch_checker.sv
../../rtl/fetch/nd_fetch_bind.sv
../../rtl/irq/nd_irq_checker.sv
../../rtl/irq/nd_irq_bind.sv
../../rtl/irq/nd_irq_trap_checker.sv
../../rtl/irq/nd_irq_trap_bind.sv
../../rtl/issue/nd_core_checker.sv
../../rtl/issue/nd_core_bind.sv
../../rtl/issue/nd_operands_checker.sv
../../rtl/issue/nd_operands_bind.sv
../../rtl/issue/nd_replay_checker.sv
../../rtl/issue/nd_replay_bind.sv
../../rtl/issue/nd_bypass_checker.sv
../../rtl/issue/nd_bypass_bind.sv
../../rtl/lsu/nd_mem_checker.sv
../../rtl/lsu/nd_mem_bind.sv
../../rtl/mpu/nd_mpu_checker.sv
../../rtl/mpu/nd_mpu_bind.sv
../../rtl/mpu/nd_mpu_lsu_checker.sv
../../rtl/mpu/nd_mpu_lsu_bind.sv
../../rtl/vote/nd_vote_checker.sv
../../rtl/vote/nd_vote_bind.sv
../../rtl/commit/nd_retire_checker.sv
../../rtl/commit/nd_retire_bind.sv
../../rtl/commit/nd_read_checker.sv
../../rtl/commit/nd_read_bind.sv
../../rtl/vote/nd_vote_exit_checker.sv
../../rtl/vote/nd_vote_exit_bind.sv
