-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/pi/pi.f
+incdir+dv/unit/pi
dv/unit/pi/tb_hal_pi.sv
