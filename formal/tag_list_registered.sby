[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS --top tag_list_formal -G FUNCTIONS=2 -G TAGS=4 -G REGISTER_HEAD=1 hal_pkg.sv ram_1r1w_abstract.sv hal_tag_list.sv tag_list_formal.sv
prep -top tag_list_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/common/hal_assert.svh
formal/ram_1r1w_abstract.sv
rtl/prp_sgl/hal_tag_list.sv
formal/tag_list_formal.sv
