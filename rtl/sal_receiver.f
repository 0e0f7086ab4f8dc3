rtl/common/sal_pkg.sv
rtl/common/sal_reg.sv
rtl/common/sal_reg_nr.sv
rtl/common/sal_reset_sync.sv
rtl/common/sal_ram_1p.sv
rtl/common/sal_ram_2p.sv
rtl/common/sal_fifo.sv
rtl/common/sal_fifo_stale.sv
rtl/common/sal_skid.sv
rtl/common/sal_timebase.sv
rtl/common/sal_held.sv
rtl/shared/sal_regs.sv
rtl/shared/sal_dma_place.sv
rtl/shared/sal_dma_read_tags.sv
rtl/shared/sal_slot_alloc.sv
rtl/shared/sal_slot_map.sv
rtl/shared/sal_dma_read_alloc.sv
rtl/shared/sal_dma_read.sv
rtl/shared/sal_dma_release.sv
rtl/shared/sal_dma_wdata.sv
rtl/shared/sal_frame_rx.sv
rtl/shared/sal_frame_rx_check.sv
rtl/shared/sal_frame_tx.sv
rtl/shared/sal_host_dma.sv
rtl/shared/sal_pacer.sv
rtl/receiver/sal_tracker_pkg.sv
rtl/receiver/sal_aggr.sv
rtl/receiver/sal_aggr_address.sv
rtl/receiver/sal_aggr_min.sv
rtl/receiver/sal_aggr_table.sv
rtl/receiver/sal_receiver_top.sv
rtl/receiver/sal_tracker.sv
rtl/receiver/sal_tracker_ack.sv
rtl/receiver/sal_tracker_groups.sv
rtl/receiver/sal_tracker_issue.sv
rtl/receiver/sal_tracker_classify.sv
rtl/receiver/sal_tracker_decide.sv
rtl/receiver/sal_tracker_pipe.sv
rtl/receiver/sal_tracker_place.sv
rtl/receiver/sal_tracker_range.sv
rtl/receiver/sal_wheel.sv
