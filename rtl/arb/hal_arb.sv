module hal_arb
  import hal_pkg::*;
  import hal_arb_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic          [NUM_QUEUES-1:0]                sq_ready_i,
    input  hal_prio_e     [NUM_QUEUES-1:0]                sq_prio_i,
    input  hal_grant_t    [    NUM_FN-1:0]                grant_i,
    input  logic          [    NUM_FN-1:0]                fn_running_i,
    input  logic          [    NUM_FN-1:0][          2:0] cc_ams_i,
    input  hal_arb_feat_t [    NUM_FN-1:0]                arb_feat_i,
    input  logic          [    NUM_FN-1:0][          7:0] fn_weight_i,
    input  logic          [    NUM_FN-1:0][TAG_CNT_W-1:0] slot_headroom_i,
    input  logic          [    NUM_FN-1:0]                fn_prefetch_full_i,
    input  logic                                          pick_allow_i,
    output logic                                          sq_rd_valid_o,
    output qidx_t                                         sq_rd_sq_o,
    input  hal_sq_state_t                                 sq_rd_state_i,
    output logic                                          pick_valid_o,
    input  logic                                          pick_ready_i,
    output hal_pick_t                                     pick_o,
    output logic                                          commit_valid_o,
    output hal_reserve_t                                  commit_o,
    output logic          [    NUM_FN-1:0]                fn_has_ready_o
);


  `include "hal_assert.svh"

  localparam int unsigned PendingW = PICK_CNT_W + 1;
  localparam int unsigned AvailW = QPTR_W + 1;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned ForwardCycles = 4;

  typedef logic [AvailW-1:0] avail_t;

  function automatic count_t min_count(count_t a, count_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic count_t cap_of(class_credit_t value);
    return (value >= class_credit_t'(MAX_PICK)) ? ARB_MAX_PICK : count_t'(value);
  endfunction

  function automatic count_t headroom_cap(logic [TAG_CNT_W-1:0] headroom,
                                          logic [PendingW-1:0] pending);
    logic [TAG_CNT_W-1:0] left;
    if (headroom <= TAG_CNT_W'(pending)) begin
      return '0;
    end
    left = headroom - TAG_CNT_W'(pending);
    return (left >= TAG_CNT_W'(MAX_PICK)) ? ARB_MAX_PICK : count_t'(left);
  endfunction

  // ready vectors
  logic [NUM_POOL_QUEUES-1:0] pool_ready;
  logic [NUM_FN-1:0] admin_ready;
  logic [ARB_CLASSES-1:0][NUM_POOL_QUEUES-1:0] prio_match;
  logic [NUM_FN-1:0][ARB_CLASSES-1:0] class_ready;
  logic [NUM_FN-1:0] fn_ready;

  assign pool_ready  = sq_ready_i[NUM_POOL_QUEUES-1:0];
  assign admin_ready = sq_ready_i[ADMIN_QIDX_BASE+:NUM_FN];

  always_comb begin
    for (int unsigned c = 0; c < ARB_CLASSES; c++) begin
      for (int unsigned i = 0; i < NUM_POOL_QUEUES; i++) begin
        prio_match[c][i] = sq_prio_i[i] == hal_prio_e'(c);
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_ready[f] = (|class_ready[f]) | admin_ready[f];
    end
  end

  // pipeline registers
  logic [$clog2(ForwardCycles+1)-1:0] forward_hold_q;
  qidx_t forward_sq_q;
  qptr_t forward_fptr_q;
  logic onehot_valid_q;
  logic read_valid_q;
  logic pick_valid_q;
  logic pick_fresh_q;
  hal_pick_t pick_q;

  logic [ARB_SLOTS-1:0] onehot_q;
  slot_t read_slot_q;
  slot_t read_next_q;
  qidx_t read_sq_q;
  count_t read_burst_q;

  count_t [NUM_FN-1:0] headroom_cap_q;

  // reservations that slot_headroom_i may not show yet
  logic [$clog2(SettleCycles+1)-1:0] settle_q;
  count_t settle_count_q;
  logic [PendingW-1:0] pending;

  assign pending = (pick_valid_q ? PendingW'(pick_q.count) : '0) +
                   ((settle_q != '0) ? PendingW'(settle_count_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headroom_cap_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        headroom_cap_q[f] <= headroom_cap(slot_headroom_i[f], pending);
      end
    end
  end

  // stage 1: function and class
  logic select_valid;
  fn_t sel_fn;
  logic sel_wrr;
  logic sel_admin;
  logic sel_limited;
  hal_prio_e sel_class;
  logic sel_fn_reload;
  credit_t sel_fn_credit;
  logic sel_class_reload;
  class_credit_t sel_class_credit;
  logic [POOL_IDX_W-1:0] sel_base;
  logic [POOL_CNT_W:0] sel_limit;
  slot_t sel_ptr;
  slot_t sel_start;
  count_t sel_burst_left;
  count_t sel_burst_full;

  credit_t [NUM_FN-1:0] fn_credit_now;
  class_credit_t [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credit_now;
  logic [NUM_FN-1:0] fn_credited_now;
  logic [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credited_now;

  logic form;
  count_t burst_next;

  hal_arb_fn u_fn (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .admin_ready_i     (admin_ready),
      .class_ready_i     (class_ready),
      .grant_i           (grant_i),
      .fn_running_i      (fn_running_i),
      .cc_ams_i          (cc_ams_i),
      .arb_feat_i        (arb_feat_i),
      .fn_weight_i       (fn_weight_i),
      .headroom_cap_i    (headroom_cap_q),
      .prefetch_full_i   (fn_prefetch_full_i),
      .fn_credit_i       (fn_credit_now),
      .fn_credited_i     (fn_credited_now),
      .class_credit_i    (class_credit_now),
      .class_credited_i  (class_credited_now),
      .pick_allow_i      (pick_allow_i),
      .pick_open_i       (!pick_valid_q || pick_fresh_q),
      .stage_busy_i      (onehot_valid_q || read_valid_q),
      .select_valid_o    (select_valid),
      .sel_fn_o          (sel_fn),
      .sel_wrr_o         (sel_wrr),
      .sel_admin_o       (sel_admin),
      .sel_limited_o     (sel_limited),
      .sel_class_o       (sel_class),
      .sel_fn_reload_o   (sel_fn_reload),
      .sel_fn_credit_o   (sel_fn_credit),
      .sel_class_reload_o(sel_class_reload),
      .sel_class_credit_o(sel_class_credit),
      .sel_base_o        (sel_base),
      .sel_limit_o       (sel_limit),
      .sel_ptr_o         (sel_ptr),
      .sel_start_o       (sel_start),
      .sel_burst_left_o  (sel_burst_left),
      .sel_burst_full_o  (sel_burst_full),
      .form_i            (form),
      .form_slot_i       (read_slot_q),
      .form_next_slot_i  (read_next_q),
      .form_burst_i      (burst_next)
  );

  // stage 2: queue within the function
  logic [NUM_POOL_QUEUES-1:0] pool_range;
  logic [NUM_POOL_QUEUES-1:0] pool_candidates;
  logic [ARB_SLOTS-1:0] candidates;
  logic [ARB_SLOTS-1:0] sq_grant;
  slot_t sq_start;
  logic sq_any;
  logic [ARB_CLASSES-1:0] select_class_ready;

  // the range is decoded per group of 16 slots, which keeps the fanout of the bounds low
  localparam int unsigned GroupW = 4;
  localparam int unsigned Group = 1 << GroupW;
  localparam int unsigned PoolGroups = NUM_POOL_QUEUES / Group;

  logic [Group-1:0] from_base;
  logic [Group-1:0] below_limit;

  always_comb begin
    for (int unsigned j = 0; j < Group; j++) begin
      from_base[j]   = GroupW'(j) >= sel_base[GroupW-1:0];
      below_limit[j] = GroupW'(j) < sel_limit[GroupW-1:0];
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < PoolGroups; g++) begin
      logic [Group-1:0] above;
      logic [Group-1:0] below;
      if ((POOL_IDX_W - GroupW)'(g) > sel_base[POOL_IDX_W-1:GroupW]) begin
        above = '1;
      end else if ((POOL_IDX_W - GroupW)'(g) == sel_base[POOL_IDX_W-1:GroupW]) begin
        above = from_base;
      end else begin
        above = '0;
      end
      if ((POOL_CNT_W + 1 - GroupW)'(g) < sel_limit[POOL_CNT_W:GroupW]) begin
        below = '1;
      end else if ((POOL_CNT_W + 1 - GroupW)'(g) == sel_limit[POOL_CNT_W:GroupW]) begin
        below = below_limit;
      end else begin
        below = '0;
      end
      pool_range[g*Group+:Group] = above & below;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < ARB_CLASSES; c++) begin
      select_class_ready[c] = |(pool_ready & pool_range & prio_match[c]);
    end
  end

  assign pool_candidates = pool_ready & pool_range &
      (sel_wrr ? prio_match[sel_class] : '1) & {NUM_POOL_QUEUES{!sel_admin}};
  assign candidates = {admin_ready[sel_fn] && (sel_admin || !sel_wrr), pool_candidates};
  // the slot after each lane pointer is kept beside it, so no stage adds to form the start
  assign sq_start = sel_start;

  hal_arb_search #(
      .N(ARB_SLOTS)
  ) u_sq_search (
      .request_i    (candidates),
      .start_i      (sq_start),
      .grant_o      (sq_grant),
      .grant_valid_o(sq_any)
  );

  hal_arb_summary u_summary (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pool_ready_i  (pool_ready),
      .prio_match_i  (prio_match),
      .grant_i       (grant_i),
      .update_valid_i(select_valid),
      .update_fn_i   (sel_fn),
      .update_ready_i(select_class_ready),
      .class_ready_o (class_ready)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onehot_valid_q <= 1'b0;
    end else begin
      onehot_valid_q <= select_valid && sq_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid) begin
      onehot_q <= sq_grant;
    end
  end

  // stage 3: queue state read
  slot_t  read_slot;
  logic   read_continues;
  count_t read_burst;
  count_t read_class_cap;
  count_t read_limit_q;
  logic   forward_next_valid;
  qidx_t  forward_next_sq;
  logic   forward_hit_q;

  always_comb begin
    read_slot = '0;
    for (int unsigned i = 0; i < ARB_SLOTS; i++) begin
      read_slot |= onehot_q[i] ? slot_t'(i) : '0;
    end
  end

  assign sq_rd_valid_o = onehot_valid_q;
  assign sq_rd_sq_o = (read_slot == ARB_ADMIN_SLOT) ?
      qidx_t'(ADMIN_QIDX_BASE) + qidx_t'(sel_fn) : qidx_t'(read_slot);
  assign read_continues = !sel_admin && read_slot == sel_ptr && sel_burst_left != '0;
  assign read_burst = read_continues ? sel_burst_left : sel_burst_full;
  assign read_class_cap = sel_limited ? cap_of(sel_class_credit) : ARB_MAX_PICK;

  // forward state as stage 4 will see it, no pick can be formed while stage 3 is busy
  assign forward_next_valid = pick_valid_q || forward_hold_q > ($clog2(ForwardCycles + 1))'(1);
  assign forward_next_sq = pick_fresh_q ? pick_q.sq : forward_sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= onehot_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (onehot_valid_q) begin
      read_slot_q <= read_slot;
      read_next_q <= read_slot + slot_t'(1);
      read_sq_q <= sq_rd_sq_o;
      read_burst_q <= read_burst;
      read_limit_q <= min_count(
          min_count(read_burst, cap_of(class_credit_t'(sel_fn_credit))), read_class_cap
      );
      forward_hit_q <= forward_next_valid && forward_next_sq == sq_rd_sq_o;
    end
  end

  // stage 4: count and commit state
  count_t limit;
  qptr_t fptr;
  logic wraps;
  avail_t distance;
  avail_t wrapped;
  avail_t avail;
  count_t avail_cap;
  count_t count;
  logic pick_space;
  logic drained;
  logic drained_straight;
  logic drained_wrapped;
  logic [ARB_PICK_INDEX_W-1:0] count_index;

  assign limit = min_count(read_limit_q, headroom_cap_q[sel_fn]);
  assign fptr = forward_hit_q ? forward_fptr_q : sq_rd_state_i.fptr;

  // both sides of the wrap in parallel, the sign of the distance selects
  assign distance = avail_t'(sq_rd_state_i.tail) - avail_t'(fptr);
  assign wrapped = avail_t'(sq_rd_state_i.tail) + avail_t'(sq_rd_state_i.size) + avail_t'(1) -
      avail_t'(fptr);
  assign wraps = distance[AvailW-1];
  assign avail = wraps ? wrapped : distance;
  assign avail_cap = (avail >= avail_t'(MAX_PICK)) ? ARB_MAX_PICK : count_t'(avail);
  assign pick_space = !pick_valid_q || pick_ready_i;

  // a pick that takes every available entry has count avail and any other pick has count limit,
  // so the late avail only steers muxes of values known early
  assign drained_straight = distance[AvailW-1:PICK_CNT_W] == '0 && count_t'(distance) <= limit;
  assign drained_wrapped = wrapped[AvailW-1:PICK_CNT_W] == '0 && count_t'(wrapped) <= limit;
  assign drained = drained_straight || (wraps && drained_wrapped);
  assign count = drained ? count_t'(avail) : limit;
  assign form = read_valid_q && limit != '0 && sq_rd_state_i.tail != fptr && sq_rd_state_i.valid &&
                fn_running_i[sel_fn] && pick_space;

  assign count_index = drained ? avail[ARB_PICK_INDEX_W-1:0] : limit[ARB_PICK_INDEX_W-1:0];
  assign burst_next = (drained || limit == read_burst_q) ? '0 : read_burst_q - limit;

  // function and class credits
  logic credit_update;

  hal_arb_credit u_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arb_feat_i        (arb_feat_i),
      .fn_weight_i       (fn_weight_i),
      .sel_fn_i          (sel_fn),
      .sel_limited_i     (sel_limited),
      .sel_class_i       (sel_class),
      .sel_fn_reload_i   (sel_fn_reload),
      .sel_fn_credit_i   (sel_fn_credit),
      .sel_class_reload_i(sel_class_reload),
      .sel_class_credit_i(sel_class_credit),
      .read_i            (onehot_valid_q),
      .form_i            (form),
      .form_index_i      (count_index),
      .form_count_i      (count),
      .update_o          (credit_update),
      .fn_credit_o       (fn_credit_now),
      .fn_credited_o     (fn_credited_now),
      .class_credit_o    (class_credit_now),
      .class_credited_o  (class_credited_now)
  );

  // stage 5: pick output
  count_t pick_avail_q;
  count_t pick_headroom_q;
  logic [QPTR_W:0] next_fptr_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_fresh_q <= 1'b0;
    end else begin
      pick_fresh_q <= form;
      if (form) begin
        pick_valid_q <= 1'b1;
      end else if (pick_ready_i) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (form) begin
      pick_q.sq <= read_sq_q;
      pick_q.fn <= sel_fn;
      pick_q.host_qid <= sq_rd_state_i.host_qid;
      pick_q.cqidx <= sq_rd_state_i.cqidx;
      pick_q.base <= sq_rd_state_i.base;
      pick_q.size <= sq_rd_state_i.size;
      pick_q.start <= fptr;
      pick_q.count <= count;
      pick_avail_q <= avail_cap;
      pick_headroom_q <= headroom_cap_q[sel_fn];
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_o = pick_q;
  assign commit_valid_o = pick_valid_q && pick_ready_i;
  assign commit_o = '{sq: pick_q.sq, fn: pick_q.fn, count: pick_q.count};

  // fetch pointer forward for picks that qstate may not show yet
  assign next_fptr_sum = (QPTR_W + 1)'(pick_q.start) + (QPTR_W + 1)'(pick_q.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_hold_q <= '0;
      settle_q <= '0;
      settle_count_q <= '0;
    end else begin
      if (commit_valid_o) begin
        forward_hold_q <= ($clog2(ForwardCycles + 1))'(ForwardCycles);
        settle_q <= ($clog2(SettleCycles + 1))'(SettleCycles);
        settle_count_q <= pick_q.count;
      end else begin
        if (forward_hold_q != '0) begin
          forward_hold_q <= forward_hold_q - 1'b1;
        end
        if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_fresh_q) begin
      forward_sq_q <= pick_q.sq;
      forward_fptr_q <= (next_fptr_sum > (QPTR_W + 1)'(pick_q.size)) ?
          qptr_t'(next_fptr_sum - (QPTR_W + 1)'(pick_q.size) - 1'b1) : qptr_t'(next_fptr_sum);
    end
  end

  assign fn_has_ready_o = fn_ready;

  logic unused_inputs;
  assign unused_inputs = ^{sq_prio_i[NUM_QUEUES-1:NUM_POOL_QUEUES], sq_rd_state_i.head,
                           sq_rd_state_i.prio, sq_rd_state_i.fn};

  logic pipe_busy;
  assign pipe_busy = select_valid || onehot_valid_q || read_valid_q;

  `HAL_ASSERT_KNOWN(pick_valid_known_a, pick_valid_o)
  `HAL_ASSERT_KNOWN(sq_rd_valid_known_a, sq_rd_valid_o)
  `HAL_ASSERT(pick_stable_a, pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(pick_o))
  `HAL_ASSERT(commit_count_range_a,
              commit_valid_o |-> commit_o.count >= count_t'(1) && commit_o.count <= ARB_MAX_PICK)
  `HAL_ASSERT(commit_within_avail_a, commit_valid_o |-> commit_o.count <= pick_avail_q)
  `HAL_ASSERT(commit_within_headroom_a, commit_valid_o |-> commit_o.count <= pick_headroom_q)
  `HAL_ASSERT(read_function_a, read_valid_q && sq_rd_state_i.valid |-> sq_rd_state_i.fn == sel_fn)
  `HAL_ASSERT(fn_credit_covers_a, form |-> credit_t'(count) <= sel_fn_credit)
  `HAL_ASSERT(class_credit_covers_a,
              form && sel_limited |-> class_credit_t'(count) <= sel_class_credit)
  // the queue state leaves a commit of the read cycle out of the pointer it returns
  `HAL_ASSERT(commit_read_forward_a,
              sq_rd_valid_o && commit_valid_o && commit_o.sq == sq_rd_sq_o |=> forward_hit_q)
  `HAL_ASSERT(credit_update_idle_a, credit_update |-> !pipe_busy)
  `HAL_ASSERT(one_pick_in_flight_a, $onehot0({select_valid, onehot_valid_q, read_valid_q}))
  `HAL_ASSERT(read_tail_range_a,
              read_valid_q && sq_rd_state_i.valid |-> sq_rd_state_i.tail <= sq_rd_state_i.size)
  `HAL_ASSERT(read_fptr_range_a, read_valid_q && sq_rd_state_i.valid |-> fptr <= sq_rd_state_i.size)
  `HAL_ASSERT(onehot_grant_a, onehot_valid_q |-> $onehot(onehot_q))

endmodule
