module hal_tag_ctx
  import hal_pkg::*;
#(
    parameter int unsigned TAGS = NUM_TAGS
) (
    input logic clk_i,
    input logic rst_ni,

    // quotas and reservations
    input  hal_quota_t   [    NUM_FN-1:0]                quota_i,
    input  logic                                         reserve_valid_i,
    input  hal_reserve_t                                 reserve_i,
    input  logic                                         unreserve_valid_i,
    input  hal_reserve_t                                 unreserve_i,
    output logic         [    NUM_FN-1:0][TAG_CNT_W-1:0] slot_headroom_o,
    output logic         [    NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held_o,
    output logic         [NUM_QUEUES-1:0]                sq_busy_o,

    // free list
    output logic tags_ready_o,
    output logic tag_valid_o,
    input  logic tag_ready_i,
    output tag_t tag_o,

    // context write and read ports
    input  logic          ctx_wr_valid_i,
    input  tag_t          ctx_wr_tag_i,
    input  hal_ctx_t      ctx_wr_i,
    input  logic          cpl_ctx_rd_valid_i,
    input  tag_t          cpl_ctx_rd_tag_i,
    output hal_ctx_cpl_t  cpl_ctx_o,
    input  logic          be_ctx_rd_valid_i,
    input  tag_t          be_ctx_rd_tag_i,
    output hal_ctx_be_t   be_ctx_o,
    input  logic          walk_ctx_rd_valid_i,
    input  tag_t          walk_ctx_rd_tag_i,
    output hal_ctx_walk_t walk_ctx_o,
    input  logic          h2d_ctx_rd_valid_i,
    input  tag_t          h2d_ctx_rd_tag_i,
    output hal_ctx_data_t h2d_ctx_o,
    input  logic          d2h_ctx_rd_valid_i,
    input  tag_t          d2h_ctx_rd_tag_i,
    output hal_ctx_data_t d2h_ctx_o,

    // completions without data in flight
    input  logic         dec_cpl_valid_i,
    output logic         dec_cpl_ready_o,
    input  hal_cpl_req_t dec_cpl_i,
    input  logic         adm_cpl_valid_i,
    output logic         adm_cpl_ready_o,
    input  hal_cpl_req_t adm_cpl_i,
    input  logic         walk_cpl_valid_i,
    output logic         walk_cpl_ready_o,
    input  hal_cpl_req_t walk_cpl_i,

    // join events
    input logic        be_cpl_valid_i,
    input hal_be_cpl_t be_cpl_i,
    input logic        data_inc_valid_i,
    input tag_t        data_inc_tag_i,
    input logic        data_dec_valid_i,
    input tag_t        data_dec_tag_i,
    input logic        be_data_err_valid_i,
    input tag_t        be_data_err_tag_i,
    input logic        dma_data_err_valid_i,
    input tag_t        dma_data_err_tag_i,
    input logic        wr_issue_valid_i,
    input tag_t        wr_issue_tag_i,
    input logic        wr_done_valid_i,
    input tag_t        wr_done_tag_i,
    input logic        h2d_done_valid_i,
    input tag_t        h2d_done_tag_i,
    input logic        pi_err_valid_i,
    input hal_pi_err_t pi_err_i,

    // completions to post and freed tags
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hal_cpl_req_t cpl_o,
    input  logic         free_valid_i,
    input  tag_t         free_tag_i
);

  `include "hal_assert.svh"

  localparam int unsigned Offers = 3;
  localparam int unsigned SourceDecode = 0;
  localparam int unsigned SourceAdmin = 1;
  localparam int unsigned SourceWalk = 2;
  localparam int unsigned OfferDepth = 2;
  localparam int unsigned OutputDepth = 2;

  // The decoder's queue is deeper, because the decoder runs at exactly its
  // rate and never makes up a cycle in which it is held. At one completion
  // every 2 cycles, 8 entries cover a wait of 15 cycles behind joined ones.
  localparam int unsigned DecodeOfferDepth = 8;

  // Each source holds at most its queue and one waiting offer, so at most 15
  // ranks are in flight (9 of the decoder, 3 each of hal_admin and the
  // walker), fewer than the 16 values of a rank. The joined completions in
  // flight are at most NUM_TAGS.
  localparam int unsigned RankWidth = 4;

  typedef logic [TAG_W:0] count_t;
  typedef logic [RankWidth-1:0] rank_t;

  typedef struct packed {
    count_t joined;
    rank_t  rank;
  } stamp_t;

  typedef struct packed {
    stamp_t       stamp;
    hal_cpl_req_t cpl;
  } stamped_t;

  typedef struct packed {
    fn_t   fn;
    qidx_t sq;
  } record_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // free list, loaded with every tag after reset
  logic [TAG_CNT_W-1:0] init_count_q;
  logic init_active;
  logic tags_ready_q;
  logic free_list_in_valid;
  tag_t free_list_in;
  logic free_list_in_ready;
  logic free_list_out_valid;
  logic [$clog2(TAGS+1)-1:0] free_list_count;
  logic pop;

  assign init_active = active_q && init_count_q != TAG_CNT_W'(TAGS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= '0;
      tags_ready_q <= 1'b0;
    end else begin
      if (init_active) begin
        init_count_q <= init_count_q + TAG_CNT_W'(1);
      end
      tags_ready_q <= active_q && !init_active;
    end
  end

  assign free_list_in_valid = init_active || free_valid_i;
  assign free_list_in = init_active ? tag_t'(init_count_q) : free_tag_i;
  assign tags_ready_o = tags_ready_q;
  assign tag_valid_o = tags_ready_q && free_list_out_valid;
  assign pop = tag_valid_o && tag_ready_i;

  hal_fifo #(
      .data_t(tag_t),
      .DEPTH (TAGS)
  ) u_free_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_list_in_valid),
      .in_ready_o (free_list_in_ready),
      .in_data_i  (free_list_in),
      .out_valid_o(free_list_out_valid),
      .out_ready_i(pop),
      .out_data_o (tag_o),
      .count_o    (free_list_count)
  );

  // function and queue of each tag, read back when the tag is freed
  record_t write_record;
  record_t release_record;
  logic release_valid_q;

  assign write_record = '{fn: ctx_wr_i.cpl.fn, sq: ctx_wr_i.cpl.sq};

  hal_ram_1r1w #(
      .WIDTH($bits(record_t)),
      .DEPTH(NUM_TAGS)
  ) u_record (
      .clk_i          (clk_i),
      .read_enable_i  (free_valid_i),
      .read_address_i (free_tag_i),
      .read_data_o    (release_record),
      .write_enable_i (ctx_wr_valid_i),
      .write_address_i(ctx_wr_tag_i),
      .write_data_i   (write_record)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= free_valid_i;
    end
  end

  hal_tag_quota #(
      .TAGS(TAGS)
  ) u_quota (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tags_ready_i     (tags_ready_q),
      .quota_i          (quota_i),
      .reserve_valid_i  (reserve_valid_i),
      .reserve_i        (reserve_i),
      .unreserve_valid_i(unreserve_valid_i),
      .unreserve_i      (unreserve_i),
      .allocate_valid_i (ctx_wr_valid_i),
      .allocate_fn_i    (ctx_wr_i.cpl.fn),
      .release_valid_i  (release_valid_q),
      .release_fn_i     (release_record.fn),
      .release_sq_i     (release_record.sq),
      .slot_headroom_o  (slot_headroom_o),
      .fn_tags_held_o   (fn_tags_held_o),
      .sq_busy_o        (sq_busy_o)
  );

  // context copies, one per reader
  hal_ram_1r1w #(
      .WIDTH($bits(hal_ctx_cpl_t)),
      .DEPTH(NUM_TAGS)
  ) u_ctx_cpl (
      .clk_i          (clk_i),
      .read_enable_i  (cpl_ctx_rd_valid_i),
      .read_address_i (cpl_ctx_rd_tag_i),
      .read_data_o    (cpl_ctx_o),
      .write_enable_i (ctx_wr_valid_i),
      .write_address_i(ctx_wr_tag_i),
      .write_data_i   (ctx_wr_i.cpl)
  );

  hal_ram_1r1w #(
      .WIDTH($bits(hal_ctx_be_t)),
      .DEPTH(NUM_TAGS)
  ) u_ctx_be (
      .clk_i          (clk_i),
      .read_enable_i  (be_ctx_rd_valid_i),
      .read_address_i (be_ctx_rd_tag_i),
      .read_data_o    (be_ctx_o),
      .write_enable_i (ctx_wr_valid_i),
      .write_address_i(ctx_wr_tag_i),
      .write_data_i   (ctx_wr_i.be)
  );

  // the walker reads the metadata descriptor at mptr
  hal_ctx_walk_t walk_ctx_wr;

  assign walk_ctx_wr = '{data: ctx_wr_i.data, mptr: ctx_wr_i.be.pi.mptr};

  hal_ram_1r1w #(
      .WIDTH($bits(hal_ctx_walk_t)),
      .DEPTH(NUM_TAGS)
  ) u_ctx_walk (
      .clk_i          (clk_i),
      .read_enable_i  (walk_ctx_rd_valid_i),
      .read_address_i (walk_ctx_rd_tag_i),
      .read_data_o    (walk_ctx_o),
      .write_enable_i (ctx_wr_valid_i),
      .write_address_i(ctx_wr_tag_i),
      .write_data_i   (walk_ctx_wr)
  );

  hal_ram_1r1w #(
      .WIDTH($bits(hal_ctx_data_t)),
      .DEPTH(NUM_TAGS)
  ) u_ctx_h2d (
      .clk_i          (clk_i),
      .read_enable_i  (h2d_ctx_rd_valid_i),
      .read_address_i (h2d_ctx_rd_tag_i),
      .read_data_o    (h2d_ctx_o),
      .write_enable_i (ctx_wr_valid_i),
      .write_address_i(ctx_wr_tag_i),
      .write_data_i   (ctx_wr_i.data)
  );

  hal_ram_1r1w #(
      .WIDTH($bits(hal_ctx_data_t)),
      .DEPTH(NUM_TAGS)
  ) u_ctx_d2h (
      .clk_i          (clk_i),
      .read_enable_i  (d2h_ctx_rd_valid_i),
      .read_address_i (d2h_ctx_rd_tag_i),
      .read_data_o    (d2h_ctx_o),
      .write_enable_i (ctx_wr_valid_i),
      .write_address_i(ctx_wr_tag_i),
      .write_data_i   (ctx_wr_i.data)
  );

  // completion join
  logic join_valid;
  logic join_ready;
  hal_cpl_req_t join_cpl;
  count_t join_queued;
  logic [2:0] join_queue_writes;
  logic join_queue_quiet;

  hal_tag_join u_join (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctx_wr_valid_i      (ctx_wr_valid_i),
      .ctx_wr_tag_i        (ctx_wr_tag_i),
      .ctx_wr_h2d_i        (ctx_wr_i.data.dir == DIR_H2D && ctx_wr_i.data.length != '0),
      .be_cpl_valid_i      (be_cpl_valid_i),
      .be_cpl_i            (be_cpl_i),
      .data_inc_valid_i    (data_inc_valid_i),
      .data_inc_tag_i      (data_inc_tag_i),
      .data_dec_valid_i    (data_dec_valid_i),
      .data_dec_tag_i      (data_dec_tag_i),
      .be_data_err_valid_i (be_data_err_valid_i),
      .be_data_err_tag_i   (be_data_err_tag_i),
      .dma_data_err_valid_i(dma_data_err_valid_i),
      .dma_data_err_tag_i  (dma_data_err_tag_i),
      .wr_issue_valid_i    (wr_issue_valid_i),
      .wr_issue_tag_i      (wr_issue_tag_i),
      .wr_done_valid_i     (wr_done_valid_i),
      .wr_done_tag_i       (wr_done_tag_i),
      .h2d_done_valid_i    (h2d_done_valid_i),
      .h2d_done_tag_i      (h2d_done_tag_i),
      .pi_err_valid_i      (pi_err_valid_i),
      .pi_err_i            (pi_err_i),
      .queued_o            (join_queued),
      .queue_writes_o      (join_queue_writes),
      .queue_quiet_o       (join_queue_quiet),
      .join_valid_o        (join_valid),
      .join_ready_i        (join_ready),
      .join_o              (join_cpl)
  );

  // Completions of the decoder, hal_admin and the walker are stamped in the
  // cycle they are first offered, with the number of tags in the join's ready
  // queue up to that cycle and a running rank among the three. The merge
  // takes the offered completion whose rank is next once every joined
  // completion counted in its stamp has left. An offered completion that is
  // next when it is first offered goes straight to the merge, and others wait
  // in a small queue of their source.
  logic [Offers-1:0] offer_valid;
  logic [Offers-1:0] offer_ready;
  logic [Offers-1:0] offer_new;
  logic [Offers-1:0] offer_new_before;
  count_t join_stamp;
  logic [Offers-1:0] offer_seen_q;
  hal_cpl_req_t [Offers-1:0] offer_cpl;
  stamp_t [Offers-1:0] offer_stamp;
  stamp_t [Offers-1:0] offer_stamp_q;
  rank_t [Offers-1:0] offer_rank;
  rank_t rank_next_q;

  assign offer_valid = {walk_cpl_valid_i, adm_cpl_valid_i, dec_cpl_valid_i} & {Offers{active_q}};
  assign offer_cpl = {walk_cpl_i, adm_cpl_i, dec_cpl_i};
  assign offer_new = offer_valid & ~offer_seen_q;
  assign dec_cpl_ready_o = offer_ready[SourceDecode];
  assign adm_cpl_ready_o = offer_ready[SourceAdmin];
  assign walk_cpl_ready_o = offer_ready[SourceWalk];

  // same-cycle offers rank in source order
  assign join_stamp = join_queued + count_t'(join_queue_writes);

  always_comb begin
    rank_t rank;
    logic  earlier;
    rank   = rank_next_q;
    earlier = 1'b0;
    for (int unsigned s = 0; s < Offers; s++) begin
      offer_rank[s] = rank;
      offer_new_before[s] = earlier;
      rank += rank_t'(offer_new[s]);
      earlier |= offer_new[s];
      offer_stamp[s] = offer_seen_q[s] ? offer_stamp_q[s] : '{joined: join_stamp, rank: offer_rank[s]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_seen_q <= '0;
      rank_next_q  <= '0;
    end else begin
      offer_seen_q <= offer_valid & ~offer_ready;
      rank_next_q  <= rank_next_q + rank_t'($countones(offer_new));
    end
  end

  always_ff @(posedge clk_i) begin
    offer_stamp_q <= offer_stamp;
  end

  // order state of the merge
  rank_t rank_posted_q;
  count_t join_posted_q;
  logic join_clear;
  logic offers_clear;
  logic [Offers-1:0] offer_first;
  logic [Offers-1:0] head_valid;
  logic [Offers-1:0] head_next;
  logic [Offers-1:0] head_first;
  logic [Offers-1:0] head_pop;
  logic [Offers-1:0] queue_empty;
  stamped_t [Offers-1:0] head;
  logic merge_ready;
  logic merge_take;

  assign join_clear = join_queued == join_posted_q && join_queue_quiet;
  assign offers_clear = rank_next_q == rank_posted_q;
  assign merge_take = active_q && merge_ready;

  for (genvar s = 0; s < Offers; s++) begin : g_offer
    localparam int unsigned Depth = (s == SourceDecode) ? DecodeOfferDepth : OfferDepth;

    logic queue_ready;
    logic [$clog2(Depth+1)-1:0] queue_count;

    assign offer_ready[s] = active_q && queue_ready;
    assign offer_first[s] = offer_new[s] && !offer_new_before[s] && offers_clear && join_clear;
    assign queue_empty[s] = queue_count == '0;

    hal_fifo #(
        .data_t(stamped_t),
        .DEPTH (Depth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (offer_valid[s] && !(offer_first[s] && merge_take)),
        .in_ready_o (queue_ready),
        .in_data_i  ('{stamp: offer_stamp[s], cpl: offer_cpl[s]}),
        .out_valid_o(head_valid[s]),
        .out_ready_i(head_pop[s]),
        .out_data_o (head[s]),
        .count_o    (queue_count)
    );
  end

  // merge in completion order
  logic any_first;
  logic join_first;
  logic merge_push;
  hal_cpl_req_t merge_cpl;
  logic [$clog2(OutputDepth+1)-1:0] output_count;

  always_comb begin
    merge_cpl = join_cpl;
    for (int unsigned s = 0; s < Offers; s++) begin
      head_next[s]  = head_valid[s] && head[s].stamp.rank == rank_posted_q;
      head_first[s] = head_next[s] && head[s].stamp.joined == join_posted_q;
      if (head_first[s]) begin
        merge_cpl = head[s].cpl;
      end
      if (offer_first[s]) begin
        merge_cpl = offer_cpl[s];
      end
    end
  end

  assign any_first = |{offer_first, head_first};
  assign join_first = join_valid && !any_first;
  assign merge_push = merge_take && (any_first || join_first);
  assign head_pop = head_first & {Offers{merge_take}};
  assign join_ready = merge_take && join_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_posted_q <= '0;
      join_posted_q <= '0;
    end else begin
      rank_posted_q <= rank_posted_q + rank_t'(merge_take && any_first);
      join_posted_q <= join_posted_q + count_t'(join_valid && join_ready);
    end
  end

  hal_fifo #(
      .data_t(hal_cpl_req_t),
      .DEPTH (OutputDepth)
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (merge_push),
      .in_ready_o (merge_ready),
      .in_data_i  (merge_cpl),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (output_count)
  );

  `HAL_ASSERT_KNOWN(tag_valid_known_a, tag_valid_o)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(merge_ready_known_a, {dec_cpl_ready_o, adm_cpl_ready_o, walk_cpl_ready_o})
  `HAL_ASSERT(dec_offer_stable_a,
              dec_cpl_valid_i && !dec_cpl_ready_o |=> dec_cpl_valid_i && $stable(dec_cpl_i))
  `HAL_ASSERT(adm_offer_stable_a,
              adm_cpl_valid_i && !adm_cpl_ready_o |=> adm_cpl_valid_i && $stable(adm_cpl_i))
  `HAL_ASSERT(walk_offer_stable_a,
              walk_cpl_valid_i && !walk_cpl_ready_o |=> walk_cpl_valid_i && $stable(walk_cpl_i))
  `HAL_ASSERT(one_first_a, $onehot0({offer_first, head_first}))
  `HAL_ASSERT(first_offer_alone_a, |offer_first |-> &queue_empty)
  `HAL_ASSERT(next_offer_at_head_a, |head_valid |-> |head_next)
  `HAL_ASSERT(tag_stable_a, tag_valid_o && !tag_ready_i |=> tag_valid_o && $stable(tag_o))
  `HAL_ASSERT(cpl_stable_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  `HAL_ASSERT(free_list_no_overflow_a, free_list_in_valid |-> free_list_in_ready)
  `HAL_ASSERT(no_free_during_init_a, init_active |-> !free_valid_i)
  `HAL_ASSERT(output_count_a, 32'(output_count) <= OutputDepth)
  `HAL_ASSERT_INIT(rank_width_a,
                   DecodeOfferDepth + 1 + (Offers - 1) * (OfferDepth + 1) < 2 ** RankWidth)
  for (genvar s = 0; s < Offers; s++) begin : g_offer_checks
    `HAL_ASSERT(join_not_passed_a,
                head_valid[s] |-> 32'(count_t'(head[s].stamp.joined - join_posted_q)) <= NUM_TAGS)
  end

`ifndef SYNTHESIS
  // tags handed out and tags already completed, for the checks only
  logic [NUM_TAGS-1:0] held_q;
  logic [NUM_TAGS-1:0] completed_q;
  tag_t merge_tag;

  assign merge_tag = merge_cpl.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      completed_q <= '0;
    end else begin
      if (pop) begin
        held_q[tag_o] <= 1'b1;
      end
      if (merge_push) begin
        completed_q[merge_tag] <= 1'b1;
      end
      if (free_valid_i) begin
        held_q[free_tag_i] <= 1'b0;
        completed_q[free_tag_i] <= 1'b0;
      end
    end
  end

  function automatic logic event_ok(logic valid, tag_t tag);
    return !valid || (held_q[tag] && !completed_q[tag]);
  endfunction

  `HAL_ASSERT(no_double_allocation_a, pop |-> !held_q[tag_o])
  `HAL_ASSERT(no_double_free_a, free_valid_i |-> held_q[free_tag_i])
  `HAL_ASSERT(ctx_write_held_a, ctx_wr_valid_i |-> held_q[ctx_wr_tag_i])
  `HAL_ASSERT(no_double_completion_a, merge_push |-> held_q[merge_tag] && !completed_q[merge_tag])
  `HAL_ASSERT(be_cpl_held_a, event_ok(be_cpl_valid_i, be_cpl_i.tag))
  `HAL_ASSERT(data_inc_held_a, event_ok(data_inc_valid_i, data_inc_tag_i))
  `HAL_ASSERT(data_dec_held_a, event_ok(data_dec_valid_i, data_dec_tag_i))
  `HAL_ASSERT(be_data_err_held_a, event_ok(be_data_err_valid_i, be_data_err_tag_i))
  `HAL_ASSERT(dma_data_err_held_a, event_ok(dma_data_err_valid_i, dma_data_err_tag_i))
  `HAL_ASSERT(wr_issue_held_a, event_ok(wr_issue_valid_i, wr_issue_tag_i))
  `HAL_ASSERT(wr_done_held_a, event_ok(wr_done_valid_i, wr_done_tag_i))
  `HAL_ASSERT(h2d_done_held_a, event_ok(h2d_done_valid_i, h2d_done_tag_i))
  `HAL_ASSERT(pi_err_held_a, event_ok(pi_err_valid_i, pi_err_i.tag))
  `HAL_ASSERT(no_tag_lost_a, tags_ready_q |-> 32'($countones(held_q)
                             ) + 32'(free_list_count) == TAGS)
  `HAL_COVER(free_list_empty_c, tags_ready_q && !free_list_out_valid)

  // ranks given and not yet taken, against the offers queued or held
  int unsigned offers_held;

  assign offers_held = 32'(g_offer[SourceDecode].queue_count) +
      32'(g_offer[SourceAdmin].queue_count) + 32'(g_offer[SourceWalk].queue_count) +
      32'($countones(offer_seen_q));

  `HAL_ASSERT(ranks_in_flight_a, 32'(rank_t'(rank_next_q - rank_posted_q)) == offers_held)

  // slots each function holds, from the owner of every allocated tag
  typedef logic [TAG_CNT_W-1:0] slot_count_t;

  fn_t owner_q[NUM_TAGS];
  qidx_t queue_q[NUM_TAGS];
  logic [NUM_TAGS-1:0] allocated_q;
  logic release_owned_q;
  fn_t release_owner_q;
  qidx_t release_queue_q;
  slot_count_t sq_shadow_q[NUM_QUEUES];
  slot_count_t [NUM_FN-1:0] reserved_shadow_q;
  slot_count_t [NUM_FN-1:0] allocated_shadow_q;
  logic unreserve_late_valid_q;
  fn_t unreserve_late_fn_q;
  logic [PICK_CNT_W-1:0] unreserve_late_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      release_owned_q <= 1'b0;
      release_owner_q <= '0;
      reserved_shadow_q <= '0;
      allocated_shadow_q <= '0;
      unreserve_late_valid_q <= 1'b0;
      unreserve_late_fn_q <= '0;
      unreserve_late_count_q <= '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        sq_shadow_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        slot_count_t count;
        count = sq_shadow_q[q];
        if (reserve_valid_i && reserve_i.sq == qidx_t'(q)) begin
          count = count + slot_count_t'(reserve_i.count);
        end
        if (unreserve_valid_i && unreserve_i.sq == qidx_t'(q)) begin
          count = count - slot_count_t'(unreserve_i.count);
        end
        if (release_owned_q && release_queue_q == qidx_t'(q)) begin
          count = count - slot_count_t'(1);
        end
        sq_shadow_q[q] <= count;
      end
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        slot_count_t reserved;
        slot_count_t allocated;
        reserved = reserved_shadow_q[f];
        allocated = allocated_shadow_q[f];
        if (reserve_valid_i && reserve_i.fn == fn_t'(f)) begin
          reserved = reserved + slot_count_t'(reserve_i.count);
        end
        // the quota applies an unreserve to its function a cycle late
        if (unreserve_late_valid_q && unreserve_late_fn_q == fn_t'(f)) begin
          reserved = reserved - slot_count_t'(unreserve_late_count_q);
        end
        if (ctx_wr_valid_i && ctx_wr_i.cpl.fn == fn_t'(f)) begin
          reserved  = reserved - slot_count_t'(1);
          allocated = allocated + slot_count_t'(1);
        end
        if (release_owned_q && release_owner_q == fn_t'(f)) begin
          allocated = allocated - slot_count_t'(1);
        end
        reserved_shadow_q[f]  <= reserved;
        allocated_shadow_q[f] <= allocated;
      end
      unreserve_late_valid_q <= unreserve_valid_i;
      unreserve_late_fn_q <= unreserve_i.fn;
      unreserve_late_count_q <= unreserve_i.count;
      if (ctx_wr_valid_i) begin
        allocated_q[ctx_wr_tag_i] <= 1'b1;
        owner_q[ctx_wr_tag_i] <= ctx_wr_i.cpl.fn;
        queue_q[ctx_wr_tag_i] <= ctx_wr_i.cpl.sq;
      end
      release_owned_q <= free_valid_i && allocated_q[free_tag_i];
      release_owner_q <= owner_q[free_tag_i];
      release_queue_q <= queue_q[free_tag_i];
      if (free_valid_i) begin
        allocated_q[free_tag_i] <= 1'b0;
      end
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_quota_checks
    `HAL_ASSERT(held_matches_tags_a,
                fn_tags_held_o[f] == reserved_shadow_q[f] + allocated_shadow_q[f])
  end
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_busy_checks
    `HAL_ASSERT(busy_matches_tags_a, sq_busy_o[q] == (sq_shadow_q[q] != '0))
  end
  `HAL_ASSERT(free_after_write_a, free_valid_i |-> allocated_q[free_tag_i])
`endif

endmodule
