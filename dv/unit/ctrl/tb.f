-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/ctrl/ctrl.f
dv/unit/ctrl/tb_hal_ctrl.sv
