rtl/fdp/hal_fdp.sv
