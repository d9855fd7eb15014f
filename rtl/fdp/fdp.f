rtl/fdp/hal_fdp_regs.sv
rtl/fdp/hal_fdp_status.sv
rtl/fdp/hal_fdp_events.sv
rtl/fdp/hal_fdp_source.sv
rtl/fdp/hal_fdp.sv
