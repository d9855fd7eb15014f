-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
rtl/dma/hal_dma_wr.sv
dv/mutants/tests/tb_dma_wr_order.sv
