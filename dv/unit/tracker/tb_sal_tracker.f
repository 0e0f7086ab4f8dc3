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
rtl/receiver/sal_tracker_pkg.sv
rtl/receiver/sal_tracker_groups.sv
rtl/receiver/sal_tracker_range.sv
rtl/receiver/sal_tracker_place.sv
rtl/receiver/sal_tracker_ack.sv
rtl/receiver/sal_tracker_issue.sv
rtl/receiver/sal_tracker_classify.sv
rtl/receiver/sal_tracker_decide.sv
rtl/receiver/sal_tracker_pipe.sv
rtl/receiver/sal_tracker.sv
dv/checkers/sal_fifo_checker.sv
dv/checkers/sal_fifo_stale_checker.sv
dv/checkers/sal_skid_checker.sv
dv/checkers/sal_ram_1p_checker.sv
dv/checkers/sal_ram_2p_checker.sv
dv/checkers/sal_held_checker.sv
dv/checkers/sal_timebase_checker.sv
dv/checkers/sal_reset_sync_checker.sv
dv/checkers/sal_common_bind.sv
dv/checkers/sal_tracker_checker.sv
dv/checkers/sal_tracker_bind.sv
dv/checkers/sal_tracker_cover.sv
dv/checkers/sal_tracker_cover_bind.sv
dv/unit/tracker/tb_sal_tracker.sv
