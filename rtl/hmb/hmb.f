rtl/hmb/hal_hmb.sv
