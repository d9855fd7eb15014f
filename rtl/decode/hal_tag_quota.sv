module hal_tag_quota
  import hal_pkg::*;
#(
    parameter int unsigned TAGS = NUM_TAGS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    tags_ready_i,
    input hal_quota_t [NUM_FN-1:0] quota_i,

    // slot accounting
    input logic         reserve_valid_i,
    input hal_reserve_t reserve_i,
    input logic         unreserve_valid_i,
    input hal_reserve_t unreserve_i,
    input logic         allocate_valid_i,
    input fn_t          allocate_fn_i,
    input logic         release_valid_i,
    input fn_t          release_fn_i,
    input qidx_t        release_sq_i,

    output logic [    NUM_FN-1:0][TAG_CNT_W-1:0] slot_headroom_o,
    output logic [    NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held_o,
    output logic [NUM_QUEUES-1:0]                sq_busy_o
);

  `include "hal_assert.svh"

  localparam int unsigned MarginWidth = TAG_CNT_W + 2;
  localparam int unsigned ClaimSumWidth = TAG_CNT_W + FN_W;
  localparam int unsigned SpareWidth = ClaimSumWidth + 1;

  typedef logic [TAG_CNT_W-1:0] count_t;
  typedef logic signed [MarginWidth-1:0] margin_t;
  typedef logic signed [SpareWidth-1:0] spare_t;

  // An unreserve is decoded per function into a register before the held
  // counts and the headroom sums use it, because the port fans out to every
  // queue and function. A late unreserve only keeps the slots held a cycle
  // longer.
  count_t [NUM_FN-1:0] unreserve_fn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreserve_fn_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        unreserve_fn_q[f] <= (unreserve_valid_i && unreserve_i.fn == fn_t'(f)) ?
            count_t'(unreserve_i.count) : '0;
      end
    end
  end

  // held slots per function, reserved plus allocated
  count_t [NUM_FN-1:0] held_q;
  count_t [NUM_FN-1:0] held_d;
  count_t [NUM_FN-1:0] held_add;
  count_t [NUM_FN-1:0] held_unreserve;
  logic   [NUM_FN-1:0] held_release;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      held_add[f] = (reserve_valid_i && reserve_i.fn == fn_t'(f)) ? count_t'(reserve_i.count) : '0;
      held_unreserve[f] = unreserve_fn_q[f];
      held_release[f] = release_valid_i && release_fn_i == fn_t'(f);
      held_d[f] = held_q[f] + held_add[f] - held_unreserve[f] - count_t'(held_release[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign fn_tags_held_o = held_q;

  // headroom, first stage from the next held counts:
  // below = min - held, room = max - held, spread = max - min
  margin_t [NUM_FN-1:0] below_q;
  margin_t [NUM_FN-1:0] room_q;
  margin_t [NUM_FN-1:0] spread_q;
  count_t  [NUM_FN-1:0] min_q;

  // both differences are summed from held_q and the separate changes rather
  // than from held_d, and the sign of below is only used in the second stage,
  // so that this stage ends at the adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_q <= '0;
      room_q <= '0;
      spread_q <= '0;
      min_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        below_q[f] <= margin_t'(quota_i[f].tag_min) - margin_t'(held_q[f]) -
            margin_t'(held_add[f]) + margin_t'(held_unreserve[f]) + margin_t'(held_release[f]);
        room_q[f] <= margin_t'(quota_i[f].tag_max) - margin_t'(held_q[f]) -
            margin_t'(held_add[f]) + margin_t'(held_unreserve[f]) + margin_t'(held_release[f]);
        spread_q[f] <= margin_t'(quota_i[f].tag_max) - margin_t'(quota_i[f].tag_min);
        min_q[f] <= quota_i[f].tag_min;
      end
    end
  end

  // second stage, where held_q has caught up with the first:
  // claim = max(held, min), deficit = max(0, below), spare = slots left
  // after every claim, and the margin and room that the third stage compares
  logic    [       NUM_FN-1:0] under_min;
  count_t  [       NUM_FN-1:0] claim;
  count_t  [       NUM_FN-1:0] deficit;
  margin_t [       NUM_FN-1:0] margin;
  logic    [ClaimSumWidth-1:0] claim_total;
  spare_t                      spare;

  always_comb begin
    claim_total = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      under_min[f] = !below_q[f][MarginWidth-1];
      claim[f] = under_min[f] ? min_q[f] : held_q[f];
      deficit[f] = under_min[f] ? count_t'(below_q[f]) : '0;
      margin[f] = under_min[f] ? spread_q[f] : room_q[f];
      claim_total = claim_total + ClaimSumWidth'(claim[f]);
    end
  end

  assign spare = spare_t'(TAGS) - spare_t'(claim_total);

  spare_t                   spare_q;
  count_t  [    NUM_FN-1:0] deficit_q;
  margin_t [    NUM_FN-1:0] margin_q;
  margin_t [    NUM_FN-1:0] room_late_q;
  logic    [PICK_CNT_W-1:0] commit_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_q <= '0;
      deficit_q <= '0;
      margin_q <= '0;
      room_late_q <= '0;
      commit_late_q <= '0;
    end else begin
      spare_q <= spare;
      deficit_q <= deficit;
      margin_q <= margin;
      room_late_q <= room_q;
      commit_late_q <= reserve_valid_i ? reserve_i.count : '0;
    end
  end

  // third stage: headroom = max(0, min(room, spare + own deficit))
  // A commit of the cycle before has not reached the second stage's registers,
  // so its count is taken off every function's headroom. One commit lowers
  // any headroom by at most its count, so this can only under-state it, and
  // a commit still shows in the headroom 2 cycles later.
  count_t [NUM_FN-1:0] headroom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headroom_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        spare_t by_spare;
        spare_t by_room;
        spare_t limit;
        by_spare = spare_q + spare_t'(deficit_q[f]) - spare_t'(commit_late_q);
        by_room = spare_t'(room_late_q[f]) - spare_t'(commit_late_q);
        limit = (spare_q < spare_t'(margin_q[f])) ? by_spare : by_room;
        headroom_q[f] <= (!tags_ready_i || limit < 0) ? '0 : count_t'(limit);
      end
    end
  end

  assign slot_headroom_o = headroom_q;

  // slots per submission queue for Delete SQ
  count_t [NUM_QUEUES-1:0] sq_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_count_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        count_t add;
        count_t sub;
        add = (reserve_valid_i && reserve_i.sq == qidx_t'(q)) ? count_t'(reserve_i.count) : '0;
        sub = (unreserve_valid_i && unreserve_i.sq == qidx_t'(q)) ?
            count_t'(unreserve_i.count) : '0;
        if (release_valid_i && release_sq_i == qidx_t'(q)) begin
          sub = sub + count_t'(1);
        end
        sq_count_q[q] <= sq_count_q[q] + add - sub;
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      sq_busy_o[q] = sq_count_q[q] != '0;
    end
  end

`ifndef SYNTHESIS
  // reservations not yet turned into a context write, for the checks only
  count_t [NUM_FN-1:0] reserved_q;
  logic [NUM_FN-1:0] held_underflow;
  logic [NUM_FN-1:0] held_overflow;
  logic [NUM_FN-1:0] reserved_underflow;
  logic [NUM_QUEUES-1:0] sq_underflow;
  count_t [NUM_FN-1:0] held_sub;
  logic [TAG_CNT_W+FN_W-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      count_t allocated;
      count_t unreserved;
      held_total = held_total + (TAG_CNT_W + FN_W)'(held_q[f]);
      held_sub[f] = held_unreserve[f] + count_t'(held_release[f]);
      held_underflow[f] = held_q[f] + held_add[f] < held_sub[f];
      held_overflow[f] = 32'(held_q[f]) + 32'(held_add[f]) > TAGS;
      allocated = (allocate_valid_i && allocate_fn_i == fn_t'(f)) ? count_t'(1) : '0;
      unreserved = (unreserve_valid_i && unreserve_i.fn == fn_t'(f)) ?
          count_t'(unreserve_i.count) : '0;
      reserved_underflow[f] = reserved_q[f] + held_add[f] < allocated + unreserved;
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      count_t add;
      count_t sub;
      add = (reserve_valid_i && reserve_i.sq == qidx_t'(q)) ? count_t'(reserve_i.count) : '0;
      sub = (unreserve_valid_i && unreserve_i.sq == qidx_t'(q)) ? count_t'(unreserve_i.count) : '0;
      sub = sub + ((release_valid_i && release_sq_i == qidx_t'(q)) ? count_t'(1) : '0);
      sq_underflow[q] = sq_count_q[q] + add < sub;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        reserved_q[f] <= reserved_q[f] + held_add[f] -
            ((allocate_valid_i && allocate_fn_i == fn_t'(f)) ? count_t'(1) : '0) -
            ((unreserve_valid_i && unreserve_i.fn == fn_t'(f)) ?
             count_t'(unreserve_i.count) : '0);
      end
    end
  end

  `HAL_ASSERT(reserve_within_headroom_a,
              reserve_valid_i |-> count_t'(reserve_i.count) <= slot_headroom_o[reserve_i.fn])
  `HAL_ASSERT(reserve_known_a, reserve_valid_i |-> !$isunknown(reserve_i))
  `HAL_ASSERT(unreserve_known_a, unreserve_valid_i |-> !$isunknown(unreserve_i))
  `HAL_ASSERT(held_no_underflow_a, held_underflow == '0)
  `HAL_ASSERT(held_no_overflow_a, held_overflow == '0)
  `HAL_ASSERT(reserved_no_underflow_a, reserved_underflow == '0)
  `HAL_ASSERT(sq_no_underflow_a, sq_underflow == '0)
  `HAL_ASSERT(held_total_a, 32'(held_total) <= TAGS)
  for (genvar f = 0; f < NUM_FN; f++) begin : g_stage_checks
    `HAL_ASSERT(below_matches_held_a, below_q[f] == margin_t'(min_q[f]) - margin_t'(held_q[f]))
    `HAL_ASSERT(room_matches_below_a, room_q[f] - below_q[f] == spread_q[f])
  end
  `HAL_ASSERT_KNOWN(headroom_known_a, slot_headroom_o)
  `HAL_COVER(headroom_zero_c, tags_ready_i && slot_headroom_o[0] == '0 && held_q[0] == '0)
`endif

endmodule
