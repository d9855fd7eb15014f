[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top be_merge_formal -G TAG_BITS=3 -G OFFSET_BITS=4 hal_be_merge.sv be_merge_formal.sv
prep -top be_merge_formal

[files]
rtl/common/hal_assert.svh
rtl/dma/hal_be_merge.sv
formal/be_merge_formal.sv
