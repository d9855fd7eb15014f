+incdir+rtl/common
rtl/pkg/hal_pkg.sv
-f rtl/common.f
rtl/hal_top.sv
