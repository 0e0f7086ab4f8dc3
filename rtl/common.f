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
