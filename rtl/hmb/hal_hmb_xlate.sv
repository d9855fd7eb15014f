module hal_hmb_xlate
  import hal_pkg::*;
  import hal_hmb_pkg::*;
#(
    parameter int unsigned DESCS = HMB_DESCS,
    localparam int unsigned CountWidth = $clog2(DESCS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  hal_hmb_req_t req_i,

    output logic        out_valid_o,
    input  logic        out_ready_i,
    output hmb_access_t out_o,
    output logic        stale_o,
    output logic        live_o,

    // buffer and active table
    input logic                            reset_i,
    input logic                            enabled_i,
    input logic                            released_i,
    input logic                            epoch_i,
    input hmb_sum_t                        hsize_i,
    input logic           [CountWidth-1:0] count_i,
    input hmb_granule_t   [     DESCS-1:0] start_i,
    input hmb_host_page_t [     DESCS-1:0] bias_i
);

  `include "hal_assert.svh"

  localparam int unsigned WindowEndWidth = HMB_WINDOW_SHIFT + 2;
  localparam int unsigned LaneEndWidth = CHUNK_LEN_W + 1;
  localparam int unsigned PageLowWidth = HMB_GRANULE_W;
  localparam int unsigned PageHighWidth = HMB_HOST_PAGE_W - HMB_GRANULE_W;

  // stage valids and moves
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic out_valid_q;
  logic out_space;
  logic s4_space;
  logic s3_space;
  logic s2_space;
  logic s1_space;

  assign out_space = !out_valid_q || out_ready_i;
  assign s4_space = !s4_valid_q || out_space;
  assign s3_space = !s3_valid_q || s4_space;
  assign s2_space = !s2_valid_q || s3_space;
  assign s1_space = !s1_valid_q || s2_space;
  assign req_ready_o = s1_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (s1_space) begin
        s1_valid_q <= req_valid_i;
      end
      if (s2_space) begin
        s2_valid_q <= s1_valid_q;
      end
      if (s3_space) begin
        s3_valid_q <= s2_valid_q;
      end
      if (s4_space) begin
        s4_valid_q <= s3_valid_q;
      end
      if (out_space) begin
        out_valid_q <= s4_valid_q;
      end
    end
  end

  // stage 1: the request as accepted
  hal_hmb_req_t s1_q;
  logic s1_enabled_q;
  logic s1_epoch_q;
  logic s1_aborted_q;
  logic s1_released_q;

  always_ff @(posedge clk_i) begin
    if (s1_space && req_valid_i) begin
      s1_q <= req_i;
      s1_enabled_q <= enabled_i;
      s1_epoch_q <= epoch_i;
      s1_aborted_q <= reset_i;
      s1_released_q <= released_i;
    end
  end

  // compare with every start offset and check the range
  hmb_granule_t s1_granule;
  logic [DESCS-1:0] s1_above;
  logic [WindowEndWidth-1:0] s1_window_end;
  logic [LaneEndWidth-1:0] s1_lane_end;
  logic s1_length_ok;
  logic s1_window_ok;
  logic s1_inside;

  assign s1_granule = s1_q.offset[HMB_OFF_W-1:MIN_PAGE_SHIFT];

  for (genvar d = 0; d < DESCS; d++) begin : g_compare
    assign s1_above[d] = CountWidth'(d) < count_i && s1_granule >= start_i[d];
  end

  assign s1_window_end = WindowEndWidth'(s1_q.offset[HMB_WINDOW_SHIFT-1:0]) +
      WindowEndWidth'(s1_q.length);
  assign s1_lane_end = LaneEndWidth'(s1_q.offset[HMB_LANE_W-1:0]) + LaneEndWidth'(s1_q.length) -
      LaneEndWidth'(1);
  assign s1_length_ok = s1_q.length != '0 && 32'(s1_q.length) <= CHUNK_BYTES;
  assign s1_window_ok = 32'(s1_window_end) <= HMB_WINDOW_BYTES;

  // HSIZE is a whole number of granules, so a window lies wholly in or out
  assign s1_inside = hmb_sum_t'(s1_granule) < hsize_i;

  hal_hmb_req_t s2_q;
  logic [DESCS-1:0] s2_above_q;
  logic s2_aborted_q;
  logic s2_disabled_q;
  logic s2_out_of_range_q;
  logic s2_epoch_q;
  hmb_lane_t s2_last_lane_q;
  hmb_beat_t s2_last_beat_q;

  always_ff @(posedge clk_i) begin
    if (s2_space && s1_valid_q) begin
      s2_q <= s1_q;
      s2_above_q <= s1_above;
      s2_aborted_q <= s1_aborted_q;
      s2_disabled_q <= !s1_enabled_q || s1_released_q;
      s2_out_of_range_q <= !(s1_length_ok && s1_window_ok && s1_inside);
      s2_epoch_q <= s1_epoch_q;
      s2_last_lane_q <= s1_lane_end[HMB_LANE_W-1:0];
      s2_last_beat_q <= (s1_q.length == '0) ? '0 : hmb_beat_t'(s1_lane_end >> HMB_LANE_W);
    end
  end

  // stage 2: the last start at or below the offset holds it
  logic [DESCS-1:0] s2_holder;
  hmb_host_page_t s2_bias;

  always_comb begin
    s2_bias = '0;
    for (int unsigned d = 0; d < DESCS; d++) begin
      s2_holder[d] = s2_above_q[d] && (d == DESCS - 1 || !s2_above_q[(d+1)%DESCS]);
      s2_bias |= bias_i[d] & {HMB_HOST_PAGE_W{s2_holder[d]}};
    end
  end

  hal_hmb_req_t s3_q;
  hmb_host_page_t s3_bias_q;
  logic s3_aborted_q;
  logic s3_disabled_q;
  logic s3_out_of_range_q;
  logic s3_epoch_q;
  hmb_lane_t s3_last_lane_q;
  hmb_beat_t s3_last_beat_q;

  always_ff @(posedge clk_i) begin
    if (s3_space && s2_valid_q) begin
      s3_q <= s2_q;
      s3_bias_q <= s2_bias;
      s3_aborted_q <= s2_aborted_q;
      s3_disabled_q <= s2_disabled_q;
      s3_out_of_range_q <= s2_out_of_range_q;
      s3_epoch_q <= s2_epoch_q;
      s3_last_lane_q <= s2_last_lane_q;
      s3_last_beat_q <= s2_last_beat_q;
    end
  end

  // stage 3: low half of the host page
  // The add is split at the granule width. The high half of the bias only
  // takes the carry, one stage later, so neither stage holds a 52-bit add.
  logic [PageLowWidth:0] s3_page_low;

  assign s3_page_low = (PageLowWidth + 1)'(s3_bias_q[PageLowWidth-1:0]) +
      (PageLowWidth + 1)'(s3_q.offset[HMB_OFF_W-1:MIN_PAGE_SHIFT]);

  hal_hmb_req_t s4_q;
  logic [PageLowWidth-1:0] s4_page_low_q;
  logic s4_carry_q;
  logic [PageHighWidth-1:0] s4_bias_high_q;
  logic s4_aborted_q;
  logic s4_disabled_q;
  logic s4_out_of_range_q;
  logic s4_epoch_q;
  hmb_lane_t s4_last_lane_q;
  hmb_beat_t s4_last_beat_q;

  always_ff @(posedge clk_i) begin
    if (s4_space && s3_valid_q) begin
      s4_q <= s3_q;
      s4_page_low_q <= s3_page_low[PageLowWidth-1:0];
      s4_carry_q <= s3_page_low[PageLowWidth];
      s4_bias_high_q <= s3_bias_q[HMB_HOST_PAGE_W-1:PageLowWidth];
      s4_aborted_q <= s3_aborted_q;
      s4_disabled_q <= s3_disabled_q;
      s4_out_of_range_q <= s3_out_of_range_q;
      s4_epoch_q <= s3_epoch_q;
      s4_last_lane_q <= s3_last_lane_q;
      s4_last_beat_q <= s3_last_beat_q;
    end
  end

  // stage 4: high half with the carry
  hmb_host_page_t s4_page;

  assign s4_page = {s4_bias_high_q + PageHighWidth'(s4_carry_q), s4_page_low_q};

  hmb_access_t out_q;

  always_ff @(posedge clk_i) begin
    if (out_space && s4_valid_q) begin
      out_q <= '{
          write: s4_q.write,
          admin: s4_q.admin,
          id: s4_q.id,
          offset: s4_q.offset,
          length: s4_q.length,
          last_lane: s4_last_lane_q,
          last_beat: s4_last_beat_q,
          empty: s4_q.length == '0,
          addr: {s4_page, s4_q.offset[MIN_PAGE_SHIFT-1:0]},
          epoch: s4_epoch_q,
          aborted: s4_aborted_q,
          disabled: s4_disabled_q,
          out_of_range: s4_out_of_range_q
      };
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  // a request translated with a table that is no longer the active one
  assign stale_o = (s1_valid_q && s1_enabled_q && s1_epoch_q != epoch_i) ||
      (s2_valid_q && !s2_disabled_q && s2_epoch_q != epoch_i) ||
      (s3_valid_q && !s3_disabled_q && s3_epoch_q != epoch_i) ||
      (s4_valid_q && !s4_disabled_q && s4_epoch_q != epoch_i) ||
      (out_valid_q && !out_q.disabled && out_q.epoch != epoch_i);

  // a request that can still reach the host
  assign live_o = (s1_valid_q && s1_enabled_q && !s1_released_q && s1_epoch_q == epoch_i) ||
      (s2_valid_q && !s2_disabled_q && s2_epoch_q == epoch_i) ||
      (s3_valid_q && !s3_disabled_q && s3_epoch_q == epoch_i) ||
      (s4_valid_q && !s4_disabled_q && s4_epoch_q == epoch_i) ||
      (out_valid_q && !out_q.disabled && out_q.epoch == epoch_i);

  // start offsets of a loaded table rise, so at most one descriptor holds
  `HAL_ASSERT(holder_onehot_a, s3_space && s2_valid_q |-> $onehot0(s2_holder))
  `HAL_ASSERT(holder_found_a,
              s3_space && s2_valid_q && !s2_disabled_q && !s2_out_of_range_q |-> s2_holder != '0)
  `HAL_ASSERT(out_stable_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `HAL_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `HAL_ASSERT_KNOWN(req_ready_known_a, req_ready_o)
  `HAL_COVER(full_c,
             s1_valid_q && s2_valid_q && s3_valid_q && s4_valid_q && out_valid_q && !out_ready_i)

endmodule
