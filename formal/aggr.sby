[tasks]
minimum
union
cover

[options]
minimum: mode bmc
minimum: depth 12
union: mode bmc
union: depth 18
cover: mode cover
cover: depth 10

[engines]
minimum: abc scorr; dc2; bmc3
union: smtbmc --nopresat yices
cover: smtbmc yices

[script]
minimum: read_slang -U SYNTHESIS --top sal_aggr_formal -G CHECK_UNION=0 -G LIVE_CHILDREN=2 -G CHILD_NACKS=0 -f files.f
union: read_slang -U SYNTHESIS --top sal_aggr_formal -G CHECK_MINIMUM=0 -f files.f
cover: read_slang -U SYNTHESIS --top sal_aggr_formal -G CHECK_MINIMUM=0 -G CHECK_UNION=0 -f files.f
prep -top sal_aggr_formal
tcl sal_post_init.tcl clk rst_n idle 160

[files]
sal_post_init.tcl
../rtl/common/sal_pkg.sv
../rtl/common/sal_reg.sv
../rtl/common/sal_reg_nr.sv
sal_ram_1p_formal.sv
../rtl/common/sal_fifo.sv
../rtl/common/sal_held.sv
../rtl/receiver/sal_aggr_address.sv
../rtl/receiver/sal_aggr_min.sv
../rtl/receiver/sal_aggr_table.sv
../rtl/receiver/sal_aggr.sv
sal_aggr_formal.sv

[file files.f]
sal_pkg.sv
sal_reg.sv
sal_reg_nr.sv
sal_ram_1p_formal.sv
sal_fifo.sv
sal_held.sv
sal_aggr_address.sv
sal_aggr_min.sv
sal_aggr_table.sv
sal_aggr.sv
sal_aggr_formal.sv
