rtl/dma/hal_dma_rd.sv
rtl/dma/hal_dma_wr.sv
rtl/dma/hal_dma.sv
rtl/dma/hal_be_dispatch.sv
rtl/dma/hal_be_port.sv
