[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top arb_staged_formal -G N=5 -G GROUP=2 hal_rr_arb.sv hal_rr_arb_staged.sv arb_staged_formal.sv
prep -top arb_staged_formal

[files]
rtl/common/hal_assert.svh
rtl/common/hal_rr_arb.sv
rtl/common/hal_rr_arb_staged.sv
formal/arb_staged_formal.sv
