-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/prp_sgl/prp_sgl.f
dv/unit/prp_sgl/tb_prp_sgl_pkg.sv
dv/unit/prp_sgl/tb_dma_read.sv
dv/unit/prp_sgl/tb_dma_write.sv
dv/unit/prp_sgl/tb_hal_prp_sgl.sv
