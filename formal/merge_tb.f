-f rtl/common.f
rtl/dma/hal_be_merge.sv
formal/be_merge_formal.sv
formal/tb_merge_formal.sv
