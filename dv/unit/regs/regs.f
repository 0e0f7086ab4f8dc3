rtl/common/sal_pkg.sv
rtl/common/sal_reg.sv
rtl/common/sal_reg_nr.sv
rtl/shared/sal_regs.sv
dv/checkers/sal_regs_checker.sv
dv/checkers/sal_regs_bind.sv
dv/checkers/sal_regs_cover.sv
dv/checkers/sal_regs_cover_bind.sv
dv/unit/regs/tb_sal_regs.sv
dv/unit/regs/tb_sal_regs_top.sv
dv/unit/regs/sal_regs_dpi.c
