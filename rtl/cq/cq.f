rtl/cq/hal_cq_pkg.sv
rtl/cq/hal_cq_list.sv
rtl/cq/hal_cq_post.sv
rtl/cq/hal_cq_store.sv
rtl/cq/hal_cq.sv
rtl/cq/hal_msix_coalesce.sv
rtl/cq/hal_msix_send.sv
rtl/cq/hal_msix.sv
