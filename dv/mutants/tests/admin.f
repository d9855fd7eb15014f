rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/admin/admin.f
dv/mutants/tests/tb_admin_first_access.sv
