[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top cq_post_formal hal_pkg.sv hal_cq_pkg.sv ram_1r1w_abstract.sv hal_fifo.sv hal_rr_arb.sv hal_rr_arb_staged.sv hal_cq_list.sv hal_cq_post.sv hal_cq_store.sv cq_post_formal.sv
prep -top cq_post_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/cq/hal_cq_pkg.sv
rtl/common/hal_assert.svh
formal/ram_1r1w_abstract.sv
rtl/common/hal_fifo.sv
rtl/common/hal_rr_arb.sv
rtl/common/hal_rr_arb_staged.sv
rtl/cq/hal_cq_list.sv
rtl/cq/hal_cq_post.sv
rtl/cq/hal_cq_store.sv
formal/cq_post_formal.sv
