[tasks]
cumack
holds
cover

[options]
cumack: mode prove
cumack: depth 3
holds: mode bmc
holds: depth 16
cover: mode cover
cover: depth 14

[engines]
cumack: smtbmc yices
holds: abc dc2; bmc3
cover: smtbmc yices

[script]
cumack: read_slang -U SYNTHESIS --top sal_release_formal -G CHECK_HOLDS=0 -f files.f
holds: read_slang -U SYNTHESIS --top sal_release_formal -G CHECK_CUMACK=0 -f files.f
cover: read_slang -U SYNTHESIS --top sal_release_formal -G CHECK_CUMACK=0 -G CHECK_HOLDS=0 -f files.f
prep -top sal_release_formal
tcl sal_post_init.tcl clk rst_n idle 160

[files]
sal_post_init.tcl
../rtl/common/sal_pkg.sv
../rtl/common/sal_reg.sv
../rtl/common/sal_reg_nr.sv
cumack: ../rtl/common/sal_ram_1p.sv
~cumack: sal_ram_1p_formal.sv
../rtl/common/sal_fifo.sv
../rtl/common/sal_held.sv
../rtl/source/sal_repair_classify.sv
../rtl/source/sal_repair_search.sv
../rtl/source/sal_repair.sv
../rtl/source/sal_repair_ctl.sv
../rtl/source/sal_repair_tail.sv
../rtl/source/sal_repair_release.sv
sal_release_formal.sv

[file files.f]
sal_pkg.sv
sal_reg.sv
sal_reg_nr.sv
cumack: sal_ram_1p.sv
~cumack: sal_ram_1p_formal.sv
sal_fifo.sv
sal_held.sv
sal_repair_classify.sv
sal_repair_search.sv
sal_repair.sv
sal_repair_ctl.sv
sal_repair_tail.sv
sal_repair_release.sv
sal_release_formal.sv
