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
rtl/source/sal_repair_classify.sv
rtl/source/sal_repair_search.sv
rtl/source/sal_repair.sv
rtl/source/sal_repair_ctl.sv
rtl/source/sal_repair_release.sv
rtl/source/sal_repair_tail.sv
rtl/source/sal_sched.sv
rtl/source/sal_source_top.sv
