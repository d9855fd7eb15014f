module hal_arb_fn
  import hal_pkg::*;
  import hal_arb_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic          [    NUM_FN-1:0]                           admin_ready_i,
    input  logic          [    NUM_FN-1:0][         ARB_CLASSES-1:0] class_ready_i,
    input  hal_grant_t    [    NUM_FN-1:0]                           grant_i,
    input  logic          [    NUM_FN-1:0]                           fn_running_i,
    input  logic          [    NUM_FN-1:0][                     2:0] cc_ams_i,
    input  hal_arb_feat_t [    NUM_FN-1:0]                           arb_feat_i,
    input  logic          [    NUM_FN-1:0][                     7:0] fn_weight_i,
    input  count_t        [    NUM_FN-1:0]                           headroom_cap_i,
    input  logic          [    NUM_FN-1:0]                           prefetch_full_i,
    input  credit_t       [    NUM_FN-1:0]                           fn_credit_i,
    input  logic          [    NUM_FN-1:0]                           fn_credited_i,
    input  class_credit_t [    NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credit_i,
    input  logic          [    NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credited_i,
    input  logic                                                     pick_allow_i,
    input  logic                                                     pick_open_i,
    input  logic                                                     stage_busy_i,
    output logic                                                     select_valid_o,
    output fn_t                                                      sel_fn_o,
    output logic                                                     sel_wrr_o,
    output logic                                                     sel_admin_o,
    output logic                                                     sel_limited_o,
    output hal_prio_e                                                sel_class_o,
    output logic                                                     sel_fn_reload_o,
    output credit_t                                                  sel_fn_credit_o,
    output logic                                                     sel_class_reload_o,
    output class_credit_t                                            sel_class_credit_o,
    output logic          [POOL_IDX_W-1:0]                           sel_base_o,
    output logic          [  POOL_CNT_W:0]                           sel_limit_o,
    output slot_t                                                    sel_ptr_o,
    output slot_t                                                    sel_start_o,
    output count_t                                                   sel_burst_left_o,
    output count_t                                                   sel_burst_full_o,
    input  logic                                                     form_i,
    input  slot_t                                                    form_slot_i,
    input  slot_t                                                    form_next_slot_i,
    input  count_t                                                   form_burst_i
);

  `include "hal_assert.svh"

  function automatic count_t burst_of(logic [2:0] ab);
    return (ab >= 3'd3) ? ARB_MAX_PICK : count_t'(1 << ab);
  endfunction

  // selection registers
  logic select_valid_q;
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

  // turn and lane state
  fn_t fn_turn_q;
  slot_t [NUM_FN-1:0][ARB_CLASSES-1:0] lane_ptr_q;
  slot_t [NUM_FN-1:0][ARB_CLASSES-1:0] lane_next_q;
  count_t [NUM_FN-1:0][ARB_CLASSES-1:0] lane_burst_q;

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
      admin_ready_q <= admin_ready_i;
      fn_running_q  <= fn_running_i;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        fn_wrr_q[f] <= cc_ams_i[f] == AMS_WRR_URGENT;
      end
    end
  end

  // function pick
  logic [NUM_FN-1:0] fn_eligible;
  logic [NUM_FN-1:0] fn_open;
  logic [NUM_FN-1:0] fn_credited;
  logic [NUM_FN-1:0] fn_open_credited;
  logic [NUM_FN-1:0] fn_eligible_credited;
  logic [NUM_FN-1:0] fn_credited_grant;
  logic [NUM_FN-1:0] fn_reload_grant;
  logic [NUM_FN-1:0] fn_turn_onehot;
  logic [NUM_FN-1:0] fn_grant;
  logic fn_credited_any;
  logic fn_reload;
  logic fn_keep;
  logic fn_any;
  logic fn_reload_any;
  fn_t fn_select;
  fn_t unused_fn_credited_index;
  fn_t unused_fn_reload_index;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_eligible[f] = fn_running_q[f] && ((|class_ready_i[f]) || admin_ready_q[f]) &&
          headroom_cap_i[f] != '0;
      fn_credited[f] = fn_credited_i[f];
      fn_turn_onehot[f] = fn_turn_q == fn_t'(f);
    end
  end

  // A function that holds half of the prefetch blocks waits while another
  // function has a ready SQ. It keeps its turn order and its credit, and
  // credits are reloaded only when no eligible function has any left, so the
  // arbiter waits instead of starting a new round while such a function
  // still has credit.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      logic [NUM_FN-1:0] others;
      others = fn_eligible;
      others[f] = 1'b0;
      fn_open[f] = fn_eligible[f] && !(prefetch_full_i[f] && others != '0);
    end
  end

  // both rounds are searched at once, the reload decides between them
  assign fn_eligible_credited = fn_eligible & fn_credited;
  assign fn_open_credited = fn_open & fn_credited;

  hal_arb_rotate #(
      .N(NUM_FN)
  ) u_fn_rotate (
      .request_i    (fn_open_credited),
      .start_i      (fn_turn_q + fn_t'(1)),
      .grant_o      (fn_credited_grant),
      .grant_index_o(unused_fn_credited_index),
      .grant_valid_o(fn_credited_any)
  );

  hal_arb_rotate #(
      .N(NUM_FN)
  ) u_fn_reload_rotate (
      .request_i    (fn_open),
      .start_i      (fn_turn_q + fn_t'(1)),
      .grant_o      (fn_reload_grant),
      .grant_index_o(unused_fn_reload_index),
      .grant_valid_o(fn_reload_any)
  );

  assign fn_reload = fn_eligible_credited == '0;
  assign fn_any    = fn_reload ? fn_reload_any : fn_credited_any;
  assign fn_keep   = |(fn_open_credited & fn_turn_onehot);
  assign fn_grant  = fn_reload ? fn_reload_grant : (fn_keep ? fn_turn_onehot : fn_credited_grant);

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
      logic [ARB_WEIGHTED_CLASSES-1:0] ready;
      logic [ARB_WEIGHTED_CLASSES-1:0] credited;
      logic [ARB_WEIGHTED_CLASSES-1:0] candidates;
      logic urgent;
      class_credit_t credit;
      ready = class_ready_i[f][PRIO_LOW:PRIO_HIGH];
      for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
        credited[k] = class_credited_i[f][k];
      end
      candidates = ((ready & credited) == '0) ? ready : (ready & credited);
      unused_low_candidate[f] = candidates[2];
      urgent = class_ready_i[f][PRIO_URGENT];
      fn_admin[f] = fn_wrr_q[f] && admin_ready_q[f];
      fn_limited[f] = fn_wrr_q[f] && !admin_ready_q[f] && !urgent;
      fn_class_reload[f] = fn_limited[f] && (ready & credited) == '0;

      // the weighted index is the class minus one, and urgent reads the high entry
      if (!fn_limited[f]) begin
        fn_class[f] = PRIO_URGENT;
        credit = class_credit_i[f][0];
      end else if (candidates[0]) begin
        fn_class[f] = PRIO_HIGH;
        credit = class_credit_i[f][0];
      end else if (candidates[1]) begin
        fn_class[f] = PRIO_MEDIUM;
        credit = class_credit_i[f][1];
      end else begin
        fn_class[f] = PRIO_LOW;
        credit = class_credit_i[f][2];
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

  // stage 1 start
  logic pipe_busy;
  logic start;

  assign pipe_busy = select_valid_q || stage_busy_i;
  assign start = pick_allow_i && !pipe_busy && pick_open_i && fn_any;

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
      select_fn_credit |= fn_grant[f] ? fn_credit_i[f] : '0;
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

  // turn and lane update of a formed pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_turn_q <= fn_t'(NUM_FN - 1);
      lane_ptr_q <= {(NUM_FN * ARB_CLASSES) {ARB_ADMIN_SLOT}};
      lane_next_q <= {(NUM_FN * ARB_CLASSES) {ARB_ADMIN_SLOT + slot_t'(1)}};
      lane_burst_q <= '0;
    end else if (form_i) begin
      fn_turn_q <= sel_fn_q;
      if (!sel_admin_q) begin
        lane_ptr_q[sel_fn_q][sel_lane_q]   <= form_slot_i;
        lane_burst_q[sel_fn_q][sel_lane_q] <= form_burst_i;
        lane_next_q[sel_fn_q][sel_lane_q]  <= form_next_slot_i;
      end
    end
  end

  assign select_valid_o = select_valid_q;
  assign sel_fn_o = sel_fn_q;
  assign sel_wrr_o = sel_wrr_q;
  assign sel_admin_o = sel_admin_q;
  assign sel_limited_o = sel_limited_q;
  assign sel_class_o = sel_class_q;
  assign sel_fn_reload_o = sel_fn_reload_q;
  assign sel_fn_credit_o = sel_fn_credit_q;
  assign sel_class_reload_o = sel_class_reload_q;
  assign sel_class_credit_o = sel_class_credit_q;
  assign sel_base_o = sel_base_q;
  assign sel_limit_o = sel_limit_q;
  assign sel_ptr_o = sel_ptr_q;
  assign sel_start_o = sel_start_q;
  assign sel_burst_left_o = sel_burst_left_q;
  assign sel_burst_full_o = sel_burst_full_q;

  logic unused_index;
  assign unused_index = ^{unused_fn_credited_index, unused_fn_reload_index};

  `HAL_ASSERT_KNOWN(select_valid_known_a, select_valid_q)
  `HAL_ASSERT(select_running_a, start |-> fn_running_q[fn_select])
  `HAL_ASSERT(
      select_start_a,
      select_valid_q |-> sel_start_q == ((sel_burst_left_q != '0) ? sel_ptr_q : sel_ptr_q + slot_t'(1)))

endmodule
