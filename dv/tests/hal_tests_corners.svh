  // corner cases, measured

  virtual class corner_test extends watched_test;

    bit stop_load[NUM_FN];
    bit load_running[NUM_FN];
    hal_tb_cmd loaded[NUM_FN][$];
    int load_next[NUM_FN];
    int qd1_next[NUM_FN];
    bit qd1_stop;
    int qd1_running;
    longint unsigned sample_at[NUM_FN][$];
    longint unsigned sample_latency[NUM_FN][$];

    // traffic

    // keeps depth commands in flight on sqs 1 to nsq of one function until
    // stopped; kind 0 is random traffic, kind 1 alternates 4 KiB reads and writes
    task load(int fn, int nsq, int depth, int kind);
      stop_load[fn] = 0;
      load_running[fn] = 1;
      while (!stop_load[fn]) begin
        hal_tb_cmd cmd;
        int sqid = 1 + load_next[fn] % nsq;
        for (int k = loaded[fn].size() - 1; k >= 0; k--)
          if (loaded[fn][k].done && !loaded[fn][k].expect_no_cqe) loaded[fn].delete(k);
        if (loaded[fn].size() >= depth) begin
          @(posedge clk);
          continue;
        end
        if (kind == 0) cmd = host.random_cmd(fn, sqid);
        else
          cmd = host.io_cmd(fn, sqid, (load_next[fn] % 2) ? OPC_IO_WRITE : OPC_IO_READ,
                            u64'(fn) * 65536 + 8 * (load_next[fn] % 8192), 7);
        load_next[fn]++;
        host.submit(cmd);
        loaded[fn].push_back(cmd);
      end
      load_running[fn] = 0;
    endtask

    task start_load(int fn, int nsq, int depth, int kind);
      fork
        load(fn, nsq, depth, kind);
      join_none
      #0;
    endtask

    task stop_loading(int fn);
      stop_load[fn] = 1;
      while (load_running[fn]) @(posedge clk);
    endtask

    // writes dropped by a reset may have reached the media in part
    function void forget_dropped(int fn);
      for (int k = 0; k < loaded[fn].size(); k++) begin
        hal_tb_cmd cmd = loaded[fn][k];
        if (cmd.expect_no_cqe && cmd.sqe.cdw0.opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES} &&
            cmd.nsid >= 1 && cmd.nsid <= NUM_NS) begin
          int lbads = model.ns[cmd.nsid-1].lbads;
          model.golden_unknown(cmd.nsid - 1, cmd.slba << lbads, (u64'(cmd.nlb) + 1) << lbads);
        end
      end
      loaded[fn].delete();
    endfunction

    // flushes keep sqs first_sq to first_sq + nsq - 1 at least half full
    task backlog(int fn, int first_sq, int nsq);
      stop_load[fn] = 0;
      load_running[fn] = 1;
      while (!stop_load[fn]) begin
        for (int q = first_sq; q < first_sq + nsq; q++) begin
          hal_tb_sq sq = host.fns[fn].sqs[q];
          if (sq.free_slots() > sq.entries / 2) begin
            while (sq.free_slots() > 0) host.submit(host.io_cmd(fn, q, OPC_IO_FLUSH, 0, 0), 0);
            host.ring_sq(fn, q);
          end
        end
        repeat (16) @(posedge clk);
      end
      load_running[fn] = 0;
    endtask

    task start_backlog(int fn, int first_sq, int nsq);
      fork
        backlog(fn, first_sq, nsq);
      join_none
      #0;
    endtask

    // qd1 4 KiB reads on sq 1 until qd1_stop, each sample kept with its cycle
    task qd1_loop(int fn);
      qd1_running++;
      while (!qd1_stop) begin
        hal_tb_cmd cmd = host.io_cmd(fn, 1, OPC_IO_READ,
                                     u64'(fn) * 65536 + 8 * (qd1_next[fn]++ % 8192), 7);
        host.submit(cmd);
        host.wait_done(cmd);
        sample_at[fn].push_back(cmd.submit_cycle);
        sample_latency[fn].push_back(cmd.done_cycle - cmd.submit_cycle);
      end
      qd1_running--;
    endtask

    task start_qd1(int fn);
      fork
        qd1_loop(fn);
      join_none
      #0;
    endtask

    task stop_qd1();
      qd1_stop = 1;
      while (qd1_running > 0) @(posedge clk);
      qd1_stop = 0;
    endtask

    function real average_latency(int fn, longint unsigned from, longint unsigned to,
                                  output int count);
      longint unsigned total = 0;
      count = 0;
      for (int i = 0; i < sample_at[fn].size(); i++)
        if (sample_at[fn][i] >= from && sample_at[fn][i] < to) begin
          total += sample_latency[fn][i];
          count++;
        end
      return count > 0 ? real'(total) / count : 0.0;
    endfunction

    // registers

    task poll_csts(int fn, logic [31:0] mask, logic [31:0] expected, int gap,
                   output logic [31:0] csts, input int limit = 400000);
      longint unsigned start = cycle;
      do begin
        host.reg_read(fn, REG_CSTS, csts);
        if ((csts & mask) == expected) break;
        repeat (gap) @(posedge clk);
      end while (cycle - start < limit);
      tb_check((csts & mask) == expected, $sformatf("fn %0d CSTS %h, waited for %h under mask %h",
                                                     fn, csts, expected, mask));
    endtask

    task clear_enable(int fn, int gap);
      logic [31:0] value;
      host.reg_read(fn, REG_CC, value);
      host.reg_write(fn, REG_CC, value & ~32'h1);
      poll_csts(fn, 32'h1, 32'h0, gap, value);
    endtask

    task expect_reg(int fn, int offset, logic [31:0] expected, string what);
      logic [31:0] value;
      host.reg_read(fn, offset, value);
      tb_check(value == expected, $sformatf("fn %0d %s reads %h, expected %h", fn, what, value,
                                            expected));
    endtask

    task expect_fw(logic [FW_ADDR_W-1:0] addr, logic [31:0] expected, string what);
      logic [31:0] value;
      fw.read(addr, value);
      tb_check(value == expected, $sformatf("%s reads %h, expected %h", what, value, expected));
    endtask

    task expect_fn_status(int fn, bit en, bit rdy, logic [1:0] shst, string what);
      hal_fn_status_t status;
      fw.read_status(fn, status);
      tb_check(status.en == en && status.rdy == rdy && status.shst == shst && !status.quiesce &&
               !status.cfs, $sformatf("fn %0d FW_FN_STATUS %h %s", fn, status, what));
    endtask

    // one strobe of the temperature sensor
    task strobe_temperature(int kelvin);
      temp_valid <= 1'b1;
      temp_kelvin <= TEMP_W'(kelvin);
      @(posedge clk);
      temp_valid <= 1'b0;
    endtask

    // functions 0 to 2 with four sqs and two cqs each, random traffic on all
    task start_three();
      boot();
      for (int f = 0; f < 3; f++) setup_function(f, 8 * f, 4, 4 * f, 2, 5 * f, 3);
      for (int f = 0; f < 3; f++) bring_up(f, 4, 2);
      for (int f = 0; f < 3; f++) start_load(f, 4, 12, 0);
      repeat (4000) @(posedge clk);
    endtask

    task stop_all_loads();
      for (int f = 0; f < NUM_FN; f++) if (load_running[f]) stop_loading(f);
    endtask

    // function 1 runs again after its reset, beside the others
    task resume_fn1();
      bring_up(1, 4, 2);
      start_load(1, 4, 12, 0);
      repeat (6000) @(posedge clk);
      stop_all_loads();
    endtask

  endclass

  // qd1 latency of functions 0 and 1 before and during a reset of function 2
  class test_vf_reset_latency extends corner_test;

    task measure(string what, bit use_flr);
      longint unsigned before_start;
      longint unsigned reset_start;
      longint unsigned reset_end;
      longint unsigned stopped;
      int at_back_end;
      start_load(2, 4, 64, 1);
      for (int i = 0; i < 20000 && loaded[2].size() < 64; i++) @(posedge clk);
      tb_check(loaded[2].size() == 64, $sformatf("fn 2 has %0d commands in flight", loaded[2].size()));
      repeat (2000) @(posedge clk);

      // before: function 2 running with 64 commands in flight
      before_start = cycle;
      start_qd1(0);
      start_qd1(1);
      repeat (20000) @(posedge clk);

      // during: from the reset's start to its end. The reset begins as the
      // back end accepts a command of fn 2, because under the read data limit
      // fn 2's tags reach the back end in groups, and a reset that begins late
      // in a group's latency finds none of them left when the abort arrives.
      stop_loading(2);
      stopped = cycle;
      for (int i = 0; i < 5000 && be.fn_tags(2, stopped) == 0; i++) @(posedge clk);
      at_back_end = be.fn_tags(2);
      tb_check(be.fn_tags(2, stopped) > 0, $sformatf("%s: no command of fn 2 reached the back end", what));
      $display("measure: %s of fn 2 with %0d commands in flight, %0d at the back end", what,
               host.outstanding_count(2), at_back_end);
      reset_start = cycle;
      if (use_flr) host.flr(2);
      else begin
        clear_enable(2, 100);
        host.forget_function(2);
      end
      reset_end = cycle;
      tb_check(be.fn_tags(2) == 0, $sformatf("%s: reset of fn 2 ended with %0d of its tags at the back end",
                                              what, be.fn_tags(2)));
      tb_check(reset_end - reset_start >= be.abort_latency,
               $sformatf("%s: reset of fn 2 took %0d cycles, less than the back end's abort latency", what,
                         reset_end - reset_start));
      stop_qd1();
      forget_dropped(2);
      report(what, before_start, reset_start, reset_end);
    endtask

    function void report(string what, longint unsigned before_start, longint unsigned reset_start,
                         longint unsigned reset_end);
      for (int f = 0; f < 2; f++) begin
        int before_count;
        int during_count;
        real latency_before = average_latency(f, before_start, reset_start, before_count);
        real latency_during = average_latency(f, reset_start, reset_end, during_count);
        $display("measure: %s of fn 2 (%0d cycles): fn %0d QD1 4 KiB read latency %0.1f cycles before (%0d reads), %0.1f during (%0d reads), %s%0.1f%% (target at most +25%%)",
                 what, reset_end - reset_start, f, latency_before, before_count, latency_during, during_count,
                 latency_during >= latency_before ? "+" : "",
                 100.0 * (latency_during - latency_before) / latency_before);
        tb_check(before_count >= 10 && during_count >= 5,
                 $sformatf("%s: fn %0d has %0d reads before and %0d during", what, f, before_count,
                           during_count));
        tb_check(latency_during <= 1.25 * latency_before, $sformatf("%s: fn %0d latency %0.1f during against %0.1f before",
                                                    what, f, latency_during, latency_before));
      end
    endfunction

    virtual task run();
      boot();
      setup_function(0, 0, 1, 0, 1, 0, 2, 64, 1024);
      setup_function(1, 1, 1, 1, 1, 2, 2, 64, 1024);
      setup_function(2, 2, 4, 2, 2, 4, 3, 64, 1024);
      fw.rd_limit(2, 16);
      bring_up(0, 1, 1);
      bring_up(1, 1, 1);
      bring_up(2, 4, 2, 64, 256);
      be.latency_min = 500;
      be.latency_max = 500;
      be.abort_latency = 12000;
      measure("FLR", 1);
      bring_up(2, 4, 2, 64, 256);
      measure("CC.EN clear", 0);
      tb_check(fw.count_events(EVT_FLR, 2) == 1 && fw.count_events(EVT_CTRL_RESET, 2) == 1,
               "one FLR and one controller reset event of fn 2");
      tb_check(be.abort_count[2] == 2, $sformatf("%0d back-end aborts for fn 2", be.abort_count[2]));
    endtask

  endclass

  // fetch rate under the two throttle stages, one entry per pick
  class test_thermal_throttle_rate extends corner_test;

    localparam int unsigned STAGE1_PICKS = 6;
    localparam int unsigned STAGE2_PICKS = 2;
    localparam int unsigned WINDOW_US = 100;

    task fetches_in(int us, output int count);
      int start = mem.fetch_log.size();
      repeat (us * 360) @(posedge clk);
      count = mem.fetch_log.size() - start;
    endtask

    task enter_stage(int kelvin, int stage);
      logic [31:0] value;
      int seen = fw.count_events(EVT_THERMAL_STAGE);
      sample_temperature(kelvin);
      fw.wait_event(EVT_THERMAL_STAGE, -1, seen + 1, 5000);
      fw.read(FW_PWR_BASE + FW_PWR_THERMAL_STAGE, value);
      tb_check(value == stage, $sformatf("thermal stage %0d at %0d K", value, kelvin));
      repeat (720) @(posedge clk);
    endtask

    task check_rate(string what, int picks);
      int count;
      fetches_in(WINDOW_US, count);
      $display("measure: %s: %0d entries fetched in %0d us, one entry per pick, %0d picks per us programmed (target %0d to %0d)",
               what, count, WINDOW_US, picks, picks * (WINDOW_US - 1), picks * (WINDOW_US + 1));
      tb_check(count >= picks * (WINDOW_US - 1) && count <= picks * (WINDOW_US + 1),
               $sformatf("%s: %0d entries in %0d us at %0d picks per us", what, count, WINDOW_US,
                         picks));
    endtask

    virtual task run();
      int count;
      boot();
      setup_function(0, 0, 4, 0, 1, 0, 2);
      bring_up(0, 4, 1, 256, 1024);
      be.latency_min = 2;
      be.latency_max = 10;
      host.set_features(.fid(FID_ARBITRATION), .cdw11(32'h0));
      fw.write(FW_THROTTLE, (STAGE2_PICKS << 8) | STAGE1_PICKS);
      host.set_features(.fid(FID_HCTM), .cdw11(32'h0154_015E));
      mem.fetch_log.delete();
      mem.log_fetches = 1;
      start_backlog(0, 1, 4);
      repeat (2000) @(posedge clk);

      // stage 0 is not limited
      fetches_in(20, count);
      $display("measure: stage 0: %0d entries fetched in 20 us", count);
      tb_check(count > 20 * STAGE1_PICKS * 2, $sformatf("stage 0 fetched only %0d entries in 20 us",
                                                         count));
      enter_stage(345, 1);
      check_rate("thermal stage 1", STAGE1_PICKS);
      enter_stage(355, 2);
      check_rate("thermal stage 2", STAGE2_PICKS);
      enter_stage(300, 0);
      fetches_in(20, count);
      tb_check(count > 20 * STAGE1_PICKS * 2, $sformatf("stage 0 again fetched %0d entries in 20 us",
                                                         count));
      stop_loading(0);
      mem.log_fetches = 0;
    endtask

  endclass

  // smart transition and time counters against the stages the test drives,
  // with one cycle per microsecond so that a second is 10^6 cycles
  class test_thermal_smart_counters extends corner_test;

    int into_stage[3];
    longint unsigned stay_us[3][$];
    int changes;

    function int stage_of(int kelvin);
      return kelvin >= 350 ? 2 : (kelvin >= 340 ? 1 : 0);
    endfunction

    task hold(int kelvin, int us, ref int stage);
      int next = stage_of(kelvin);
      if (next != stage) begin
        into_stage[next]++;
        changes++;
        stay_us[next].push_back(0);
      end
      stage = next;
      strobe_temperature(kelvin);
      repeat (us - 1) @(posedge clk);
      if (stage != 0) stay_us[stage][$] += us;
    endtask

    task check_time(int stage, logic [7:0] offset);
      logic [31:0] value;
      longint unsigned total = 0;
      int low = 0;
      int high = 0;
      for (int i = 0; i < stay_us[stage].size(); i++) begin
        total += stay_us[stage][i];
        low += int'(stay_us[stage][i] / 1_000_000);
        high += int'((stay_us[stage][i] + 999_999) / 1_000_000);
      end
      fw.read(FW_PWR_BASE + offset, value);
      $display("measure: TMT%0d time counter %0d s for %0d us in stage %0d over %0d stays (whole seconds %0d, %0d to %0d counting each stay alone)",
               stage, value, total, stage, stay_us[stage].size(), total / 1_000_000, low, high);
      tb_check(value == total / 1_000_000,
               $sformatf("TMT%0d time %0d s for %0d us in %0d stays", stage, value, total,
                         stay_us[stage].size()));
    endtask

    virtual task run();
      int stage = 0;
      boot();
      setup_function(0, 0, 1, 0, 1, 0, 2);
      host.enable(0);
      host.set_features(.fid(FID_HCTM), .cdw11(32'h0154_015E));
      sample_temperature(300);
      fw.write(FW_US_PRESCALE, 0);
      repeat (10) @(posedge clk);
      for (int i = 0; i < 4; i++) fw.write(FW_PWR_BASE + FW_ADDR_W'(FW_PWR_TMT1_COUNT + 4 * i), 0);
      for (int i = 0; i < 4; i++)
        expect_fw(FW_PWR_BASE + FW_ADDR_W'(FW_PWR_TMT1_COUNT + 4 * i), 0, "cleared thermal counter");

      // long stays, then quick crossings. Each stage gets two long stays
      // of under a second that add up to just over one, so that its whole
      // second is only counted when the remainder carries across the exit.
      hold(345, 500_000, stage);
      hold(346, 100_000, stage);
      hold(355, 600_000, stage);
      hold(345, 450_000, stage);
      hold(300, 20_000, stage);
      hold(360, 450_000, stage);
      hold(300, 10_000, stage);
      hold(341, 10_000, stage);
      hold(339, 10_000, stage);
      hold(350, 10_000, stage);
      hold(349, 10_000, stage);
      hold(300, 10_000, stage);
      repeat (100) @(posedge clk);

      expect_fw(FW_PWR_BASE + FW_PWR_TMT1_COUNT, into_stage[1], "TMT1 transition count");
      expect_fw(FW_PWR_BASE + FW_PWR_TMT2_COUNT, into_stage[2], "TMT2 transition count");
      $display("measure: transitions into stage 1: %0d, into stage 2: %0d, stage changes %0d",
               into_stage[1], into_stage[2], changes);
      check_time(1, FW_PWR_TMT1_TIME);
      check_time(2, FW_PWR_TMT2_TIME);
      fw.wait_event(EVT_THERMAL_STAGE, -1, changes, 1000);
      tb_check(fw.count_events(EVT_THERMAL_STAGE) == changes,
               $sformatf("%0d thermal stage events for %0d changes",
                         fw.count_events(EVT_THERMAL_STAGE), changes));
      fw.write(FW_US_PRESCALE, 359);
    endtask

  endclass

  // message write address 2 us at most from TIME x 100 us after the first
  // aggregated entry's write response, with 400-cycle host latency
  class test_coalesce_time_points extends corner_test;

    task measure(int time_units);
      int target = time_units * 100 * 360;
      longint error;
      host.set_features(.fid(FID_INT_COALESCING), .cdw11((time_units << 8) | 'h07));
      repeat (1000) @(posedge clk);
      entry_ack_cycles.delete();
      message_aw_cycles.delete();
      message_ack_cycles.delete();
      host.io(0, 1, OPC_IO_FLUSH, 0, 0);
      for (int i = 0; i < target + 5000 && message_aw_cycles.size() == 0; i++) @(posedge clk);
      repeat (1000) @(posedge clk);
      tb_check(entry_ack_cycles.size() == 1 && message_aw_cycles.size() == 1,
               $sformatf("TIME %0d: %0d entries and %0d messages", time_units,
                         entry_ack_cycles.size(), message_aw_cycles.size()));
      if (entry_ack_cycles.size() == 0 || message_aw_cycles.size() == 0) return;
      error = longint'(message_aw_cycles[0] - entry_ack_cycles[0]) - target;
      $display("measure: coalesced interrupt at TIME %0d: message address %0d cycles after the entry's write response, programmed %0d, error %0d cycles (%0.2f us), target within 2 us",
               time_units, message_aw_cycles[0] - entry_ack_cycles[0], target, error,
               real'(error) / 360.0);
      if (message_ack_cycles.size() > 0)
        $display("measure: TIME %0d: the message's write response came %0d cycles after its address",
                 time_units, message_ack_cycles[0] - message_aw_cycles[0]);
      tb_check(error >= -720 && error <= 720,
               $sformatf("TIME %0d: message %0d cycles from its programmed time", time_units, error));
    endtask

    virtual task run();
      start_fn0();
      irq_exact[0] = 0;
      mem.rd_latency_min = 400;
      mem.rd_latency_max = 400;
      mem.wr_latency_min = 400;
      mem.wr_latency_max = 400;
      watch_cq_base = host.fns[0].cqs[1].base;
      watch_cq_end = watch_cq_base + 16 * host.fns[0].cqs[1].entries;
      watch_message_line = host.fns[0].msix_addr[1] & ~u64'(63);
      start_watch();
      measure(1);
      measure(2);
      measure(5);
      host.set_features(.fid(FID_INT_COALESCING), .cdw11(0));
    endtask

  endclass

  // function-level weights with several functions backlogged
  class test_arb_fn_weights extends corner_test;

    function int rounds_matching(int weights[$], int fns[$], int skip, output int rounds);
      int round = weights.sum();
      int best = 0;
      rounds = 0;
      for (int phase = 0; phase < round; phase++) begin
        int good = 0;
        int total = 0;
        for (int start = skip + phase; start + round <= fetch_fn_log.size() - skip; start += round) begin
          int counts[int];
          bit ok = 1;
          for (int i = start; i < start + round; i++) counts[fetch_fn_log[i]]++;
          foreach (fns[k]) if (!counts.exists(fns[k]) || counts[fns[k]] != weights[k]) ok = 0;
          good += ok;
          total++;
        end
        if (good >= best) begin
          best = good;
          rounds = total;
        end
      end
      return best;
    endfunction

    task measure(string what, int weights[$], int fns[$], int burst);
      int good;
      int rounds;
      int counts[int];
      foreach (fns[k]) fw.weight(fns[k], weights[k]);
      fetch_fn_log.delete();
      log_fetch_fn = 1;
      foreach (fns[k]) start_backlog(fns[k], 1, 2);
      while (fetch_fn_log.size() < 10400) @(posedge clk);
      log_fetch_fn = 0;
      foreach (fns[k]) stop_loading(fns[k]);
      host.wait_idle();
      good = rounds_matching(weights, fns, 200, rounds);
      $display("measure: %s: %0d of %0d function rounds of %0d fetches match the weights exactly",
               what, good, rounds, weights.sum());
      tb_check(good == rounds && rounds > 100,
               $sformatf("%s: %0d of %0d rounds match the weights", what, good, rounds));
      for (int i = 200; i < 10200; i++) counts[fetch_fn_log[i]]++;
      foreach (fns[k]) begin
        int seen = counts.exists(fns[k]) ? counts[fns[k]] : 0;
        int ideal = 10000 * weights[k] / weights.sum();
        $display("measure: %s fn %0d: %0d of 10000 commands, ideal %0d", what, fns[k], seen, ideal);
        tb_check(seen >= ideal - burst && seen <= ideal + burst,
                 $sformatf("%s: fn %0d got %0d of 10000, ideal %0d within %0d", what, fns[k], seen,
                           ideal, burst));
      end
    endtask

    virtual task run();
      boot();
      for (int f = 0; f < 3; f++) setup_function(f, 2 * f, 2, f, 1, 2 * f, 2);
      for (int f = 0; f < 3; f++) bring_up(f, 2, 1, 256, 1024);
      be.latency_min = 2;
      be.latency_max = 10;
      start_watch();
      measure("weights 3/1", '{3, 1}, '{0, 1}, 8);

      // burst of 2 in function 0, so that its five commands take three picks
      host.set_features(.fn(0), .fid(FID_ARBITRATION), .cdw11(32'h1));
      measure("weights 5/1/2", '{5, 1, 2}, '{0, 1, 2}, 8);
    endtask

  endclass

  // rst_ni in mid traffic, and every port used in the first cycle after it
  class test_reset_alone_rst extends corner_test;

    virtual task run();
      logic [31:0] aqa;
      logic [31:0] throttle;
      start_three();
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      disable fork;
      for (int f = 0; f < NUM_FN; f++) begin
        host.forget_function(f);
        host.fns[f].msix_addr.delete();
        load_running[f] = 0;
        loaded[f].delete();
      end
      repeat (8) @(posedge clk);
      rst_n <= 1'b1;

      // requests wait from the rise, the sensor strobes in the first cycle
      fork
        begin
          host.reg_write(0, REG_AQA, 32'h001F_001F);
          host.reg_read(0, REG_AQA, aqa);
        end
        begin
          fw.write(FW_THROTTLE, 32'h0000_0305);
          fw.read(FW_THROTTLE, throttle);
        end
        begin
          repeat (2) @(posedge clk);
          strobe_temperature(311);
        end
      join
      tb_check(aqa == 32'h001F_001F, $sformatf("AQA %h written in the first cycle after reset", aqa));
      tb_check(throttle == 32'h0000_0305, $sformatf("FW_THROTTLE %h written in the first cycle after reset",
                                                    throttle));
      expect_fw(FW_PWR_BASE + FW_PWR_LAST_TEMP, 32'h8000_0000 | 311,
                "temperature sampled in the first cycle after reset");
      expect_reg(0, REG_CSTS, 0, "CSTS after reset");
      fw.write(FW_THROTTLE, 0);

      // the block comes back as after power-up
      start_three();
      stop_all_loads();
    endtask

  endclass

  // a controller reset of function 1 while functions 0 and 2 run
  class test_reset_alone_cc_en extends corner_test;

    virtual task run();
      start_three();
      stop_loading(1);
      clear_enable(1, 0);

      // the first accesses after RDY falls
      fork
        begin
          host.reg_write(1, REG_AQA, 32'h001F_001F);
          host.reg_write(1, 'h1008, 5);
          expect_reg(1, REG_AQA, 32'h001F_001F, "AQA written right after RDY fell");
          expect_reg(1, REG_CSTS, 0, "CSTS after the controller reset");
        end
        expect_fn_status(1, 0, 0, 0, "right after RDY fell");
        begin
          @(posedge clk);
          strobe_temperature(305);
        end
      join
      host.forget_function(1);
      forget_dropped(1);
      tb_check(fw.count_events(EVT_CTRL_RESET, 1) == 1, "controller reset event of fn 1");
      tb_check(be.abort_count[1] == 1, $sformatf("%0d back-end aborts for fn 1", be.abort_count[1]));
      resume_fn1();
    endtask

  endclass

  // an FLR of function 1 while functions 0 and 2 run
  class test_reset_alone_flr extends corner_test;

    virtual task run();
      start_three();
      stop_loading(1);
      pcie_flr[1] = 1'b1;
      while (!pcie_flr_done[1]) @(posedge clk);

      // the first accesses after flr_done_o rises
      fork
        begin
          host.reg_write(1, REG_AQA, 32'h001F_001F);
          expect_reg(1, REG_AQA, 32'h001F_001F, "AQA written right after the FLR");
          expect_reg(1, REG_CC, 0, "CC after the FLR");
          expect_reg(1, REG_CSTS, 0, "CSTS after the FLR");
          expect_reg(1, 'h200C, 1, "vector 0 control after the FLR");
        end
        expect_fn_status(1, 0, 0, 0, "right after the FLR");
        begin
          @(posedge clk);
          strobe_temperature(305);
        end
      join
      tb_check(pcie_flr_done[1] == 1'b1, "flr_done_o fell while flr_i was high");
      pcie_flr[1] = 1'b0;
      repeat (2) @(posedge clk);
      tb_check(pcie_flr_done[1] == 1'b0, "flr_done_o still high after flr_i fell");
      host.forget_function(1);
      host.fns[1].msix_addr.delete();
      forget_dropped(1);
      tb_check(fw.count_events(EVT_FLR, 1) == 1, "FLR event of fn 1");
      tb_check(be.abort_count[1] == 1, $sformatf("%0d back-end aborts for fn 1", be.abort_count[1]));
      resume_fn1();
    endtask

  endclass

  // a normal or abrupt shutdown of function 1 while functions 0 and 2 run
  virtual class shutdown_test extends corner_test;

    task shutdown_alone(int shn);
      logic [31:0] value;
      hal_tb_cmd late;
      hal_tb_region slot;
      start_three();
      stop_loading(1);
      host.reg_read(1, REG_CC, value);
      host.reg_write(1, REG_CC, (value & ~32'hC000) | (shn << 14));
      poll_csts(1, 32'hC, 32'h8, 0, value);

      // every fetched command has completed before a normal shutdown ends
      if (shn == 1)
        foreach (host.fns[1].outstanding[key]) begin
          hal_tb_cmd cmd = host.fns[1].outstanding[key];
          hal_tb_region entry = host.fns[1].sqs[cmd.sqid].slots[cmd.sq_slot];
          tb_check(entry == null || entry.fetch_count == 0,
                   $sformatf("%s fetched and not completed when the shutdown ended", cmd.describe()));
        end

      // the first accesses after SHST reads 10b; a new command is never fetched
      late = host.io_cmd(1, 1, OPC_IO_FLUSH, 0, 0);
      fork
        begin
          host.submit(late);
          expect_reg(1, REG_CSTS, 32'h9, "CSTS after the shutdown");
        end
        expect_fn_status(1, 1, 1, 2'b10, "right after the shutdown");
        begin
          @(posedge clk);
          strobe_temperature(305);
        end
      join
      slot = host.fns[1].sqs[1].slots[late.sq_slot];
      repeat (3000) @(posedge clk);
      tb_check(slot.fetch_count == 0, "a command was fetched after the shutdown");
      tb_check(fw.count_events(EVT_SHUTDOWN, 1) == 1, "shutdown event of fn 1");
      clear_enable(1, 0);
      host.forget_function(1);
      forget_dropped(1);
      resume_fn1();
    endtask

  endclass

  class test_reset_alone_shn_normal extends shutdown_test;

    virtual task run();
      shutdown_alone(1);
    endtask

  endclass

  class test_reset_alone_shn_abrupt extends shutdown_test;

    virtual task run();
      shutdown_alone(2);
    endtask

  endclass

  // sequential 128 KiB reads with 400-cycle host write responses
  class test_perf_seq_read extends corner_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      longint unsigned start_cycle;
      longint unsigned start_bytes;
      real rate;
      start_fn0(4, 4);
      mem.wr_latency_min = 400;
      mem.wr_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 40;
      for (int i = 0; i < 96; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 4, OPC_IO_READ, 256 * i, 255);
        if (i == 16) begin
          start_cycle = cycle;
          start_bytes = mem.write_bytes;
        end
        host.submit(cmd);
        cmds.push_back(cmd);
        if (cmds.size() >= 16) begin
          host.wait_done(cmds[0]);
          void'(cmds.pop_front());
        end
      end
      rate = real'(mem.write_bytes - start_bytes) / real'(cycle - start_cycle);
      $display("measure: sequential 128 KiB reads, 400-cycle write response latency: %0.1f bytes per cycle (target at least 44)",
               rate);
      tb_check(rate >= 44.0, $sformatf("sequential reads at %0.1f bytes per cycle", rate));
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  // bus master enable cleared with 128 KiB transfers in flight, one form each
  virtual class bme_clear_test extends corner_test;

    function void allow_transfer_error(int fn);
      foreach (host.fns[fn].outstanding[key]) begin
        hal_tb_cmd cmd = host.fns[fn].outstanding[key];
        if (cmd.exp_status == STATUS_SUCCESS && cmd.dir != DIR_NONE) begin
          cmd.exp_status_alt = status_generic(SC_DATA_TRANSFER_ERROR);
          cmd.exp_alt_valid = 1;
        end
      end
    endfunction

    function longint unsigned posted(int fn);
      longint unsigned count = 0;
      foreach (host.fns[fn].cqs[q]) count += host.fns[fn].cqs[q].entries_posted;
      return count;
    endfunction

    // kind 0 reads, 1 writes, 2 reads and writes under one sgl data block
    task bme_clear(int kind);
      hal_tb_cmd cmds[$];
      longint unsigned held;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 8, 4);
      bring_up(1, 4, 2);
      irq_exact[0] = 0;
      host.cmd_timeout = 150000;
      be.latency_min = 200;
      be.latency_max = 1500;
      for (int i = 0; i < 16; i++) begin
        logic [7:0] opcode = (kind == 1 || (kind == 2 && i % 2)) ? OPC_IO_WRITE : OPC_IO_READ;
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, opcode, 256 * i, 255, 1, 'h200,
                                     kind == 2 ? FORM_SGL_DATA : FORM_AUTO_PRP);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      start_load(1, 4, 12, 0);
      repeat (1500) @(posedge clk);
      allow_transfer_error(0);
      host.bme_o[0] = 1'b0;
      repeat (20) @(posedge clk);
      held = posted(0);
      repeat (20000) @(posedge clk);
      tb_check(posted(0) == held, $sformatf("%0d cq entries posted with bus master enable clear",
                                            posted(0) - held));

      // set again: held completions are posted
      host.bme_o[0] = 1'b1;
      for (int i = 0; i < 100000 && host.outstanding_count(0) > 0; i++) @(posedge clk);
      tb_check(host.outstanding_count(0) == 0,
               $sformatf("%0d commands of fn 0 not complete 100,000 cycles after bus master enable was set again",
                         host.outstanding_count(0)));
      stop_loading(1);
      if (host.outstanding_count(0) > 0) return;
      for (int q = 1; q <= 8; q++) write_read(0, q, 10000 + 64 * q, 63, 1, 'h200, kind == 2);
    endtask

  endclass

  class test_bme_clear_reads extends bme_clear_test;

    virtual task run();
      bme_clear(0);
    endtask

  endclass

  class test_bme_clear_writes extends bme_clear_test;

    virtual task run();
      bme_clear(1);
    endtask

  endclass

  class test_bme_clear_sgl extends bme_clear_test;

    virtual task run();
      bme_clear(2);
    endtask

  endclass

  // a message of function 1 held in the block or on the bus while the host
  // write channel is stalled, then a reset of function 1
  class test_msix_across_reset extends corner_test;

    // stall 0 holds the address channel, 1 the data channel
    task stall_writes(int stall);
      if (stall == 0) mem.aw_ready_pct = 0;
      else mem.w_ready_pct = 0;
    endtask

    task release_writes();
      mem.aw_ready_pct = 100;
      mem.w_ready_pct = 100;
    endtask

    // the same hold without a reset sends exactly one message on release
    task held_message_control();
      hal_tb_cmd blocker;
      watch_message_line = host.fns[1].msix_addr[1] & ~u64'(63);
      message_aw_cycles.delete();
      host.msix_mask(1, 1, 1);
      host.io(1, 1, OPC_IO_FLUSH, 0, 0);
      repeat (200) @(posedge clk);
      stall_writes(0);
      blocker = host.io_cmd(0, 1, OPC_IO_READ, 8 * load_next[0]++, 7);
      host.submit(blocker);
      for (int i = 0; i < 20000 && !(m_host_awvalid && m_host_awuser == 0); i++) @(posedge clk);
      repeat (20) @(posedge clk);
      host.msix_mask(1, 1, 0);
      repeat (3000) @(posedge clk);
      tb_check(message_aw_cycles.size() == 0, "message sent past the stalled address channel");
      release_writes();
      host.wait_done(blocker);
      repeat (2000) @(posedge clk);
      tb_check(message_aw_cycles.size() == 1,
               $sformatf("%0d messages after the channel was released, without a reset",
                         message_aw_cycles.size()));
    endtask

    task held_message(string what, int stall, bit use_flr);
      longint unsigned reset_end;
      hal_tb_cmd blocker;
      logic [31:0] csts;
      watch_message_line = host.fns[1].msix_addr[1] & ~u64'(63);
      message_aw_cycles.delete();

      // a pending message of fn 1 behind a stalled write of fn 0
      host.msix_mask(1, 1, 1);
      host.io(1, 1, OPC_IO_FLUSH, 0, 0);
      repeat (200) @(posedge clk);
      stall_writes(stall);
      blocker = host.io_cmd(0, 1, OPC_IO_READ, 8 * load_next[0]++, 7);
      host.submit(blocker);
      for (int i = 0; i < 20000 && !(m_host_awvalid && m_host_awuser == 0); i++) @(posedge clk);
      repeat (20) @(posedge clk);
      host.msix_mask(1, 1, 0);
      repeat (300) @(posedge clk);

      // reset of fn 1, the channel released 3,000 cycles after it starts
      if (use_flr) pcie_flr[1] = 1'b1;
      else begin
        host.reg_read(1, REG_CC, csts);
        host.reg_write(1, REG_CC, csts & ~32'h1);
      end
      fork
        begin
          repeat (3000) @(posedge clk);
          release_writes();
        end
        if (use_flr) begin
          for (int i = 0; i < 200000 && !pcie_flr_done[1]; i++) @(posedge clk);
          reset_end = cycle;
        end else begin
          poll_csts(1, 32'h1, 32'h0, 0, csts);
          reset_end = cycle;
        end
      join
      repeat (3000) @(posedge clk);
      if (use_flr) begin
        pcie_flr[1] = 1'b0;
        repeat (2) @(posedge clk);
      end
      host.wait_done(blocker);
      host.reg_read(1, REG_MSIX_PBA_BASE, csts);
      tb_check(csts[1] == 1'b0, $sformatf("%s: PBA %h of fn 1 after the reset", what, csts));
      foreach (message_aw_cycles[i])
        tb_check(message_aw_cycles[i] <= reset_end,
                 $sformatf("%s: message to the old address of fn 1 vector 1 at cycle %0d, the reset ended at %0d",
                           what, message_aw_cycles[i], reset_end));
      $display("measure: %s: %0d messages of fn 1 vector 1, reset ended at cycle %0d", what,
               message_aw_cycles.size(), reset_end);
      host.forget_function(1);
      if (use_flr) host.fns[1].msix_addr.delete();
      bring_up(1, 1, 1);
    endtask

    virtual task run();
      boot();
      setup_function(0, 0, 1, 0, 1, 0, 2);
      setup_function(1, 1, 1, 1, 1, 2, 2);
      bring_up(0, 1, 1);
      bring_up(1, 1, 1);
      irq_exact[1] = 0;
      start_watch();
      held_message_control();
      held_message("address channel stalled, CC.EN clear", 0, 0);
      held_message("address channel stalled, FLR", 0, 1);
      held_message("data channel stalled, CC.EN clear", 1, 0);
      held_message("data channel stalled, FLR", 1, 1);
      host.io(1, 1, OPC_IO_FLUSH, 0, 0);
    endtask

  endclass

  // queue bases aligned to 4 KiB but not to an 8 KiB page, and misaligned
  class test_queue_base_alignment extends corner_test;

    task create_sq_at(int fn, int qid, u64 base, hal_status_t expected, string what);
      hal_tb_cmd cmd = host.new_cmd(fn, 0, OPC_ADM_CREATE_SQ, $sformatf("create sq %0d", qid));
      cmd.sqe.dptr1 = base;
      cmd.sqe.cdw10 = ((64 - 1) << 16) | qid;
      cmd.sqe.cdw11 = (1 << 16) | 1;
      cmd.exp_status = expected;
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      host.run(cmd);
      steps.expect_status(what, expected);
      if (cmd.cqe.status == STATUS_SUCCESS && expected == STATUS_SUCCESS)
        void'(host.make_sq(fn, qid, base, 64, 1, 0));
    endtask

    task misaligned(int mps, int offset);
      u64 page = u64'(4096) << mps;
      string what = $sformatf("MPS %0d, base at %0h past a page", mps, offset);
      host.enable(0, 32, 32, mps);
      host.set_features(.fid(FID_NUM_QUEUES), .cdw11(32'h0));
      host.create_cq(0, 1, 64, -1, 1, 1, offset);
      steps.expect_status({"create cq, ", what}, status_generic(SC_PRP_OFFSET_INVALID));

      // a queue created where it must not be is cleared by a controller reset
      if (host.last_status == STATUS_SUCCESS) begin
        host.disable_fn(0);
        return;
      end
      host.create_cq(0, 1, 64);
      steps.expect_status("create cq on a page", STATUS_SUCCESS);
      create_sq_at(0, 1, host.alloc(64 * 64, page) + u64'(offset), status_generic(SC_PRP_OFFSET_INVALID),
                   {"create sq, ", what});
      if (host.last_status == STATUS_SUCCESS) begin
        host.disable_fn(0);
        return;
      end
      create_sq_at(0, 1, host.alloc(64 * 64, page), STATUS_SUCCESS, "create sq on a page");
      write_read(0, 1, 64 * mps, 7);
      host.disable_fn(0);
    endtask

    virtual task run();
      boot();
      setup_function(0, 0, 1, 0, 1, 0, 2);
      misaligned(1, 'h1000);
      misaligned(0, 'h200);
      misaligned(1, 'h200);
    endtask

  endclass

  function automatic hal_test select_corners_test(string name);
    case (name)
      "vf_reset_latency": begin
        test_vf_reset_latency test = new();
        return test;
      end
      "thermal_throttle_rate": begin
        test_thermal_throttle_rate test = new();
        return test;
      end
      "thermal_smart_counters": begin
        test_thermal_smart_counters test = new();
        return test;
      end
      "coalesce_time_points": begin
        test_coalesce_time_points test = new();
        return test;
      end
      "arb_fn_weights": begin
        test_arb_fn_weights test = new();
        return test;
      end
      "reset_alone_rst": begin
        test_reset_alone_rst test = new();
        return test;
      end
      "reset_alone_cc_en": begin
        test_reset_alone_cc_en test = new();
        return test;
      end
      "reset_alone_flr": begin
        test_reset_alone_flr test = new();
        return test;
      end
      "reset_alone_shn_normal": begin
        test_reset_alone_shn_normal test = new();
        return test;
      end
      "reset_alone_shn_abrupt": begin
        test_reset_alone_shn_abrupt test = new();
        return test;
      end
      "perf_seq_read": begin
        test_perf_seq_read test = new();
        return test;
      end
      "bme_clear_reads": begin
        test_bme_clear_reads test = new();
        return test;
      end
      "bme_clear_writes": begin
        test_bme_clear_writes test = new();
        return test;
      end
      "bme_clear_sgl": begin
        test_bme_clear_sgl test = new();
        return test;
      end
      "msix_across_reset": begin
        test_msix_across_reset test = new();
        return test;
      end
      "queue_base_alignment": begin
        test_queue_base_alignment test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
