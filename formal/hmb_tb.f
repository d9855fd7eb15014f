-f rtl/common.f
rtl/pkg/hal_pkg.sv
rtl/hmb/hal_hmb_pkg.sv
rtl/hmb/hal_hmb_table.sv
rtl/hmb/hal_hmb_xlate.sv
formal/hmb_xlate_formal.sv
formal/tb_hmb_xlate_formal.sv
