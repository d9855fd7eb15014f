rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/admin/admin.f
dv/unit/admin/admin_tb_pkg.sv
dv/unit/admin/tb_hal_features.sv
dv/unit/admin/tb_hal_power.sv
dv/unit/admin/tb_hal_admin.sv
dv/unit/admin/tb_hal_admin_mbx.sv
