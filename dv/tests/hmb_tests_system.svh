  // host memory buffer traffic beside the command path: rates, latency and
  // random runs

  class test_perf_rand_read_hmb extends hmb_test;

    virtual task run();
      hal_tb_cmd inflight[$];
      longint unsigned start_cycle;
      longint unsigned start_done;
      real rate;
      boot();
      setup_function(0, 0, 64, 0, 16, 0, 17, 64, 1024, 8, 64);
      bring_up(0, 64, 16, 64, 256);
      fw.hmb_limits(1, 1, 32);
      list = mixed_list(16, 8);
      enable_buffer(list);
      be.latency_min = 2000;
      be.latency_max = 2000;
      for (int i = 0; i < 900; i++) begin
        hal_tb_cmd cmd;
        hal_tb_hmb_req req;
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
        req = hmb_port.make(0, 64 * u64'($urandom_range(int'(model.hmb.buffer_bytes() / 64) - 1)), 64);
        hmb_port.post(req);
      end
      rate = 100.0 * real'(host.completed - start_done) / real'(cycle - start_cycle);
      $display("measure: random 4 KiB reads on 64 sqs with one 64-byte buffer read each, 2,000-cycle back end: %0.2f commands per 100 cycles (target at least 1)",
               rate);
      tb_check(rate >= 1.0, $sformatf("random reads with buffer reads at %0.2f commands per 100 cycles",
                                      rate));
      foreach (inflight[k]) host.wait_done(inflight[k]);
      hmb_finish();
    endtask
  endclass

  // read latency that the block adds beyond the host's, with the host
  // master otherwise idle, then the rate of 512-byte reads and of writes
  class test_hmb_latency_rate extends hmb_test;

    longint unsigned ar_cycle[int];
    int host_latency[$];

    task watch_reads();
      forever begin
        @(posedge clk);
        if (m_host_arvalid && m_host_arready) ar_cycle[int'(m_host_arid)] = cycle;
        if (m_host_rvalid && m_host_rready && ar_cycle.exists(int'(m_host_rid))) begin
          host_latency.push_back(int'(cycle - ar_cycle[int'(m_host_rid)]));
          ar_cycle.delete(int'(m_host_rid));
        end
      end
    endtask

    task rate(bit write, int count);
      hal_tb_hmb_req reqs[$];
      longint unsigned first;
      real bytes_per_cycle;
      for (int i = 0; i < count; i++)
        reqs.push_back(hmb_port.issue(write, u64'(HMB_WINDOW_BYTES) * (i % int'(model.hmb.buffer_bytes() / HMB_WINDOW_BYTES)),
                                      HMB_WINDOW_BYTES));
      wait_req(reqs[0]);
      first = reqs[0].accept_cycle;
      foreach (reqs[i]) wait_req(reqs[i]);
      bytes_per_cycle = real'(count * HMB_WINDOW_BYTES) / real'(reqs[$].done_cycle - first);
      $display("measure: %0d 512-byte buffer %s alone, host latency %0d to %0d cycles: %0.1f bytes per cycle",
               count, write ? "writes" : "reads", write ? mem.wr_latency_min : mem.rd_latency_min,
               write ? mem.wr_latency_max : mem.rd_latency_max, bytes_per_cycle);
      tb_check(reqs[$].done, "rate run did not finish");
    endtask

    virtual task run();
      int worst = 0;
      int total = 0;
      hmb_start();
      list = mixed_list(8, 8);
      enable_buffer(list);
      mem.rd_latency_min = 100;
      mem.rd_latency_max = 100;
      fork
        watch_reads();
      join_none
      for (int i = 0; i < 40; i++) begin
        hal_tb_hmb_req req;
        int added;
        host_latency.delete();
        req = hmb_port.issue(0, 64 * u64'($urandom_range(int'(model.hmb.buffer_bytes() / 64) - 1)), 64);
        wait_req(req);
        repeat (20) @(posedge clk);
        if (host_latency.size() != 1) begin
          tb_error($sformatf("%s made %0d host reads", req.describe(), host_latency.size()));
          continue;
        end
        added = int'(req.first_beat_cycle - req.accept_cycle) - host_latency[0];
        total += added;
        if (added > worst) worst = added;
      end
      $display("measure: buffer read latency added by the block with the DMA idle: worst %0d, mean %0.1f cycles (limit 24)",
               worst, real'(total) / 40.0);
      tb_check(worst <= 24, $sformatf("the block adds %0d cycles to a buffer read", worst));
      rate(0, 400);
      rate(1, 400);
      hmb_finish();
    endtask
  endclass

  // buffer traffic with i/o, admin commands, power changes and resets of
  // function 0 on a fixed seed
  class test_random_hmb extends hmb_test;

    int resets;
    int flrs;
    int disables;
    int bme_toggles;
    int power_changes;
    int gets;

    task knobs();
      mem.rd_latency_min = $urandom_range(100, 10);
      mem.rd_latency_max = mem.rd_latency_min + $urandom_range(600);
      mem.wr_latency_min = $urandom_range(100, 10);
      mem.wr_latency_max = mem.wr_latency_min + $urandom_range(600);
      mem.ar_ready_pct = $urandom_range(100, 60);
      mem.aw_ready_pct = $urandom_range(100, 60);
      mem.w_ready_pct = $urandom_range(100, 60);
      hmb_port.req_gap_pct = $urandom_range(40);
      hmb_port.wdata_gap_pct = $urandom_range(40);
      hmb_port.rdata_ready_pct = $urandom_range(100, 50);
      hmb_port.wrsp_ready_pct = $urandom_range(100, 50);
      be.latency_min = $urandom_range(200, 5);
      be.latency_max = be.latency_min + $urandom_range(2000);
      fw.hmb_release_delay = $urandom_range(2000, 1);
    endtask

    task admin_mix(int count);
      for (int i = 0; i < count; i++) begin
        repeat ($urandom_range(800, 100)) @(posedge clk);
        host.hmb_get(0, $urandom_range(3), 64 * $urandom_range(63));
        gets++;
      end
    endtask

    // one disturbance of function 0 while the back end keeps its traffic up
    task disturb(output bit reset);
      int action = $urandom_range(5);
      reset = 0;
      case (action)
        0: begin
          resets++;
          host.disable_fn(0);
          reset = 1;
        end
        1: begin
          flrs++;
          host.flr(0);
          reset = 1;
        end
        2: begin
          bme_toggles++;
          model.hmb.host_error_ok = 1;
          hmb_port.widen(hmb_bit(HMB_HOST_ERROR));
          host.bme_o[0] = 1'b0;
          repeat ($urandom_range(2000, 100)) @(posedge clk);
          host.bme_o[0] = 1'b1;
        end
        3: begin
          int ps = $urandom_range(model.npss);
          power_changes++;
          host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(ps));
        end
        default: begin
          disables++;
          disable_buffer();
        end
      endcase
    endtask

    virtual task run();
      hmb_start();
      power_states(3, 32'b1000);
      list = mixed_list(12, 6);
      for (int round = 0; round < 8; round++) begin
        bit reset;
        bit stop = 0;
        knobs();
        if (!model.hmb.ehm) begin
          bit mr = $urandom_range(1);
          enable_buffer(list, mr, 0, mr && model.hmb.record_valid);
        end
        fork
          begin
            while (!stop) begin
              traffic(1, 50, 10, 24);
              if (!model.hmb.ehm) repeat (20) @(posedge clk);
            end
          end
          begin
            fork
              host.traffic(0, 1, 2, $urandom_range(60, 20), 8);
              admin_mix(3);
            join
            disturb(reset);
            if (reset) fn0_up(0);
            stop = 1;
          end
        join
        hmb_port.wait_quiet();
        model.hmb.host_error_ok = 0;
        if (model.hmb.ehm) hmb_port.check_placement();
      end
      $display("measure: random buffer: %0d resets, %0d FLRs, %0d disables, %0d bus master toggles, %0d power changes, %0d gets, %0d enables, %0d returned",
               resets, flrs, disables, bme_toggles, power_changes, gets, model.hmb.enables,
               model.hmb.returns);
      hmb_finish();
    endtask
  endclass

  // write data offered ahead of its request, under random back-pressure and
  // request gaps, with disables and resets of function 0 among the rounds
  class test_hmb_wdata_early extends hmb_test;

    int disturbances[4];

    task knobs();
      mem.rd_latency_min = $urandom_range(100, 10);
      mem.rd_latency_max = mem.rd_latency_min + $urandom_range(400);
      mem.wr_latency_min = $urandom_range(100, 10);
      mem.wr_latency_max = mem.wr_latency_min + $urandom_range(400);
      mem.aw_ready_pct = $urandom_range(100, 60);
      mem.w_ready_pct = $urandom_range(100, 60);
      hmb_port.req_gap_pct = $urandom_range(80);
      hmb_port.wdata_gap_pct = $urandom_range(30);
      hmb_port.rdata_ready_pct = $urandom_range(100, 50);
      hmb_port.wrsp_ready_pct = $urandom_range(100, 50);
      fw.hmb_release_delay = $urandom_range(1000, 1);
    endtask

    task disturb();
      int action = $urandom_range(3);
      disturbances[action]++;
      case (action)
        1: disable_buffer();
        2: begin
          host.disable_fn(0);
          fn0_up(0);
        end
        3: begin
          host.flr(0);
          fn0_up(0);
        end
        default: ;
      endcase
    endtask

    virtual task run();
      hal_tb_hmb_req req;
      hmb_start();
      list = mixed_list(8, 4);
      hmb_port.wdata_early = 1;
      for (int i = 0; i < 20; i++) hmb_port.post(hmb_port.random_req(65536, 80));
      hmb_port.wait_quiet();

      for (int round = 0; round < 6; round++) begin
        bit stop = 0;
        knobs();
        if (!model.hmb.ehm) begin
          bit mr = $urandom_range(1);
          enable_buffer(list, mr, 0, mr && model.hmb.record_valid);
        end
        fork
          while (!stop) begin
            traffic(1, 70, 10, 24);
            if (!model.hmb.ehm) repeat (10) @(posedge clk);
          end
          begin
            repeat ($urandom_range(6000, 1500)) @(posedge clk);
            disturb();
            stop = 1;
          end
        join
        hmb_port.wait_quiet();
        if (model.hmb.ehm) hmb_port.check_placement();
      end

      // a write that waits on the port through rst_ni offers its data again
      // after it
      hmb_port.req_gap_pct = 0;
      hmb_port.wdata_gap_pct = 0;
      @(posedge clk);
      rst_n <= 1'b0;
      model.hmb.power_on();
      repeat (4) @(posedge clk);
      req = hmb_port.issue(1, 64, 300);
      repeat (6) @(posedge clk);
      rst_n <= 1'b1;
      wait_req(req, 2000);
      expect_req(req, HMB_DISABLED);
      host.forget_function(0);
      host.fns[0].msix_addr.delete();
      boot();
      fw.hmb_limits(1, 1, 32);
      $display("measure: write data ahead of requests: %0d quiet rounds, %0d disables, %0d controller resets, %0d FLRs",
               disturbances[0], disturbances[1], disturbances[2], disturbances[3]);
      $display("measure: write beats on the port before their request was taken: %0d cycles, %0d beats taken so",
               hmb_port.early_offer_cycles, hmb_port.early_beats_taken);
      tb_check(hmb_port.early_offer_cycles > 0, "no write beat was offered ahead of its request");
      hmb_finish();
    endtask
  endclass

  function automatic hal_test select_hmb_system_test(string name);
    case (name)
      "perf_rand_read_hmb": begin
        test_perf_rand_read_hmb test = new();
        return test;
      end
      "hmb_latency_rate": begin
        test_hmb_latency_rate test = new();
        return test;
      end
      "random_hmb": begin
        test_random_hmb test = new();
        return test;
      end
      "hmb_wdata_early": begin
        test_hmb_wdata_early test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
