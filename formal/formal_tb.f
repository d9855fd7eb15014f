-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
rtl/cq/hal_cq_list.sv
rtl/prp_sgl/hal_tag_list.sv
formal/fifo_formal.sv
formal/fifo_ram_formal.sv
formal/arb_formal.sv
formal/arb_staged_formal.sv
formal/cq_list_formal.sv
formal/tag_list_formal.sv
formal/tb_formal.sv
