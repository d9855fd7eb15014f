[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top fifo_formal -G DEPTH=3 -G WIDTH=4 hal_ram_1r1w.sv hal_fifo.sv fifo_formal.sv
prep -top fifo_formal

[files]
rtl/common/hal_assert.svh
rtl/common/hal_ram_1r1w.sv
rtl/common/hal_fifo.sv
formal/fifo_formal.sv
