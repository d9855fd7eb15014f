+incdir+rtl/common
rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/arb/arb.f
dv/mutants/tests/tb_arb_pick_hold.sv
