+incdir+rtl/common
rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/macros.f
-f rtl/cq/cq.f
dv/unit/cq/tb_hal_cq.sv
dv/unit/cq/tb_hal_msix.sv
