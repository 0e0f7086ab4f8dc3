+incdir+dv/tb
rtl/common/sal_pkg.sv
dv/tb/sal_tb_pkg.sv
dv/gls/sal_gls_reset_tb.sv
