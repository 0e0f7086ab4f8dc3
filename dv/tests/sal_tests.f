-Wno-MODDUP
+incdir+dv/tb
+incdir+dv/tests
-f rtl/sal_source.f
-f rtl/sal_receiver.f
dv/checkers/sal_activity_pkg.sv
dv/checkers/sal_activity.c
dv/checkers/sal_cycle_activity.sv
dv/checkers/sal_dma_checker.sv
dv/checkers/sal_dma_place_checker.sv
dv/checkers/sal_dma_read_checker.sv
dv/checkers/sal_fifo_checker.sv
dv/checkers/sal_fifo_stale_checker.sv
dv/checkers/sal_frame_rx_checker.sv
dv/checkers/sal_frame_tx_checker.sv
dv/checkers/sal_held_checker.sv
dv/checkers/sal_ram_1p_checker.sv
dv/checkers/sal_ram_2p_checker.sv
dv/checkers/sal_ram_activity.sv
dv/checkers/sal_reg_activity.sv
dv/checkers/sal_repair_checker.sv
dv/checkers/sal_reset_sync_checker.sv
dv/checkers/sal_sched_checker.sv
dv/checkers/sal_skid_checker.sv
dv/checkers/sal_slot_alloc_checker.sv
dv/checkers/sal_timebase_checker.sv
dv/checkers/sal_tracker_checker.sv
dv/checkers/sal_wheel_checker.sv
dv/checkers/sal_aggr_checker.sv
dv/checkers/sal_regs_checker.sv
dv/checkers/sal_activity_bind.sv
dv/checkers/sal_common_bind.sv
dv/checkers/sal_dma_bind.sv
dv/checkers/sal_frame_bind.sv
dv/checkers/sal_repair_bind.sv
dv/checkers/sal_sched_bind.sv
dv/checkers/sal_tracker_bind.sv
dv/checkers/sal_wheel_bind.sv
dv/checkers/sal_aggr_bind.sv
dv/checkers/sal_regs_bind.sv
dv/checkers/sal_aggr_cover.sv
dv/checkers/sal_dma_cover.sv
dv/checkers/sal_frame_rx_cover.sv
dv/checkers/sal_frame_tx_cover.sv
dv/checkers/sal_regs_cover.sv
dv/checkers/sal_repair_cover.sv
dv/checkers/sal_sched_cover.sv
dv/checkers/sal_tracker_cover.sv
dv/checkers/sal_wheel_cover.sv
dv/checkers/sal_aggr_cover_bind.sv
dv/checkers/sal_dma_cover_bind.sv
dv/checkers/sal_frame_cover_bind.sv
dv/checkers/sal_regs_cover_bind.sv
dv/checkers/sal_repair_cover_bind.sv
dv/checkers/sal_sched_cover_bind.sv
dv/checkers/sal_tracker_cover_bind.sv
dv/checkers/sal_wheel_cover_bind.sv
dv/tb/sal_tb_pkg.sv
dv/tb/sal_tb_apb_if.sv
dv/tb/sal_tb_apb.sv
dv/tb/sal_tb_software.sv
dv/tb/sal_tb_mac.sv
dv/tb/sal_tb_mem.sv
dv/tb/sal_tb_env.sv
dv/tb/sal_tb_top.sv
dv/tb/sal_tb_regs_dpi.c
dv/tb/sal_tb_coverage_dpi.c
