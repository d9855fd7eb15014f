-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/dma/dma.f
dv/unit/dma/tb_hal_dma.sv
dv/unit/dma/tb_hal_be_port.sv
