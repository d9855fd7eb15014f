rtl/pkg/hal_pkg.sv
dv/unit/regs/tb_hal_regs.sv
dv/unit/regs/hal_regs_dpi.c
