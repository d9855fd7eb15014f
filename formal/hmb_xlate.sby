[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hmb_xlate_formal -G DESCS=4 hal_pkg.sv hal_hmb_pkg.sv hal_hmb_table.sv hal_hmb_xlate.sv hmb_xlate_formal.sv
prep -top hmb_xlate_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/common/hal_assert.svh
rtl/hmb/hal_hmb_pkg.sv
rtl/hmb/hal_hmb_table.sv
rtl/hmb/hal_hmb_xlate.sv
formal/hmb_xlate_formal.sv
