module tb_hal_power;
  import hal_pkg::*;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned AckLatency = 30;
  localparam int unsigned TickSlack = 4;

  logic clk;
  logic rst_n;
  logic [PRESCALE_W-1:0] us_prescale;
  logic [PS_W-1:0] npss;
  logic [NUM_PS-1:0] ps_nonop;
  logic [7:0] rate1;
  logic [7:0] rate2;
  hal_hctm_t hctm;
  logic apst_enable;
  logic [APST_ENTRIES-1:0][63:0] apst_table;
  logic host_ps_valid;
  logic [PS_W-1:0] host_ps;
  logic [PS_W-1:0] device_ps;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] tags_held;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] aer_held;
  logic [NUM_FN-1:0] has_ready;
  logic [NUM_FN-1:0] running;
  logic pick_commit;
  logic pick_allow;
  logic us_tick;
  logic pm_req;
  logic [PS_W-1:0] pm_ps;
  logic pm_ack;
  logic temp_valid;
  logic [TEMP_W-1:0] temp;
  hal_regbus_req_t reg_req;
  hal_regbus_rdata_t reg_rdata;
  logic evt_valid;
  logic evt_ready;
  hal_event_t evt;
  logic hmb_close;
  logic hmb_closed;

  int errors;
  int checks;
  longint cycle;
  int ack_latency;
  bit auto_ack;
  bit commit_enable;
  int commits_this_us;
  int max_commits_per_us;
  bit pipe_enable;
  int pipe_ready_percent;
  int pipe_stage;
  logic pick_held;
  bit pick_fresh;
  logic pipe_commit;
  int pipe_commits_this_us;
  int pipe_windows[$];
  hal_event_t events[$];
  longint request_cycles[$];
  int request_states[$];
  string test_name;
  int closure_latency;
  bit closure_blocked;
  bit hmnare_off;
  int close_cycles;
  bit in_stay;
  bit past_close;
  bit past_closed;
  bit past_req;
  longint close_rise_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hal_power u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .us_prescale_i   (us_prescale),
      .npss_i          (npss),
      .ps_nonop_i      (ps_nonop),
      .throttle_rate1_i(rate1),
      .throttle_rate2_i(rate2),
      .hctm_i          (hctm),
      .apst_enable_i   (apst_enable),
      .apst_table_i    (apst_table),
      .host_ps_valid_i (host_ps_valid),
      .host_ps_i       (host_ps),
      .device_ps_o     (device_ps),
      .fn_tags_held_i  (tags_held),
      .fn_aer_held_i   (aer_held),
      .fn_has_ready_i  (has_ready),
      .fn_running_i    (running),
      .pick_commit_i   (pick_commit || pipe_commit),
      .pick_held_i     (pick_held),
      .pick_allow_o    (pick_allow),
      .us_tick_o       (us_tick),
      .pm_req_o        (pm_req),
      .pm_ps_o         (pm_ps),
      .pm_ack_i        (pm_ack),
      .hmb_close_o     (hmb_close),
      .hmb_closed_i    (hmb_closed),
      .temp_valid_i    (temp_valid),
      .temp_kelvin_i   (temp),
      .reg_i           (reg_req),
      .reg_rdata_o     (reg_rdata),
      .evt_valid_o     (evt_valid),
      .evt_ready_i     (evt_ready),
      .evt_o           (evt)
  );

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

  // power manager model: acknowledges each request after a latency
  initial begin
    pm_ack = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && pm_req && auto_ack) begin
        request_cycles.push_back(cycle);
        request_states.push_back(int'(pm_ps));
        repeat (ack_latency) @(negedge clk);
        pm_ack = 1'b1;
        @(negedge clk);
        pm_ack = 1'b0;
      end
    end
  end

  // Buffer unit stand-in: closed some cycles after the closure is asked for,
  // never while blocked, and always when HMNARE is not in effect.
  always @(negedge clk) begin
    if (!rst_n || !hmb_close) close_cycles = 0;
    else close_cycles++;
    hmb_closed <= hmnare_off || (hmb_close && close_cycles >= closure_latency && !closure_blocked);
  end

  // The closure protocol: a non-operational state is requested only while
  // the closure has been asked for and is in effect, and the closure is held
  // until the operational state that ends the stay is acknowledged.
  always @(posedge clk) begin
    if (rst_n) begin
      if (hmb_close && !past_close) close_rise_cycle = cycle;
      if (pm_req && !past_req && ps_nonop[pm_ps]) begin
        checks++;
        if (!(past_close && past_closed)) begin
          errors++;
          $error("PS%0d requested without the closure", pm_ps);
        end
        in_stay = 1'b1;
      end
      if (in_stay && !hmb_close) begin
        errors++;
        $error("closure dropped during a non-operational stay");
      end
      if (pm_req && pm_ack && !ps_nonop[pm_ps]) in_stay = 1'b0;
    end
    past_close  = hmb_close;
    past_closed = hmb_closed;
    past_req    = pm_req;
  end

  // event sink, cycle count, picks limited by pick_allow like the arbiter
  always @(negedge clk) begin
    cycle++;
    if (rst_n && evt_valid && evt_ready) begin
      events.push_back(evt);
    end
    if (us_tick) begin
      commits_this_us = 0;
    end
    pick_commit <= commit_enable && pick_allow;
    if (commit_enable && pick_allow) begin
      commits_this_us++;
      if (commits_this_us > max_commits_per_us) max_commits_per_us = commits_this_us;
    end
  end

  // arbiter stand-in with its pipeline timing: a selection takes three cycles, the pick is
  // presented in the fourth and held until ready, and the next selection may start in the
  // first cycle a pick is presented; commits are counted per microsecond
  always @(negedge clk) begin
    bit ready;
    bit start;
    bit form;
    if (!rst_n || !pipe_enable) begin
      pipe_stage = 0;
      pick_held = 1'b0;
      pick_fresh = 1'b0;
      pipe_commit = 1'b0;
      pipe_commits_this_us = 0;
    end else begin
      ready = ($urandom % 100) < pipe_ready_percent;
      pipe_commit = pick_held && ready;
      start = pick_allow && pipe_stage == 0 && (!pick_held || pick_fresh);
      form = pipe_stage == 3 && (!pick_held || ready);
      if (us_tick) begin
        pipe_windows.push_back(pipe_commits_this_us);
        pipe_commits_this_us = 0;
      end
      if (pipe_commit) pipe_commits_this_us++;
      pick_fresh = form;
      if (form) pick_held = 1'b1;
      else if (ready) pick_held = 1'b0;
      if (start) pipe_stage = 1;
      else if (pipe_stage != 0) pipe_stage = (pipe_stage + 1) % 4;
    end
  end

  task automatic check(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      $error("%s: seen %0d, expected %0d", what, seen, expected);
    end
  endtask

  task automatic check_range(string what, longint seen, longint low, longint high);
    checks++;
    if (seen < low || seen > high) begin
      errors++;
      $error("%s: seen %0d, expected %0d to %0d", what, seen, low, high);
    end
  endtask

  task automatic reg_read(logic [7:0] offset, output logic [31:0] data);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: 12'(offset), wdata: '0};
    @(negedge clk);
    reg_req = '0;
    data = reg_rdata;
  endtask

  task automatic reg_write(logic [7:0] offset, logic [31:0] data);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: 12'(offset), wdata: data};
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic wait_state(int state, int limit);
    int waited = 0;
    while (device_ps != PS_W'(state) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check($sformatf("device reaches PS%0d", state), device_ps, state);
  endtask

  task automatic sample (int kelvin);
    temp_valid = 1'b1;
    temp = TEMP_W'(kelvin);
    @(negedge clk);
    temp_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  task automatic test_prescaler();
    longint first;
    us_prescale = 16'd9;
    repeat (30) @(negedge clk);
    while (!us_tick) @(negedge clk);
    first = cycle;
    @(negedge clk);
    while (!us_tick) @(negedge clk);
    check("us tick every prescale + 1 cycles", cycle - first, 10);
    us_prescale = 16'd359;
    repeat (400) @(negedge clk);
    while (!us_tick) @(negedge clk);
    first = cycle;
    @(negedge clk);
    while (!us_tick) @(negedge clk);
    check("us tick at reset prescale", cycle - first, 360);
  endtask

  // worked apst scenario: PS0 entry 00006410h, PS2 entry 0001F418h, PS3 non-operational
  task automatic test_apst_scenario();
    longint idle_start;
    longint ack2;
    us_prescale = 16'd0;
    npss = 5'd3;
    ps_nonop = 32'b1100;
    apst_table = '0;
    apst_table[0] = 64'h0000_6410;
    apst_table[2] = 64'h0001_F418;
    events.delete();
    request_cycles.delete();
    request_states.delete();
    tags_held[0] = 11'd1;
    apst_enable  = 1'b1;
    repeat (100) @(negedge clk);
    tags_held[0] = 11'd0;
    idle_start   = cycle;
    wait_state(2, 200_000);
    check("one request to PS2", request_cycles.size(), 1);
    if (request_cycles.size() > 0) begin
      check("first request is PS2", request_states[0], 2);
      check_range("PS2 requested after 100 ms idle", request_cycles[0] - idle_start,
                  100_000 - TickSlack, 100_000 + TickSlack);
    end
    ack2 = cycle;
    check("picks stop in PS2", pick_allow, 0);
    wait_state(3, 600_000);
    check("second request", request_cycles.size(), 2);
    if (request_cycles.size() > 1) begin
      check("second request is PS3", request_states[1], 3);
      check_range("PS3 requested 500 ms after PS2 took effect", request_cycles[1] - ack2,
                  500_000 - TickSlack, 500_000 + TickSlack);
      check_range("PS3 700 ms after idle began", request_cycles[1] - idle_start,
                  600_000 + AckLatency - TickSlack, 600_000 + AckLatency + 3 * TickSlack);
    end
    check("picks stop in PS3", pick_allow, 0);
    repeat (4) @(negedge clk);
    check("two power events", events.size(), 2);
    if (events.size() == 2) begin
      check("event kind", events[0].kind, EVT_POWER_STATE);
      check("event PS2", events[0].arg0, 2);
      check("event PS3", events[1].arg0, 3);
      check("event reason autonomous", events[1].reason, 1);
    end
    repeat (2000) @(negedge clk);
    check("no further request from PS3", request_cycles.size(), 2);
  endtask

  // a running function with a ready sq wakes the device to the last operational state
  task automatic test_wake();
    logic [31:0] word;
    request_cycles.delete();
    request_states.delete();
    running[5]   = 1'b1;
    has_ready[5] = 1'b1;
    wait_state(0, 1000);
    check("wake request", request_cycles.size(), 1);
    if (request_cycles.size() > 0) begin
      check("wake to PS0", request_states[0], 0);
    end
    @(negedge clk);
    check("picks allowed in PS0", pick_allow, 1);
    reg_read(FW_PWR_STATE, word);
    check("state register", word[4:0], 0);
    has_ready[5] = 1'b0;

    // the ready sq appears while an autonomous request is waiting for its acknowledge
    ack_latency  = 30_000;
    request_cycles.delete();
    request_states.delete();
    apst_table[0] = 64'h0000_0110;
    while (!pm_req) @(negedge clk);
    check("request is PS2", pm_ps, 2);
    check("picks stop while PS2 is requested", pick_allow, 0);
    repeat (10_000) @(negedge clk);
    has_ready[5] = 1'b1;
    wait_state(2, 40_000);
    ack_latency = AckLatency;
    wait_state(0, 1000);
    check("wake follows the acknowledge", request_cycles.size(), 2);
    if (request_cycles.size() > 1) begin
      check("second request wakes to PS0", request_states[1], 0);
    end
    has_ready[5] = 1'b0;
    running[5]   = 1'b0;
    apst_enable  = 1'b0;
  endtask

  // host requests and the idle rule
  task automatic test_host_and_idle();
    longint idle_start;
    request_cycles.delete();
    request_states.delete();
    host_ps_valid = 1'b1;
    host_ps = 5'd1;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(1, 1000);

    // a second host request while the first waits is issued after the acknowledge
    ack_latency = 200;
    host_ps_valid = 1'b1;
    host_ps = 5'd0;
    @(negedge clk);
    host_ps_valid = 1'b0;
    repeat (20) @(negedge clk);
    host_ps_valid = 1'b1;
    host_ps = 5'd1;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(0, 1000);
    wait_state(1, 1000);
    ack_latency   = AckLatency;

    // commands other than event requests keep the device busy
    apst_table[1] = 64'h0000_0A10;
    tags_held[3]  = 11'd2;
    aer_held[3]   = 11'd2;
    request_cycles.delete();
    request_states.delete();
    apst_enable = 1'b1;
    idle_start  = cycle;
    repeat (5000) @(negedge clk);
    tags_held[3] = 11'd3;
    repeat (20_000) @(negedge clk);
    check("busy device stays", request_cycles.size(), 0);
    tags_held[3] = 11'd2;
    idle_start   = cycle;
    wait_state(2, 20_000);
    if (request_cycles.size() > 0) begin
      check_range("idle time restarts after busy", request_cycles[0] - idle_start,
                  10_000 - TickSlack, 10_000 + TickSlack);
    end
    apst_enable = 1'b0;
    tags_held[3] = '0;
    aer_held[3] = '0;
    host_ps_valid = 1'b1;
    host_ps = 5'd0;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(0, 1000);
  endtask

  // a host request of the state the device is in, as after a reset of
  // function 0, gives no handshake and no event; one of another state does
  task automatic test_host_same_state();
    int events_before;
    repeat (50) @(negedge clk);
    request_cycles.delete();
    request_states.delete();
    events_before = events.size();
    host_ps_valid = 1'b1;
    host_ps = device_ps;
    @(negedge clk);
    host_ps_valid = 1'b0;
    repeat (300) @(negedge clk);
    check("requests of the current state", request_cycles.size(), 0);
    check("events of the current state", events.size() - events_before, 0);

    // the same state asked for while another is being requested is a change
    ack_latency = 200;
    host_ps_valid = 1'b1;
    host_ps = 5'd1;
    @(negedge clk);
    host_ps_valid = 1'b0;
    repeat (20) @(negedge clk);
    host_ps_valid = 1'b1;
    host_ps = 5'd0;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(1, 1000);
    wait_state(0, 1000);
    ack_latency = AckLatency;
    check("requests around a pending one", request_cycles.size(), 2);
  endtask

  // thermal stages, smart counters and the pick budget
  task automatic test_thermal();
    logic [31:0] word;
    hal_event_t thermal[$];
    events.delete();
    hctm = '{tmt1: 16'd340, tmt2: 16'd350};
    sample (330);
    check("330 K stage 0", u_dut.stage, 0);
    sample (345);
    check("345 K stage 1", u_dut.stage, 1);
    sample (355);
    check("355 K stage 2", u_dut.stage, 2);
    sample (345);
    sample (300);
    reg_read(FW_PWR_TMT1_COUNT, word);
    check("stage 1 transitions", word, 2);
    reg_read(FW_PWR_TMT2_COUNT, word);
    check("stage 2 transitions", word, 1);
    repeat (4) @(negedge clk);
    thermal = events.find(e) with (e.kind == EVT_THERMAL_STAGE);
    check("thermal events", thermal.size(), 4);
    if (thermal.size() == 4) begin
      check("first stage", thermal[0].arg0, 1);
      check("second stage", thermal[1].arg0, 2);
      check("fourth stage", thermal[3].arg0, 0);
      check("event temperature", thermal[1].arg1, 355);
    end

    // total time, with the millisecond remainder carried over
    reg_write(FW_PWR_TMT1_TIME, '0);
    sample (345);
    repeat (1_200_000) @(negedge clk);
    sample (300);
    reg_read(FW_PWR_TMT1_TIME, word);
    check("1.2 s in stage 1", word, 1);
    repeat (50_000) @(negedge clk);
    sample (345);
    repeat (900_000) @(negedge clk);
    sample (300);
    reg_read(FW_PWR_TMT1_TIME, word);
    check("2.1 s in stage 1", word, 2);
    reg_write(FW_PWR_TMT1_COUNT, '0);
    reg_read(FW_PWR_TMT1_COUNT, word);
    check("count cleared by write", word, 0);
    reg_read(FW_PWR_LAST_TEMP, word);
    check("last temperature", word, 32'h8000_012C);

    // pick budget per microsecond
    us_prescale = 16'd99;
    rate1 = 8'd3;
    rate2 = 8'd1;
    sample (345);
    max_commits_per_us = 0;
    commit_enable = 1'b1;
    repeat (1000) @(negedge clk);
    commit_enable = 1'b0;
    check("stage 1 picks per us", max_commits_per_us, 3);
    sample (360);
    repeat (200) @(negedge clk);
    max_commits_per_us = 0;
    commit_enable = 1'b1;
    repeat (1000) @(negedge clk);
    commit_enable = 1'b0;
    check("stage 2 picks per us", max_commits_per_us, 1);
    sample (300);
    repeat (200) @(negedge clk);
    max_commits_per_us = 0;
    commit_enable = 1'b1;
    repeat (300) @(negedge clk);
    commit_enable = 1'b0;
    check_range("stage 0 no limit", max_commits_per_us, 99, 100);
    hctm = '0;
  endtask

  task automatic pipe_run(string what, int ready_percent, int expected);
    pipe_ready_percent = ready_percent;
    pipe_enable = 1'b1;
    repeat (250) @(negedge clk);
    pipe_windows.delete();
    repeat (2000) @(negedge clk);
    pipe_enable = 1'b0;
    check_range({what, ": microseconds counted"}, pipe_windows.size(), 19, 21);
    foreach (pipe_windows[i]) begin
      check($sformatf("%s: picks in microsecond %0d", what, i), pipe_windows[i], expected);
    end
    repeat (20) @(negedge clk);
  endtask

  // pick budget against a pipelined arbiter that holds its pick until ready
  task automatic test_throttle_pipeline();
    us_prescale = 16'd99;
    hctm = '{tmt1: 16'd340, tmt2: 16'd350};
    rate1 = 8'd6;
    rate2 = 8'd2;
    sample (345);
    pipe_run("stage 1, always ready", 100, 6);
    pipe_run("stage 1, ready 40%", 40, 6);
    sample (355);
    pipe_run("stage 2, always ready", 100, 2);
    rate2 = 8'd1;
    pipe_run("stage 2 at one pick, ready 40%", 40, 1);
    sample (300);
    hctm = '0;
    us_prescale = 16'd359;
  endtask

  // a request to a non-operational state waits for the closure, a wake and
  // an operational request do not, and nothing waits forever
  task automatic test_hmb_closure();
    logic [31:0] word;
    longint start;
    us_prescale = 16'd0;
    npss = 5'd3;
    ps_nonop = 32'b1100;
    apst_table = '0;
    apst_table[0] = 64'h0000_0110;
    apst_table[1] = 64'h0000_0118;
    request_cycles.delete();
    request_states.delete();
    closure_latency = 6;

    // autonomous PS2 held back while the buffer stays open
    closure_blocked = 1'b1;
    apst_enable = 1'b1;
    repeat (5000) @(negedge clk);
    check("no request while the buffer is open", request_cycles.size(), 0);
    check("closure asked for", hmb_close, 1);
    check("picks go on while waiting", pick_allow, 1);
    reg_read(FW_PWR_STATE, word);
    check("no request pending", word[16], 0);
    check("still PS0", device_ps, 0);

    // the closure comes and the request follows
    closure_blocked = 1'b0;
    start = cycle;
    wait_state(2, 200);
    check("one request", request_cycles.size(), 1);
    if (request_cycles.size() > 0) begin
      check("request to PS2", request_states[0], 2);
      check_range("request soon after the closure", request_cycles[0] - start, 1,
                  closure_latency + 4);
    end
    check("closure held in PS2", hmb_close, 1);

    // a wake does not wait for the closure, which falls after the acknowledge
    closure_blocked = 1'b1;
    repeat (20) @(negedge clk);
    request_cycles.delete();
    request_states.delete();
    running[2] = 1'b1;
    has_ready[2] = 1'b1;
    start = cycle;
    wait_state(0, AckLatency + 20);
    check("wake request", request_cycles.size(), 1);
    if (request_cycles.size() > 0) check_range("wake at once", request_cycles[0] - start, 0, 4);
    repeat (2) @(negedge clk);
    check("closure falls after the wake", hmb_close, 0);
    has_ready[2] = 1'b0;
    running[2]   = 1'b0;
    apst_enable  = 1'b0;

    // a host request of PS3 waits, one of PS1 passes it and the closure falls
    request_cycles.delete();
    request_states.delete();
    host_ps_valid = 1'b1;
    host_ps = 5'd3;
    @(negedge clk);
    host_ps_valid = 1'b0;
    repeat (300) @(negedge clk);
    check("host PS3 waits", request_cycles.size(), 0);
    check("closure asked for by the host", hmb_close, 1);
    host_ps_valid = 1'b1;
    host_ps = 5'd1;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(1, 200);
    check("host PS1 passes", request_cycles.size(), 1);
    repeat (3) @(negedge clk);
    check("closure withdrawn", hmb_close, 0);

    // the host asks for PS3 again and gets it once the buffer closes
    host_ps_valid = 1'b1;
    host_ps = 5'd3;
    @(negedge clk);
    host_ps_valid = 1'b0;
    repeat (100) @(negedge clk);
    check("PS3 still waits", device_ps, 1);
    closure_blocked = 1'b0;
    wait_state(3, 200);
    check("host PS3 after the closure", request_cycles.size(), 2);
    host_ps_valid = 1'b1;
    host_ps = 5'd0;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(0, 200);
    repeat (3) @(negedge clk);
    check("closure falls in PS0", hmb_close, 0);

    // without HMNARE the buffer is closed at once
    hmnare_off = 1'b1;
    closure_blocked = 1'b1;
    request_cycles.delete();
    request_states.delete();
    start = cycle;
    host_ps_valid = 1'b1;
    host_ps = 5'd2;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(2, 200);
    if (request_cycles.size() > 0)
      check_range("no wait without HMNARE", request_cycles[0] - start, 0, 4);
    host_ps_valid = 1'b1;
    host_ps = 5'd0;
    @(negedge clk);
    host_ps_valid = 1'b0;
    wait_state(0, 200);
    hmnare_off = 1'b0;
    closure_blocked = 1'b0;
    us_prescale = 16'd359;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    closure_latency = 1;
    closure_blocked = 1'b0;
    hmnare_off = 1'b0;
    in_stay = 1'b0;
    past_close = 1'b0;
    past_closed = 1'b0;
    past_req = 1'b0;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    ack_latency = AckLatency;
    auto_ack = 1'b1;
    commit_enable = 1'b0;
    pipe_enable = 1'b0;
    pipe_ready_percent = 100;
    commits_this_us = 0;
    max_commits_per_us = 0;
    rst_n = 1'b0;
    us_prescale = 16'd359;
    npss = '0;
    ps_nonop = '0;
    rate1 = '0;
    rate2 = '0;
    hctm = '0;
    apst_enable = 1'b0;
    apst_table = '0;
    host_ps_valid = 1'b0;
    host_ps = '0;
    tags_held = '0;
    aer_held = '0;
    has_ready = '0;
    running = '0;
    temp_valid = 1'b0;
    temp = '0;
    reg_req = '0;
    evt_ready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check("reset state", device_ps, 0);
    check("reset allows picks", pick_allow, 1);

    case (test_name)
      "all": begin
        test_prescaler();
        test_apst_scenario();
        test_wake();
        test_host_and_idle();
        test_host_same_state();
        test_thermal();
        test_throttle_pipeline();
      end
      "hmb":   test_hmb_closure();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
