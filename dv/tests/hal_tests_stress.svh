  // queue order and isolation under disturbed traffic

  virtual class stress_test extends bme_clear_test;

    bit stream_stop;
    bit stream_running;
    int stream_sqs[$];
    hal_tb_cmd sent[NUM_FN][$];
    hal_tb_cmd extra[$];
    int flush_number;

    // keeps depth commands of fn in flight over stream_sqs, two thirds of
    // them flushes so that the cqs see a dense run of entries
    task stream(int fn, int depth);
      hal_tb_cmd inflight[$];
      int next = 0;
      stream_running = 1;
      while (!stream_stop) begin
        hal_tb_cmd cmd;
        int sqid = stream_sqs[next % stream_sqs.size()];
        for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        if (inflight.size() >= depth || host.fns[fn].sqs[sqid].free_slots() == 0) begin
          @(posedge clk);
          continue;
        end
        if (next % 3 != 0) cmd = numbered_flush(fn, sqid, 24'h80_0000 + flush_number++);
        else cmd = host.random_cmd(fn, sqid);
        if (!host.bme_o[fn] && cmd.dir != DIR_NONE && cmd.exp_status == STATUS_SUCCESS) begin
          cmd.exp_status_alt = status_generic(SC_DATA_TRANSFER_ERROR);
          cmd.exp_alt_valid = 1;
        end
        next++;
        host.submit(cmd);
        inflight.push_back(cmd);
        sent[fn].push_back(cmd);
      end
      foreach (inflight[k]) host.wait_done(inflight[k]);
      stream_running = 0;
    endtask

    task start_stream(int fn, int depth);
      stream_stop = 0;
      fork
        stream(fn, depth);
      join_none
      #0;
    endtask

    task stop_stream();
      stream_stop = 1;
      while (stream_running) @(posedge clk);
    endtask

    // every cq of fn holds one entry per completed command that named it,
    // and the streamed flushes in the order the back end completed them
    task check_cq_counts(int fn);
      hal_tb_cmd cmds[$] = sent[fn];
      foreach (host.fns[fn].cqs[q]) begin
        longint unsigned expected = 0;
        hal_tb_cmd on_cq[$];
        if (q == 0) continue;
        foreach (cmds[i]) if (cmds[i].done && cmds[i].cqid == q) on_cq.push_back(cmds[i]);
        foreach (extra[i]) if (extra[i].fn == fn && extra[i].done && extra[i].cqid == q)
          on_cq.push_back(extra[i]);
        tb_check(host.fns[fn].cqs[q].entries_posted == on_cq.size(),
                 $sformatf("fn %0d cq %0d: %0d entries written for %0d completed commands", fn, q,
                           host.fns[fn].cqs[q].entries_posted, on_cq.size()));
        on_cq = on_cq.find(x) with (x.sqe.cdw0.opc == OPC_IO_FLUSH && x.sqe.cdw13[31:24] == 8'hF1);
        check_flush_order(on_cq, $sformatf("fn %0d cq %0d", fn, q));
      end
    endtask

    // numbered flushes of one cq, as the host read them, against the order
    // of their back-end completions; each adjacent pair out of order counts
    task check_flush_order(hal_tb_cmd cmds[$], string what);
      int position[int];
      int swapped = 0;
      foreach (be.cpl_order[i]) if (be.cpl_order[i][31:24] == 8'hF1) position[be.cpl_order[i][23:0]] = i;
      cmds = cmds.find(x) with (position.exists(x.sqe.cdw13[23:0]));
      cmds.sort(x) with (x.done_order);
      for (int i = 1; i < cmds.size(); i++) begin
        int earlier = position[cmds[i-1].sqe.cdw13[23:0]];
        int later = position[cmds[i].sqe.cdw13[23:0]];
        if (later > earlier) continue;
        swapped++;
        if (swapped <= 5)
          tb_error($sformatf("%s: %s (back-end completion %0d) read at cycle %0d after %s (back-end completion %0d)",
                             what, cmds[i].describe(), later, cmds[i].done_cycle,
                             cmds[i-1].describe(), earlier));
      end
      tb_check(swapped == 0, $sformatf("%s: %0d of %0d flushes posted ahead of one the back end completed earlier",
                                       what, swapped, cmds.size()));
    endtask

  endclass

  // bus master enable of function 0 cleared for 1 to 20 cycles while its cqs
  // take a stream of completions
  class test_bme_short_clear_cq_order extends stress_test;

    // port monitor state: the bit as sampled at each edge, the first edge of
    // each clear, the edge at which the pending address request appeared, and
    // the requests raised in the current clear by channel
    bit bme_seen;
    longint unsigned clear_edge;
    longint unsigned aw_raised;
    longint unsigned ar_raised;
    longint unsigned last_cq_aw;
    int cq_writes;
    int clears;
    int clears_near_write;
    int late_requests;
    int raised_in_clear[2];
    int most_in_clear;
    longint unsigned worst_lag;

    function bit cq_address(u64 address);
      foreach (host.fns[0].cqs[q])
        if (q != 0 && address >= host.fns[0].cqs[q].base &&
            address < host.fns[0].cqs[q].base + 16 * host.fns[0].cqs[q].entries)
          return 1;
      return 0;
    endfunction

    // a request on the bus when the bit falls finishes its handshake, and
    // the address queues may raise two more reads and two more writes
    function void check_request(string channel, u64 address, longint unsigned raised);
      int queued;
      if (raised <= clear_edge) return;
      late_requests++;
      raised_in_clear[channel == "AW"]++;
      queued = raised_in_clear[channel == "AW"];
      if (queued > most_in_clear) most_in_clear = queued;
      if (raised - clear_edge > worst_lag) worst_lag = raised - clear_edge;
      if (queued > 2)
        tb_error($sformatf("%s %h of fn 0 (%s) raised at cycle %0d is request %0d of its channel with bus master enable clear since cycle %0d",
                           channel, address, cq_address(address) ? "cq entry" : "data or message",
                           raised, queued, clear_edge));
    endfunction

    task watch_bme();
      bit aw_waiting = 0;
      bit ar_waiting = 0;
      bme_seen = 1;
      forever begin
        @(posedge clk);
        if (!rst_n) continue;
        if (bme_seen && !pcie_bme[0]) begin
          clear_edge = cycle;
          raised_in_clear = '{0, 0};
        end
        bme_seen = pcie_bme[0];
        if (m_host_awvalid && !aw_waiting) aw_raised = cycle;
        if (m_host_arvalid && !ar_waiting) ar_raised = cycle;
        aw_waiting = m_host_awvalid && !m_host_awready;
        ar_waiting = m_host_arvalid && !m_host_arready;
        if (m_host_awvalid && m_host_awready && m_host_awuser == 0) begin
          if (cq_address(m_host_awaddr)) begin
            cq_writes++;
            last_cq_aw = cycle;
          end
          if (!pcie_bme[0]) check_request("AW", m_host_awaddr, aw_raised);
        end
        if (m_host_arvalid && m_host_arready && m_host_aruser == 0 && !pcie_bme[0])
          check_request("AR", m_host_araddr, ar_raised);
      end
    endtask

    // the bit is driven between edges, so the design sees it low at exactly
    // cycles edges
    task clear_for(int cycles);
      @(negedge clk);
      if (cycle <= last_cq_aw + 4) clears_near_write++;
      allow_transfer_error(0);
      tb_note($sformatf("bus master enable of fn 0 clear for %0d cycles", cycles));
      host.bme_o[0] = 1'b0;
      repeat (cycles) @(negedge clk);
      host.bme_o[0] = 1'b1;
      clears++;
    endtask

    // points 0 to 3 follow a cq entry's address by that many cycles, the
    // others fall at random
    task clear_at(int point, int cycles);
      if (point < 4) begin
        int seen = cq_writes;
        for (int i = 0; i < 4000 && cq_writes == seen; i++) @(posedge clk);
        repeat (point) @(posedge clk);
      end else repeat ($urandom_range(400, 20)) @(posedge clk);
      clear_for(cycles);
      repeat ($urandom_range(300, 40)) @(posedge clk);
    endtask

    task sweep();
      int lengths[5] = '{1, 2, 3, 5, 20};
      foreach (lengths[l]) for (int point = 0; point < 8; point++) clear_at(point, lengths[l]);
    endtask

    task phase(int sqs[$], int aw_ready_pct, int write_latency);
      mem.aw_ready_pct = aw_ready_pct;
      mem.wr_latency_min = write_latency / 4;
      mem.wr_latency_max = write_latency;
      stream_sqs = sqs;
      start_stream(0, 28);
      sweep();
      stop_stream();
    endtask

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 6, 2, 32, 32);
      bring_up(1, 4, 2);
      irq_exact[0] = 0;
      host.random_big_pct = 0;
      be.latency_min = 10;
      be.latency_max = 150;
      fork
        watch_bme();
      join_none
      start_load(1, 4, 8, 0);

      // sqs 1, 3 and 5 complete on cq 1, then sqs 1 to 6 on cqs 1 and 2;
      // a slow write address channel keeps entries waiting inside the block
      phase('{1, 3, 5}, 50, 400);
      phase('{1, 2, 3, 4, 5, 6}, 100, 40);
      phase('{1, 2, 3, 4, 5, 6}, 30, 200);
      stop_loading(1);
      host.wait_idle();
      repeat (500) @(posedge clk);
      check_cq_counts(0);
      $display("measure: %0d clears of 1 to 20 cycles, %0d within 4 cycles of a cq entry's address, %0d cq entries of fn 0",
               clears, clears_near_write, cq_writes);
      $display("measure: %0d requests of fn 0 raised after the first edge of a clear, at most %0d on one channel in one clear, the latest %0d cycles after it",
               late_requests, most_in_clear, worst_lag);
      tb_check(clears == 120, $sformatf("%0d clears, expected 120", clears));
    endtask

  endclass

  // bad doorbells of every kind that can be told apart from the traffic,
  // written between the doorbells of four running functions
  class test_doorbell_bad_mixed extends stress_test;

    hal_event_t expected[$];
    int dropped_silently;
    int no_ops;

    task bad_write(int fn, int index, logic [15:0] value, hal_db_reason_e reason);
      hal_event_t evt = '0;
      evt.kind = EVT_BAD_DOORBELL;
      evt.fn = fn;
      evt.reason = reason;
      evt.arg0 = index;
      evt.arg1 = value;
      expected.push_back(evt);
      host.reg_write(fn, 'h1000 + 4 * index, value);
    endtask

    // a head more than half a queue past the last head doorbell is beyond
    // the tail while at most eight commands of the function are in flight
    task one_bad_write(int fn);
      int sq = 1 + $urandom_range(3);
      int cq = 1 + $urandom_range(1);
      case ($urandom_range(6))
        0: bad_write(fn, 2 * (5 + $urandom_range(10)), $urandom_range(63), DB_NO_QUEUE);
        1: bad_write(fn, 2 * (3 + $urandom_range(12)) + 1, $urandom_range(63), DB_NO_QUEUE);
        2: bad_write(fn, 2 * sq, $urandom_range(16'hFFFF, 64), DB_TAIL_RANGE);
        3: bad_write(fn, 2 * cq + 1, $urandom_range(16'hFFFF, 64), DB_HEAD_RANGE);
        4: bad_write(fn, 2 * cq + 1, (host.fns[fn].cqs[cq].head + 40) % 64, DB_HEAD_BEYOND_TAIL);
        5: begin
          host.reg_write(4, 'h1000 + 8 * (1 + $urandom_range(1)), $urandom_range(63));
          host.reg_write(4, 'h1004 + 8 * (1 + $urandom_range(1)), $urandom_range(63));
          dropped_silently += 2;
        end
        default: begin
          host.ring_sq(fn, 4);
          no_ops++;
        end
      endcase
    endtask

    task vandal(int count);
      for (int i = 0; i < count; i++) begin
        repeat ($urandom_range(150, 20)) @(posedge clk);
        one_bad_write($urandom_range(3));
      end
    endtask

    function bit same_event(hal_event_t a, hal_event_t b);
      return a.kind == b.kind && a.fn == b.fn && a.reason == b.reason && a.arg0 == b.arg0 &&
          a.arg1 == b.arg1;
    endfunction

    // the events in the order the writes were posted
    task check_events();
      hal_event_t seen[$];
      foreach (fw.events[i]) if (fw.events[i].evt.kind == EVT_BAD_DOORBELL) seen.push_back(fw.events[i].evt);
      tb_check(seen.size() == expected.size(), $sformatf("%0d bad doorbell events for %0d bad writes",
                                                         seen.size(), expected.size()));
      for (int i = 0; i < seen.size() && i < expected.size(); i++)
        if (!same_event(seen[i], expected[i])) begin
          tb_error($sformatf("bad doorbell event %0d: fn %0d reason %0d arg0 %0d arg1 %h, expected fn %0d reason %0d arg0 %0d arg1 %h",
                             i, seen[i].fn, seen[i].reason, seen[i].arg0, seen[i].arg1,
                             expected[i].fn, expected[i].reason, expected[i].arg0, expected[i].arg1));
          break;
        end
    endtask

    virtual task run();
      boot();
      for (int f = 0; f < 5; f++) setup_function(f, 8 * f, 4, 4 * f, 2, 5 * f, 3);
      for (int f = 0; f < 4; f++) bring_up(f, 4, 2);
      fw.allowed_event[EVT_BAD_DOORBELL] = 1;
      host.random_error_pct = 5;

      // sq 4 of each function stays idle, so its tail can be written again
      for (int f = 0; f < 4; f++) start_load(f, 3, 8, 0);
      vandal(300);
      for (int f = 0; f < 4; f++) stop_loading(f);
      host.wait_idle();
      repeat (2000) @(posedge clk);
      check_events();
      $display("measure: %0d bad doorbells with events, %0d to a disabled function, %0d rewrites of an idle tail, %0d completions",
               expected.size(), dropped_silently, no_ops, host.completed);

      // the queues still work
      for (int f = 0; f < 4; f++)
        for (int q = 1; q <= 4; q++) write_read(f, q, u64'(f) * 65536 + 60000 + 16 * q, 7);
    endtask

  endclass

  // a cq that the host stops freeing while commands keep arriving for it;
  // the other cq of the function and two other functions keep running
  class test_cq_full_stopped_host extends stress_test;

    int flood_number;
    hal_tb_cmd flood[$];
    bit flood_stop;
    bit flood_running;

    // sqs 1 and 3 are kept full of numbered flushes and 4 KiB reads and writes
    task flood_cq1();
      flood_running = 1;
      while (!flood_stop) begin
        for (int q = 1; q <= 3; q += 2)
          if (host.fns[0].sqs[q].free_slots() > 0) begin
            hal_tb_cmd cmd;
            case (flood_number % 3)
              0: cmd = numbered_flush(0, q, flood_number);
              1: cmd = host.io_cmd(0, q, OPC_IO_WRITE, 200000 + 8 * (flood_number % 4096), 7);
              default: cmd = host.io_cmd(0, q, OPC_IO_READ, 300000 + 8 * (flood_number % 4096), 7);
            endcase
            flood_number++;
            host.submit(cmd);
            flood.push_back(cmd);
          end
        repeat (8) @(posedge clk);
      end
      flood_running = 0;
    endtask

    task create_queues();
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0001_0003));
      host.create_cq(0, 1, 8);
      host.create_cq(0, 2, 64);
      for (int q = 1; q <= 4; q++) host.create_sq(0, q, 32, 2 - q % 2);
    endtask

    virtual task run();
      hal_tb_cq cq;
      longint unsigned at_hold[3];
      longint unsigned others[3];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      for (int f = 1; f < 3; f++) setup_function(f, 8 * f, 4, 4 * f, 2, 5 * f, 3);
      create_queues();
      for (int f = 1; f < 3; f++) bring_up(f, 4, 2);
      irq_exact[0] = 0;
      // Transfers of up to 128 KiB fill the shared data path, so that each
      // function's completion count would follow its own draw of large
      // commands rather than the parked cq.
      host.random_big_pct = 0;
      cq = host.fns[0].cqs[1];
      for (int f = 1; f < 3; f++) start_load(f, 4, 12, 0);
      stream_sqs = '{2, 4};
      start_stream(0, 12);

      // the host reads cq 1 but writes no head doorbell for 40,000 cycles
      cq.hold_doorbell = 1;
      at_hold[0] = host.fns[0].cqs[2].entries_posted;
      for (int f = 1; f < 3; f++) at_hold[f] = posted(f);
      flood_stop = 0;
      fork
        flood_cq1();
      join_none
      #0;
      repeat (40000) @(posedge clk);
      tb_check(cq.entries_posted == 7, $sformatf("cq of 8 got %0d entries without a head doorbell",
                                                 cq.entries_posted));
      others[0] = host.fns[0].cqs[2].entries_posted - at_hold[0];
      for (int f = 1; f < 3; f++) others[f] = posted(f) - at_hold[f];
      $display("measure: with cq 1 full for 40,000 cycles, %0d commands sent to it, %0d completed on cq 2, %0d on fn 1, %0d on fn 2",
               flood.size(), others[0], others[1], others[2]);
      foreach (others[i])
        tb_check(others[i] >= 100, $sformatf("%0d commands completed on the %s while cq 1 was full",
                                            others[i], i == 0 ? "other cq of fn 0" :
                                            $sformatf("fn %0d", i)));

      // the host frees cq 1: every parked entry is posted in completion order
      flood_stop = 1;
      while (flood_running) @(posedge clk);
      cq.hold_doorbell = 0;
      host.ring_cq(cq);
      foreach (flood[i]) host.wait_done(flood[i], 100000);
      stop_stream();
      for (int f = 1; f < 3; f++) stop_loading(f);
      extra = flood;
      check_cq_counts(0);
    endtask

  endclass

  // an FLR of one function while seven others run with write responses slow
  // enough to hold every write ID of the host port
  class test_flr_slow_writes extends stress_test;

    int victim = 5;

    longint unsigned at_start[NUM_FN];
    longint unsigned during[NUM_FN];

    task reset_victim();
      longint unsigned started;
      stop_loading(victim);
      foreach (at_start[f]) at_start[f] = posted(f);
      started = cycle;
      host.flr(victim);
      forget_dropped(victim);
      foreach (during[f]) during[f] = posted(f) - at_start[f];
      $display("measure: FLR of fn %0d took %0d cycles with %0d writes outstanding at most",
               victim, cycle - started, mem.max_writes_outstanding);
      for (int f = 0; f < 8; f++)
        if (f != victim)
          tb_check(during[f] > 0, $sformatf("fn %0d posted no entry during the FLR of fn %0d", f,
                                            victim));
      tb_check(fw.count_events(EVT_FLR, victim) == 1, "FLR event");
      tb_check(be.abort_count[victim] == 1, $sformatf("%0d back-end aborts for fn %0d",
                                                      be.abort_count[victim], victim));
    endtask

    virtual task run();
      boot();
      for (int f = 0; f < 8; f++) setup_function(f, 8 * f, 4, 4 * f, 2, 5 * f, 3);
      for (int f = 0; f < 8; f++) bring_up(f, 4, 2);
      mem.wr_latency_min = 800;
      mem.wr_latency_max = 2500;
      for (int f = 0; f < 8; f++) start_load(f, 4, 12, 0);
      repeat (8000) @(posedge clk);
      reset_victim();

      // the function runs again beside the others
      bring_up(victim, 4, 2);
      start_load(victim, 4, 12, 0);
      repeat (8000) @(posedge clk);
      stop_all_loads();
      $display("measure: %0d writes outstanding at most on the host port, %0d IDs",
               mem.max_writes_outstanding, WRITE_IDS);
    endtask

  endclass

  function automatic hal_test select_stress_test(string name);
    case (name)
      "bme_short_clear_cq_order": begin
        test_bme_short_clear_cq_order test = new();
        return test;
      end
      "doorbell_bad_mixed": begin
        test_doorbell_bad_mixed test = new();
        return test;
      end
      "cq_full_stopped_host": begin
        test_cq_full_stopped_host test = new();
        return test;
      end
      "flr_slow_writes": begin
        test_flr_slow_writes test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
