module hal_cq
  import hal_pkg::*;
  import hal_cq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // completions from the join
    input  logic         cpl_valid_i,
    output logic         cpl_ready_o,
    input  hal_cpl_req_t cpl_i,

    // completion context read, an asynchronous event request completes as any other
    output logic         ctx_rd_valid_o,
    output tag_t         ctx_rd_tag_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hal_ctx_cpl_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // queue state
    output logic                           cq_rd_valid_o,
    output qidx_t                          cq_rd_idx_o,
    input  hal_cq_state_t                  cq_rd_state_i,
    output qidx_t                          sqhd_rd_sq_o,
    input  qptr_t                          sqhd_rd_head_i,
    output logic                           cq_wr_valid_o,
    output qidx_t                          cq_wr_idx_o,
    output qptr_t                          cq_wr_tail_o,
    output logic                           cq_wr_phase_o,
    input  logic                           cq_head_db_valid_i,
    input  qidx_t                          cq_head_db_idx_i,
    input  logic          [NUM_QUEUES-1:0] cq_space_i,

    // entry writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,

    // freed tags and interrupt events
    output logic           free_valid_o,
    output tag_t           free_tag_o,
    output logic           irq_valid_o,
    input  logic           irq_ready_i,
    output hal_irq_event_t irq_o,

    // function state
    input  logic [NUM_FN-1:0] pcie_bme_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    input  logic [NUM_FN-1:0] fn_clear_i,
    output logic              fatal_valid_o,
    output fn_t               fatal_fn_o
);

  `include "hal_assert.svh"

  // posting pipeline to store
  logic [2:0] jobs;
  logic room;
  logic rewrite_valid;
  tag_t rewrite_tag;
  logic rewrite_take;
  cq_slot_t rewrite_slot;
  logic entry_valid;
  logic entry_post;
  tag_t entry_tag;
  cq_entry_t entry;
  cq_slot_t entry_slot;
  cq_notice_t entry_notice;
  logic drop_valid;
  logic drop_rewrite;
  logic [NUM_FN-1:0] fn_hold;

  hal_cq_post u_post (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_ready_o       (cpl_ready_o),
      .cpl_i             (cpl_i),
      .ctx_rd_valid_o    (ctx_rd_valid_o),
      .ctx_rd_tag_o      (ctx_rd_tag_o),
      .ctx_i             (ctx_i),
      .cq_rd_valid_o     (cq_rd_valid_o),
      .cq_rd_idx_o       (cq_rd_idx_o),
      .cq_rd_state_i     (cq_rd_state_i),
      .sqhd_rd_sq_o      (sqhd_rd_sq_o),
      .sqhd_rd_head_i    (sqhd_rd_head_i),
      .cq_wr_valid_o     (cq_wr_valid_o),
      .cq_wr_idx_o       (cq_wr_idx_o),
      .cq_wr_tail_o      (cq_wr_tail_o),
      .cq_wr_phase_o     (cq_wr_phase_o),
      .cq_head_db_valid_i(cq_head_db_valid_i),
      .cq_head_db_idx_i  (cq_head_db_idx_i),
      .cq_space_i        (cq_space_i),
      .jobs_o            (jobs),
      .room_i            (room),
      .rewrite_valid_i   (rewrite_valid),
      .rewrite_tag_i     (rewrite_tag),
      .rewrite_take_o    (rewrite_take),
      .rewrite_slot_i    (rewrite_slot),
      .entry_valid_o     (entry_valid),
      .entry_post_o      (entry_post),
      .entry_tag_o       (entry_tag),
      .entry_o           (entry),
      .entry_slot_o      (entry_slot),
      .entry_notice_o    (entry_notice),
      .drop_valid_o      (drop_valid),
      .drop_rewrite_o    (drop_rewrite),
      .pcie_bme_i        (pcie_bme_i),
      .fn_hold_i         (fn_hold),
      .fn_quiesce_i      (fn_quiesce_i),
      .fn_clear_i        (fn_clear_i)
  );

  hal_cq_store u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .jobs_i         (jobs),
      .room_o         (room),
      .entry_valid_i  (entry_valid),
      .entry_post_i   (entry_post),
      .entry_tag_i    (entry_tag),
      .entry_i        (entry),
      .entry_slot_i   (entry_slot),
      .entry_notice_i (entry_notice),
      .drop_valid_i   (drop_valid),
      .drop_rewrite_i (drop_rewrite),
      .rewrite_valid_o(rewrite_valid),
      .rewrite_tag_o  (rewrite_tag),
      .rewrite_take_i (rewrite_take),
      .rewrite_slot_o (rewrite_slot),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_beat_valid_o(wr_beat_valid_o),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (wr_beat_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i),
      .free_valid_o   (free_valid_o),
      .free_tag_o     (free_tag_o),
      .irq_valid_o    (irq_valid_o),
      .irq_ready_i    (irq_ready_i),
      .irq_o          (irq_o),
      .pcie_bme_i     (pcie_bme_i),
      .fn_quiesce_i   (fn_quiesce_i),
      .fn_clear_i     (fn_clear_i),
      .fn_hold_o      (fn_hold),
      .fatal_valid_o  (fatal_valid_o),
      .fatal_fn_o     (fatal_fn_o)
  );

  `HAL_ASSERT(one_commit_a, !(entry_valid && drop_valid))

`ifndef SYNTHESIS
  // shadow state: tags held, acceptance order per cq
  logic take_new;
  logic [NUM_TAGS-1:0] held_shadow;
  longint unsigned accept_count;
  longint unsigned accept_order[NUM_TAGS];
  longint unsigned posted_order[NUM_QUEUES];

  assign take_new = cpl_valid_i && cpl_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_shadow  <= '0;
      accept_count <= 0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        posted_order[q] <= 0;
      end
    end else begin
      if (take_new) begin
        held_shadow[cpl_i.tag] <= 1'b1;
        accept_order[cpl_i.tag] <= accept_count + 1;
        accept_count <= accept_count + 1;
      end
      if (free_valid_o) begin
        held_shadow[free_tag_o] <= 1'b0;
      end
      if (entry_post) begin
        posted_order[cq_wr_idx_o] <= accept_order[entry_tag];
      end
    end
  end

  `HAL_ASSERT(accept_free_tag_a, take_new |-> !held_shadow[cpl_i.tag])
  `HAL_ASSERT(free_held_tag_a, free_valid_o |-> held_shadow[free_tag_o])
  `HAL_ASSERT(post_in_order_a, entry_post |-> accept_order[entry_tag] > posted_order[cq_wr_idx_o])
`endif

endmodule
