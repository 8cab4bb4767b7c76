+incdir+../model
tb_pkg.sv
../bfm/nd_axi_dma_bfm.sv
../bfm/nd_axi_mem_bfm.sv
../bfm/nd_apb_bfm.sv
../bfm/nd_irq_bfm.sv
tb_commit_monitor.sv
tb_watchdog.sv
tb_fault.sv
tb_ecc.sv
tb_loader.sv
tb_debug.sv
tb_top.sv
tb_fault_inject.sv
tb_selftest.sv
tb_stream.sv
tb_bank_monitor.sv
tb_bank_monitor_bind.sv
tb_ext_hold.sv
tb_replay_watch.sv
tb_apb_match.sv
tb_tmr_upset.sv
tb_irq_check.sv
tb_meet_dma.sv
tb_meet_soft.sv
tb_dma_hole.sv
tb_reset.sv
tb_halt_ext.sv
