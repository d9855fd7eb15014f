module hal_cq_post
  import hal_pkg::*;
  import hal_cq_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES,
    localparam int unsigned QueueWidth = (QUEUES > 1) ? $clog2(QUEUES) : 1,
    localparam int unsigned DrainGroup = (QUEUES > 16) ? 16 : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // completions from the join
    input  logic         cpl_valid_i,
    output logic         cpl_ready_o,
    input  hal_cpl_req_t cpl_i,

    // completion context read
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
    input  logic          [    QUEUES-1:0] cq_space_i,

    // room behind the pipeline for the jobs in it
    output logic [2:0] jobs_o,
    input  logic       room_i,

    // retired entries to write again
    input  logic     rewrite_valid_i,
    input  tag_t     rewrite_tag_i,
    output logic     rewrite_take_o,
    input  cq_slot_t rewrite_slot_i,

    // commit
    output logic       entry_valid_o,
    output logic       entry_post_o,
    output tag_t       entry_tag_o,
    output cq_entry_t  entry_o,
    output cq_slot_t   entry_slot_o,
    output cq_notice_t entry_notice_o,
    output logic       drop_valid_o,
    output logic       drop_rewrite_o,

    // function state
    input logic [NUM_FN-1:0] pcie_bme_i,
    input logic [NUM_FN-1:0] fn_hold_i,
    input logic [NUM_FN-1:0] fn_quiesce_i,
    input logic [NUM_FN-1:0] fn_clear_i
);

  `include "hal_assert.svh"

  typedef enum logic [1:0] {
    JobNew,
    JobDrain,
    JobRewrite
  } job_e;

  typedef enum logic [1:0] {
    ActPost,
    ActRewrite,
    ActPark,
    ActDrop
  } action_e;

  typedef struct packed {
    hal_status_t status;
    logic [31:0] dw0;
  } payload_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // pipeline registers
  logic s1_valid_q;
  job_e s1_kind_q;
  tag_t s1_tag_q;
  qidx_t s1_cq_q;
  payload_t s1_payload_q;

  logic s2_valid_q;
  job_e s2_kind_q;
  tag_t s2_tag_q;
  fn_t s2_fn_q;
  logic [HOST_QID_W-1:0] s2_host_qid_q;
  qidx_t s2_cq_q;
  logic [15:0] s2_cid_q;
  payload_t s2_payload_q;
  cq_slot_t s2_slot_q;

  logic s3_valid_q;
  job_e s3_kind_q;
  action_e s3_action_q;
  tag_t s3_tag_q;
  qidx_t s3_cq_q;
  fn_t s3_fn_q;
  qptr_t s3_slot_q;
  cq_seq_t s3_seq_q;
  qptr_t s3_next_tail_q;
  logic s3_next_phase_q;
  page_addr_t s3_base_q;
  vec_t s3_vector_q;
  logic s3_ien_q;
  hal_cqe_t s3_cqe_q;

  logic pick_valid_q;
  qidx_t pick_cq_q;
  logic [QUEUES-1:0] pick_onehot_q;

  logic admit;

  assign jobs_o = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q);
  assign admit  = running_q && room_i;

  // park lists, one per cq
  logic pl_append;
  logic pl_pop;
  tag_t pl_pop_tag;
  logic [QUEUES-1:0] pl_nonempty;
  logic [QUEUES-1:0] pl_pop_allowed;

  hal_cq_list #(
      .LISTS(QUEUES)
  ) u_park (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(pl_append),
      .append_list_i (s3_cq_q[QueueWidth-1:0]),
      .append_tag_i  (s3_tag_q),
      .pop_valid_i   (pl_pop),
      .pop_list_i    (pick_cq_q[QueueWidth-1:0]),
      .pop_tag_o     (pl_pop_tag),
      .clear_i       ('0),
      .nonempty_o    (pl_nonempty),
      .pop_allowed_o (pl_pop_allowed)
  );

  // drain candidates
  fn_t [QUEUES-1:0] cq_fn_q;
  logic [QUEUES-1:0] blocked;
  logic [QUEUES-1:0] drain_request;
  logic [QUEUES-1:0] drain_grant;
  logic [QueueWidth-1:0] drain_index;
  logic drain_any;
  logic pick_load;

  // one drain per cq in flight, held until the cq space it used is visible
  always_comb begin
    blocked = pick_onehot_q;
    if (s1_valid_q && s1_kind_q == JobDrain) begin
      blocked[s1_cq_q] = 1'b1;
    end
    if (s2_valid_q && s2_kind_q == JobDrain) begin
      blocked[s2_cq_q] = 1'b1;
    end
    if (s3_valid_q && s3_kind_q == JobDrain) begin
      blocked[s3_cq_q] = 1'b1;
    end
  end

  // A list is eligible one cycle after it fills, once cq_fn_q names its
  // function. The arbiter grants from the requests of the cycle before, so
  // they stand for the jobs one stage further on: the drain in s3 now is in
  // d4 when its request is granted, and the space it read is that of the
  // cycle after the post.
  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      drain_request[q] = pl_nonempty[q] && pl_pop_allowed[q] && !blocked[q] &&
          ((cq_space_i[q] && pcie_bme_i[cq_fn_q[q]] && !fn_hold_i[cq_fn_q[q]]) ||
           fn_quiesce_i[cq_fn_q[q]]);
    end
  end

  hal_rr_arb_staged #(
      .N    (QUEUES),
      .GROUP(DrainGroup)
  ) u_drain_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (drain_request),
      .advance_i    (pick_load),
      .grant_o      (drain_grant),
      .grant_index_o(drain_index),
      .grant_valid_o(drain_any)
  );

  // source selection
  logic take_rewrite;
  logic take_drain;
  logic take_new;
  logic prefer_drain_q;
  logic s0_valid;
  job_e s0_kind;
  tag_t s0_tag;

  assign take_rewrite = admit && rewrite_valid_i;
  assign cpl_ready_o = admit && !rewrite_valid_i && (!pick_valid_q || !prefer_drain_q);
  assign take_new = cpl_valid_i && cpl_ready_o;
  assign take_drain = admit && !rewrite_valid_i && pick_valid_q && (prefer_drain_q || !cpl_valid_i);
  assign rewrite_take_o = take_rewrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_drain_q <= 1'b0;
    end else if (take_drain) begin
      prefer_drain_q <= 1'b0;
    end else if (take_new && pick_valid_q) begin
      prefer_drain_q <= 1'b1;
    end
  end

  assign pick_load = drain_any && (!pick_valid_q || take_drain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_cq_q <= '0;
      pick_onehot_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= 1'b1;
      pick_cq_q <= qidx_t'(drain_index);
      pick_onehot_q <= drain_grant;
    end else if (take_drain) begin
      pick_valid_q <= 1'b0;
      pick_onehot_q <= '0;
    end
  end

  assign pl_pop   = take_drain;
  assign s0_valid = take_rewrite || take_drain || take_new;

  always_comb begin
    if (take_rewrite) begin
      s0_kind = JobRewrite;
      s0_tag  = rewrite_tag_i;
    end else if (take_drain) begin
      s0_kind = JobDrain;
      s0_tag  = pl_pop_tag;
    end else begin
      s0_kind = JobNew;
      s0_tag  = cpl_i.tag;
    end
  end

  assign ctx_rd_valid_o = s0_valid;
  assign ctx_rd_tag_o   = s0_tag;

  // status and dw0 per tag, kept for parked and retired entries
  payload_t payload_new;
  payload_t payload_read;

  assign payload_new = '{status: cpl_i.status, dw0: cpl_i.dw0};

  hal_ram_1r1w #(
      .WIDTH($bits(payload_t)),
      .DEPTH(NUM_TAGS)
  ) u_payload (
      .clk_i          (clk_i),
      .read_enable_i  (take_rewrite || take_drain),
      .read_address_i (s0_tag),
      .read_data_o    (payload_read),
      .write_enable_i (take_new),
      .write_address_i(cpl_i.tag),
      .write_data_i   (payload_new)
  );

  // stage 1: context returns, cq state and sq head are read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid) begin
      s1_kind_q <= s0_kind;
      s1_tag_q <= s0_tag;
      s1_cq_q <= pick_cq_q;
      s1_payload_q <= payload_new;
    end
  end

  assign cq_rd_valid_o = s1_valid_q;
  assign cq_rd_idx_o   = ctx_i.cqidx;
  assign sqhd_rd_sq_o  = ctx_i.sq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_kind_q <= s1_kind_q;
      s2_tag_q <= s1_tag_q;
      s2_fn_q <= ctx_i.fn;
      s2_host_qid_q <= ctx_i.host_qid;
      s2_cq_q <= ctx_i.cqidx;
      s2_cid_q <= ctx_i.cid;
      s2_payload_q <= (s1_kind_q == JobNew) ? s1_payload_q : payload_read;
      s2_slot_q <= rewrite_slot_i;
    end
  end

  // stage 2: full check with the tail of a post committing ahead of it
  hal_cq_state_t state;
  logic bypass;
  qptr_t tail;
  logic phase;
  logic wrap;
  qptr_t next_tail;
  logic next_phase;
  logic full;
  logic list_busy;
  action_e s2_action;
  hal_cqe_t s2_cqe;

  assign state = cq_rd_state_i;
  assign bypass = s3_valid_q && s3_action_q == ActPost && s3_cq_q == s2_cq_q;
  assign tail = bypass ? s3_next_tail_q : state.tail;
  assign phase = bypass ? s3_next_phase_q : state.phase;
  assign wrap = tail == state.size;
  assign next_tail = wrap ? '0 : tail + qptr_t'(1);
  assign next_phase = phase ^ wrap;
  assign full = next_tail == state.head;

  // parked entries of this cq go first, including one being popped behind
  assign list_busy = (32'(s2_cq_q) < QUEUES && pl_nonempty[s2_cq_q]) || (s3_valid_q && s3_action_q == ActPark &&
      s3_cq_q == s2_cq_q) || (s1_valid_q && s1_kind_q == JobDrain && s1_cq_q == s2_cq_q);

  always_comb begin
    if (fn_quiesce_i[s2_fn_q]) begin
      s2_action = ActDrop;
    end else if (s2_kind_q == JobRewrite) begin
      s2_action = ActRewrite;
    end else if (s2_kind_q == JobDrain) begin
      s2_action = ActPost;
    end else if (!pcie_bme_i[s2_fn_q] || fn_hold_i[s2_fn_q] || full || list_busy) begin
      s2_action = ActPark;
    end else begin
      s2_action = ActPost;
    end
  end

  always_comb begin
    s2_cqe.status = s2_payload_q.status;
    s2_cqe.phase = (s2_kind_q == JobRewrite) ? s2_slot_q.phase : phase;
    s2_cqe.cid = s2_cid_q;
    s2_cqe.sqid = 16'(s2_host_qid_q);
    s2_cqe.sqhd = 16'((s2_kind_q == JobRewrite) ? s2_slot_q.sqhd : sqhd_rd_head_i);
    s2_cqe.dw1 = '0;
    s2_cqe.dw0 = s2_payload_q.dw0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_kind_q <= s2_kind_q;
      s3_action_q <= s2_action;
      s3_tag_q <= s2_tag_q;
      s3_cq_q <= s2_cq_q;
      s3_fn_q <= s2_fn_q;
      s3_slot_q <= (s2_kind_q == JobRewrite) ? s2_slot_q.slot : tail;
      s3_seq_q <= s2_slot_q.seq;
      s3_next_tail_q <= next_tail;
      s3_next_phase_q <= next_phase;
      s3_base_q <= state.base;
      s3_vector_q <= state.vector;
      s3_ien_q <= state.ien;
      s3_cqe_q <= s2_cqe;
    end
  end

  // stage 3: commit
  logic s3_post;

  assign s3_post = s3_valid_q && s3_action_q == ActPost;
  assign pl_append = s3_valid_q && s3_action_q == ActPark;

  assign cq_wr_valid_o = s3_post;
  assign cq_wr_idx_o = s3_cq_q;
  assign cq_wr_tail_o = s3_next_tail_q;
  assign cq_wr_phase_o = s3_next_phase_q;

  assign entry_valid_o = s3_valid_q && (s3_action_q == ActPost || s3_action_q == ActRewrite);
  assign entry_post_o = s3_post;
  assign entry_tag_o = s3_tag_q;
  assign drop_valid_o = s3_valid_q && s3_action_q == ActDrop;
  assign drop_rewrite_o = drop_valid_o && s3_kind_q == JobRewrite;

  always_comb begin
    entry_o.req.addr = {s3_base_q, MIN_PAGE_SHIFT'(0)} +
        haddr_t'({s3_slot_q, $clog2(CQE_BYTES)'(0)});
    entry_o.req.length = CHUNK_LEN_W'(CQE_BYTES);
    entry_o.req.fn = s3_fn_q;
    entry_o.req.cookie = DMA_COOKIE_W'(s3_tag_q);
    entry_o.cqe = s3_cqe_q;
  end

  // the store numbers new posts itself, so seq only matters for a rewrite
  assign entry_slot_o = '{
          slot: s3_slot_q,
          phase: s3_cqe_q.phase,
          sqhd: qptr_t'(s3_cqe_q.sqhd),
          seq: s3_seq_q
      };
  assign entry_notice_o = '{fn: s3_fn_q, cq: s3_cq_q, vector: s3_vector_q, ien: s3_ien_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_fn_q <= '0;
    end else if (pl_append) begin
      cq_fn_q[s3_cq_q] <= s3_fn_q;
    end
  end

  // assertions

  `HAL_ASSERT_KNOWN(cpl_ready_known_a, cpl_ready_o)
  `HAL_ASSERT_KNOWN(ctx_rd_valid_known_a, ctx_rd_valid_o)
  `HAL_ASSERT_KNOWN(cq_wr_valid_known_a, cq_wr_valid_o)
  `HAL_ASSERT(admin_queue_a,
              s1_valid_q |-> ctx_i.admin == (ctx_i.cqidx >= qidx_t'(ADMIN_QIDX_BASE)))
  `HAL_ASSERT(drain_queue_a, s1_valid_q && s1_kind_q == JobDrain |-> ctx_i.cqidx == s1_cq_q)
  `HAL_ASSERT(post_valid_queue_a, s2_valid_q && s2_action == ActPost |-> state.valid)
  `HAL_ASSERT(post_function_a, s2_valid_q && s2_action != ActDrop |-> state.fn == s2_fn_q)
  `HAL_ASSERT(never_post_full_a, s2_valid_q && s2_action == ActPost |-> !full)
  `HAL_ASSERT(drain_has_space_a, s2_valid_q && s2_kind_q == JobDrain |-> s2_action != ActPark)
  `HAL_ASSERT(pick_nonempty_a, pick_valid_q |-> pl_nonempty[pick_cq_q])
  `HAL_ASSERT(pick_onehot_a,
              pick_onehot_q == (pick_valid_q ? QUEUES'(1) << pick_cq_q : QUEUES'(0)))
  `HAL_ASSERT(one_source_a, $onehot0({take_rewrite, take_drain, take_new}))

  for (genvar q = 0; q < QUEUES; q++) begin : g_clear_checks
    `HAL_ASSERT(park_empty_at_clear_a, fn_clear_i[cq_fn_q[q]] |-> !pl_nonempty[q])
  end

`ifndef SYNTHESIS
  // where every tag's job is and the order of entries per cq, for the checks only
  typedef enum logic [1:0] {
    TagIdle,
    TagBusy,
    TagParked
  } tag_state_e;

  tag_state_e tag_state_q[NUM_TAGS];
  longint unsigned order_q[NUM_TAGS];
  longint unsigned accepted_q[QUEUES];
  longint unsigned posted_q[QUEUES];
  logic [QUEUES-1:0] gap_q;
  logic s3_drop;
  logic s1_new_known;

  assign s3_drop = s3_valid_q && s3_action_q == ActDrop;
  assign s1_new_known = s1_valid_q && s1_kind_q == JobNew && 32'(ctx_i.cqidx) < QUEUES;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        tag_state_q[t] <= TagIdle;
      end
      for (int unsigned q = 0; q < QUEUES; q++) begin
        accepted_q[q] <= 0;
        posted_q[q] <= 0;
      end
      gap_q <= '0;
    end else begin
      if (take_new) begin
        tag_state_q[cpl_i.tag] <= TagBusy;
      end
      if (take_drain) begin
        tag_state_q[pl_pop_tag] <= TagBusy;
      end
      if (s1_new_known) begin
        order_q[s1_tag_q] <= accepted_q[ctx_i.cqidx];
        accepted_q[ctx_i.cqidx] <= accepted_q[ctx_i.cqidx] + 1;
      end
      if (pl_append) begin
        tag_state_q[s3_tag_q] <= TagParked;
      end
      if (s3_post || s3_drop) begin
        tag_state_q[s3_tag_q] <= TagIdle;
      end
      if (s3_post && 32'(s3_cq_q) < QUEUES) begin
        posted_q[s3_cq_q] <= order_q[s3_tag_q] + 1;
      end
      if (s3_drop && 32'(s3_cq_q) < QUEUES) begin
        gap_q[s3_cq_q] <= 1'b1;
      end
    end
  end

  // the requests formed from this cycle's state, as the pick read them before it was staged
  logic shadow_drain_q;
  qidx_t shadow_drain_cq_q;
  logic [QUEUES-1:0] shadow_eligible_q;
  logic [QUEUES-1:0] shadow_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_drain_q <= 1'b0;
      shadow_drain_cq_q <= '0;
      shadow_eligible_q <= '0;
    end else begin
      shadow_drain_q <= s3_valid_q && s3_kind_q == JobDrain;
      shadow_drain_cq_q <= s3_cq_q;
      for (int unsigned q = 0; q < QUEUES; q++) begin
        shadow_eligible_q[q] <= pl_nonempty[q] && ((cq_space_i[q] && pcie_bme_i[cq_fn_q[q]] &&
            !fn_hold_i[cq_fn_q[q]]) || fn_quiesce_i[cq_fn_q[q]]);
      end
    end
  end

  always_comb begin
    shadow_request = pl_nonempty & shadow_eligible_q & pl_pop_allowed & ~blocked;
    if (shadow_drain_q && 32'(shadow_drain_cq_q) < QUEUES) begin
      shadow_request[shadow_drain_cq_q] = 1'b0;
    end
  end

  `HAL_ASSERT(grant_current_a, (drain_grant & ~shadow_request) == '0)
  `HAL_ASSERT(grant_valid_current_a, drain_any == (shadow_request != '0))
  `HAL_ASSERT(accept_idle_tag_a, take_new |-> tag_state_q[cpl_i.tag] == TagIdle)
  `HAL_ASSERT(drain_parked_tag_a, take_drain |-> tag_state_q[pl_pop_tag] == TagParked)
  `HAL_ASSERT(commit_busy_tag_a, s3_valid_q && s3_kind_q != JobRewrite |->
                                 tag_state_q[s3_tag_q] == TagBusy)
  `HAL_ASSERT(post_next_in_order_a, s3_post && 32'(s3_cq_q) < QUEUES && !gap_q[s3_cq_q] |->
                                    order_q[s3_tag_q] == posted_q[s3_cq_q])
  `HAL_ASSERT(post_after_last_a, s3_post && 32'(s3_cq_q) < QUEUES |->
                                 order_q[s3_tag_q] >= posted_q[s3_cq_q])
`endif

  `HAL_COVER(bypass_c, s2_valid_q && bypass)
  `HAL_COVER(park_full_c, s2_valid_q && s2_kind_q == JobNew && full)
  `HAL_COVER(park_behind_list_c, s2_valid_q && s2_kind_q == JobNew && !full && list_busy)
  `HAL_COVER(
      head_db_during_park_c,
      cq_head_db_valid_i && s3_valid_q && s3_action_q == ActPark && cq_head_db_idx_i == s3_cq_q)
  `HAL_COVER(rewrite_c, s3_valid_q && s3_action_q == ActRewrite)
  `HAL_COVER(drop_c, drop_valid_o)
  `HAL_COVER(drain_and_new_c, pick_valid_q && cpl_valid_i)

endmodule
