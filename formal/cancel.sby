[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
bmc: abc dc2; bmc3
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS --top sal_cancel_formal -f files.f
prep -top sal_cancel_formal
tcl sal_post_init.tcl clk rst_n idle 300

[files]
sal_post_init.tcl
../rtl/common/sal_pkg.sv
../rtl/common/sal_reg.sv
../rtl/common/sal_reg_nr.sv
sal_ram_1p_formal.sv
../rtl/common/sal_fifo.sv
../rtl/common/sal_fifo_stale.sv
../rtl/receiver/sal_tracker_pkg.sv
../rtl/receiver/sal_tracker.sv
../rtl/receiver/sal_tracker_issue.sv
../rtl/receiver/sal_tracker_classify.sv
../rtl/receiver/sal_tracker_decide.sv
../rtl/receiver/sal_tracker_pipe.sv
../rtl/receiver/sal_tracker_groups.sv
../rtl/receiver/sal_tracker_range.sv
../rtl/receiver/sal_tracker_place.sv
../rtl/receiver/sal_tracker_ack.sv
sal_cancel_formal.sv

[file files.f]
sal_pkg.sv
sal_reg.sv
sal_reg_nr.sv
sal_ram_1p_formal.sv
sal_fifo.sv
sal_fifo_stale.sv
sal_tracker_pkg.sv
sal_tracker.sv
sal_tracker_issue.sv
sal_tracker_classify.sv
sal_tracker_decide.sv
sal_tracker_pipe.sv
sal_tracker_groups.sv
sal_tracker_range.sv
sal_tracker_place.sv
sal_tracker_ack.sv
sal_cancel_formal.sv
