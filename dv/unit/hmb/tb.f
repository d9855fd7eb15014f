-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/hmb/hmb.f
+incdir+dv/unit/hmb
dv/unit/hmb/tb_hal_hmb.sv
