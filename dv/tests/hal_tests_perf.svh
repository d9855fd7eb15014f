  // arbitration, quotas, fairness and measurements

  // keeps every listed sq backlogged with flushes until count fetches are logged
  task automatic feed_backlog(int fn, int first_sq, int nsq, int count);
    mem.fetch_log.delete();
    mem.log_fetches = 1;
    while (mem.fetch_log.size() < count) begin
      for (int q = first_sq; q < first_sq + nsq; q++) begin
        hal_tb_sq sq = host.fns[fn].sqs[q];
        if (sq.free_slots() > sq.entries / 2) begin
          while (sq.free_slots() > 0) begin
            hal_tb_cmd cmd = host.io_cmd(fn, q, OPC_IO_FLUSH, 0, 0);
            host.submit(cmd, 0);
          end
          host.ring_sq(fn, q);
        end
      end
      repeat (16) @(posedge clk);
    end
    mem.log_fetches = 0;
  endtask

  // counts per sq over whole rounds, for the round phase that fits best
  function automatic int rounds_matching(int round, int first_sq, int weights[$], int skip,
                                         output int rounds);
    int best = 0;
    rounds = 0;
    for (int phase = 0; phase < round; phase++) begin
      int good = 0;
      int total = 0;
      for (int start = skip + phase; start + round <= mem.fetch_log.size() - skip; start += round) begin
        int counts[int];
        bit ok = 1;
        for (int i = start; i < start + round; i++) counts[mem.fetch_log[i]]++;
        foreach (weights[k]) if (!counts.exists(first_sq + k) || counts[first_sq + k] != weights[k]) ok = 0;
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

  task automatic check_shares(string what, int first_sq, int ideal[$], int tolerance, int total);
    int counts[int];
    for (int i = 0; i < total && i < mem.fetch_log.size(); i++) counts[mem.fetch_log[i]]++;
    foreach (ideal[k]) begin
      int seen = counts.exists(first_sq + k) ? counts[first_sq + k] : 0;
      $display("measure: %s sq %0d: %0d of %0d commands, ideal %0d", what, first_sq + k, seen,
               total, ideal[k]);
      tb_check(seen >= ideal[k] - tolerance && seen <= ideal[k] + tolerance,
               $sformatf("%s: sq %0d got %0d of %0d, ideal %0d within %0d", what, first_sq + k, seen,
                         total, ideal[k], tolerance));
    end
  endtask

  class test_arb_shares_wrr extends hal_test;

    virtual task run();
      int good;
      int rounds;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0, 32, 32, 0, 1);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0004));
      host.create_cq(0, 1, 1024);
      host.create_sq(0, 1, 256, 1, 1);
      host.create_sq(0, 2, 256, 1, 2);
      host.create_sq(0, 3, 256, 1, 3);
      host.create_sq(0, 4, 256, 1, 1);
      host.create_sq(0, 5, 256, 1, 1);
      be.latency_min = 2;
      be.latency_max = 10;

      // weights 8, 4 and 4 with bursts of 4, one sq per class
      host.set_features(.fid('h01), .cdw11('h0703_0302));
      feed_backlog(0, 1, 3, 10400);
      host.wait_idle();
      good = rounds_matching(16, 1, '{8, 4, 4}, 200, rounds);
      $display("measure: weights 8/4/4: %0d of %0d rounds of 16 fetches match exactly", good, rounds);
      tb_check(good == rounds && rounds > 100, $sformatf("%0d of %0d rounds match the weights", good,
                                                          rounds));
      check_shares("weights 8/4/4", 1, '{5000, 2500, 2500}, 4, 10000);

      // two high sqs, five commands per round, bursts of 4: a pick cut short by
      // the credit keeps its turn
      host.set_features(.fid('h01), .cdw11('h0000_0402));
      feed_backlog(0, 4, 2, 10400);
      host.wait_idle();
      check_shares("high weight 5, burst 4", 4, '{5000, 5000}, 4, 10000);
    endtask

  endclass

  class test_quota_min_raised extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5, 0, 1024);
      setup_function(5, 8, 2, 4, 1, 5, 2, 0, 1024);
      bring_up(0, 8, 4, 160, 256);
      be.latency_min = 30000;
      be.latency_max = 30000;
      for (int i = 0; i < 1200; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, OPC_IO_FLUSH, 0, 0);
        host.submit(cmd, 0);
        if (i % 64 == 63) for (int q = 1; q <= 8; q++) host.ring_sq(0, q);
      end
      for (int q = 1; q <= 8; q++) host.ring_sq(0, q);
      for (int i = 0; i < 20000 && be.tags_busy < 1024; i++) @(posedge clk);
      $display("measure: function 0 holds %0d tags at the back end", be.tags_busy);

      // function 5 below a raised minimum while no tag is free
      fw.quota(5, 64, 1024, 2, 64);
      bring_up(5, 2, 1);
      be.latency_min = 50;
      be.latency_max = 100;
      for (int i = 0; i < 16; i++) begin
        hal_tb_cmd cmd = host.io_cmd(5, 1 + i % 2, OPC_IO_WRITE, 5 * 65536 + 8 * i, 7);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i], 80000);
      host.wait_idle(80000);
    endtask

  endclass

  task automatic qd1_latency(int fn, int sqid, int count, output real average);
    longint unsigned total = 0;
    for (int i = 0; i < count; i++) begin
      hal_tb_cmd cmd = host.io_cmd(fn, sqid, OPC_IO_READ, u64'(fn) * 65536 + 8 * i, 7);
      host.submit(cmd);
      host.wait_done(cmd);
      total += cmd.done_cycle - cmd.submit_cycle;
    end
    average = real'(total) / count;
  endtask

  task automatic flood_test(string what, int flood_nlb, int flood_offset, int limit_units);
    real alone;
    real flooded;
    steps.boot();
    steps.setup_function(0, 0, 64, 0, 16, 0, 17, 64, 1024, 8, 64);
    steps.setup_function(1, 64, 1, 16, 1, 17, 2, 64, 1024, 8, 64);
    fw.rd_limit(0, limit_units);
    host.cmd_timeout = 2_000_000;
    steps.bring_up(0, 64, 16, 64, 256);
    steps.bring_up(1, 1, 1);
    be.latency_min = 500;
    be.latency_max = 500;
    qd1_latency(1, 1, 20, alone);
    fork
      begin
        hal_tb_cmd inflight[$];
        for (int i = 0; i < 100000; i++) begin
          hal_tb_cmd cmd;
          while (inflight.size() >= 256) begin
            @(posedge clk);
            for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
          end
          cmd = host.io_cmd(0, 1 + i % 64, OPC_IO_READ, 256 * (i % 2048), flood_nlb, 1, flood_offset);
          host.submit(cmd);
          inflight.push_back(cmd);
        end
      end
      begin
        repeat (5000) @(posedge clk);
        qd1_latency(1, 1, 20, flooded);
      end
    join_any
    disable fork;
    $display("measure: %s: QD1 4 KiB read latency %0.1f cycles alone, %0.1f under the flood, +%0.1f%% (target at most +25%%)",
             what, alone, flooded, 100.0 * (flooded - alone) / alone);
    tb_check(flooded <= 1.25 * alone, $sformatf("%s: latency %0.1f against %0.1f alone", what,
                                                flooded, alone));
    host.wait_idle();
  endtask

  class test_walk_flood_latency extends hal_test;

    virtual task run();
      flood_test("flood of 128 KiB list reads", 255, 'h200, 256);
    endtask

  endclass

  class test_perf_flood_latency extends hal_test;

    virtual task run();
      flood_test("flood of 4 KiB reads on 64 sqs", 7, 0, 16);
    endtask

  endclass

  class test_rd_limit_fairness extends hal_test;

    virtual task run();
      real alone;
      real flooded;
      boot();
      setup_function(1, 0, 4, 0, 1, 0, 2, 64, 1024);
      setup_function(2, 4, 1, 1, 1, 2, 2, 64, 1024);
      fw.rd_limit(1, 16);
      bring_up(1, 4, 1, 256, 1024);
      bring_up(2, 1, 1);
      be.latency_min = 200;
      be.latency_max = 400;
      qd1_latency(2, 1, 20, alone);
      fork
        begin
          hal_tb_cmd inflight[$];
          for (int i = 0; i < 100000; i++) begin
            hal_tb_cmd cmd;
            while (inflight.size() >= 512) begin
              @(posedge clk);
              for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
            end
            cmd = host.io_cmd(1, 1 + i % 4, OPC_IO_READ, 65536 + 8 * (i % 4096), 7);
            host.submit(cmd);
            inflight.push_back(cmd);
          end
        end
        begin
          repeat (8000) @(posedge clk);
          qd1_latency(2, 1, 20, flooded);
        end
      join_any
      disable fork;
      $display("measure: read limit: fn 2 QD1 latency %0.1f alone, %0.1f beside fn 1, fn 1 read data at the back end peaked at %0d bytes (limit %0d)",
               alone, flooded, be.rd_outstanding_max[1], 16 * 512);
      tb_check(be.rd_outstanding_max[1] <= 16 * 512,
               $sformatf("fn 1 had %0d bytes of reads at the back end", be.rd_outstanding_max[1]));
      tb_check(flooded <= 1.25 * alone, $sformatf("fn 2 latency %0.1f against %0.1f alone", flooded,
                                                  alone));
      host.wait_idle();
    endtask

  endclass

  class test_perf_seq_write extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      longint unsigned start_cycle;
      longint unsigned start_bytes;
      real rate;
      be.initial_credits = 64;
      apply_reset();
      start_fn0(4, 4);
      mem.rd_latency_min = 400;
      mem.rd_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 40;
      for (int i = 0; i < 96; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 4, OPC_IO_WRITE, 256 * i, 255);
        if (i == 16) begin
          start_cycle = cycle;
          start_bytes = be.wr_bytes;
        end
        host.submit(cmd);
        cmds.push_back(cmd);
        if (cmds.size() >= 16) begin
          host.wait_done(cmds[0]);
          void'(cmds.pop_front());
        end
      end
      rate = real'(be.wr_bytes - start_bytes) / real'(cycle - start_cycle);
      $display("measure: sequential 128 KiB writes, 400-cycle read latency: %0.1f bytes per cycle (target at least 40)",
               rate);
      tb_check(rate >= 40.0, $sformatf("sequential writes at %0.1f bytes per cycle", rate));
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  class test_perf_rand_read extends hal_test;

    virtual task run();
      hal_tb_cmd inflight[$];
      longint unsigned start_cycle;
      longint unsigned start_done;
      real rate;
      boot();
      setup_function(0, 0, 64, 0, 16, 0, 17, 64, 1024, 8, 64);
      bring_up(0, 64, 16, 64, 256);
      be.latency_min = 2000;
      be.latency_max = 2000;
      for (int i = 0; i < 900; i++) begin
        hal_tb_cmd cmd;
        while (inflight.size() >= 128) begin
          @(posedge clk);
          for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        end
        if (i == 300) begin
          start_cycle = cycle;
          start_done = host.completed;
        end
        cmd = host.io_cmd(0, 1 + $urandom_range(63), OPC_IO_READ, 8 * $urandom_range(100000), 7);
        host.submit(cmd);
        inflight.push_back(cmd);
      end
      rate = 100.0 * real'(host.completed - start_done) / real'(cycle - start_cycle);
      $display("measure: random 4 KiB reads on 64 sqs, 2,000-cycle back end: %0.2f commands per 100 cycles (target at least 1)",
               rate);
      tb_check(rate >= 1.0, $sformatf("random reads at %0.2f commands per 100 cycles", rate));
      foreach (inflight[k]) host.wait_done(inflight[k]);
    endtask

  endclass

  function automatic hal_test select_perf_test(string name);
    case (name)
      "arb_shares_wrr": begin
        test_arb_shares_wrr test = new();
        return test;
      end
      "quota_min_raised": begin
        test_quota_min_raised test = new();
        return test;
      end
      "walk_flood_latency": begin
        test_walk_flood_latency test = new();
        return test;
      end
      "perf_flood_latency": begin
        test_perf_flood_latency test = new();
        return test;
      end
      "rd_limit_fairness": begin
        test_rd_limit_fairness test = new();
        return test;
      end
      "perf_seq_write": begin
        test_perf_seq_write test = new();
        return test;
      end
      "perf_rand_read": begin
        test_perf_rand_read test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
