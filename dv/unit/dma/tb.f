-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
rtl/dma/hal_dma_rd.sv
rtl/dma/hal_dma_wr.sv
rtl/dma/hal_dma.sv
rtl/dma/hal_be_dispatch.sv
rtl/dma/hal_be_port.sv
dv/unit/dma/tb_hal_dma.sv
dv/unit/dma/tb_hal_be_port.sv
