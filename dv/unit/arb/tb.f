+incdir+rtl/common
rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/arb/arb.f
dv/unit/arb/tb_hal_arb.sv
dv/unit/arb/tb_hal_sq_fetch.sv
