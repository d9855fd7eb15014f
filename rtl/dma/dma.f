rtl/dma/hal_dma_rd.sv
rtl/dma/hal_dma_wr.sv
rtl/dma/hal_dma.sv
rtl/dma/hal_be_merge.sv
rtl/dma/hal_be_read_limit.sv
rtl/dma/hal_be_abort.sv
rtl/dma/hal_be_dispatch.sv
rtl/dma/hal_fdp_xlate.sv
rtl/dma/hal_be_port.sv
