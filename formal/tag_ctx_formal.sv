module tag_ctx_formal
  import hal_pkg::*;
#(
    parameter int unsigned TAGS = 4,
    parameter int unsigned FUNCTIONS = 2,
    parameter int unsigned QUEUES = 2,
    localparam int unsigned TagIndexWidth = (TAGS > 1) ? $clog2(TAGS) : 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input hal_quota_t [NUM_FN-1:0] quota_i,
    input logic                    reserve_valid_i,
    input hal_reserve_t            reserve_i,
    input logic                    unreserve_valid_i,
    input hal_reserve_t            unreserve_i,
    input logic                    tag_ready_i,
    input logic                    ctx_wr_valid_i,
    input tag_t                    ctx_wr_tag_i,
    input fn_t                     ctx_wr_fn_i,
    input qidx_t                   ctx_wr_sq_i,
    input logic                    free_valid_i,
    input tag_t                    free_tag_i,
    input logic                    cpl_ready_i
);

  typedef logic [TAG_CNT_W-1:0] count_t;

  logic [NUM_FN-1:0][TAG_CNT_W-1:0] headroom;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] held;
  logic [NUM_QUEUES-1:0] sq_busy;
  logic tags_ready;
  logic tag_valid;
  tag_t tag;
  hal_ctx_t ctx_write;
  logic unused_ready;
  hal_ctx_cpl_t unused_cpl_ctx;
  hal_ctx_be_t unused_be_ctx;
  hal_ctx_data_t unused_walk_ctx;
  hal_ctx_data_t unused_h2d_ctx;
  hal_ctx_data_t unused_d2h_ctx;
  logic unused_dec_ready;
  logic unused_adm_ready;
  logic unused_walk_ready;
  logic unused_cpl_valid;
  hal_cpl_req_t unused_cpl;

  always_comb begin
    ctx_write = '0;
    ctx_write.cpl.fn = ctx_wr_fn_i;
    ctx_write.cpl.sq = ctx_wr_sq_i;
  end

  hal_tag_ctx #(
      .TAGS(TAGS)
  ) u_ctx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .quota_i             (quota_i),
      .reserve_valid_i     (reserve_valid_i),
      .reserve_i           (reserve_i),
      .unreserve_valid_i   (unreserve_valid_i),
      .unreserve_i         (unreserve_i),
      .slot_headroom_o     (headroom),
      .fn_tags_held_o      (held),
      .sq_busy_o           (sq_busy),
      .tags_ready_o        (tags_ready),
      .tag_valid_o         (tag_valid),
      .tag_ready_i         (tag_ready_i),
      .tag_o               (tag),
      .ctx_wr_valid_i      (ctx_wr_valid_i),
      .ctx_wr_tag_i        (ctx_wr_tag_i),
      .ctx_wr_i            (ctx_write),
      .cpl_ctx_rd_valid_i  (1'b0),
      .cpl_ctx_rd_tag_i    ('0),
      .cpl_ctx_o           (unused_cpl_ctx),
      .be_ctx_rd_valid_i   (1'b0),
      .be_ctx_rd_tag_i     ('0),
      .be_ctx_o            (unused_be_ctx),
      .walk_ctx_rd_valid_i (1'b0),
      .walk_ctx_rd_tag_i   ('0),
      .walk_ctx_o          (unused_walk_ctx),
      .h2d_ctx_rd_valid_i  (1'b0),
      .h2d_ctx_rd_tag_i    ('0),
      .h2d_ctx_o           (unused_h2d_ctx),
      .d2h_ctx_rd_valid_i  (1'b0),
      .d2h_ctx_rd_tag_i    ('0),
      .d2h_ctx_o           (unused_d2h_ctx),
      .dec_cpl_valid_i     (1'b0),
      .dec_cpl_ready_o     (unused_dec_ready),
      .dec_cpl_i           ('0),
      .adm_cpl_valid_i     (1'b0),
      .adm_cpl_ready_o     (unused_adm_ready),
      .adm_cpl_i           ('0),
      .walk_cpl_valid_i    (1'b0),
      .walk_cpl_ready_o    (unused_walk_ready),
      .walk_cpl_i          ('0),
      .be_cpl_valid_i      (1'b0),
      .be_cpl_i            ('0),
      .data_inc_valid_i    (1'b0),
      .data_inc_tag_i      ('0),
      .data_dec_valid_i    (1'b0),
      .data_dec_tag_i      ('0),
      .be_data_err_valid_i (1'b0),
      .be_data_err_tag_i   ('0),
      .dma_data_err_valid_i(1'b0),
      .dma_data_err_tag_i  ('0),
      .wr_issue_valid_i    (1'b0),
      .wr_issue_tag_i      ('0),
      .wr_done_valid_i     (1'b0),
      .wr_done_tag_i       ('0),
      .h2d_done_valid_i    (1'b0),
      .h2d_done_tag_i      ('0),
      .pi_err_valid_i      (1'b0),
      .pi_err_i            ('0),
      .cpl_valid_o         (unused_cpl_valid),
      .cpl_ready_i         (cpl_ready_i),
      .cpl_o               (unused_cpl),
      .free_valid_i        (free_valid_i),
      .free_tag_i          (free_tag_i)
  );

  // reference: tags handed out, tags with a context and their owners
  logic pop;
  logic [TAGS-1:0] held_q;
  logic [TAGS-1:0] written_q;
  fn_t [TAGS-1:0] owner_q;
  qidx_t [TAGS-1:0] queue_q;
  logic release_q;
  fn_t release_fn_q;
  qidx_t release_sq_q;
  count_t [FUNCTIONS-1:0] reserved_q;
  count_t [FUNCTIONS-1:0] allocated_q;
  count_t [FUNCTIONS-1:0] unreserve_late_q;
  count_t [QUEUES-1:0] sq_count_q;
  logic [TagIndexWidth-1:0] free_index;
  logic [TagIndexWidth-1:0] write_index;

  assign pop = tag_valid && tag_ready_i;
  assign free_index = free_tag_i[TagIndexWidth-1:0];
  assign write_index = ctx_wr_tag_i[TagIndexWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      written_q <= '0;
      owner_q <= '0;
      queue_q <= '0;
      release_q <= 1'b0;
      release_fn_q <= '0;
      release_sq_q <= '0;
      reserved_q <= '0;
      allocated_q <= '0;
      unreserve_late_q <= '0;
      sq_count_q <= '0;
    end else begin
      if (pop) begin
        held_q[tag[TagIndexWidth-1:0]] <= 1'b1;
      end
      if (ctx_wr_valid_i) begin
        written_q[write_index] <= 1'b1;
        owner_q[write_index] <= ctx_wr_fn_i;
        queue_q[write_index] <= ctx_wr_sq_i;
      end
      if (free_valid_i) begin
        held_q[free_index] <= 1'b0;
        written_q[free_index] <= 1'b0;
      end
      release_q <= free_valid_i;
      release_fn_q <= owner_q[free_index];
      release_sq_q <= queue_q[free_index];

      for (int unsigned f = 0; f < FUNCTIONS; f++) begin
        count_t reserved;
        count_t allocated;
        reserved = reserved_q[f];
        allocated = allocated_q[f];
        if (reserve_valid_i && reserve_i.fn == fn_t'(f)) begin
          reserved = reserved + count_t'(reserve_i.count);
        end
        if (unreserve_valid_i && unreserve_i.fn == fn_t'(f)) begin
          reserved = reserved - count_t'(unreserve_i.count);
        end
        if (ctx_wr_valid_i && ctx_wr_fn_i == fn_t'(f)) begin
          reserved  = reserved - count_t'(1);
          allocated = allocated + count_t'(1);
        end
        if (release_q && release_fn_q == fn_t'(f)) begin
          allocated = allocated - count_t'(1);
        end
        reserved_q[f]  <= reserved;
        allocated_q[f] <= allocated;
        unreserve_late_q[f] <= (unreserve_valid_i && unreserve_i.fn == fn_t'(f)) ?
            count_t'(unreserve_i.count) : '0;
      end

      for (int unsigned q = 0; q < QUEUES; q++) begin
        count_t count;
        count = sq_count_q[q];
        if (reserve_valid_i && reserve_i.sq == qidx_t'(q)) begin
          count = count + count_t'(reserve_i.count);
        end
        if (unreserve_valid_i && unreserve_i.sq == qidx_t'(q)) begin
          count = count - count_t'(unreserve_i.count);
        end
        if (release_q && release_sq_q == qidx_t'(q)) begin
          count = count - count_t'(1);
        end
        sq_count_q[q] <= count;
      end
    end
  end

  // reservations not yet written, per function and per queue
  count_t write_reserved;
  count_t unreserve_reserved;

  assign write_reserved = (32'(ctx_wr_fn_i) < FUNCTIONS) ? reserved_q[ctx_wr_fn_i] : '0;
  assign unreserve_reserved = (32'(unreserve_i.fn) < FUNCTIONS) ? reserved_q[unreserve_i.fn] : '0;

  // environment
  logic reserve_legal;
  logic unreserve_legal;
  logic write_legal;
  logic free_legal;
  logic quota_legal;

  assign reserve_legal = !reserve_valid_i ||
      (32'(reserve_i.fn) < FUNCTIONS && 32'(reserve_i.sq) < QUEUES && reserve_i.count != '0 &&
       32'(reserve_i.count) <= MAX_PICK && count_t'(reserve_i.count) <= headroom[reserve_i.fn]);
  assign unreserve_legal = !unreserve_valid_i ||
      (32'(unreserve_i.fn) < FUNCTIONS && 32'(unreserve_i.sq) < QUEUES && unreserve_i.count != '0 &&
       count_t'(unreserve_i.count) + count_t'(ctx_wr_valid_i && ctx_wr_fn_i == unreserve_i.fn) <=
       unreserve_reserved);
  assign write_legal = !ctx_wr_valid_i ||
      (32'(ctx_wr_tag_i) < TAGS && held_q[write_index] && !written_q[write_index] &&
       32'(ctx_wr_fn_i) < FUNCTIONS && 32'(ctx_wr_sq_i) < QUEUES && write_reserved != '0 &&
       !(free_valid_i && free_tag_i == ctx_wr_tag_i));
  assign free_legal = !free_valid_i || (32'(free_tag_i) < TAGS && written_q[free_index]);

  always_comb begin
    quota_legal = 1'b1;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (quota_i[f].tag_min > quota_i[f].tag_max || 32'(quota_i[f].tag_max) > TAGS) begin
        quota_legal = 1'b0;
      end
    end
  end

  // properties
  logic count_matches;
  logic pop_free;
  logic tag_in_range;
  logic held_matches;
  logic busy_matches;
  int unsigned held_tags;

  always_comb begin
    held_tags = 0;
    for (int unsigned t = 0; t < TAGS; t++) begin
      held_tags += int'(held_q[t]);
    end
  end

  assign count_matches = !tags_ready || held_tags + 32'(u_ctx.free_list_count) == TAGS;
  assign pop_free = !pop || !held_q[tag[TagIndexWidth-1:0]];
  assign tag_in_range = !tag_valid || 32'(tag) < TAGS;

  always_comb begin
    held_matches = 1'b1;
    busy_matches = 1'b1;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (f < FUNCTIONS) begin
        // an unreserve reaches the held count a cycle late
        if (held[f] != reserved_q[f] + allocated_q[f] + unreserve_late_q[f]) begin
          held_matches = 1'b0;
        end
      end else if (held[f] != '0) begin
        held_matches = 1'b0;
      end
    end
    for (int unsigned q = 0; q < QUEUES; q++) begin
      if (sq_busy[q] != (sq_count_q[q] != '0)) begin
        busy_matches = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (reserve_legal);
    assume (unreserve_legal);
    assume (write_legal);
    assume (free_legal);
    assume (quota_legal);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (count_matches);
      assert (pop_free);
      assert (tag_in_range);
      assert (held_matches);
      assert (busy_matches);
    end
  end
`endif

endmodule
