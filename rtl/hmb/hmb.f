rtl/hmb/hal_hmb_pkg.sv
rtl/hmb/hal_hmb_regs.sv
rtl/hmb/hal_hmb_table.sv
rtl/hmb/hal_hmb_xlate.sv
rtl/hmb/hal_hmb_set.sv
rtl/hmb/hal_hmb_issue.sv
rtl/hmb/hal_hmb_return.sv
rtl/hmb/hal_hmb.sv
