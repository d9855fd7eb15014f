[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS --top cq_list_formal -G LISTS=2 -G TAGS=4 hal_pkg.sv ram_1r1w_abstract.sv hal_cq_list.sv cq_list_formal.sv
prep -top cq_list_formal

[files]
rtl/pkg/hal_pkg.sv
rtl/common/hal_assert.svh
formal/ram_1r1w_abstract.sv
rtl/cq/hal_cq_list.sv
formal/cq_list_formal.sv
