module cq_post_formal
  import hal_pkg::*;
  import hal_cq_pkg::*;
#(
    parameter int unsigned QUEUES = 2,
    parameter int unsigned TAGS = 4,
    parameter int unsigned SLOTS = 3,
    localparam int unsigned TagIndexWidth = (TAGS > 1) ? $clog2(TAGS) : 1,
    localparam int unsigned QueueWidth = (QUEUES > 1) ? $clog2(QUEUES) : 1,
    localparam int unsigned Writes = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  cpl_valid_i,
    input tag_t                  cpl_tag_i,
    input logic [QueueWidth-1:0] cpl_cq_i,
    input logic [QUEUES-1:0]     bme_i,
    input logic                  doorbell_valid_i,
    input logic [QueueWidth-1:0] doorbell_cq_i,
    input qptr_t                 doorbell_head_i,
    input logic                  wr_req_ready_i,
    input logic                  wr_beat_ready_i,
    input logic                  wr_rsp_valid_i,
    input logic                  irq_ready_i
);

  typedef logic [TagIndexWidth-1:0] tag_index_t;
  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [7:0] sequence_t;

  typedef struct packed {
    tag_t   tag;
    queue_t cq;
    qptr_t  slot;
    logic   retired;
  } write_t;

  localparam qptr_t Size = qptr_t'(SLOTS - 1);

  function automatic qptr_t next_slot(qptr_t slot);
    return (slot == Size) ? '0 : slot + qptr_t'(1);
  endfunction

  function automatic qptr_t distance(qptr_t from, qptr_t to);
    return (to >= from) ? to - from : to + qptr_t'(SLOTS) - from;
  endfunction

  // design, the posting pipeline and the store as the block joins them
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic ctx_rd_valid;
  tag_t ctx_rd_tag;
  hal_ctx_cpl_t ctx_q;
  logic cq_rd_valid;
  qidx_t cq_rd_idx;
  hal_cq_state_t cq_state_q;
  qidx_t unused_sqhd_sq;
  logic cq_wr_valid;
  qidx_t cq_wr_idx;
  qptr_t cq_wr_tail;
  logic cq_wr_phase;
  logic head_db_valid_q;
  qidx_t head_db_idx_q;
  logic [QUEUES-1:0] space_q;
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
  logic wr_req_valid;
  hal_dma_wr_req_t wr_req;
  logic wr_beat_valid;
  hal_dma_wr_beat_t wr_beat;
  hal_dma_wr_rsp_t wr_rsp;
  logic free_valid;
  tag_t free_tag;
  logic irq_valid;
  hal_irq_event_t unused_irq;
  logic unused_fatal_valid;
  fn_t unused_fatal_fn;
  logic [NUM_FN-1:0] bme;

  assign bme = NUM_FN'(bme_i);

  hal_cq_post #(
      .QUEUES(QUEUES)
  ) u_post (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_ready_o       (cpl_ready),
      .cpl_i             (cpl),
      .ctx_rd_valid_o    (ctx_rd_valid),
      .ctx_rd_tag_o      (ctx_rd_tag),
      .ctx_i             (ctx_q),
      .cq_rd_valid_o     (cq_rd_valid),
      .cq_rd_idx_o       (cq_rd_idx),
      .cq_rd_state_i     (cq_state_q),
      .sqhd_rd_sq_o      (unused_sqhd_sq),
      .sqhd_rd_head_i    ('0),
      .cq_wr_valid_o     (cq_wr_valid),
      .cq_wr_idx_o       (cq_wr_idx),
      .cq_wr_tail_o      (cq_wr_tail),
      .cq_wr_phase_o     (cq_wr_phase),
      .cq_head_db_valid_i(head_db_valid_q),
      .cq_head_db_idx_i  (head_db_idx_q),
      .cq_space_i        (space_q),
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
      .fn_hold_i         (fn_hold),
      .pcie_bme_i        (bme),
      .fn_quiesce_i      ('0),
      .fn_clear_i        ('0)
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
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (wr_beat),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp),
      .free_valid_o   (free_valid),
      .free_tag_o     (free_tag),
      .irq_valid_o    (irq_valid),
      .fn_hold_o      (fn_hold),
      .irq_ready_i    (irq_ready_i),
      .irq_o          (unused_irq),
      .pcie_bme_i     (bme),
      .fn_quiesce_i   ('0),
      .fn_clear_i     ('0),
      .fatal_valid_o  (unused_fatal_valid),
      .fatal_fn_o     (unused_fatal_fn)
  );

  // completions carry their cq and a per-cq sequence number in the command identifier
  logic take_new;
  logic [TAGS-1:0] busy_q;
  logic [TAGS-1:0] answered_q;
  queue_t [TAGS-1:0] tag_cq_q;
  logic [TAGS-1:0][15:0] tag_cid_q;
  sequence_t [QUEUES-1:0] accepted_q;
  logic [15:0] new_cid;
  tag_index_t cpl_index;

  assign take_new = cpl_valid_i && cpl_ready;
  assign cpl_index = cpl_tag_i[TagIndexWidth-1:0];
  assign new_cid = {cpl_cq_i, 7'(0), accepted_q[cpl_cq_i]};

  always_comb begin
    cpl = '0;
    cpl.tag = cpl_tag_i;
    cpl.dw0 = 32'(cpl_tag_i);
  end

  // context table, written when the command was decoded, so a new completion reads its own
  always_ff @(posedge clk_i) begin
    if (ctx_rd_valid) begin
      ctx_q <= '0;
      ctx_q.fn <= fn_t'(take_new ? cpl_cq_i : tag_cq_q[ctx_rd_tag[TagIndexWidth-1:0]]);
      ctx_q.cqidx <= qidx_t'(take_new ? cpl_cq_i : tag_cq_q[ctx_rd_tag[TagIndexWidth-1:0]]);
      ctx_q.cid <= take_new ? new_cid : tag_cid_q[ctx_rd_tag[TagIndexWidth-1:0]];
    end
  end

  // cq table with the read timing and forwarding of the queue state block
  qptr_t [QUEUES-1:0] tail_q;
  qptr_t [QUEUES-1:0] head_q;
  logic [QUEUES-1:0] phase_q;
  queue_t wr_cq;
  queue_t rd_cq;

  assign wr_cq = cq_wr_idx[QueueWidth-1:0];
  assign rd_cq = cq_rd_idx[QueueWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
      phase_q <= '1;
      space_q <= '0;
      head_db_valid_q <= 1'b0;
      head_db_idx_q <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        qptr_t tail;
        qptr_t head;
        tail = (cq_wr_valid && wr_cq == queue_t'(q)) ? cq_wr_tail : tail_q[q];
        head = (doorbell_valid_i && doorbell_cq_i == queue_t'(q)) ? doorbell_head_i : head_q[q];
        tail_q[q] <= tail;
        head_q[q] <= head;
        if (cq_wr_valid && wr_cq == queue_t'(q)) begin
          phase_q[q] <= cq_wr_phase;
        end
        space_q[q] <= next_slot(tail) != head;
      end
      head_db_valid_q <= doorbell_valid_i;
      head_db_idx_q <= qidx_t'(doorbell_cq_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cq_rd_valid) begin
      cq_state_q <= '0;
      cq_state_q.base <= page_addr_t'(rd_cq) + page_addr_t'(1);
      cq_state_q.size <= Size;
      cq_state_q.tail <= (cq_wr_valid && wr_cq == rd_cq) ? cq_wr_tail : tail_q[rd_cq];
      cq_state_q.phase <= (cq_wr_valid && wr_cq == rd_cq) ? cq_wr_phase : phase_q[rd_cq];
      cq_state_q.head <= (doorbell_valid_i && doorbell_cq_i == rd_cq) ? doorbell_head_i :
          head_q[rd_cq];
      cq_state_q.ien <= 1'b1;
      cq_state_q.vector <= vec_t'(rd_cq);
      cq_state_q.fn <= fn_t'(rd_cq);
      cq_state_q.valid <= 1'b1;
    end
  end

  qptr_t [SLOTS-1:0] consumed_slot;

  // host memory: the identifier each slot must receive, from the posts in order
  sequence_t [QUEUES-1:0] posted_q;
  logic [QUEUES-1:0][SLOTS-1:0][15:0] expect_q;
  queue_t post_cq;
  logic [15:0] post_cid;

  assign post_cq  = wr_cq;
  assign post_cid = entry.cqe.cid;

  // entry writes: requests, then their beats, then responses in order. As in
  // the dma, a request is retired when its function is off in the cycle it is
  // accepted, and only the others reach host memory, in beat order.
  write_t [Writes-1:0] beat_queue_q;
  logic [2:0] beat_count_q;
  write_t [Writes-1:0] response_queue_q;
  logic [QUEUES-1:0][SLOTS-1:0] written_q;
  logic [2:0] response_count_q;
  qptr_t [QUEUES-1:0] write_next_q;
  logic req_fire;
  logic beat_fire;
  write_t req_write;
  hal_cqe_t beat_cqe;

  assign req_fire = wr_req_valid && wr_req_ready_i;
  assign beat_fire = wr_beat_valid && wr_beat_ready_i;
  assign req_write = '{
          tag: tag_t'(wr_req.cookie),
          cq: queue_t'(wr_req.addr[MIN_PAGE_SHIFT+:QueueWidth+1] - 1'b1),
          slot: qptr_t'(wr_req.addr[MIN_PAGE_SHIFT-1:$clog2(CQE_BYTES)]),
          retired: !bme[wr_req.fn]
      };
  assign beat_cqe = wr_beat.data[$bits(hal_cqe_t)-1:0];
  assign wr_rsp = '{
          cookie: DMA_COOKIE_W'(response_queue_q[0].tag),
          resp: response_queue_q[0].retired ? DMA_RETIRED : DMA_OK
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      answered_q <= '0;
      tag_cq_q <= '0;
      tag_cid_q <= '0;
      accepted_q <= '0;
      posted_q <= '0;
      expect_q <= '0;
      beat_queue_q <= '0;
      beat_count_q <= '0;
      response_queue_q <= '0;
      response_count_q <= '0;
      written_q <= '0;
      write_next_q <= '0;
    end else begin
      if (take_new) begin
        busy_q[cpl_index] <= 1'b1;
        answered_q[cpl_index] <= 1'b0;
        tag_cq_q[cpl_index] <= cpl_cq_i;
        tag_cid_q[cpl_index] <= new_cid;
        accepted_q[cpl_cq_i] <= accepted_q[cpl_cq_i] + 1'b1;
      end
      if (free_valid) begin
        busy_q[free_tag[TagIndexWidth-1:0]] <= 1'b0;
      end
      // the host reads the entries the doorbell passes over
      if (doorbell_valid_i) begin
        for (int unsigned i = 0; i < SLOTS; i++) begin
          if (qptr_t'(i) < distance(head_q[doorbell_cq_i], doorbell_head_i)) begin
            written_q[doorbell_cq_i][consumed_slot[i]] <= 1'b0;
          end
        end
      end
      if (cq_wr_valid) begin
        posted_q[post_cq] <= posted_q[post_cq] + 1'b1;
        expect_q[post_cq][entry_slot.slot] <= post_cid;
      end

      if (beat_fire) begin
        for (int unsigned i = 0; i + 1 < Writes; i++) begin
          beat_queue_q[i] <= beat_queue_q[i+1];
        end
      end
      if (req_fire) begin
        beat_queue_q[beat_count_q-3'(beat_fire)] <= req_write;
      end
      beat_count_q <= beat_count_q + 3'(req_fire) - 3'(beat_fire);

      if (wr_rsp_valid_i) begin
        for (int unsigned i = 0; i + 1 < Writes; i++) begin
          response_queue_q[i] <= response_queue_q[i+1];
        end
        if (!response_queue_q[0].retired) begin
          answered_q[response_queue_q[0].tag[TagIndexWidth-1:0]] <= 1'b1;
          written_q[response_queue_q[0].cq][response_queue_q[0].slot] <= 1'b1;
        end
      end
      if (beat_fire) begin
        response_queue_q[response_count_q-3'(wr_rsp_valid_i)] <= beat_queue_q[0];
        if (!beat_queue_q[0].retired) begin
          write_next_q[beat_queue_q[0].cq] <= next_slot(beat_queue_q[0].slot);
        end
      end
      response_count_q <= response_count_q + 3'(beat_fire) - 3'(wr_rsp_valid_i);
    end
  end

  // the host moves its head only over entries it has seen written
  logic doorbell_seen;

  always_comb begin
    doorbell_seen = 1'b1;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      qptr_t sum;
      sum = head_q[doorbell_cq_i] + qptr_t'(i);
      consumed_slot[i] = (sum > Size) ? sum - qptr_t'(SLOTS) : sum;
      if (qptr_t'(i) < distance(head_q[doorbell_cq_i], doorbell_head_i) &&
          !written_q[doorbell_cq_i][consumed_slot[i]]) begin
        doorbell_seen = 1'b0;
      end
    end
  end

  // environment
  logic accept_legal;
  logic doorbell_legal;
  logic response_legal;
  logic bme_legal;

  assign accept_legal = !cpl_valid_i ||
      (32'(cpl_tag_i) < TAGS && !busy_q[cpl_index] && 32'(cpl_cq_i) < QUEUES);
  assign doorbell_legal = !doorbell_valid_i ||
      (32'(doorbell_cq_i) < QUEUES && doorbell_head_i <= Size &&
       distance(head_q[doorbell_cq_i], doorbell_head_i) <=
       distance(head_q[doorbell_cq_i], tail_q[doorbell_cq_i]) && doorbell_seen);
  assign response_legal = !wr_rsp_valid_i || response_count_q != '0;
  assign bme_legal = 1'b1;

  // properties
  logic post_in_order;
  logic post_with_room;
  logic post_at_tail;
  logic write_to_its_slot;
  logic write_in_slot_order;
  logic free_after_answer;
  logic queues_bounded;

  assign post_in_order = !cq_wr_valid ||
      (32'(cq_wr_idx) < QUEUES && post_cid == {post_cq, 7'(0), posted_q[post_cq]});
  assign post_with_room = !cq_wr_valid || distance(head_q[post_cq], tail_q[post_cq]) < Size;
  assign post_at_tail = !cq_wr_valid ||
      (entry_slot.slot == tail_q[post_cq] && cq_wr_tail == next_slot(tail_q[post_cq]));
  assign write_to_its_slot = !beat_fire ||
      (beat_count_q != '0 && beat_cqe.cid == expect_q[beat_queue_q[0].cq][beat_queue_q[0].slot]);
  assign write_in_slot_order = !beat_fire || beat_count_q == '0 || beat_queue_q[0].retired ||
      beat_queue_q[0].slot == write_next_q[beat_queue_q[0].cq];
  assign free_after_answer = !free_valid ||
      (32'(free_tag) < TAGS && busy_q[free_tag[TagIndexWidth-1:0]] &&
       answered_q[free_tag[TagIndexWidth-1:0]]);
  assign queues_bounded = 32'(beat_count_q) <= Writes && 32'(response_count_q) <= Writes;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (accept_legal);
    assume (doorbell_legal);
    assume (response_legal);
    assume (bme_legal);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (post_in_order);
      assert (post_with_room);
      assert (post_at_tail);
      assert (write_to_its_slot);
      assert (write_in_slot_order);
      assert (free_after_answer);
      assert (queues_bounded);
    end
  end
`endif

endmodule
