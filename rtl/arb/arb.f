rtl/arb/hal_arb_pkg.sv
rtl/arb/hal_arb_rotate.sv
rtl/arb/hal_arb_search.sv
rtl/arb/hal_arb_summary.sv
rtl/arb/hal_arb_fn.sv
rtl/arb/hal_arb_credit.sv
rtl/arb/hal_arb.sv
rtl/arb/hal_sq_fetch_issue.sv
rtl/arb/hal_sq_fetch.sv
