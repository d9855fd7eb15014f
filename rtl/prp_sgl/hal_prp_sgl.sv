module hal_prp_sgl
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // walk requests and context reads
    input  logic                       walk_valid_i,
    output logic                       walk_ready_o,
    input  hal_tag_msg_t               walk_i,
    output logic                       walk_ctx_rd_valid_o,
    output tag_t                       walk_ctx_rd_tag_o,
    input  hal_ctx_walk_t              walk_ctx_i,
    output logic                       h2d_ctx_rd_valid_o,
    output tag_t                       h2d_ctx_rd_tag_o,
    input  hal_ctx_data_t              h2d_ctx_i,
    output logic                       d2h_ctx_rd_valid_o,
    output tag_t                       d2h_ctx_rd_tag_o,
    input  hal_ctx_data_t              d2h_ctx_i,
    input  hal_quota_t    [NUM_FN-1:0] quota_i,

    // walk results
    output logic         disp_valid_o,
    input  logic         disp_ready_i,
    output hal_disp_t    disp_o,
    output logic         walk_cpl_valid_o,
    input  logic         walk_cpl_ready_i,
    output hal_cpl_req_t walk_cpl_o,

    // host dma clients
    output logic             walk_rd_req_valid_o,
    input  logic             walk_rd_req_ready_i,
    output hal_dma_rd_req_t  walk_rd_req_o,
    input  logic             walk_rd_beat_valid_i,
    output logic             walk_rd_beat_ready_o,
    input  hal_dma_rd_beat_t walk_rd_beat_i,
    output logic             h2d_rd_req_valid_o,
    input  logic             h2d_rd_req_ready_i,
    output hal_dma_rd_req_t  h2d_rd_req_o,
    input  logic             h2d_rd_beat_valid_i,
    output logic             h2d_rd_beat_ready_o,
    input  hal_dma_rd_beat_t h2d_rd_beat_i,
    output logic             adm_rd_req_valid_o,
    input  logic             adm_rd_req_ready_i,
    output hal_dma_rd_req_t  adm_rd_req_o,
    input  logic             adm_rd_beat_valid_i,
    output logic             adm_rd_beat_ready_o,
    input  hal_dma_rd_beat_t adm_rd_beat_i,
    output logic             d2h_wr_req_valid_o,
    input  logic             d2h_wr_req_ready_i,
    output hal_dma_wr_req_t  d2h_wr_req_o,
    output logic             d2h_wr_beat_valid_o,
    input  logic             d2h_wr_beat_ready_i,
    output hal_dma_wr_beat_t d2h_wr_beat_o,
    input  logic             d2h_wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  d2h_wr_rsp_i,
    output logic             adm_wr_req_valid_o,
    input  logic             adm_wr_req_ready_i,
    output hal_dma_wr_req_t  adm_wr_req_o,
    output logic             adm_wr_beat_valid_o,
    input  logic             adm_wr_beat_ready_i,
    output hal_dma_wr_beat_t adm_wr_beat_o,
    input  logic             adm_wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  adm_wr_rsp_i,

    // back-end port
    input  logic                           h2d_start_valid_i,
    input  hal_h2d_start_t                 h2d_start_i,
    input  logic                           h2d_abort_valid_i,
    input  tag_t                           h2d_abort_tag_i,
    input  logic                           credit_valid_i,
    input  logic         [BE_CREDIT_W-1:0] credit_count_i,
    output logic                           wr_beat_valid_o,
    input  logic                           wr_beat_ready_i,
    output hal_be_beat_t                   wr_beat_o,
    input  logic                           rd_beat_valid_i,
    output logic                           rd_beat_ready_o,
    input  hal_be_beat_t                   rd_beat_i,
    input  logic                           meta_wr_valid_i,
    output logic                           meta_wr_ready_o,
    input  hal_pi_meta_wr_t                meta_wr_i,
    output logic         [     NUM_FN-1:0] fn_h2d_busy_o,

    // join events
    output logic data_dec_valid_o,
    output tag_t data_dec_tag_o,
    output logic data_err_valid_o,
    output tag_t data_err_tag_o,
    output logic wr_issue_valid_o,
    output tag_t wr_issue_tag_o,
    output logic wr_done_valid_o,
    output tag_t wr_done_tag_o,
    output logic h2d_done_valid_o,
    output tag_t h2d_done_tag_o,

    // admin data moves
    input  logic                            move_req_valid_i,
    output logic                            move_req_ready_o,
    input  hal_move_req_t                   move_req_i,
    output logic                            move_done_valid_o,
    output logic                            move_done_error_o,
    output logic                            buf_rd_valid_o,
    output logic          [            5:0] buf_rd_row_o,
    input  logic          [HOST_DATA_W-1:0] buf_rd_data_i,
    output logic                            buf_wr_valid_o,
    output logic          [            5:0] buf_wr_row_o,
    output logic          [HOST_DATA_W-1:0] buf_wr_data_o,

    // function state
    input logic [NUM_FN-1:0] fn_quiesce_i,
    input logic [NUM_FN-1:0] pcie_bme_i,
    input logic              free_valid_i,
    input tag_t              free_tag_i
);

  `include "hal_assert.svh"

  localparam int unsigned ErrorDepth = 4;

  // segment slots
  logic [NUM_FN-1:0] alloc_allowed;
  logic alloc_valid;
  fn_t alloc_fn;
  tag_t alloc_tag;
  logic [SEG_SLOT_W-1:0] alloc_slot;
  logic walk_free_valid;
  logic [SEG_SLOT_W-1:0] walk_free_slot;
  logic h2d_free_valid;
  logic [SEG_SLOT_W-1:0] h2d_free_slot;
  logic d2h_free_valid;
  logic [SEG_SLOT_W-1:0] d2h_free_slot;
  logic reuse_valid;
  tag_t reuse_tag;
  tag_t h2d_lookup_tag;
  logic h2d_lookup_hit;
  logic [SEG_SLOT_W-1:0] h2d_lookup_slot;
  tag_t d2h_lookup_tag;
  logic d2h_lookup_hit;
  logic [SEG_SLOT_W-1:0] d2h_lookup_slot;
  logic seg_write_valid;
  logic seg_write_ready;
  logic [SEG_RAM_ADDR_W-1:0] seg_write_row;
  seg_t seg_write_seg;
  logic h2d_seg_valid;
  logic h2d_seg_ready;
  logic [SEG_RAM_ADDR_W-1:0] h2d_seg_row;
  logic h2d_seg_data_valid;
  logic d2h_seg_valid;
  logic d2h_seg_ready;
  logic [SEG_RAM_ADDR_W-1:0] d2h_seg_row;
  logic d2h_seg_data_valid;
  seg_t read_seg;

  hal_seg_store u_seg_store (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .quota_i              (quota_i),
      .alloc_allowed_o      (alloc_allowed),
      .alloc_valid_i        (alloc_valid),
      .alloc_fn_i           (alloc_fn),
      .alloc_tag_i          (alloc_tag),
      .alloc_slot_o         (alloc_slot),
      .walk_free_valid_i    (walk_free_valid),
      .walk_free_slot_i     (walk_free_slot),
      .h2d_free_valid_i     (h2d_free_valid),
      .h2d_free_slot_i      (h2d_free_slot),
      .d2h_free_valid_i     (d2h_free_valid),
      .d2h_free_slot_i      (d2h_free_slot),
      .reuse_valid_i        (reuse_valid),
      .reuse_tag_i          (reuse_tag),
      .tag_free_valid_i     (free_valid_i),
      .tag_free_tag_i       (free_tag_i),
      .h2d_lookup_tag_i     (h2d_lookup_tag),
      .h2d_lookup_hit_o     (h2d_lookup_hit),
      .h2d_lookup_slot_o    (h2d_lookup_slot),
      .d2h_lookup_tag_i     (d2h_lookup_tag),
      .d2h_lookup_hit_o     (d2h_lookup_hit),
      .d2h_lookup_slot_o    (d2h_lookup_slot),
      .walk_write_valid_i   (seg_write_valid),
      .walk_write_ready_o   (seg_write_ready),
      .walk_write_row_i     (seg_write_row),
      .walk_write_seg_i     (seg_write_seg),
      .h2d_read_valid_i     (h2d_seg_valid),
      .h2d_read_ready_o     (h2d_seg_ready),
      .h2d_read_row_i       (h2d_seg_row),
      .h2d_read_data_valid_o(h2d_seg_data_valid),
      .d2h_read_valid_i     (d2h_seg_valid),
      .d2h_read_ready_o     (d2h_seg_ready),
      .d2h_read_row_i       (d2h_seg_row),
      .d2h_read_data_valid_o(d2h_seg_data_valid),
      .read_seg_o           (read_seg)
  );

  // walker and admin mover share the walk context port, admin first
  logic walker_ctx_valid;
  tag_t walker_ctx_tag;
  logic admin_ctx_valid;
  tag_t admin_ctx_tag;

  assign walk_ctx_rd_valid_o = walker_ctx_valid || admin_ctx_valid;
  assign walk_ctx_rd_tag_o   = admin_ctx_valid ? admin_ctx_tag : walker_ctx_tag;

  hal_prp_walk u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fn_quiesce_i     (fn_quiesce_i),
      .walk_valid_i     (walk_valid_i),
      .walk_ready_o     (walk_ready_o),
      .walk_i           (walk_i),
      .ctx_blocked_i    (admin_ctx_valid),
      .ctx_rd_valid_o   (walker_ctx_valid),
      .ctx_rd_tag_o     (walker_ctx_tag),
      .ctx_i            (walk_ctx_i),
      .alloc_allowed_i  (alloc_allowed),
      .alloc_valid_o    (alloc_valid),
      .alloc_fn_o       (alloc_fn),
      .alloc_tag_o      (alloc_tag),
      .alloc_slot_i     (alloc_slot),
      .free_valid_o     (walk_free_valid),
      .free_slot_o      (walk_free_slot),
      .reuse_valid_o    (reuse_valid),
      .reuse_tag_o      (reuse_tag),
      .seg_write_valid_o(seg_write_valid),
      .seg_write_ready_i(seg_write_ready),
      .seg_write_row_o  (seg_write_row),
      .seg_write_seg_o  (seg_write_seg),
      .rd_req_valid_o   (walk_rd_req_valid_o),
      .rd_req_ready_i   (walk_rd_req_ready_i),
      .rd_req_o         (walk_rd_req_o),
      .rd_beat_valid_i  (walk_rd_beat_valid_i),
      .rd_beat_ready_o  (walk_rd_beat_ready_o),
      .rd_beat_i        (walk_rd_beat_i),
      .disp_valid_o     (disp_valid_o),
      .disp_ready_i     (disp_ready_i),
      .disp_o           (disp_o),
      .cpl_valid_o      (walk_cpl_valid_o),
      .cpl_ready_i      (walk_cpl_ready_i),
      .cpl_o            (walk_cpl_o)
  );

  // data errors, the chunker's write responses first
  logic h2d_error_valid;
  tag_t h2d_error_tag;
  logic d2h_error_valid;
  tag_t d2h_error_tag;
  logic error_queue_ready;
  logic error_queue_valid;
  tag_t error_queue_tag;
  logic [$clog2(ErrorDepth+1)-1:0] error_queue_count;
  logic error_space;

  assign error_space = error_queue_count < ($clog2(ErrorDepth + 1))'(ErrorDepth - 1);

  hal_fifo #(
      .data_t(tag_t),
      .DEPTH (ErrorDepth)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (h2d_error_valid),
      .in_ready_o (error_queue_ready),
      .in_data_i  (h2d_error_tag),
      .out_valid_o(error_queue_valid),
      .out_ready_i(!d2h_error_valid),
      .out_data_o (error_queue_tag),
      .count_o    (error_queue_count)
  );

  assign data_err_valid_o = d2h_error_valid || error_queue_valid;
  assign data_err_tag_o   = d2h_error_valid ? d2h_error_tag : error_queue_tag;

  hal_h2d_mover u_h2d (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .fn_quiesce_i         (fn_quiesce_i),
      .start_valid_i        (h2d_start_valid_i),
      .start_i              (h2d_start_i),
      .abort_valid_i        (h2d_abort_valid_i),
      .abort_tag_i          (h2d_abort_tag_i),
      .credit_valid_i       (credit_valid_i),
      .credit_count_i       (credit_count_i),
      .ctx_rd_valid_o       (h2d_ctx_rd_valid_o),
      .ctx_rd_tag_o         (h2d_ctx_rd_tag_o),
      .ctx_i                (h2d_ctx_i),
      .lookup_tag_o         (h2d_lookup_tag),
      .lookup_hit_i         (h2d_lookup_hit),
      .lookup_slot_i        (h2d_lookup_slot),
      .seg_read_valid_o     (h2d_seg_valid),
      .seg_read_ready_i     (h2d_seg_ready),
      .seg_read_row_o       (h2d_seg_row),
      .seg_read_data_valid_i(h2d_seg_data_valid),
      .seg_read_seg_i       (read_seg),
      .free_valid_o         (h2d_free_valid),
      .free_slot_o          (h2d_free_slot),
      .rd_req_valid_o       (h2d_rd_req_valid_o),
      .rd_req_ready_i       (h2d_rd_req_ready_i),
      .rd_req_o             (h2d_rd_req_o),
      .rd_beat_valid_i      (h2d_rd_beat_valid_i),
      .rd_beat_ready_o      (h2d_rd_beat_ready_o),
      .rd_beat_i            (h2d_rd_beat_i),
      .wr_beat_valid_o      (wr_beat_valid_o),
      .wr_beat_ready_i      (wr_beat_ready_i),
      .wr_beat_o            (wr_beat_o),
      .fn_busy_o            (fn_h2d_busy_o),
      .error_space_i        (error_space),
      .error_valid_o        (h2d_error_valid),
      .error_tag_o          (h2d_error_tag),
      .done_valid_o         (h2d_done_valid_o),
      .done_tag_o           (h2d_done_tag_o)
  );

  hal_d2h_chunker u_d2h (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rd_beat_valid_i      (rd_beat_valid_i),
      .rd_beat_ready_o      (rd_beat_ready_o),
      .rd_beat_i            (rd_beat_i),
      .meta_wr_valid_i      (meta_wr_valid_i),
      .meta_wr_ready_o      (meta_wr_ready_o),
      .meta_wr_i            (meta_wr_i),
      .ctx_rd_valid_o       (d2h_ctx_rd_valid_o),
      .ctx_rd_tag_o         (d2h_ctx_rd_tag_o),
      .ctx_i                (d2h_ctx_i),
      .lookup_tag_o         (d2h_lookup_tag),
      .lookup_hit_i         (d2h_lookup_hit),
      .lookup_slot_i        (d2h_lookup_slot),
      .seg_read_valid_o     (d2h_seg_valid),
      .seg_read_ready_i     (d2h_seg_ready),
      .seg_read_row_o       (d2h_seg_row),
      .seg_read_data_valid_i(d2h_seg_data_valid),
      .seg_read_seg_i       (read_seg),
      .free_valid_o         (d2h_free_valid),
      .free_slot_o          (d2h_free_slot),
      .wr_req_valid_o       (d2h_wr_req_valid_o),
      .wr_req_ready_i       (d2h_wr_req_ready_i),
      .wr_req_o             (d2h_wr_req_o),
      .wr_beat_valid_o      (d2h_wr_beat_valid_o),
      .wr_beat_ready_i      (d2h_wr_beat_ready_i),
      .wr_beat_o            (d2h_wr_beat_o),
      .wr_rsp_valid_i       (d2h_wr_rsp_valid_i),
      .wr_rsp_i             (d2h_wr_rsp_i),
      .data_dec_valid_o     (data_dec_valid_o),
      .data_dec_tag_o       (data_dec_tag_o),
      .wr_issue_valid_o     (wr_issue_valid_o),
      .wr_issue_tag_o       (wr_issue_tag_o),
      .wr_done_valid_o      (wr_done_valid_o),
      .wr_done_tag_o        (wr_done_tag_o),
      .error_valid_o        (d2h_error_valid),
      .error_tag_o          (d2h_error_tag)
  );

  hal_admin_mover u_admin (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .move_req_valid_i (move_req_valid_i),
      .move_req_ready_o (move_req_ready_o),
      .move_req_i       (move_req_i),
      .move_done_valid_o(move_done_valid_o),
      .move_done_error_o(move_done_error_o),
      .ctx_rd_valid_o   (admin_ctx_valid),
      .ctx_rd_tag_o     (admin_ctx_tag),
      .ctx_i            (walk_ctx_i.data),
      .buf_rd_valid_o   (buf_rd_valid_o),
      .buf_rd_row_o     (buf_rd_row_o),
      .buf_rd_data_i    (buf_rd_data_i),
      .buf_wr_valid_o   (buf_wr_valid_o),
      .buf_wr_row_o     (buf_wr_row_o),
      .buf_wr_data_o    (buf_wr_data_o),
      .rd_req_valid_o   (adm_rd_req_valid_o),
      .rd_req_ready_i   (adm_rd_req_ready_i),
      .rd_req_o         (adm_rd_req_o),
      .rd_beat_valid_i  (adm_rd_beat_valid_i),
      .rd_beat_ready_o  (adm_rd_beat_ready_o),
      .rd_beat_i        (adm_rd_beat_i),
      .wr_req_valid_o   (adm_wr_req_valid_o),
      .wr_req_ready_i   (adm_wr_req_ready_i),
      .wr_req_o         (adm_wr_req_o),
      .wr_beat_valid_o  (adm_wr_beat_valid_o),
      .wr_beat_ready_i  (adm_wr_beat_ready_i),
      .wr_beat_o        (adm_wr_beat_o),
      .wr_rsp_valid_i   (adm_wr_rsp_valid_i),
      .wr_rsp_i         (adm_wr_rsp_i)
  );

  // bus master enable needs no action here because the host dma retires
  // the requests of such a function
  logic unused_bme;
  assign unused_bme = ^pcie_bme_i;

  `HAL_ASSERT(error_queue_room_a, h2d_error_valid |-> error_queue_ready)
  `HAL_ASSERT_KNOWN(data_err_known_a, data_err_valid_o)
  `HAL_ASSERT_KNOWN(walk_ctx_known_a, walk_ctx_rd_valid_o)
  `HAL_ASSERT(ctx_single_user_a, !(walker_ctx_valid && admin_ctx_valid))

endmodule
