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
rtl/shared/sal_pacer.sv
rtl/shared/sal_frame_tx.sv
rtl/shared/sal_slot_alloc.sv
rtl/shared/sal_slot_map.sv
rtl/shared/sal_frame_rx_check.sv
rtl/shared/sal_frame_rx.sv
dv/checkers/sal_fifo_checker.sv
dv/checkers/sal_skid_checker.sv
dv/checkers/sal_ram_1p_checker.sv
dv/checkers/sal_ram_2p_checker.sv
dv/checkers/sal_held_checker.sv
dv/checkers/sal_timebase_checker.sv
dv/checkers/sal_reset_sync_checker.sv
dv/checkers/sal_slot_alloc_checker.sv
dv/checkers/sal_common_bind.sv
dv/checkers/sal_frame_tx_checker.sv
dv/checkers/sal_frame_rx_checker.sv
dv/checkers/sal_frame_bind.sv
dv/checkers/sal_frame_rx_cover.sv
dv/checkers/sal_frame_tx_cover.sv
dv/checkers/sal_frame_cover_bind.sv
dv/unit/frame/tb_frame_pkg.sv
dv/unit/frame/tb_frame_tx.sv
dv/unit/frame/tb_frame_rx.sv
dv/unit/frame/tb_frame_loop.sv
dv/unit/frame/tb_frame.sv
