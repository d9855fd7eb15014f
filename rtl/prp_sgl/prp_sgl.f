rtl/prp_sgl/hal_prp_sgl_pkg.sv
rtl/prp_sgl/hal_d2h_pkg.sv
rtl/prp_sgl/hal_tag_list.sv
rtl/prp_sgl/hal_seg_store.sv
rtl/prp_sgl/hal_chunk_buffer.sv
rtl/prp_sgl/hal_prp_walk_entry.sv
rtl/prp_sgl/hal_prp_walk_issue.sv
rtl/prp_sgl/hal_prp_walk.sv
rtl/prp_sgl/hal_h2d_mover.sv
rtl/prp_sgl/hal_d2h_setup.sv
rtl/prp_sgl/hal_d2h_drain.sv
rtl/prp_sgl/hal_d2h_chunker.sv
rtl/prp_sgl/hal_admin_mover.sv
rtl/prp_sgl/hal_prp_sgl.sv
