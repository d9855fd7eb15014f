rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/macros.f
rtl/admin/hal_admin_mbx.sv
rtl/admin/hal_admin_move.sv
dv/mutants/tests/tb_admin_access_handshake.sv
