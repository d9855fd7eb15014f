module hal_power_thermal
  import hal_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   us_tick_i,
    input  logic                   ms_tick_i,
    input  hal_hctm_t              hctm_i,
    input  logic      [       7:0] throttle_rate1_i,
    input  logic      [       7:0] throttle_rate2_i,
    input  logic                   temp_valid_i,
    input  logic      [TEMP_W-1:0] temp_kelvin_i,
    input  logic                   pick_commit_i,
    input  logic                   pick_held_i,
    output logic                   throttle_allow_o,
    output logic      [       1:0] stage_o,
    output logic                   stage_change_o,
    output logic      [TEMP_W-1:0] last_temp_o,
    output logic                   temp_seen_o,
    input  logic                   clear_count1_i,
    input  logic                   clear_count2_i,
    input  logic                   clear_time1_i,
    input  logic                   clear_time2_i,
    output logic      [      31:0] count1_o,
    output logic      [      31:0] count2_o,
    output logic      [      31:0] time1_o,
    output logic      [      31:0] time2_o
);

  `include "hal_assert.svh"

  localparam int unsigned MsPerSecond = 1000;
  localparam logic [1:0] Stage0 = 2'd0;
  localparam logic [1:0] Stage1 = 2'd1;
  localparam logic [1:0] Stage2 = 2'd2;

  typedef logic [9:0] ms_count_t;

  logic [TEMP_W-1:0] last_temp_q;
  logic temp_seen_q;
  logic [1:0] stage_d;
  logic [1:0] stage_q;
  logic stage_change_q;
  logic [31:0] count1_q;
  logic [31:0] count2_q;
  logic [31:0] time1_q;
  logic [31:0] time2_q;
  ms_count_t stage1_ms_q;
  ms_count_t stage2_ms_q;
  logic [7:0] budget_q;
  logic [7:0] budget_d;
  logic [7:0] rate;
  logic throttle_allow_q;
  logic throttle_spare_q;

  // samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_temp_q <= '0;
      temp_seen_q <= 1'b0;
    end else if (temp_valid_i) begin
      last_temp_q <= temp_kelvin_i;
      temp_seen_q <= 1'b1;
    end
  end

  // stage from the last sample, re-evaluated when the thresholds change
  always_comb begin
    stage_d = Stage0;
    if (temp_seen_q) begin
      if (hctm_i.tmt2 != '0 && last_temp_q >= hctm_i.tmt2) begin
        stage_d = Stage2;
      end else if (hctm_i.tmt1 != '0 && last_temp_q >= hctm_i.tmt1) begin
        stage_d = Stage1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= Stage0;
      stage_change_q <= 1'b0;
    end else begin
      stage_q <= stage_d;
      stage_change_q <= stage_d != stage_q;
    end
  end

  // smart transition counters and total time, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count1_q <= '0;
      count2_q <= '0;
    end else begin
      if (clear_count1_i) begin
        count1_q <= '0;
      end else if (stage_d != stage_q && stage_d == Stage1 && count1_q != '1) begin
        count1_q <= count1_q + 32'd1;
      end
      if (clear_count2_i) begin
        count2_q <= '0;
      end else if (stage_d != stage_q && stage_d == Stage2 && count2_q != '1) begin
        count2_q <= count2_q + 32'd1;
      end
    end
  end

  // the millisecond remainders carry across stage exits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_ms_q <= '0;
      stage2_ms_q <= '0;
      time1_q <= '0;
      time2_q <= '0;
    end else begin
      if (ms_tick_i && stage_q == Stage1) begin
        if (stage1_ms_q == ms_count_t'(MsPerSecond - 1)) begin
          stage1_ms_q <= '0;
          if (time1_q != '1) begin
            time1_q <= time1_q + 32'd1;
          end
        end else begin
          stage1_ms_q <= stage1_ms_q + ms_count_t'(1);
        end
      end
      if (ms_tick_i && stage_q == Stage2) begin
        if (stage2_ms_q == ms_count_t'(MsPerSecond - 1)) begin
          stage2_ms_q <= '0;
          if (time2_q != '1) begin
            time2_q <= time2_q + 32'd1;
          end
        end else begin
          stage2_ms_q <= stage2_ms_q + ms_count_t'(1);
        end
      end
      if (clear_time1_i) begin
        time1_q <= '0;
      end
      if (clear_time2_i) begin
        time2_q <= '0;
      end
    end
  end

  // pick budget of the current microsecond
  always_comb begin
    unique case (stage_q)
      Stage1:  rate = throttle_rate1_i;
      Stage2:  rate = throttle_rate2_i;
      default: rate = '0;
    endcase
  end

  always_comb begin
    budget_d = budget_q;
    if (us_tick_i) begin
      budget_d = 8'(pick_commit_i);
    end else if (pick_commit_i && budget_q != '1) begin
      budget_d = budget_q + 8'd1;
    end
  end

  // a pick held at the arbiter output is counted only when it commits, but the arbiter
  // starts its next selection while that pick waits, so the selection needs one spare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      throttle_allow_q <= 1'b1;
      throttle_spare_q <= 1'b1;
    end else begin
      budget_q <= budget_d;
      throttle_allow_q <= rate == '0 || budget_d < rate;
      throttle_spare_q <= rate == '0 || budget_d < rate - 8'd1;
    end
  end

  assign throttle_allow_o = pick_held_i ? throttle_spare_q : throttle_allow_q;
  assign stage_o = stage_q;
  assign stage_change_o = stage_change_q;
  assign last_temp_o = last_temp_q;
  assign temp_seen_o = temp_seen_q;
  assign count1_o = count1_q;
  assign count2_o = count2_q;
  assign time1_o = time1_q;
  assign time2_o = time2_q;

  `HAL_ASSERT(stage_range_a, stage_q != 2'd3)
  `HAL_ASSERT(ms_remainder_range_a,
              stage1_ms_q < ms_count_t'(MsPerSecond) && stage2_ms_q < ms_count_t'(MsPerSecond))
  `HAL_ASSERT(budget_stops_picks_a,
              rate != '0 && budget_q >= rate && !us_tick_i |=> !throttle_allow_o)
  `HAL_ASSERT(spare_within_budget_a, throttle_spare_q |-> throttle_allow_q)
  `HAL_ASSERT_KNOWN(temp_valid_known_a, temp_valid_i)
  `HAL_ASSERT_KNOWN(commit_known_a, pick_commit_i)
  `HAL_ASSERT_KNOWN(held_known_a, pick_held_i)
  `HAL_COVER(stage2_c, stage_q == Stage2)
  `HAL_COVER(throttled_c, !throttle_allow_o)

endmodule
