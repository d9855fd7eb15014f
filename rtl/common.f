+incdir+rtl/common
rtl/common/hal_rst_sync.sv
rtl/common/hal_ram_1p.sv
rtl/common/hal_ram_1r1w.sv
rtl/common/hal_fifo.sv
rtl/common/hal_rr_arb.sv
rtl/common/hal_rr_arb_staged.sv
