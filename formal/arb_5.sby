[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top arb_formal -G N=5 hal_rr_arb.sv arb_formal.sv
prep -top arb_formal

[files]
rtl/common/hal_assert.svh
rtl/common/hal_rr_arb.sv
formal/arb_formal.sv
