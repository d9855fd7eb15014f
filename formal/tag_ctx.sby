[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top tag_ctx_formal -G TAGS=4 hal_pkg.sv ram_1r1w_abstract.sv hal_fifo.sv tag_join_idle.sv hal_tag_quota.sv hal_tag_ctx.sv tag_ctx_formal.sv
prep -top tag_ctx_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/common/hal_assert.svh
formal/ram_1r1w_abstract.sv
rtl/common/hal_fifo.sv
formal/tag_join_idle.sv
rtl/decode/hal_tag_quota.sv
rtl/decode/hal_tag_ctx.sv
formal/tag_ctx_formal.sv
