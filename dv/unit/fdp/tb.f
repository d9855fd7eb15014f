-f rtl/common.f
rtl/pkg/hal_pkg.sv
-f rtl/fdp/fdp.f
dv/unit/fdp/fdp_model_pkg.sv
dv/unit/fdp/tb_hal_fdp.sv
