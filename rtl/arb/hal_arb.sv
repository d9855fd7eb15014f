module hal_arb
  import hal_pkg::*;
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

  localparam int unsigned Slots = NUM_POOL_QUEUES + 1;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Classes = 4;
  localparam int unsigned WeightedClasses = 3;
  localparam int unsigned CreditW = 8;
  localparam int unsigned ClassCreditW = 9;
  localparam int unsigned PendingW = PICK_CNT_W + 1;
  localparam int unsigned AvailW = QPTR_W + 1;
  localparam int unsigned PickIndexW = $clog2(MAX_PICK);
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned ForwardCycles = 4;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [PICK_CNT_W-1:0] count_t;
  typedef logic [CreditW-1:0] credit_t;
  typedef logic [ClassCreditW-1:0] class_credit_t;
  typedef logic [AvailW-1:0] avail_t;
  typedef logic [1:0] lane_t;

  localparam slot_t AdminSlot = slot_t'(NUM_POOL_QUEUES);
  localparam count_t MaxPick = count_t'(MAX_PICK);

  function automatic count_t min_count(count_t a, count_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic count_t burst_of(logic [2:0] ab);
    return (ab >= 3'd3) ? MaxPick : count_t'(1 << ab);
  endfunction

  function automatic count_t cap_of(class_credit_t value);
    return (value >= class_credit_t'(MAX_PICK)) ? MaxPick : count_t'(value);
  endfunction

  function automatic credit_t weight_of(logic [7:0] weight);
    return (weight == '0) ? credit_t'(1) : weight;
  endfunction

  // weighted classes are high, medium and low, stored at class minus one
  function automatic class_credit_t class_weight_of(logic [7:0] hpw, logic [7:0] mpw,
                                                    logic [7:0] lpw, int unsigned index);
    case (index)
      0: return class_credit_t'(hpw) + class_credit_t'(1);
      1: return class_credit_t'(mpw) + class_credit_t'(1);
      default: return class_credit_t'(lpw) + class_credit_t'(1);
    endcase
  endfunction

  function automatic count_t headroom_cap(logic [TAG_CNT_W-1:0] headroom,
                                          logic [PendingW-1:0] pending);
    logic [TAG_CNT_W-1:0] left;
    if (headroom <= TAG_CNT_W'(pending)) begin
      return '0;
    end
    left = headroom - TAG_CNT_W'(pending);
    return (left >= TAG_CNT_W'(MAX_PICK)) ? MaxPick : count_t'(left);
  endfunction

  // ready vectors
  logic [NUM_POOL_QUEUES-1:0] pool_ready;
  logic [NUM_FN-1:0] admin_ready;
  logic [Classes-1:0][NUM_POOL_QUEUES-1:0] prio_match;
  logic [NUM_FN-1:0][Classes-1:0] class_ready;
  logic [NUM_FN-1:0] fn_ready;

  assign pool_ready  = sq_ready_i[NUM_POOL_QUEUES-1:0];
  assign admin_ready = sq_ready_i[ADMIN_QIDX_BASE+:NUM_FN];

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      for (int unsigned i = 0; i < NUM_POOL_QUEUES; i++) begin
        prio_match[c][i] = sq_prio_i[i] == hal_prio_e'(c);
      end
    end
  end

  // pipeline registers
  logic [$clog2(ForwardCycles+1)-1:0] forward_hold_q;
  qidx_t forward_sq_q;
  qptr_t forward_fptr_q;
  logic select_valid_q;
  logic onehot_valid_q;
  logic read_valid_q;
  logic pick_valid_q;
  logic pick_fresh_q;
  hal_pick_t pick_q;

  fn_t sel_fn_q;
  logic sel_wrr_q;
  logic sel_admin_q;
  logic sel_limited_q;
  hal_prio_e sel_class_q;
  lane_t sel_lane_q;
  logic sel_fn_reload_q;
  credit_t sel_fn_credit_q;
  logic sel_class_reload_q;
  class_credit_t sel_class_credit_q;
  logic [POOL_IDX_W-1:0] sel_base_q;
  logic [POOL_CNT_W:0] sel_limit_q;
  slot_t sel_ptr_q;
  slot_t sel_start_q;
  count_t sel_burst_left_q;
  count_t sel_burst_full_q;

  logic [Slots-1:0] onehot_q;
  slot_t read_slot_q;
  slot_t read_next_q;
  qidx_t read_sq_q;
  count_t read_burst_q;

  // arbitration state
  credit_t [NUM_FN-1:0] fn_credit_q;
  fn_t fn_turn_q;
  class_credit_t [NUM_FN-1:0][WeightedClasses-1:0] class_credit_q;
  slot_t [NUM_FN-1:0][Classes-1:0] lane_ptr_q;
  slot_t [NUM_FN-1:0][Classes-1:0] lane_next_q;
  count_t [NUM_FN-1:0][Classes-1:0] lane_burst_q;
  count_t [NUM_FN-1:0] headroom_cap_q;

  // credits after the update of the last formed pick, which stage 1 reads
  credit_t [NUM_FN-1:0] fn_credit_now;
  class_credit_t [NUM_FN-1:0][WeightedClasses-1:0] class_credit_now;
  logic [NUM_FN-1:0] fn_credited_now;
  logic [NUM_FN-1:0][WeightedClasses-1:0] class_credited_now;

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

  // registered selection inputs
  // stage 1 starts from these flops so that the port delay stays out of the function pick, and a
  // bit that changed in the last cycle costs an abandoned selection, as a stale summary does
  logic [NUM_FN-1:0] admin_ready_q;
  logic [NUM_FN-1:0] fn_running_q;
  logic [NUM_FN-1:0] fn_wrr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admin_ready_q <= '0;
      fn_running_q  <= '0;
      fn_wrr_q      <= '0;
    end else begin
      admin_ready_q <= admin_ready;
      fn_running_q  <= fn_running_i;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        fn_wrr_q[f] <= cc_ams_i[f] == AMS_WRR_URGENT;
      end
    end
  end

  // stage 1: function and class
  logic [NUM_FN-1:0] fn_eligible;
  logic [NUM_FN-1:0] fn_credited;
  logic [NUM_FN-1:0] fn_eligible_credited;
  logic [NUM_FN-1:0] fn_credited_grant;
  logic [NUM_FN-1:0] fn_reload_grant;
  logic [NUM_FN-1:0] fn_turn_onehot;
  logic [NUM_FN-1:0] fn_grant;
  logic fn_credited_any;
  logic fn_reload;
  logic fn_keep;
  logic fn_any;
  fn_t fn_select;
  fn_t unused_fn_credited_index;
  fn_t unused_fn_reload_index;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_ready[f] = (|class_ready[f]) | admin_ready[f];
      fn_eligible[f] = fn_running_q[f] && ((|class_ready[f]) || admin_ready_q[f]) &&
          headroom_cap_q[f] != '0;
      fn_credited[f] = fn_credited_now[f];
      fn_turn_onehot[f] = fn_turn_q == fn_t'(f);
    end
  end

  // both rounds are searched at once, the reload decides between them
  assign fn_eligible_credited = fn_eligible & fn_credited;

  hal_arb_rotate #(
      .N(NUM_FN)
  ) u_fn_rotate (
      .request_i    (fn_eligible_credited),
      .start_i      (fn_turn_q + fn_t'(1)),
      .grant_o      (fn_credited_grant),
      .grant_index_o(unused_fn_credited_index),
      .grant_valid_o(fn_credited_any)
  );

  hal_arb_rotate #(
      .N(NUM_FN)
  ) u_fn_reload_rotate (
      .request_i    (fn_eligible),
      .start_i      (fn_turn_q + fn_t'(1)),
      .grant_o      (fn_reload_grant),
      .grant_index_o(unused_fn_reload_index),
      .grant_valid_o(fn_any)
  );

  assign fn_reload = !fn_credited_any;
  assign fn_keep = |(fn_eligible_credited & fn_turn_onehot);
  assign fn_grant = fn_reload ? fn_reload_grant :
      (fn_keep ? fn_turn_onehot : fn_credited_grant);

  always_comb begin
    fn_select = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_select |= fn_grant[f] ? fn_t'(f) : '0;
    end
  end

  // class, lane and credits of every function, ahead of the function pick
  logic [NUM_FN-1:0] fn_admin;
  logic [NUM_FN-1:0] fn_limited;
  logic [NUM_FN-1:0] fn_class_reload;
  logic [NUM_FN-1:0] unused_low_candidate;
  hal_prio_e [NUM_FN-1:0] fn_class;
  lane_t [NUM_FN-1:0] fn_lane;
  class_credit_t [NUM_FN-1:0] fn_class_credit;
  credit_t [NUM_FN-1:0] fn_weight;
  slot_t [NUM_FN-1:0] fn_ptr;
  slot_t [NUM_FN-1:0] fn_start;
  count_t [NUM_FN-1:0] fn_burst_left;
  count_t [NUM_FN-1:0] fn_burst_full;
  logic [NUM_FN-1:0][POOL_CNT_W:0] fn_limit;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      logic [WeightedClasses-1:0] ready;
      logic [WeightedClasses-1:0] credited;
      logic [WeightedClasses-1:0] candidates;
      logic urgent;
      class_credit_t credit;
      ready = class_ready[f][PRIO_LOW:PRIO_HIGH];
      for (int unsigned k = 0; k < WeightedClasses; k++) begin
        credited[k] = class_credited_now[f][k];
      end
      candidates = ((ready & credited) == '0) ? ready : (ready & credited);
      unused_low_candidate[f] = candidates[2];
      urgent = class_ready[f][PRIO_URGENT];
      fn_admin[f] = fn_wrr_q[f] && admin_ready_q[f];
      fn_limited[f] = fn_wrr_q[f] && !admin_ready_q[f] && !urgent;
      fn_class_reload[f] = fn_limited[f] && (ready & credited) == '0;

      // the weighted index is the class minus one, and urgent reads the high entry
      if (!fn_limited[f]) begin
        fn_class[f] = PRIO_URGENT;
        credit = class_credit_now[f][0];
      end else if (candidates[0]) begin
        fn_class[f] = PRIO_HIGH;
        credit = class_credit_now[f][0];
      end else if (candidates[1]) begin
        fn_class[f] = PRIO_MEDIUM;
        credit = class_credit_now[f][1];
      end else begin
        fn_class[f] = PRIO_LOW;
        credit = class_credit_now[f][2];
      end
      fn_class_credit[f] = fn_class_reload[f] ? class_weight_of(
          arb_feat_i[f].hpw,
          arb_feat_i[f].mpw,
          arb_feat_i[f].lpw,
          (fn_class[f] == PRIO_URGENT) ? 0 : int'(fn_class[f]) - 1
      ) : credit;

      fn_lane[f] = fn_wrr_q[f] ? lane_t'(fn_class[f]) : '0;
      fn_ptr[f] = lane_ptr_q[f][fn_lane[f]];
      fn_burst_left[f] = lane_burst_q[f][fn_lane[f]];
      fn_start[f] = (fn_burst_left[f] != '0) ? fn_ptr[f] : lane_next_q[f][fn_lane[f]];
      fn_limit[f] = (POOL_CNT_W + 1)'(grant_i[f].sq_base) + (POOL_CNT_W + 1)'(grant_i[f].sq_count);
      fn_burst_full[f] = burst_of(arb_feat_i[f].ab);
      fn_weight[f] = weight_of(fn_weight_i[f]);
    end
  end

  logic pipe_busy;
  logic start;

  assign pipe_busy = select_valid_q || onehot_valid_q || read_valid_q;
  assign start = pick_allow_i && !pipe_busy && (!pick_valid_q || pick_fresh_q) && fn_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= start;
    end
  end

  // the selected function's values, as an and-or over the one-hot grant
  hal_prio_e select_class;
  lane_t select_lane;
  credit_t select_fn_credit;
  credit_t select_fn_weight;
  class_credit_t select_class_credit;
  logic [POOL_IDX_W-1:0] select_base;
  logic [POOL_CNT_W:0] select_limit;
  slot_t select_ptr;
  slot_t select_start;
  count_t select_burst_left;
  count_t select_burst_full;

  always_comb begin
    logic [1:0] class_bits;
    class_bits = '0;
    select_lane = '0;
    select_fn_credit = '0;
    select_fn_weight = '0;
    select_class_credit = '0;
    select_base = '0;
    select_limit = '0;
    select_ptr = '0;
    select_start = '0;
    select_burst_left = '0;
    select_burst_full = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      class_bits |= fn_grant[f] ? 2'(fn_class[f]) : '0;
      select_lane |= fn_grant[f] ? fn_lane[f] : '0;
      select_fn_credit |= fn_grant[f] ? fn_credit_now[f] : '0;
      select_fn_weight |= fn_grant[f] ? fn_weight[f] : '0;
      select_class_credit |= fn_grant[f] ? fn_class_credit[f] : '0;
      select_base |= fn_grant[f] ? grant_i[f].sq_base : '0;
      select_limit |= fn_grant[f] ? fn_limit[f] : '0;
      select_ptr |= fn_grant[f] ? fn_ptr[f] : '0;
      select_start |= fn_grant[f] ? fn_start[f] : '0;
      select_burst_left |= fn_grant[f] ? fn_burst_left[f] : '0;
      select_burst_full |= fn_grant[f] ? fn_burst_full[f] : '0;
    end
    select_class = hal_prio_e'(class_bits);
  end

  // The selection registers load in every cycle that the pipe is empty rather than on start,
  // which keeps the late start out of their enables. Only a started selection reads them.
  always_ff @(posedge clk_i) begin
    if (!pipe_busy) begin
      sel_fn_q <= fn_select;
      sel_wrr_q <= |(fn_grant & fn_wrr_q);
      sel_admin_q <= |(fn_grant & fn_admin);
      sel_limited_q <= |(fn_grant & fn_limited);
      sel_fn_reload_q <= fn_reload;
      sel_class_reload_q <= |(fn_grant & fn_class_reload);
      sel_class_q <= select_class;
      sel_lane_q <= select_lane;
      sel_fn_credit_q <= fn_reload ? select_fn_weight : select_fn_credit;
      sel_class_credit_q <= select_class_credit;
      sel_base_q <= select_base;
      sel_limit_q <= select_limit;
      sel_ptr_q <= select_ptr;
      sel_start_q <= select_start;
      sel_burst_left_q <= select_burst_left;
      sel_burst_full_q <= select_burst_full;
    end
  end

  // stage 2: queue within the function
  logic [NUM_POOL_QUEUES-1:0] pool_range;
  logic [NUM_POOL_QUEUES-1:0] pool_candidates;
  logic [Slots-1:0] candidates;
  logic [Slots-1:0] sq_grant;
  slot_t sq_start;
  logic sq_any;
  logic [Classes-1:0] select_class_ready;

  // the range is decoded per group of 16 slots, which keeps the fanout of the bounds low
  localparam int unsigned GroupW = 4;
  localparam int unsigned Group = 1 << GroupW;
  localparam int unsigned PoolGroups = NUM_POOL_QUEUES / Group;

  logic [Group-1:0] from_base;
  logic [Group-1:0] below_limit;

  always_comb begin
    for (int unsigned j = 0; j < Group; j++) begin
      from_base[j]   = GroupW'(j) >= sel_base_q[GroupW-1:0];
      below_limit[j] = GroupW'(j) < sel_limit_q[GroupW-1:0];
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < PoolGroups; g++) begin
      logic [Group-1:0] above;
      logic [Group-1:0] below;
      if ((POOL_IDX_W - GroupW)'(g) > sel_base_q[POOL_IDX_W-1:GroupW]) begin
        above = '1;
      end else if ((POOL_IDX_W - GroupW)'(g) == sel_base_q[POOL_IDX_W-1:GroupW]) begin
        above = from_base;
      end else begin
        above = '0;
      end
      if ((POOL_CNT_W + 1 - GroupW)'(g) < sel_limit_q[POOL_CNT_W:GroupW]) begin
        below = '1;
      end else if ((POOL_CNT_W + 1 - GroupW)'(g) == sel_limit_q[POOL_CNT_W:GroupW]) begin
        below = below_limit;
      end else begin
        below = '0;
      end
      pool_range[g*Group+:Group] = above & below;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      select_class_ready[c] = |(pool_ready & pool_range & prio_match[c]);
    end
  end

  assign pool_candidates = pool_ready & pool_range &
      (sel_wrr_q ? prio_match[sel_class_q] : '1) & {NUM_POOL_QUEUES{!sel_admin_q}};
  assign candidates = {admin_ready[sel_fn_q] && (sel_admin_q || !sel_wrr_q), pool_candidates};
  // the slot after each lane pointer is kept beside it, so no stage adds to form the start
  assign sq_start = sel_start_q;

  hal_arb_search #(
      .N(Slots)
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
      .update_valid_i(select_valid_q),
      .update_fn_i   (sel_fn_q),
      .update_ready_i(select_class_ready),
      .class_ready_o (class_ready)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onehot_valid_q <= 1'b0;
    end else begin
      onehot_valid_q <= select_valid_q && sq_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      onehot_q <= sq_grant;
    end
  end

  // stage 3: queue state read
  slot_t read_slot;
  logic read_continues;
  count_t read_burst;
  count_t read_class_cap;
  count_t read_limit_q;
  logic forward_next_valid;
  qidx_t forward_next_sq;
  logic forward_hit_q;
  credit_t [MAX_PICK-1:0] fn_credit_after_q;
  class_credit_t [MAX_PICK-1:0] class_credit_after_q;

  always_comb begin
    read_slot = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      read_slot |= onehot_q[i] ? slot_t'(i) : '0;
    end
  end

  assign sq_rd_valid_o = onehot_valid_q;
  assign sq_rd_sq_o = (read_slot == AdminSlot) ?
      qidx_t'(ADMIN_QIDX_BASE) + qidx_t'(sel_fn_q) : qidx_t'(read_slot);
  assign read_continues = !sel_admin_q && read_slot == sel_ptr_q && sel_burst_left_q != '0;
  assign read_burst = read_continues ? sel_burst_left_q : sel_burst_full_q;
  assign read_class_cap = sel_limited_q ? cap_of(sel_class_credit_q) : MaxPick;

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
          min_count(read_burst, cap_of(class_credit_t'(sel_fn_credit_q))), read_class_cap
      );
      forward_hit_q <= forward_next_valid && forward_next_sq == sq_rd_sq_o;

      // credits after each possible count, indexed by the count modulo 8 (8 is entry 0), are
      // registered to keep synthesis from moving the subtraction behind the late count
      for (int unsigned k = 0; k < MAX_PICK; k++) begin
        fn_credit_after_q[k] <= sel_fn_credit_q - credit_t'((k == 0) ? MAX_PICK : k);
        class_credit_after_q[k] <= sel_class_credit_q - class_credit_t'((k == 0) ? MAX_PICK : k);
      end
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
  logic form;
  logic drained;
  logic drained_straight;
  logic drained_wrapped;
  logic [PickIndexW-1:0] count_index;
  count_t burst_next;

  assign limit = min_count(read_limit_q, headroom_cap_q[sel_fn_q]);
  assign fptr = forward_hit_q ? forward_fptr_q : sq_rd_state_i.fptr;

  // both sides of the wrap in parallel, the sign of the distance selects
  assign distance = avail_t'(sq_rd_state_i.tail) - avail_t'(fptr);
  assign wrapped = avail_t'(sq_rd_state_i.tail) + avail_t'(sq_rd_state_i.size) + avail_t'(1) -
      avail_t'(fptr);
  assign wraps = distance[AvailW-1];
  assign avail = wraps ? wrapped : distance;
  assign avail_cap = (avail >= avail_t'(MAX_PICK)) ? MaxPick : count_t'(avail);
  assign pick_space = !pick_valid_q || pick_ready_i;

  // a pick that takes every available entry has count avail and any other pick has count limit,
  // so the late avail only steers muxes of values known early
  assign drained_straight = distance[AvailW-1:PICK_CNT_W] == '0 && count_t'(distance) <= limit;
  assign drained_wrapped = wrapped[AvailW-1:PICK_CNT_W] == '0 && count_t'(wrapped) <= limit;
  assign drained = drained_straight || (wraps && drained_wrapped);
  assign count = drained ? count_t'(avail) : limit;
  assign form = read_valid_q && limit != '0 && sq_rd_state_i.tail != fptr && sq_rd_state_i.valid &&
                fn_running_i[sel_fn_q] && pick_space;

  assign count_index = drained ? avail[PickIndexW-1:0] : limit[PickIndexW-1:0];
  assign burst_next = (drained || limit == read_burst_q) ? '0 : read_burst_q - limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_turn_q <= fn_t'(NUM_FN - 1);
      lane_ptr_q <= {(NUM_FN * Classes) {AdminSlot}};
      lane_next_q <= {(NUM_FN * Classes) {AdminSlot + slot_t'(1)}};
      lane_burst_q <= '0;
    end else if (form) begin
      fn_turn_q <= sel_fn_q;
      if (!sel_admin_q) begin
        lane_ptr_q[sel_fn_q][sel_lane_q]   <= read_slot_q;
        lane_burst_q[sel_fn_q][sel_lane_q] <= burst_next;
        lane_next_q[sel_fn_q][sel_lane_q]  <= read_next_q;
      end
    end
  end

  // Credits are written in the cycle after the pick is formed, from the registered count
  // index, so that the late count drives only a few flops. Stage 1 of the next selection runs in
  // that cycle and reads the written values through fn_credit_now and class_credit_now. The
  // selection registers still hold the formed pick then, because they load only after it.
  logic credit_update_q;
  logic [PickIndexW-1:0] credit_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_update_q <= 1'b0;
      credit_index_q  <= '0;
    end else begin
      credit_update_q <= form;
      if (form) begin
        credit_index_q <= count_index;
      end
    end
  end

  // A reload never gives a zero credit, so the credited flags take the reload without its
  // weights, which keeps the weight inputs out of the function pick.
  logic fn_after_credited;
  logic class_after_credited;

  assign fn_after_credited = fn_credit_after_q[credit_index_q] != '0;
  assign class_after_credited = class_credit_after_q[credit_index_q] != '0;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_credited_now[f] = fn_credit_q[f] != '0;
      for (int unsigned k = 0; k < WeightedClasses; k++) begin
        class_credited_now[f][k] = class_credit_q[f][k] != '0;
      end
      if (credit_update_q && fn_t'(f) == sel_fn_q) begin
        fn_credited_now[f] = fn_after_credited;
      end else if (credit_update_q && sel_fn_reload_q) begin
        fn_credited_now[f] = 1'b1;
      end
      if (credit_update_q && sel_limited_q && fn_t'(f) == sel_fn_q) begin
        for (int unsigned k = 0; k < WeightedClasses; k++) begin
          if (hal_prio_e'(k + 1) == sel_class_q) begin
            class_credited_now[f][k] = class_after_credited;
          end else if (sel_class_reload_q) begin
            class_credited_now[f][k] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    fn_credit_now = fn_credit_q;
    class_credit_now = class_credit_q;
    if (credit_update_q) begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (fn_t'(f) == sel_fn_q) begin
          fn_credit_now[f] = fn_credit_after_q[credit_index_q];
        end else if (sel_fn_reload_q) begin
          fn_credit_now[f] = weight_of(fn_weight_i[f]);
        end
      end
      if (sel_limited_q) begin
        for (int unsigned k = 0; k < WeightedClasses; k++) begin
          if (hal_prio_e'(k + 1) == sel_class_q) begin
            class_credit_now[sel_fn_q][k] = class_credit_after_q[credit_index_q];
          end else if (sel_class_reload_q) begin
            class_credit_now[sel_fn_q][k] = class_weight_of(
                arb_feat_i[sel_fn_q].hpw, arb_feat_i[sel_fn_q].mpw, arb_feat_i[sel_fn_q].lpw, k);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_credit_q <= '0;
      class_credit_q <= '0;
    end else begin
      fn_credit_q <= fn_credit_now;
      class_credit_q <= class_credit_now;
    end
  end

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
      pick_q.fn <= sel_fn_q;
      pick_q.host_qid <= sq_rd_state_i.host_qid;
      pick_q.cqidx <= sq_rd_state_i.cqidx;
      pick_q.base <= sq_rd_state_i.base;
      pick_q.size <= sq_rd_state_i.size;
      pick_q.start <= fptr;
      pick_q.count <= count;
      pick_avail_q <= avail_cap;
      pick_headroom_q <= headroom_cap_q[sel_fn_q];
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
                           sq_rd_state_i.prio, sq_rd_state_i.fn, unused_fn_credited_index,
                           unused_fn_reload_index};

`ifndef SYNTHESIS
  // the credited flags against the credit values they stand for
  logic [NUM_FN-1:0] fn_credited_values;
  logic [NUM_FN-1:0][WeightedClasses-1:0] class_credited_values;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_credited_values[f] = fn_credit_now[f] != '0;
      for (int unsigned k = 0; k < WeightedClasses; k++) begin
        class_credited_values[f][k] = class_credit_now[f][k] != '0;
      end
    end
  end

  // entries of each weighted class since its function's last class reload, against the
  // credit that reload gave it
  class_credit_t [NUM_FN-1:0][WeightedClasses-1:0] round_used_q;
  class_credit_t [NUM_FN-1:0][WeightedClasses-1:0] round_credit_q;
  logic [NUM_FN-1:0][WeightedClasses-1:0] round_within;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_used_q   <= '0;
      round_credit_q <= '0;
    end else if (form && sel_limited_q) begin
      for (int unsigned k = 0; k < WeightedClasses; k++) begin
        class_credit_t used;
        used = sel_class_reload_q ? '0 : round_used_q[sel_fn_q][k];
        if (hal_prio_e'(k + 1) == sel_class_q) begin
          used = used + class_credit_t'(count);
          if (sel_class_reload_q) begin
            round_credit_q[sel_fn_q][k] <= sel_class_credit_q;
          end
        end else if (sel_class_reload_q) begin
          round_credit_q[sel_fn_q][k] <= class_weight_of(
              arb_feat_i[sel_fn_q].hpw, arb_feat_i[sel_fn_q].mpw, arb_feat_i[sel_fn_q].lpw, k);
        end
        round_used_q[sel_fn_q][k] <= used;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      for (int unsigned k = 0; k < WeightedClasses; k++) begin
        round_within[f][k] = round_used_q[f][k] <= round_credit_q[f][k];
      end
    end
  end

  `HAL_ASSERT(round_within_weight_a, &round_within)
  `HAL_ASSERT(credited_now_a, fn_credited_now == fn_credited_values &&
              class_credited_now == class_credited_values)
`endif

  `HAL_ASSERT_KNOWN(pick_valid_known_a, pick_valid_o)
  `HAL_ASSERT_KNOWN(sq_rd_valid_known_a, sq_rd_valid_o)
  `HAL_ASSERT(pick_stable_a, pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(pick_o))
  `HAL_ASSERT(commit_count_range_a,
              commit_valid_o |-> commit_o.count >= count_t'(1) && commit_o.count <= MaxPick)
  `HAL_ASSERT(commit_within_avail_a, commit_valid_o |-> commit_o.count <= pick_avail_q)
  `HAL_ASSERT(commit_within_headroom_a, commit_valid_o |-> commit_o.count <= pick_headroom_q)
  `HAL_ASSERT(select_running_a, start |-> fn_running_q[fn_select])
  `HAL_ASSERT(read_function_a, read_valid_q && sq_rd_state_i.valid |-> sq_rd_state_i.fn == sel_fn_q)
  `HAL_ASSERT(fn_credit_covers_a, form |-> credit_t'(count) <= sel_fn_credit_q)
  `HAL_ASSERT(class_credit_covers_a,
              form && sel_limited_q |-> class_credit_t'(count) <= sel_class_credit_q)
  // the queue state leaves a commit of the read cycle out of the pointer it returns
  `HAL_ASSERT(commit_read_forward_a,
              sq_rd_valid_o && commit_valid_o && commit_o.sq == sq_rd_sq_o |=> forward_hit_q)
  `HAL_ASSERT(credit_update_idle_a, credit_update_q |-> !pipe_busy)
  `HAL_ASSERT(one_pick_in_flight_a, $onehot0({select_valid_q, onehot_valid_q, read_valid_q}))
  `HAL_ASSERT(read_tail_range_a,
              read_valid_q && sq_rd_state_i.valid |-> sq_rd_state_i.tail <= sq_rd_state_i.size)
  `HAL_ASSERT(read_fptr_range_a, read_valid_q && sq_rd_state_i.valid |-> fptr <= sq_rd_state_i.size)
  `HAL_ASSERT(onehot_grant_a, onehot_valid_q |-> $onehot(onehot_q))
  `HAL_ASSERT(
      select_start_a,
      select_valid_q |-> sel_start_q == ((sel_burst_left_q != '0) ? sel_ptr_q : sel_ptr_q + slot_t'(1)))

endmodule
