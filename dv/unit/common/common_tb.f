-f rtl/common.f
-f rtl/macros.f
dv/unit/common/fifo_harness.sv
dv/unit/common/ram_1p_harness.sv
dv/unit/common/ram_1r1w_harness.sv
dv/unit/common/arb_harness.sv
dv/unit/common/tb_hal_fifo.sv
dv/unit/common/tb_hal_ram.sv
dv/unit/common/tb_hal_rr_arb.sv
