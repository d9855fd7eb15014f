[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS --top fifo_ram_formal -G DEPTH=65 -G WIDTH=64 ram_1r1w_abstract.sv hal_fifo.sv fifo_ram_formal.sv
prep -top fifo_ram_formal

[files]
rtl/common/hal_assert.svh
formal/ram_1r1w_abstract.sv
rtl/common/hal_fifo.sv
formal/fifo_ram_formal.sv
