module hal_power
  import hal_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic              [  PRESCALE_W-1:0]                us_prescale_i,
    input  logic              [        PS_W-1:0]                npss_i,
    input  logic              [      NUM_PS-1:0]                ps_nonop_i,
    input  logic              [             7:0]                throttle_rate1_i,
    input  logic              [             7:0]                throttle_rate2_i,
    input  hal_hctm_t                                           hctm_i,
    input  logic                                                apst_enable_i,
    input  logic              [APST_ENTRIES-1:0][         63:0] apst_table_i,
    input  logic                                                host_ps_valid_i,
    input  logic              [        PS_W-1:0]                host_ps_i,
    output logic              [        PS_W-1:0]                device_ps_o,
    input  logic              [      NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held_i,
    input  logic              [      NUM_FN-1:0][TAG_CNT_W-1:0] fn_aer_held_i,
    input  logic              [      NUM_FN-1:0]                fn_has_ready_i,
    input  logic              [      NUM_FN-1:0]                fn_running_i,
    input  logic                                                pick_commit_i,
    input  logic                                                pick_held_i,
    output logic                                                pick_allow_o,
    output logic                                                us_tick_o,
    output logic                                                pm_req_o,
    output logic              [        PS_W-1:0]                pm_ps_o,
    input  logic                                                pm_ack_i,
    output logic                                                hmb_close_o,
    input  logic                                                hmb_closed_i,
    input  logic                                                temp_valid_i,
    input  logic              [      TEMP_W-1:0]                temp_kelvin_i,
    input  hal_regbus_req_t                                     reg_i,
    output hal_regbus_rdata_t                                   reg_rdata_o,
    output logic                                                evt_valid_o,
    input  logic                                                evt_ready_i,
    output hal_event_t                                          evt_o
);

  `include "hal_assert.svh"

  localparam int unsigned UsPerMs = 1000;
  localparam int unsigned ItptWidth = 24;

  // reason field of EVT_POWER_STATE
  localparam logic [7:0] ReasonHost = 8'd0;
  localparam logic [7:0] ReasonAutonomous = 8'd1;
  localparam logic [7:0] ReasonWake = 8'd2;

  typedef logic [9:0] us_count_t;
  typedef logic [ItptWidth-1:0] ms_count_t;

  // ticks
  logic [PRESCALE_W-1:0] prescale_count_q;
  logic us_tick_q;
  us_count_t us_in_ms_q;
  logic ms_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
      us_tick_q <= 1'b0;
    end else if (prescale_count_q >= us_prescale_i) begin
      prescale_count_q <= '0;
      us_tick_q <= 1'b1;
    end else begin
      prescale_count_q <= prescale_count_q + PRESCALE_W'(1);
      us_tick_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_in_ms_q <= '0;
      ms_tick_q  <= 1'b0;
    end else begin
      ms_tick_q <= 1'b0;
      if (us_tick_q) begin
        if (us_in_ms_q == us_count_t'(UsPerMs - 1)) begin
          us_in_ms_q <= '0;
          ms_tick_q  <= 1'b1;
        end else begin
          us_in_ms_q <= us_in_ms_q + us_count_t'(1);
        end
      end
    end
  end

  assign us_tick_o = us_tick_q;

  // idle: nothing held but asynchronous event requests, and no ready sq
  logic busy;
  logic work_pending;
  logic idle_q;
  logic work_pending_q;

  always_comb begin
    busy = 1'b0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      busy |= fn_tags_held_i[f] != fn_aer_held_i[f];
    end
  end

  assign work_pending = |(fn_has_ready_i & fn_running_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
      work_pending_q <= 1'b0;
    end else begin
      idle_q <= !busy && !work_pending;
      work_pending_q <= work_pending;
    end
  end

  // power state and request
  logic [PS_W-1:0] device_ps_q;
  logic [PS_W-1:0] last_operational_q;
  logic pm_req_q;
  logic [PS_W-1:0] pm_ps_q;
  logic [7:0] pm_reason_q;
  logic host_pending_q;
  logic [PS_W-1:0] host_ps_q;
  logic acknowledge;

  assign acknowledge = pm_req_q && pm_ack_i;

  // idle time in the current state, exact to the microsecond
  us_count_t idle_us_q;
  ms_count_t idle_ms_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_us_q <= '0;
      idle_ms_q <= '0;
    end else if (!idle_q || acknowledge) begin
      idle_us_q <= '0;
      idle_ms_q <= '0;
    end else if (us_tick_q) begin
      if (idle_us_q == us_count_t'(UsPerMs - 1)) begin
        idle_us_q <= '0;
        if (idle_ms_q != '1) begin
          idle_ms_q <= idle_ms_q + ms_count_t'(1);
        end
      end else begin
        idle_us_q <= idle_us_q + us_count_t'(1);
      end
    end
  end

  // apst entry of the current state, registered for timing
  ms_count_t itpt;
  logic [PS_W-1:0] itps;
  logic apst_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itpt <= '0;
      itps <= '0;
    end else begin
      itpt <= apst_table_i[device_ps_q][31:8];
      itps <= apst_table_i[device_ps_q][7:3];
    end
  end

  assign apst_due = apst_enable_i && idle_q && itpt != '0 && idle_ms_q >= itpt &&
                    itps <= npss_i && itps != device_ps_q;

  logic wake_due;
  assign wake_due = ps_nonop_i[device_ps_q] && work_pending_q;

  // A non-operational state is requested only while the buffer is closed, so
  // such a request waits for the closure and lets the others pass meanwhile.
  // A wake never waits.
  logic close_q;
  logic closed;
  logic host_due;
  logic host_ready;
  logic apst_ready;
  logic close_wanted;

  assign closed = close_q && hmb_closed_i;
  assign host_due = host_pending_q && host_ps_q != device_ps_q;
  assign host_ready = host_due && (!ps_nonop_i[host_ps_q] || closed);
  assign apst_ready = apst_due && (!ps_nonop_i[itps] || closed);
  assign close_wanted = !pm_req_q && ((host_due && ps_nonop_i[host_ps_q]) ||
                                      (apst_due && ps_nonop_i[itps]));

  logic issue;
  logic [PS_W-1:0] issue_ps;
  logic [7:0] issue_reason;

  always_comb begin
    issue = 1'b0;
    issue_ps = host_ps_q;
    issue_reason = ReasonHost;
    if (!pm_req_q) begin
      if (host_ready) begin
        issue = 1'b1;
      end else if (wake_due) begin
        issue = 1'b1;
        issue_ps = last_operational_q;
        issue_reason = ReasonWake;
      end else if (apst_ready) begin
        issue = 1'b1;
        issue_ps = itps;
        issue_reason = ReasonAutonomous;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
      host_ps_q <= '0;
    end else if (host_ps_valid_i) begin
      host_pending_q <= 1'b1;
      host_ps_q <= host_ps_i;
    end else if (!pm_req_q && (!host_due || (issue && issue_reason == ReasonHost))) begin
      // a request of the state the device is already in needs no handshake
      host_pending_q <= 1'b0;
    end
  end

  // Closure from the first wanted non-operational request until the
  // acknowledge of the operational state that ends the stay. It also falls
  // when the wanted request goes away before it was issued.
  logic close_held;

  assign close_held = (pm_req_q && ps_nonop_i[pm_ps_q]) ||
                      (ps_nonop_i[device_ps_q] && !(acknowledge && !ps_nonop_i[pm_ps_q]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
    end else begin
      close_q <= close_wanted || close_held;
    end
  end

  assign hmb_close_o = close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_req_q <= 1'b0;
      pm_ps_q <= '0;
      pm_reason_q <= ReasonHost;
      device_ps_q <= '0;
      last_operational_q <= '0;
    end else begin
      if (issue) begin
        pm_req_q <= 1'b1;
        pm_ps_q <= issue_ps;
        pm_reason_q <= issue_reason;
      end else if (acknowledge) begin
        pm_req_q <= 1'b0;
        device_ps_q <= pm_ps_q;
        if (!ps_nonop_i[pm_ps_q]) begin
          last_operational_q <= pm_ps_q;
        end
      end
    end
  end

  assign pm_req_o = pm_req_q;
  assign pm_ps_o = pm_ps_q;
  assign device_ps_o = device_ps_q;

  // thermal stages and throttle
  logic throttle_allow;
  logic [1:0] stage;
  logic stage_change;
  logic [TEMP_W-1:0] last_temp;
  logic temp_seen;
  logic clear_count1;
  logic clear_count2;
  logic clear_time1;
  logic clear_time2;
  logic [31:0] count1;
  logic [31:0] count2;
  logic [31:0] time1;
  logic [31:0] time2;

  hal_power_thermal u_thermal (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .us_tick_i       (us_tick_q),
      .ms_tick_i       (ms_tick_q),
      .hctm_i          (hctm_i),
      .throttle_rate1_i(throttle_rate1_i),
      .throttle_rate2_i(throttle_rate2_i),
      .temp_valid_i    (temp_valid_i),
      .temp_kelvin_i   (temp_kelvin_i),
      .pick_commit_i   (pick_commit_i),
      .pick_held_i     (pick_held_i),
      .throttle_allow_o(throttle_allow),
      .stage_o         (stage),
      .stage_change_o  (stage_change),
      .last_temp_o     (last_temp),
      .temp_seen_o     (temp_seen),
      .clear_count1_i  (clear_count1),
      .clear_count2_i  (clear_count2),
      .clear_time1_i   (clear_time1),
      .clear_time2_i   (clear_time2),
      .count1_o        (count1),
      .count2_o        (count2),
      .time1_o         (time1),
      .time2_o         (time2)
  );

  // fetch stops in a non-operational state and while one is requested
  logic nonop_now;
  assign nonop_now = ps_nonop_i[device_ps_q] || (pm_req_q && ps_nonop_i[pm_ps_q]);
  assign pick_allow_o = !nonop_now && throttle_allow;

  // events, at most one of each kind waiting and the newest one kept
  logic power_pending_q;
  hal_event_t power_event_q;
  logic thermal_pending_q;
  hal_event_t thermal_event_q;
  logic evt_valid_q;
  hal_event_t evt_q;
  logic evt_free;

  assign evt_free = !evt_valid_q || evt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_pending_q <= 1'b0;
      power_event_q <= '0;
      thermal_pending_q <= 1'b0;
      thermal_event_q <= '0;
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else begin
      if (evt_free) begin
        evt_valid_q <= 1'b0;
        if (power_pending_q) begin
          evt_valid_q <= 1'b1;
          evt_q <= power_event_q;
          power_pending_q <= 1'b0;
        end else if (thermal_pending_q) begin
          evt_valid_q <= 1'b1;
          evt_q <= thermal_event_q;
          thermal_pending_q <= 1'b0;
        end
      end
      if (acknowledge) begin
        power_pending_q <= 1'b1;
        power_event_q <= '{
            kind: EVT_POWER_STATE,
            reason: pm_reason_q,
            fn: '0,
            reserved: '0,
            arg0: 16'(pm_ps_q),
            arg1: 32'(device_ps_q)
        };
      end
      if (stage_change) begin
        thermal_pending_q <= 1'b1;
        thermal_event_q <= '{
            kind: EVT_THERMAL_STAGE,
            reason: '0,
            fn: '0,
            reserved: '0,
            arg0: 16'(stage),
            arg1: 32'(last_temp)
        };
      end
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // register bus, addresses relative to FW_PWR_BASE
  /* verilator lint_off UNUSEDSIGNAL */
  // any write clears a counter, so the write data is not looked at
  hal_regbus_req_t reg_request;
  assign reg_request = reg_i;
  /* verilator lint_on UNUSEDSIGNAL */
  logic reg_local;
  logic reg_write;
  hal_regbus_rdata_t reg_rdata_q;

  assign reg_local = reg_request.valid && reg_request.addr[11:8] == '0;
  assign reg_write = reg_local && reg_request.write;
  assign clear_count1 = reg_write && reg_request.addr[7:0] == FW_PWR_TMT1_COUNT;
  assign clear_count2 = reg_write && reg_request.addr[7:0] == FW_PWR_TMT2_COUNT;
  assign clear_time1 = reg_write && reg_request.addr[7:0] == FW_PWR_TMT1_TIME;
  assign clear_time2 = reg_write && reg_request.addr[7:0] == FW_PWR_TMT2_TIME;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rdata_q <= '0;
    end else if (reg_request.valid) begin
      reg_rdata_q <= '0;
      if (reg_local && !reg_request.write) begin
        unique case (reg_request.addr[7:0])
          FW_PWR_STATE: begin
            reg_rdata_q[4:0]  <= device_ps_q;
            reg_rdata_q[12:8] <= pm_ps_q;
            reg_rdata_q[16]   <= pm_req_q;
            reg_rdata_q[17]   <= idle_q;
            reg_rdata_q[18]   <= !nonop_now;
          end
          FW_PWR_THERMAL_STAGE: reg_rdata_q[1:0] <= stage;
          FW_PWR_TMT1_COUNT: reg_rdata_q <= count1;
          FW_PWR_TMT2_COUNT: reg_rdata_q <= count2;
          FW_PWR_TMT1_TIME: reg_rdata_q <= time1;
          FW_PWR_TMT2_TIME: reg_rdata_q <= time2;
          FW_PWR_LAST_TEMP: begin
            reg_rdata_q[TEMP_W-1:0] <= last_temp;
            reg_rdata_q[31] <= temp_seen;
          end
          default: reg_rdata_q <= '0;
        endcase
      end
    end
  end

  assign reg_rdata_o = reg_rdata_q;

  `HAL_ASSERT(pm_ps_stable_a, pm_req_o && !pm_ack_i |=> pm_req_o && $stable(pm_ps_o))
  `HAL_ASSERT(pm_ack_with_request_a, pm_ack_i |-> pm_req_o)
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(idle_count_range_a, idle_us_q < us_count_t'(UsPerMs))
  `HAL_ASSERT(no_pick_nonop_a, ps_nonop_i[device_ps_o] |-> !pick_allow_o)
  `HAL_ASSERT(no_issue_while_pending_a, pm_req_q |-> !issue)
  `HAL_ASSERT(host_changes_state_a, issue && issue_reason == ReasonHost |-> issue_ps != device_ps_q)
  `HAL_ASSERT(nonop_only_closed_a, issue && ps_nonop_i[issue_ps] |-> close_q && hmb_closed_i)
  `HAL_ASSERT(close_held_in_nonop_a, ps_nonop_i[device_ps_q] && !acknowledge |=> close_q)
  `HAL_ASSERT(close_held_while_requested_a, pm_req_q && ps_nonop_i[pm_ps_q] |=> close_q)
  `HAL_ASSERT(wake_not_held_a, !pm_req_q && wake_due |-> issue)
  `HAL_ASSERT_KNOWN(hmb_close_known_a, hmb_close_o)
  `HAL_COVER(closure_wait_c, close_wanted && !issue && close_q && !hmb_closed_i)
  `HAL_COVER(closure_withdrawn_c, close_q && !close_wanted && !close_held)
  `HAL_ASSERT_KNOWN(pm_req_known_a, pm_req_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(pick_allow_known_a, pick_allow_o)
  `HAL_ASSERT_KNOWN(us_tick_known_a, us_tick_o)
  `HAL_COVER(wake_c, issue && issue_reason == ReasonWake)
  `HAL_COVER(autonomous_c, issue && issue_reason == ReasonAutonomous)
  `HAL_COVER(host_during_request_c, pm_req_q && host_ps_valid_i)
  `HAL_COVER(host_same_state_c, !pm_req_q && host_pending_q && host_ps_q == device_ps_q)

endmodule
