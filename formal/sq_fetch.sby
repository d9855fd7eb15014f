[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top sq_fetch_formal hal_pkg.sv ram_1r1w_abstract.sv hal_fifo.sv hal_rr_arb.sv hal_arb_rotate.sv hal_sq_fetch_issue.sv hal_sq_fetch.sv sq_fetch_formal.sv
prep -top sq_fetch_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/common/hal_assert.svh
formal/ram_1r1w_abstract.sv
rtl/common/hal_fifo.sv
rtl/common/hal_rr_arb.sv
rtl/arb/hal_arb_rotate.sv
rtl/arb/hal_sq_fetch_issue.sv
rtl/arb/hal_sq_fetch.sv
formal/sq_fetch_formal.sv
