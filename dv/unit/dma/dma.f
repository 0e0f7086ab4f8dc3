rtl/common/sal_pkg.sv
rtl/common/sal_reg.sv
rtl/common/sal_reg_nr.sv
rtl/common/sal_reset_sync.sv
rtl/common/sal_ram_1p.sv
rtl/common/sal_ram_2p.sv
rtl/common/sal_fifo.sv
rtl/common/sal_skid.sv
rtl/common/sal_timebase.sv
rtl/common/sal_held.sv
rtl/shared/sal_dma_read_tags.sv
rtl/shared/sal_slot_alloc.sv
rtl/shared/sal_slot_map.sv
rtl/shared/sal_dma_read_alloc.sv
rtl/shared/sal_dma_read.sv
rtl/shared/sal_dma_release.sv
rtl/shared/sal_dma_wdata.sv
rtl/shared/sal_dma_place.sv
rtl/shared/sal_host_dma.sv
dv/checkers/sal_fifo_checker.sv
dv/checkers/sal_skid_checker.sv
dv/checkers/sal_ram_1p_checker.sv
dv/checkers/sal_ram_2p_checker.sv
dv/checkers/sal_held_checker.sv
dv/checkers/sal_timebase_checker.sv
dv/checkers/sal_reset_sync_checker.sv
dv/checkers/sal_slot_alloc_checker.sv
dv/checkers/sal_common_bind.sv
dv/checkers/sal_dma_checker.sv
dv/checkers/sal_dma_read_checker.sv
dv/checkers/sal_dma_place_checker.sv
dv/checkers/sal_dma_bind.sv
dv/checkers/sal_dma_cover.sv
dv/checkers/sal_dma_cover_bind.sv
dv/unit/dma/tb_dma_axi_mem.sv
dv/unit/dma/tb_sal_dma_source.sv
dv/unit/dma/tb_sal_dma_receiver.sv
dv/unit/dma/tb_dma.sv
