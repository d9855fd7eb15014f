[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top arb_wrr_formal hal_pkg.sv hal_arb_pkg.sv hal_arb_rotate.sv hal_arb_search.sv hal_arb_summary.sv hal_arb_fn.sv hal_arb_credit.sv hal_arb.sv arb_wrr_formal.sv
prep -top arb_wrr_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/common/hal_assert.svh
rtl/arb/hal_arb_pkg.sv
rtl/arb/hal_arb_rotate.sv
rtl/arb/hal_arb_search.sv
rtl/arb/hal_arb_summary.sv
rtl/arb/hal_arb_fn.sv
rtl/arb/hal_arb_credit.sv
rtl/arb/hal_arb.sv
formal/arb_wrr_formal.sv
