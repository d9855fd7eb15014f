  // counterexamples of the protocol models, at the top level

  // a flush that carries a number in cdw13 for the back end to report
  function automatic hal_tb_cmd numbered_flush(int fn, int sqid, int number);
    hal_tb_cmd cmd = host.io_cmd(fn, sqid, OPC_IO_FLUSH, 0, 0);
    cmd.sqe.cdw13 = 32'hF100_0000 | number;
    return cmd;
  endfunction

  // entries of one cq in the order the back end completed their commands
  task automatic check_post_order(hal_tb_cmd cmds[$], string what);
    int position[int];
    int last = -1;
    foreach (be.cpl_order[i]) if (be.cpl_order[i][31:24] == 8'hF1) position[be.cpl_order[i][23:0]] = i;
    cmds.sort(x) with (x.done_order);
    foreach (cmds[i]) begin
      int number = cmds[i].sqe.cdw13[23:0];
      if (position.exists(number)) begin
        tb_check(position[number] > last, $sformatf("%s: %s posted out of completion order", what,
                                                    cmds[i].describe()));
        last = position[number];
      end
    end
  endtask

  class test_cq_irq_after_write_ack extends hal_test;

    virtual task run();
      start_fn0();
      mem.wr_latency_min = 1;
      mem.wr_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 22;
      for (int round = 0; round < 40; round++) begin
        hal_tb_cmd a = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        hal_tb_cmd b = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(a, 0);
        host.submit(b, 0);
        host.ring_sq(0, 1);
        host.wait_done(a);
        host.wait_done(b);
      end
    endtask

  endclass

  class test_sq_head_waits_for_landing extends hal_test;

    virtual task run();
      hal_tb_sq sq;
      start_fn0();
      be.latency_min = 1;
      be.latency_max = 2;
      sq = host.fns[0].sqs[1];
      for (int round = 0; round < 20; round++) begin
        hal_tb_cmd a = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        hal_tb_cmd b = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(a);
        repeat (2) @(posedge clk);
        mem.slow_read_lines[(sq.base + u64'(64 * sq.tail)) >> 6] = 2000;
        host.submit(b);
        host.wait_done(a);
        host.wait_done(b);
        tb_check(a.cqe.sqhd != b.cqe.sqhd || a.cqe.sqhd == sq.tail,
                 $sformatf("round %0d: both entries report sq head %0d", round, a.cqe.sqhd));
        mem.slow_read_lines.delete();
      end
    endtask

  endclass

  class test_cq_park_order extends hal_test;

    virtual task run();
      hal_tb_cq cq;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0003));
      host.create_cq(0, 1, 4);
      for (int q = 1; q <= 4; q++) host.create_sq(0, q, 32, 1);
      cq = host.fns[0].cqs[1];
      be.latency_min = 10;
      be.latency_max = 30;
      for (int round = 0; round < 40; round++) begin
        hal_tb_cmd cmds[$];
        cq.hold_doorbell = 1;
        for (int i = 0; i < 6; i++) begin
          hal_tb_cmd cmd = numbered_flush(0, 1 + i % 4, 100 * round + i);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        repeat ($urandom_range(60, 5)) @(posedge clk);
        host.ring_cq(cq);
        repeat ($urandom_range(10)) @(posedge clk);
        cq.hold_doorbell = 0;
        foreach (cmds[i]) host.wait_done(cmds[i], 20000);
        check_post_order(cmds, $sformatf("round %0d", round));
      end
    endtask

  endclass

  class test_cq_drain_finds_full extends hal_test;

    virtual task run();
      hal_tb_cq cq;
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0001));
      host.create_cq(0, 1, 2);
      host.create_sq(0, 1, 16, 1);
      host.create_sq(0, 2, 16, 1);
      cq = host.fns[0].cqs[1];
      for (int round = 0; round < 10; round++) begin
        cmds.delete();
        cq.hold_doorbell = 1;
        for (int i = 0; i < 3; i++) begin
          hal_tb_cmd cmd = numbered_flush(0, 1 + i % 2, 10 * round + i);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        repeat (1500) @(posedge clk);
        tb_check(cq.unrung == 1, $sformatf("round %0d: %0d entries in a cq of 2", round, cq.unrung));
        for (int step = 2; step <= 3; step++) begin
          host.ring_cq(cq);
          repeat (1500) @(posedge clk);
          tb_check(cq.unrung == 1, $sformatf("round %0d: %0d entries after one was freed", round,
                                             cq.unrung));
        end
        cq.hold_doorbell = 0;
        host.ring_cq(cq);
        foreach (cmds[i]) host.wait_done(cmds[i]);
        check_post_order(cmds, $sformatf("round %0d", round));
      end
    endtask

  endclass

  class test_sq_tail_laps_prefetch extends hal_test;

    virtual task run();
      hal_tb_sq sq;
      hal_tb_cmd cmd;
      int old_tail;
      int prior;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      fw.allowed_event[EVT_BAD_DOORBELL] = 1;
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0000));
      host.create_cq(0, 1, 16);
      host.create_sq(0, 1, 4, 1);
      sq = host.fns[0].sqs[1];
      for (int round = 0; round < 6; round++) begin
        prior = fw.count_events(EVT_BAD_DOORBELL);
        mem.slow_read_lines[(sq.base + u64'(64 * sq.tail)) >> 6] = 1500;
        cmd = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(cmd);
        old_tail = sq.tail;
        repeat (100) @(posedge clk);
        host.reg_write(0, 'h1008, (old_tail + 3) % 4);
        expect_doorbell_event(prior, DB_TAIL_LAPS, 2, (old_tail + 3) % 4);
        host.wait_done(cmd);
        mem.slow_read_lines.delete();
      end
    endtask

  endclass

  // random traffic on every function with controller resets, FLRs, bus
  // master enable, mask and power changes in mid traffic, checked against the
  // reference model: completions, messages per vector and power states

  virtual class random_system extends hal_test;
    int nsq[NUM_FN];
    bit stop[NUM_FN];
    bit in_submit[NUM_FN];
    int submitted[NUM_FN];
    bit tracked[NUM_FN];
    longint unsigned seen_entries[int];
    longint unsigned seen_messages[int];
    int resets;
    int flrs;
    int bme_toggles;
    int mask_toggles;
    int pba_checks;
    longint unsigned monitor_start;

    task setup_all();
      boot();
      power_states(3, 0);
      setup_function(0, 0, 8, 0, 4, 0, 5, 16, 256, 2, 16);
      for (int f = 1; f < NUM_FN; f++)
        setup_function(f, 8 + 4 * (f - 1), 4, 4 + 2 * (f - 1), 2, 5 + 3 * (f - 1), 3, 16, 256, 2, 16);
      mem.ar_ready_pct = $urandom_range(100, 60);
      mem.aw_ready_pct = $urandom_range(100, 60);
      mem.w_ready_pct = $urandom_range(100, 60);
      mem.r_gap_pct = $urandom_range(30);
      mem.b_gap_pct = $urandom_range(30);
      mem.rd_latency_min = $urandom_range(100, 10);
      mem.rd_latency_max = mem.rd_latency_min + $urandom_range(400);
      be.cmd_ready_pct = $urandom_range(100, 50);
      be.wr_ready_pct = $urandom_range(100, 50);
      be.rd_gap_pct = $urandom_range(40);
      be.cpl_gap_pct = $urandom_range(40);
      be.latency_min = $urandom_range(200, 5);
      be.latency_max = be.latency_min + $urandom_range(3000);
      host.bar.valid_delay_pct = $urandom_range(30);
      fw.bus.valid_delay_pct = $urandom_range(30);
      host.bar.ready_pct = $urandom_range(100, 60);
      fw.bus.ready_pct = $urandom_range(100, 60);
      host.random_error_pct = 3;
      host.random_sgl_pct = 15;
      host.random_list_pct = 25;
      fdp_setup();
      host.random_placed_pct = 30;
      // protection information among the traffic, on the random_pi runs
      if ($test$plusargs("pi_mix")) begin
        host.random_pi_pct = 25;
        for (int t = 0; t < 4; t++) begin
          fw.namespace((t == 0) ? 10 : 2 * t, 64'h10_0000, LBADS_512, 1, 1, t);
          fw.namespace((t == 0) ? 11 : 2 * t + 1, 64'h4_0000, LBADS_4K, 1, 1, t);
        end
        for (int f = 0; f < NUM_FN; f++) fw.attach(f, 16'h0CFF);
      end
      host.random_status_pct = 3;
      host.random_update_pct = 3;
      be.ruh_gap_pct = $urandom_range(30);
      be.ruh_report_period = $urandom_range(1) ? 0 : $urandom_range(3000, 300);
    endtask

    // placement with random rows, then commits and configuration writes at
    // random times, some of them rejected
    bit churn_stop;
    int commits;

    function logic [31:0] random_config();
      int nrg = $urandom_range(FDP_GROUPS, 1);
      int rgif = $urandom_range(13, (nrg > 2) ? 2 : nrg - 1);
      return (rgif << 16) | (nrg << 8) | 1;
    endfunction

    task fdp_setup();
      for (int ns = 0; ns < NUM_NS; ns++) fw.fdp_commit(ns, $urandom_range(FDP_NS_HANDLES, 1), $urandom());
      fw.fdp_reg_write(FW_FDP_MAXPIDS, $urandom_range(64, 8));
      fw.fdp_reg_write(FW_FDP_CONFIG, random_config());
    endtask

    task fdp_churn();
      while (!churn_stop) begin
        int pick = $urandom_range(99);
        repeat ($urandom_range(20000, 2000)) @(posedge clk);
        if (churn_stop) break;
        commits++;
        if (pick < 70) fw.fdp_commit($urandom_range(1), $urandom_range(FDP_NS_HANDLES, 1), $urandom());
        else if (pick < 80) fw.fdp_commit($urandom_range(1), $urandom_range(1) ? 0 : $urandom_range(15, 9),
                                          $urandom());
        else if (pick < 90) fw.fdp_reg_write(FW_FDP_CONFIG, random_config());
        else fw.fdp_reg_write(FW_FDP_MAXPIDS, $urandom_range(64, 4));
      end
    endtask

    // an enabled function with its queues and a coalescing value
    task bring(int fn);
      logic [31:0] coalescing[4] = '{32'h0, 32'h0003, 32'h0103, 32'h0107};
      nsq[fn] = (fn == 0) ? 8 : 4;
      bring_up(fn, nsq[fn], (fn == 0) ? 4 : 2, 8 << $urandom_range(3), 4 << $urandom_range(4));
      host.set_features(.fn(fn), .fid(FID_INT_COALESCING), .cdw11(coalescing[$urandom_range(3)]));
      tracked[fn] = 1;
      irq_model.quiesce(fn, 0);
    endtask

    task traffic(int fn, int count, int depth);
      hal_tb_cmd inflight[$];
      int sent = 0;
      while (sent < count && !stop[fn]) begin
        int sqid = 1 + $urandom_range(nsq[fn] - 1);
        hal_tb_cmd cmd;
        for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        if (inflight.size() >= depth || !host.fns[fn].sqs.exists(sqid) ||
            host.fns[fn].sqs[sqid].free_slots() == 0) begin
          @(posedge clk);
          continue;
        end
        in_submit[fn] = 1;
        cmd = host.random_cmd(fn, sqid);
        if (!host.bme_o[fn] && cmd.dir != DIR_NONE && !cmd.no_host_access) begin
          cmd.exp_status_alt = status_generic(SC_DATA_TRANSFER_ERROR);
          cmd.exp_alt_valid = 1;
        end
        host.submit(cmd);
        in_submit[fn] = 0;
        inflight.push_back(cmd);
        submitted[fn]++;
        sent++;
      end
      foreach (inflight[k]) host.wait_done(inflight[k]);
    endtask

    // an update that fails on an invalid identifier has its data read too
    function void allow_update_error(int fn);
      foreach (host.fns[fn].outstanding[key]) begin
        hal_tb_cmd cmd = host.fns[fn].outstanding[key];
        if (cmd.dir != DIR_NONE && !cmd.no_host_access) begin
          cmd.exp_status_alt = status_generic(SC_DATA_TRANSFER_ERROR);
          cmd.exp_alt_valid = 1;
        end
      end
    endfunction

    // writes that a reset may drop leave their blocks unknown
    function void forget_writes(int fn);
      foreach (host.fns[fn].outstanding[key]) begin
        hal_tb_cmd cmd = host.fns[fn].outstanding[key];
        if (cmd.sqe.cdw0.opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES} && !cmd.admin &&
            cmd.nsid >= 1 && cmd.nsid <= NUM_NS) begin
          int lbads = model.ns[cmd.nsid-1].lbads;
          model.golden_unknown(cmd.nsid - 1, cmd.slba << lbads,
                               (u64'(cmd.sqe.cdw12[15:0]) + 1) << lbads);
        end
      end
    endfunction

    task stop_traffic(int fn);
      stop[fn] = 1;
      while (in_submit[fn]) @(posedge clk);
      irq_model.quiesce(fn, 1);
      tracked[fn] = 0;
      forget_writes(fn);
    endtask

    // the pending bit of a blocked vector, when the model knows it
    task check_pba(int fn, string what);
      logic [31:0] value;
      host.reg_read(fn, 'h3800, value);
      for (int v = 0; v < model.fc[fn].vec_count; v++) begin
        bit pending;
        if (irq_model.pending_known(fn, v, pending)) begin
          pba_checks++;
          tb_check(value[v] == pending, $sformatf("fn %0d %s: PBA bit %0d is %0d, the model has %0d",
                                                  fn, what, v, value[v], pending));
        end
      end
    endtask

    // one disturbance after part of the traffic has gone out; returns 1
    // when the function was reset
    task disturb(int fn, int after, output bit reset);
      int action = $urandom_range(9);
      reset = 0;
      while (submitted[fn] < after && !stop[fn]) @(posedge clk);
      if (stop[fn]) return;
      tb_note($sformatf("random: fn %0d action %0d with %0d commands outstanding", fn, action,
                        host.outstanding_count(fn)));
      case (action)
        0, 1: begin
          stop_traffic(fn);
          resets++;
          host.disable_fn(fn);
          reset = 1;
        end
        2, 3: begin
          stop_traffic(fn);
          flrs++;
          host.flr(fn);
          reset = 1;
        end
        4, 5: begin
          bme_toggles++;
          host.bme_o[fn] = 1'b0;
          allow_transfer_error(fn);
          allow_update_error(fn);
          repeat ($urandom_range(3000, 100)) @(posedge clk);
          host.bme_o[fn] = 1'b1;
        end
        6, 7: begin
          int vector = 1 + $urandom_range(model.fc[fn].vec_count - 2);
          mask_toggles++;
          host.msix_mask(fn, vector, 1);
          repeat ($urandom_range(6000, 1000)) @(posedge clk);
          check_pba(fn, "with a vector masked");
          host.msix_mask(fn, vector, 0);
        end
        8: begin
          mask_toggles++;
          host.fmask_o[fn] = 1'b1;
          repeat ($urandom_range(6000, 1000)) @(posedge clk);
          check_pba(fn, "under the function mask");
          host.fmask_o[fn] = 1'b0;
        end
        default: ;
      endcase
    endtask

    task power_change();
      int ps;
      do ps = $urandom_range(model.npss); while (ps == power_model.current);
      power_model.request(ps);
      host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(ps), .sv(1));
    endtask

    task run_function(int fn, int rounds);
      for (int round = 0; round < rounds; round++) begin
        int count = $urandom_range(50, 20);
        bit reset;
        stop[fn] = 0;
        submitted[fn] = 0;
        fork
          traffic(fn, count, $urandom_range(16, 2));
          disturb(fn, $urandom_range(count - 1, 1), reset);
        join
        if (reset) bring(fn);
        if (fn == 0 && $urandom_range(1)) power_change();
      end
    endtask

    // entries and messages per vector as the host memory sees them, fed to
    // the interrupt model every cycle
    task monitor();
      monitor_start = cycle;
      forever begin
        @(posedge clk);
        for (int f = 0; f < NUM_FN; f++) begin
          logic [31:0] coalescing = model.feat[f].cur[FID_INT_COALESCING];
          bit function_blocked = host.fmask_o[f] || !host.msix_en_o[f] || !host.bme_o[f];
          for (int v = 0; v < model.fc[f].vec_count; v++) begin
            int key = vector_key(f, v);
            longint unsigned entries = host_memory.cq_acked_by_vector.exists(key) ?
                host_memory.cq_acked_by_vector[key] : 0;
            longint unsigned messages = host_memory.msix_count.exists(key) ?
                host_memory.msix_count[key] : 0;
            if (!seen_entries.exists(key)) begin
              seen_entries[key] = entries;
              seen_messages[key] = messages;
            end
            if (!tracked[f] || entries < seen_entries[key]) begin
              seen_entries[key] = entries;
              seen_messages[key] = messages;
              continue;
            end
            irq_model.block(f, v, function_blocked ||
                            (host.fns[f].msix_masked.exists(v) && host.fns[f].msix_masked[v]));
            while (seen_entries[key] < entries) begin
              seen_entries[key]++;
              irq_model.entry(f, v, v == 0 || model.ivc_cd_cur[model.fc[f].vec_base + v],
                              coalescing);
            end
            while (seen_messages[key] < messages) begin
              longint unsigned errors = irq_model.errors;
              seen_messages[key]++;
              irq_model.message(f, v);
              if (irq_model.errors != errors)
                tb_note($sformatf("fn %0d vector %0d: last entry acknowledged at cycle %0d, monitor from cycle %0d, coalescing %h",
                                  f, v, mem.last_entry_cycle.exists(key) ? mem.last_entry_cycle[key] : 0,
                                  monitor_start, coalescing));
            end
            irq_model.tick(f, v, coalescing);
          end
        end
      end
    endtask

    // power state events that move the device to another state
    function int power_events();
      int state = 0;
      int count = 0;
      foreach (fw.events[i])
        if (fw.events[i].evt.kind == EVT_POWER_STATE && int'(fw.events[i].evt.arg0) != state) begin
          count++;
          state = fw.events[i].evt.arg0;
        end
      return count;
    endfunction

    task check_end();
      logic [31:0] value;
      longint unsigned settle = irq_model.settle_cycle();
      repeat (2000) @(posedge clk);

      // open aggregations fire and send their messages before the end checks
      while (cycle < settle) @(posedge clk);
      for (int f = 0; f < NUM_FN; f++) begin
        host.reg_read(f, 'h3800, value);
        tb_check(value == 0, $sformatf("fn %0d: PBA %h with nothing masked at the end", f, value));
      end
      power_model.check(pm_changes);
      tb_check(power_events() == power_model.expected.size(),
               $sformatf("%0d power state events for %0d changes", power_events(),
                         power_model.expected.size()));
      fw.read(FW_PWR_BASE + FW_PWR_STATE, value);
      tb_check(value[4:0] == power_model.current, $sformatf("device power state %0d, expected %0d",
                                                          value[4:0], power_model.current));
      fw.fdp_check_readback();
      $display("measure: random: placed writes by group %0d %0d %0d %0d, %0d invalid identifiers, %0d status reads, %0d updates (%0d with an invalid identifier), %0d handle updates accepted, %0d events",
               model.fdp.placed_by_group[0], model.fdp.placed_by_group[1],
               model.fdp.placed_by_group[2], model.fdp.placed_by_group[3], model.fdp.invalid_pids,
               model.fdp.status_reads, model.fdp.updates, model.fdp.update_invalid,
               model.fdp.ruh_accepted_count, model.fdp.events_total);
      $display("measure: random: %0d placement writes during traffic, %0d rejected", commits,
               model.fdp.rejected_writes);
      $display("measure: random: %0d resets, %0d FLRs, %0d bus master toggles, %0d mask toggles, %0d PBA bits, %0d messages judged, %0d power changes, %0d sgl lists",
               resets, flrs, bme_toggles, mask_toggles, pba_checks, irq_model.messages_checked,
               power_model.expected.size(), hal_tb_sgl_pkg::sgl.lists_built);
    endtask

  endclass

  class test_random_mixed extends random_system;

    virtual task run();
      setup_all();
      for (int f = 0; f < NUM_FN; f++) bring(f);
      fork
        monitor();
        fdp_churn();
      join_none
      fork
        begin
          for (int f = 0; f < NUM_FN; f++) begin
            automatic int fn = f;
            fork
              run_function(fn, 3);
            join_none
          end
          wait fork;
        end
      join
      churn_stop = 1;
      check_end();
    endtask

  endclass

  function automatic hal_test select_model_test(string name);
    case (name)
      "cq_irq_after_write_ack": begin
        test_cq_irq_after_write_ack test = new();
        return test;
      end
      "sq_head_waits_for_landing": begin
        test_sq_head_waits_for_landing test = new();
        return test;
      end
      "cq_park_order": begin
        test_cq_park_order test = new();
        return test;
      end
      "cq_drain_finds_full": begin
        test_cq_drain_finds_full test = new();
        return test;
      end
      "sq_tail_laps_prefetch": begin
        test_sq_tail_laps_prefetch test = new();
        return test;
      end
      "random_mixed": begin
        test_random_mixed test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
