module hal_cq
  import hal_pkg::*;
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

  localparam int unsigned OutDepth = 4;
  localparam int unsigned DropDepth = 4;
  localparam int unsigned IrqDepth = 64;
  localparam int unsigned BeatDepth = 2;
  localparam int unsigned IssuedWidth = $clog2(IrqDepth + 1);
  localparam int unsigned FnListWidth = $clog2(NUM_FN);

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

  // what a rewrite of a retired entry needs again
  typedef struct packed {
    qptr_t slot;
    logic  phase;
    qptr_t sqhd;
  } slot_t;

  // what the write response needs
  typedef struct packed {
    fn_t   fn;
    qidx_t cq;
    vec_t  vector;
    logic  ien;
  } notice_t;

  typedef struct packed {
    hal_dma_wr_req_t req;
    hal_cqe_t        cqe;
  } out_t;

  typedef logic [IssuedWidth-1:0] issued_t;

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
  slot_t s2_slot_q;

  logic s3_valid_q;
  job_e s3_kind_q;
  action_e s3_action_q;
  tag_t s3_tag_q;
  qidx_t s3_cq_q;
  fn_t s3_fn_q;
  qptr_t s3_slot_q;
  qptr_t s3_next_tail_q;
  logic s3_next_phase_q;
  page_addr_t s3_base_q;
  vec_t s3_vector_q;
  logic s3_ien_q;
  hal_cqe_t s3_cqe_q;

  logic d4_valid_q;
  qidx_t d4_cq_q;

  logic pick_valid_q;
  qidx_t pick_cq_q;
  logic rsp_valid_q;
  tag_t rsp_tag_q;
  hal_dma_resp_e rsp_resp_q;

  // resources a job may need once it leaves the pipeline
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(DropDepth+1)-1:0] drop_count;
  logic [$clog2(IrqDepth+1)-1:0] irq_count;
  issued_t issued_q;
  logic [2:0] in_flight;
  logic admit;

  assign in_flight = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q);
  assign admit = running_q && 32'(out_count) + 32'(in_flight) < OutDepth &&
      32'(drop_count) + 32'(in_flight) < DropDepth &&
      32'(issued_q) + 32'(irq_count) + 32'(in_flight) < IrqDepth;

  // park lists, one per cq
  logic pl_append;
  logic pl_pop;
  tag_t pl_pop_tag;
  logic [NUM_QUEUES-1:0] pl_nonempty;
  logic [NUM_QUEUES-1:0] pl_pop_allowed;

  hal_cq_list #(
      .LISTS(NUM_QUEUES)
  ) u_park (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(pl_append),
      .append_list_i (s3_cq_q),
      .append_tag_i  (s3_tag_q),
      .pop_valid_i   (pl_pop),
      .pop_list_i    (pick_cq_q),
      .pop_tag_o     (pl_pop_tag),
      .clear_i       ('0),
      .nonempty_o    (pl_nonempty),
      .pop_allowed_o (pl_pop_allowed)
  );

  // retired entries, one list per function
  logic rl_append;
  fn_t rl_append_fn;
  logic rl_pop;
  fn_t rl_pop_fn;
  tag_t rl_pop_tag;
  logic [NUM_FN-1:0] rl_nonempty;
  logic [NUM_FN-1:0] rl_pop_allowed;

  hal_cq_list #(
      .LISTS(NUM_FN)
  ) u_retired (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(rl_append),
      .append_list_i (rl_append_fn),
      .append_tag_i  (rsp_tag_q),
      .pop_valid_i   (rl_pop),
      .pop_list_i    (rl_pop_fn),
      .pop_tag_o     (rl_pop_tag),
      .clear_i       (fn_clear_i),
      .nonempty_o    (rl_nonempty),
      .pop_allowed_o (rl_pop_allowed)
  );

  // drain candidates
  fn_t [NUM_QUEUES-1:0] cq_fn_q;
  logic [NUM_QUEUES-1:0] eligible_q;
  logic [NUM_QUEUES-1:0] blocked;
  logic [NUM_QUEUES-1:0] drain_request;
  // the arbiters' one-hot grants are not needed, only their indices
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] drain_grant;
  logic [NUM_FN-1:0] retire_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  qidx_t drain_index;
  logic drain_any;
  logic pick_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        eligible_q[q] <= (cq_space_i[q] && pcie_bme_i[cq_fn_q[q]]) || fn_quiesce_i[cq_fn_q[q]];
      end
    end
  end

  // one drain per cq in flight, held until the cq space it used is visible
  always_comb begin
    blocked = '0;
    if (pick_valid_q) begin
      blocked[pick_cq_q] = 1'b1;
    end
    if (s1_valid_q && s1_kind_q == JobDrain) begin
      blocked[s1_cq_q] = 1'b1;
    end
    if (s2_valid_q && s2_kind_q == JobDrain) begin
      blocked[s2_cq_q] = 1'b1;
    end
    if (s3_valid_q && s3_kind_q == JobDrain) begin
      blocked[s3_cq_q] = 1'b1;
    end
    if (d4_valid_q) begin
      blocked[d4_cq_q] = 1'b1;
    end
  end

  assign drain_request = pl_nonempty & eligible_q & pl_pop_allowed & ~blocked;

  hal_rr_arb #(
      .N(NUM_QUEUES)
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
  logic [NUM_FN-1:0] retire_request;
  logic [FnListWidth-1:0] retire_index;
  logic retire_any;
  logic take_rewrite;
  logic take_drain;
  logic take_new;
  logic prefer_drain_q;
  logic s0_valid;
  job_e s0_kind;
  tag_t s0_tag;

  assign retire_request = rl_nonempty & (pcie_bme_i | fn_quiesce_i) & rl_pop_allowed;

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_retire_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (retire_request),
      .advance_i    (take_rewrite),
      .grant_o      (retire_grant),
      .grant_index_o(retire_index),
      .grant_valid_o(retire_any)
  );

  assign take_rewrite = admit && retire_any;
  assign cpl_ready_o = admit && !retire_any && (!pick_valid_q || !prefer_drain_q);
  assign take_new = cpl_valid_i && cpl_ready_o;
  assign take_drain = admit && !retire_any && pick_valid_q && (prefer_drain_q || !cpl_valid_i);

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
    end else if (pick_load) begin
      pick_valid_q <= 1'b1;
      pick_cq_q <= drain_index;
    end else if (take_drain) begin
      pick_valid_q <= 1'b0;
    end
  end

  assign rl_pop = take_rewrite;
  assign rl_pop_fn = fn_t'(retire_index);
  assign pl_pop = take_drain;

  assign s0_valid = take_rewrite || take_drain || take_new;

  always_comb begin
    if (take_rewrite) begin
      s0_kind = JobRewrite;
      s0_tag  = rl_pop_tag;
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
  slot_t slot_read;
  logic slot_write;
  slot_t slot_write_data;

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

  hal_ram_1r1w #(
      .WIDTH($bits(slot_t)),
      .DEPTH(NUM_TAGS)
  ) u_slot (
      .clk_i          (clk_i),
      .read_enable_i  (take_rewrite),
      .read_address_i (s0_tag),
      .read_data_o    (slot_read),
      .write_enable_i (slot_write),
      .write_address_i(s3_tag_q),
      .write_data_i   (slot_write_data)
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
      s2_slot_q <= slot_read;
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
  assign list_busy = pl_nonempty[s2_cq_q] || (s3_valid_q && s3_action_q == ActPark &&
      s3_cq_q == s2_cq_q) || (s1_valid_q && s1_kind_q == JobDrain && s1_cq_q == s2_cq_q);

  always_comb begin
    if (fn_quiesce_i[s2_fn_q]) begin
      s2_action = ActDrop;
    end else if (s2_kind_q == JobRewrite) begin
      s2_action = ActRewrite;
    end else if (s2_kind_q == JobDrain) begin
      s2_action = ActPost;
    end else if (!pcie_bme_i[s2_fn_q] || full || list_busy) begin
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
      d4_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      d4_valid_q <= s3_valid_q && s3_kind_q == JobDrain;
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
      s3_next_tail_q <= next_tail;
      s3_next_phase_q <= next_phase;
      s3_base_q <= state.base;
      s3_vector_q <= state.vector;
      s3_ien_q <= state.ien;
      s3_cqe_q <= s2_cqe;
    end
    if (s3_valid_q) begin
      d4_cq_q <= s3_cq_q;
    end
  end

  // stage 3: commit
  logic s3_post;
  logic out_push;
  logic out_push_ready;
  out_t out_push_data;
  logic drop_push;
  logic drop_push_ready;

  assign s3_post = s3_valid_q && s3_action_q == ActPost;
  assign out_push = s3_valid_q && (s3_action_q == ActPost || s3_action_q == ActRewrite);
  assign drop_push = s3_valid_q && s3_action_q == ActDrop;
  assign pl_append = s3_valid_q && s3_action_q == ActPark;

  assign cq_wr_valid_o = s3_post;
  assign cq_wr_idx_o = s3_cq_q;
  assign cq_wr_tail_o = s3_next_tail_q;
  assign cq_wr_phase_o = s3_next_phase_q;

  assign slot_write = s3_post;
  assign slot_write_data = '{
          slot: s3_slot_q,
          phase: s3_cqe_q.phase,
          sqhd: qptr_t'(s3_cqe_q.sqhd)
      };

  always_comb begin
    out_push_data.req.addr = {s3_base_q, MIN_PAGE_SHIFT'(0)} +
        haddr_t'({s3_slot_q, $clog2(CQE_BYTES)'(0)});
    out_push_data.req.length = CHUNK_LEN_W'(CQE_BYTES);
    out_push_data.req.fn = s3_fn_q;
    out_push_data.req.cookie = DMA_COOKIE_W'(s3_tag_q);
    out_push_data.cqe = s3_cqe_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_fn_q <= '0;
    end else if (pl_append) begin
      cq_fn_q[s3_cq_q] <= s3_fn_q;
    end
  end

  // entry write requests, each followed by its one beat
  logic out_valid;
  out_t out_data;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  logic beat_push_ready;
  hal_cqe_t beat_cqe;
  logic req_fire;

  hal_fifo #(
      .data_t(out_t),
      .DEPTH (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_push_data),
      .out_valid_o(out_valid),
      .out_ready_i(req_fire),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  assign wr_req_valid_o = out_valid && 32'(beat_count) < BeatDepth;
  assign wr_req_o = out_data.req;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;

  hal_fifo #(
      .data_t(hal_cqe_t),
      .DEPTH (BeatDepth)
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire),
      .in_ready_o (beat_push_ready),
      .in_data_i  (out_data.cqe),
      .out_valid_o(wr_beat_valid_o),
      .out_ready_i(wr_beat_ready_i),
      .out_data_o (beat_cqe),
      .count_o    (beat_count)
  );

  // the entry is repeated in every 16-byte lane and the strobes pick one
  assign wr_beat_o.data = {(HOST_DATA_W / $bits(hal_cqe_t)) {beat_cqe}};
  assign wr_beat_o.last = 1'b1;

  // write responses
  notice_t notice;
  logic notice_write;
  notice_t notice_write_data;
  logic rsp_free;
  logic irq_push;
  logic irq_push_ready;
  hal_irq_event_t irq_push_data;

  assign notice_write = s3_post;
  assign notice_write_data = '{fn: s3_fn_q, cq: s3_cq_q, vector: s3_vector_q, ien: s3_ien_q};

  hal_ram_1r1w #(
      .WIDTH($bits(notice_t)),
      .DEPTH(NUM_TAGS)
  ) u_notice (
      .clk_i          (clk_i),
      .read_enable_i  (wr_rsp_valid_i),
      .read_address_i (tag_t'(wr_rsp_i.cookie)),
      .read_data_o    (notice),
      .write_enable_i (notice_write),
      .write_address_i(s3_tag_q),
      .write_data_i   (notice_write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_tag_q   <= '0;
      rsp_resp_q  <= DMA_OK;
    end else begin
      rsp_valid_q <= wr_rsp_valid_i;
      if (wr_rsp_valid_i) begin
        rsp_tag_q  <= tag_t'(wr_rsp_i.cookie);
        rsp_resp_q <= wr_rsp_i.resp;
      end
    end
  end

  assign rsp_free = rsp_valid_q && rsp_resp_q != DMA_RETIRED;
  assign rl_append = rsp_valid_q && rsp_resp_q == DMA_RETIRED;
  assign rl_append_fn = notice.fn;
  assign fatal_valid_o = rsp_valid_q && rsp_resp_q == DMA_ERROR;
  assign fatal_fn_o = notice.fn;

  // a function in reset gets no interrupt for its last entries
  assign irq_push = rsp_valid_q && rsp_resp_q == DMA_OK && !fn_quiesce_i[notice.fn];
  assign irq_push_data = '{
          fn: notice.fn,
          cqidx: notice.cq,
          vector: notice.vector,
          ien: notice.ien,
          admin: notice.cq >= qidx_t'(ADMIN_QIDX_BASE)
      };

  hal_fifo #(
      .data_t(hal_irq_event_t),
      .DEPTH (IrqDepth)
  ) u_irq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (irq_push),
      .in_ready_o (irq_push_ready),
      .in_data_i  (irq_push_data),
      .out_valid_o(irq_valid_o),
      .out_ready_i(irq_ready_i),
      .out_data_o (irq_o),
      .count_o    (irq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + issued_t'(out_push) - issued_t'(rsp_valid_q);
    end
  end

  // freed tags, write responses ahead of dropped completions
  logic drop_valid;
  tag_t drop_tag;

  hal_fifo #(
      .data_t(tag_t),
      .DEPTH (DropDepth)
  ) u_drop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drop_push),
      .in_ready_o (drop_push_ready),
      .in_data_i  (s3_tag_q),
      .out_valid_o(drop_valid),
      .out_ready_i(!rsp_free),
      .out_data_o (drop_tag),
      .count_o    (drop_count)
  );

  assign free_valid_o = rsp_free || drop_valid;
  assign free_tag_o   = rsp_free ? rsp_tag_q : drop_tag;

  // assertions

  `HAL_ASSERT_KNOWN(cpl_ready_known_a, cpl_ready_o)
  `HAL_ASSERT_KNOWN(ctx_rd_valid_known_a, ctx_rd_valid_o)
  `HAL_ASSERT_KNOWN(cq_wr_valid_known_a, cq_wr_valid_o)
  `HAL_ASSERT_KNOWN(wr_req_valid_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(wr_beat_valid_known_a, wr_beat_valid_o)
  `HAL_ASSERT_KNOWN(free_valid_known_a, free_valid_o)
  `HAL_ASSERT_KNOWN(irq_valid_known_a, irq_valid_o)
  `HAL_ASSERT_KNOWN(fatal_valid_known_a, fatal_valid_o)
  `HAL_ASSERT(wr_req_stable_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable
                               (wr_req_o))
  `HAL_ASSERT(wr_beat_stable_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                                (wr_beat_o))
  `HAL_ASSERT(irq_stable_a, irq_valid_o && !irq_ready_i |=> irq_valid_o && $stable(irq_o))
  `HAL_ASSERT(out_no_overflow_a, out_push |-> out_push_ready)
  `HAL_ASSERT(drop_no_overflow_a, drop_push |-> drop_push_ready)
  `HAL_ASSERT(irq_no_overflow_a, irq_push |-> irq_push_ready)
  `HAL_ASSERT(beat_no_overflow_a, req_fire |-> beat_push_ready)
  `HAL_ASSERT(issued_range_a, 32'(issued_q) + 32'(irq_count) <= IrqDepth)
  `HAL_ASSERT(issued_no_underflow_a, rsp_valid_q |-> issued_q != '0)
  `HAL_ASSERT(admin_queue_a,
              s1_valid_q |-> ctx_i.admin == (ctx_i.cqidx >= qidx_t'(ADMIN_QIDX_BASE)))
  `HAL_ASSERT(drain_queue_a, s1_valid_q && s1_kind_q == JobDrain |-> ctx_i.cqidx == s1_cq_q)
  `HAL_ASSERT(post_valid_queue_a, s2_valid_q && s2_action == ActPost |-> state.valid)
  `HAL_ASSERT(post_function_a, s2_valid_q && s2_action != ActDrop |-> state.fn == s2_fn_q)
  `HAL_ASSERT(never_post_full_a, s2_valid_q && s2_action == ActPost |-> !full)
  `HAL_ASSERT(drain_has_space_a, s2_valid_q && s2_kind_q == JobDrain |-> s2_action != ActPark)
  `HAL_ASSERT(pick_nonempty_a, pick_valid_q |-> pl_nonempty[pick_cq_q])
  `HAL_ASSERT(one_source_a, $onehot0({take_rewrite, take_drain, take_new}))

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_clear_checks
    `HAL_ASSERT(park_empty_at_clear_a, fn_clear_i[cq_fn_q[q]] |-> !pl_nonempty[q])
  end

  `HAL_COVER(bypass_c, s2_valid_q && bypass)
  `HAL_COVER(park_full_c, s2_valid_q && s2_kind_q == JobNew && full)
  `HAL_COVER(park_behind_list_c, s2_valid_q && s2_kind_q == JobNew && !full && list_busy)
  `HAL_COVER(
      head_db_during_park_c,
      cq_head_db_valid_i && s3_valid_q && s3_action_q == ActPark && cq_head_db_idx_i == s3_cq_q)
  `HAL_COVER(rewrite_c, s3_valid_q && s3_action_q == ActRewrite)
  `HAL_COVER(drop_c, drop_push)
  `HAL_COVER(drain_and_new_c, pick_valid_q && cpl_valid_i)

`ifndef SYNTHESIS
  // shadow state: tags held, acceptance order per cq, writes awaiting response
  logic [NUM_TAGS-1:0] held_shadow;
  logic [NUM_TAGS-1:0] writing_shadow;
  longint unsigned accept_count;
  longint unsigned accept_order[NUM_TAGS];
  longint unsigned posted_order[NUM_QUEUES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_shadow <= '0;
      writing_shadow <= '0;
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
      if (out_push) begin
        writing_shadow[s3_tag_q] <= 1'b1;
      end
      if (rsp_valid_q) begin
        writing_shadow[rsp_tag_q] <= 1'b0;
      end
      if (s3_post) begin
        posted_order[s3_cq_q] <= accept_order[s3_tag_q];
      end
    end
  end

  `HAL_ASSERT(accept_free_tag_a, take_new |-> !held_shadow[cpl_i.tag])
  `HAL_ASSERT(free_held_tag_a, free_valid_o |-> held_shadow[free_tag_o])
  `HAL_ASSERT(post_in_order_a, s3_post |-> accept_order[s3_tag_q] > posted_order[s3_cq_q])
  `HAL_ASSERT(response_expected_a, rsp_valid_q |-> writing_shadow[rsp_tag_q])
  `HAL_ASSERT(irq_after_response_a,
              irq_push |-> rsp_valid_q && rsp_resp_q == DMA_OK && writing_shadow[rsp_tag_q])
  `HAL_ASSERT(no_write_while_writing_a, out_push |-> !writing_shadow[s3_tag_q])
`endif

endmodule
