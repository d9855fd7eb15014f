  // placement under races, resets and load

  virtual class fdp_stress_test extends hal_test;

    bit updating;
    longint unsigned update_count;
    int next_handle;
    int update_handles[$];
    bit load_stop;
    bit load_running;
    int resets[2];

    // every row standard, then namespace 1 with eight handles
    task placement_on(int nrg = FDP_GROUPS, int rgif = 4, logic [31:0] ruhids = 32'hFDB9_7531,
                      int maxpids = 64);
      fw.fdp_standard(nrg, rgif, maxpids);
      fw.fdp_commit(0, FDP_NS_HANDLES, ruhids);
    endtask

    // handles that a status read of namespace index ns reports, as group * 16 + ruhid
    function void reported_handles(int ns, ref int handles[$]);
      hal_tb_fdp_ver ver = model.fdp.current();
      handles.delete();
      for (int g = 0; g < ver.nrg; g++)
        for (int h = 0; h < ver.nph[ns]; h++) handles.push_back(g * FDP_RUHS + int'(ver.ruhid[ns][h]));
    endfunction

    // valid identifiers of namespace 1 with NRG 4 and RGIF 4
    function pid_q_t valid_pids(int count, int seed);
      pid_q_t pids;
      for (int i = 0; i < count; i++)
        pids.push_back(PID_W'((((seed + i) % FDP_GROUPS) << 12) | ((seed + 3 * i) % FDP_NS_HANDLES)));
      return pids;
    endfunction

    // updates of the listed handles back to back, each value used once
    task stream_updates();
      updating = 1;
      while (updating) begin
        if (be.ruh_pending_count() < 4) begin
          int handle = update_handles[next_handle];
          next_handle = (next_handle + 1) % update_handles.size();
          update_count++;
          be.ruh_inject(handle / FDP_RUHS, handle % FDP_RUHS, {32'(update_count), 32'(handle)},
                        hash32(update_count));
        end else @(posedge clk);
      end
    endtask

    function bit burst_hits(hal_tb_cmd cmd, u64 address, logic [7:0] len);
      for (int b = 0; b <= int'(len); b++)
        foreach (cmd.data_regions[i])
          if (address + u64'(64 * b) + 63 >= cmd.data_regions[i].base &&
              address + u64'(64 * b) < cmd.data_regions[i].base + cmd.data_regions[i].size)
            return 1;
      return 0;
    endfunction

    // first host write (or read) burst into the command's data buffer
    task wait_first_access(hal_tb_cmd cmd, bit write, output longint unsigned at,
                           input int limit = 200000);
      at = 0;
      for (int i = 0; i < limit && at == 0 && !cmd.done; i++) begin
        @(posedge clk);
        if (write && m_host_awvalid && m_host_awready && burst_hits(cmd, m_host_awaddr, m_host_awlen))
          at = cycle;
        if (!write && m_host_arvalid && m_host_arready && burst_hits(cmd, m_host_araddr, m_host_arlen))
          at = cycle;
      end
      tb_check(at != 0, $sformatf("%s: no host %s of its data seen", cmd.describe(),
                                  write ? "write" : "read"));
    endtask

    function u64 bytes_written(hal_tb_cmd cmd);
      u64 total = 0;
      foreach (cmd.data_regions[i]) total += cmd.data_regions[i].bytes_written;
      return total;
    endfunction

    function int beats_read(hal_tb_cmd cmd);
      int total = 0;
      foreach (cmd.data_regions[i]) total += cmd.data_regions[i].fetch_count;
      return total;
    endfunction

    // fn keeps eight commands in flight: random i/o on sqs 1 to 3, and on sq
    // 4 status reads or small updates of namespace 1
    task background(int fn, bit updates);
      hal_tb_cmd inflight[$];
      int count = 0;
      load_running = 1;
      while (!load_stop) begin
        hal_tb_cmd cmd;
        for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        if (inflight.size() >= 8) begin
          @(posedge clk);
          continue;
        end
        if (count % 4 != 3) cmd = host.random_cmd(fn, 1 + count % 3);
        else if (updates) cmd = host.ruh_update_cmd(fn, 4, 1, valid_pids(4, count));
        else cmd = host.ruh_status_cmd(fn, 4, 1, 32'(64 + 61 * (count % 16)));
        count++;
        host.submit(cmd);
        inflight.push_back(cmd);
      end
      foreach (inflight[k]) host.wait_done(inflight[k]);
      load_running = 0;
    endtask

    task start_background(int fn, bit updates);
      load_stop = 0;
      load_running = 1;
      fork
        background(fn, updates);
      join_none
    endtask

    task stop_background();
      load_stop = 1;
      while (load_running) @(posedge clk);
    endtask

    // functions 0 and 1 running, namespace 1 with eight handles
    task start_two(int maxpids = 64);
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 8, 4);
      bring_up(1, 4, 2);
      placement_on(FDP_GROUPS, 4, 32'h7654_3210, maxpids);
    endtask

    function string kind_name(int kind);
      case (kind)
        0: return "an FLR";
        1: return "a CC.EN clear";
        default: return "a bus master enable clear";
      endcase
    endfunction

    // kind 0 FLR, 1 CC.EN clear, 2 bus master enable clear of function 0
    // while cmd is in flight
    task disturb(int kind, hal_tb_cmd cmd);
      if (kind < 2) begin
        cmd.expect_no_cqe = 1;
        if (kind == 0) host.flr(0);
        else host.disable_fn(0);
        resets[kind]++;
        tb_check(fw.count_events(kind == 0 ? EVT_FLR : EVT_CTRL_RESET, 0) == resets[kind],
                 $sformatf("%s of function 0 raised no event", kind_name(kind)));
        bring_up(0, 8, 4);
        return;
      end
      irq_exact[0] = 0;
      host.bme_o[0] = 1'b0;
      repeat (4000) @(posedge clk);
      tb_check(!cmd.done, $sformatf("%s completed while bus master enable was clear", cmd.describe()));
      host.bme_o[0] = 1'b1;
      host.wait_done(cmd);
    endtask

  endclass

  class test_fdp_status_during_update extends fdp_stress_test;

    int descriptors;

    // descriptors whose value was accepted after the command's submission
    function int newer_descriptors(hal_tb_cmd cmd);
      hal_fdp_copy_t copy = model.fdp.current().copy(0);
      int nph = int'(copy.row.nph);
      int count = 0;
      ruh_sample_t at_submit[$];
      for (int k = 0; k < int'(copy.nrg) * nph && 32 * k + 32 <= cmd.data.size(); k++) begin
        int handle = (k / nph) * FDP_RUHS + int'(copy.row.ruhid[k % nph]);
        bit same = 1;
        model.fdp.ruh_allowed(handle, cmd.submit_cycle, cmd.submit_cycle, at_submit);
        for (int i = 32 * k + 20; i < 32 * k + 32; i++)
          if (cmd.data[i] !== hal_tb_fdp_model::dynamic_byte(at_submit[0], i)) same = 0;
        count += !same;
        descriptors++;
      end
      return count;
    endfunction

    function int updates_between(longint unsigned from, longint unsigned upto);
      int count = 0;
      foreach (update_handles[i])
        for (int j = 0; j < model.fdp.ruh_hist[update_handles[i]].size(); j++)
          if (model.fdp.ruh_hist[update_handles[i]][j].cycle > from &&
              model.fdp.ruh_hist[update_handles[i]][j].cycle <= upto)
            count++;
      return count;
    endfunction

    virtual task run();
      hal_tb_cmd cmds[$];
      hal_tb_cmd cmd;
      logic [31:0] numd[4] = '{32'd259, 32'd511, 32'd165, 32'd4095};
      int raced = 0;
      int newer = 0;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      bring_up(0, 8, 4);
      placement_on();
      reported_handles(0, update_handles);
      fork
        stream_updates();
      join_none

      // four reads at a time, the host write channel slow in every other round
      for (int round = 0; round < 10; round++) begin
        mem.w_ready_pct = (round % 2) ? 100 : 15 + 5 * round;
        for (int i = 0; i < 4; i++) begin
          cmd = host.ruh_status_cmd(0, 1 + (4 * round + i) % 8, 1, numd[(round + i) % 4]);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        foreach (cmds[i]) host.wait_done(cmds[i]);
        foreach (cmds[i]) begin
          raced += updates_between(cmds[i].submit_cycle, cmds[i].done_cycle);
          newer += newer_descriptors(cmds[i]);
        end
        cmds.delete();
      end
      updating = 0;
      while (be.ruh_pending_count() > 0) @(posedge clk);
      mem.w_ready_pct = 100;
      $display("measure: %0d updates accepted during 40 status reads; %0d of %0d descriptors show a value accepted after submission",
               raced, newer, descriptors);
      tb_check(raced > 0, "no update was accepted while a status read was in flight");

      // no update in flight: every value exact
      cmd = host.ruh_status_cmd(0, 1, 1, 32'd259);
      host.run(cmd);
      expect_status("status read after the updates", STATUS_SUCCESS);
    endtask

  endclass

  class test_fdp_commit_during_status extends fdp_stress_test;

    longint unsigned first_aw;
    longint unsigned last_aw;

    task track_writes(hal_tb_cmd cmd);
      while (!cmd.done) begin
        @(posedge clk);
        if (m_host_awvalid && m_host_awready && burst_hits(cmd, m_host_awaddr, m_host_awlen)) begin
          if (first_aw == 0) first_aw = cycle;
          last_aw = cycle;
        end
      end
    endtask

    function void compare(hal_tb_cmd cmd, hal_tb_fdp_ver ver, string what);
      byte_q_t expected = model.fdp.status_expected(ver, 1, cmd.length);
      int wrong = 0;
      foreach (expected[i])
        if (i >= cmd.data.size() || cmd.data[i] !== expected[i]) begin
          if (wrong == 0)
            tb_error($sformatf("%s: %s byte %0d is %h, expected %h from the row at decode (NPH %0d)",
                               cmd.describe(), what, i, i < cmd.data.size() ? cmd.data[i] : 8'hXX,
                               expected[i], ver.nph[1]));
          wrong++;
        end
      tb_check(wrong == 0, $sformatf("%s: %0d bytes differ from the row at decode", cmd.describe(), wrong));
    endfunction

    // a status read of namespace 2; the other row is committed a while
    // after its first data write, so decode saw the row before
    task race(int round, int nph, logic [31:0] ruhids, ref int overlapped);
      hal_tb_cmd cmd;
      hal_tb_fdp_ver at_decode;
      int delay = (round % 2) ? (round * 7) % 40 : (round * 29) % 200;
      mem.w_ready_pct = (round % 2) ? 100 : 25;
      fw.fdp_stage(nph, ruhids);
      at_decode = model.fdp.current();
      cmd = host.ruh_status_cmd(0, 1 + round % 8, 2, 32'd1023);
      first_aw = 0;
      last_aw = 0;
      host.submit(cmd);
      fork
        track_writes(cmd);
      join_none
      while (first_aw == 0 && !cmd.done) @(posedge clk);
      repeat (delay) @(posedge clk);
      fw.fdp_commit_staged(1);
      host.wait_done(cmd);
      wait fork;
      if (model.fdp.current().resp_cycle < last_aw) overlapped++;
      compare(cmd, at_decode, $sformatf("round %0d", round));
    endtask

    virtual task run();
      hal_tb_cmd cmd;
      int overlapped = 0;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      bring_up(0, 8, 4);
      fw.fdp_standard(2, 1, 64);
      fw.fdp_commit(1, 4, 32'h0000_C840);

      // NPH 4 and 2 in turn
      for (int round = 0; round < 16; round++)
        race(round, (round % 2) ? 4 : 2, (round % 2) ? 32'h0000_C840 : 32'h0000_0093, overlapped);
      mem.w_ready_pct = 100;
      $display("measure: %0d of 16 commits of namespace 2 took effect between the first and last data write of a status read",
               overlapped);
      tb_check(overlapped > 0, "no commit took effect inside a status transfer");

      // submitted after the last response: the new row
      cmd = host.ruh_status_cmd(0, 1, 2, 32'd1023);
      host.run(cmd);
      compare(cmd, model.fdp.current(), "after the commits");
    endtask

  endclass

  class test_fdp_commit_during_write extends fdp_stress_test;

    hal_tb_cmd writes[$];
    hal_place_t be_place[int];
    longint unsigned be_seen[int];
    int commits;

    // commands of function 0 at the back end
    task watch_ports();
      forever begin
        @(posedge clk);
        if (be_cmd_valid && be_cmd_ready && be_cmd.kind == BE_CMD_IO && be_cmd.fn == 0 &&
            be_cmd.opcode inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) begin
          be_place[int'(be_cmd.slba / 64)] = be_cmd.place;
          be_seen[int'(be_cmd.slba / 64)] = cycle;
        end
      end
    endtask

    // namespace 1 between NPH 8 (RUHID h) and NPH 4 (RUHID 15 - h)
    task toggle_rows();
      while (!load_stop) begin
        repeat ($urandom_range(400, 30)) @(posedge clk);
        if (load_stop) break;
        commits++;
        fw.fdp_stage((commits % 2) ? 4 : 8, (commits % 2) ? 32'h89AB_CDEF : 32'h7654_3210);
        fw.fdp_commit_staged(0);
      end
      load_running = 0;
    endtask

    task write_load(int count);
      hal_tb_cmd inflight[$];
      for (int i = 0; i < count; i++) begin
        int sqid = 1 + i % 8;
        hal_tb_sq sq = host.fns[0].sqs[sqid];
        logic [15:0] pid = PID_W'(($urandom_range(3) << 14) | $urandom_range(7));
        hal_tb_cmd cmd = host.placed_cmd(0, sqid, (i % 3 == 2) ? OPC_IO_WRITE_ZEROES : OPC_IO_WRITE,
                                         u64'(64 * i), i % 8, DTYPE_PLACEMENT, pid);
        while (inflight.size() >= 24 || sq.free_slots() == 0) begin
          @(posedge clk);
          for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        end
        writes.push_back(cmd);
        host.submit(cmd);
        inflight.push_back(cmd);
      end
      foreach (inflight[k]) host.wait_done(inflight[k]);
    endtask

    // the place must be that of a row whose commit had its response before
    // the fetch, or of a later row already being written when the command
    // reached the back end; returns 1 when more than one row was possible
    function bit check_write(int index);
      hal_tb_cmd cmd = writes[index];
      int low = 0;
      int high = 0;
      bit match = 0;
      if (cmd.fetch_cycle == 0 || !be_seen.exists(index)) begin
        tb_error($sformatf("%s: fetch or back-end command not seen", cmd.describe()));
        return 0;
      end
      for (int v = 0; v < model.fdp.versions.size(); v++) begin
        if (model.fdp.versions[v].resp_cycle < cmd.fetch_cycle) low = v;
        if (model.fdp.versions[v].start_cycle <= be_seen[index]) high = v;
      end
      for (int v = low; v <= high; v++) begin
        bit invalid;
        if (hal_tb_fdp_model::place_of(model.fdp.versions[v], cmd.sqe, invalid) == be_place[index])
          match = 1;
      end
      tb_check(match, $sformatf("%s fetched at cycle %0d, at the back end at %0d: place %h is not that of the row committed before the fetch or a later one",
                                cmd.describe(), cmd.fetch_cycle, be_seen[index], be_place[index]));
      return high > low;
    endfunction

    virtual task run();
      int raced = 0;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      bring_up(0, 8, 4);
      fw.fdp_standard(FDP_GROUPS, 2, 64);
      fw.fdp_commit(0, 8, 32'h7654_3210);
      be.latency_min = 20;
      be.latency_max = 200;
      fork
        watch_ports();
      join_none
      load_stop = 0;
      load_running = 1;
      fork
        toggle_rows();
      join_none
      write_load(800);
      load_stop = 1;
      while (load_running) @(posedge clk);
      foreach (writes[i]) raced += check_write(i);
      $display("measure: %0d placed writes, %0d commits of their row, %0d writes in flight across a commit",
               writes.size(), commits, raced);
      tb_check(raced > 0, "no write was in flight across a commit");
      fw.fdp_check_events();
    endtask

  endclass

  class test_fdp_event_flood extends fdp_stress_test;

    int flood_mode;
    int invalid;
    real window_rate;
    bit window_done;
    bit ringing;

    // function 0 with 64 sqs on 16 cqs that raise no interrupts, so that
    // each of its host writes is a cq entry
    task bring_up_quiet();
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11(32'h000F_003F));
      for (int q = 1; q <= 16; q++) host.create_cq(0, q, 256, 0, 0);
      for (int q = 1; q <= 64; q++) host.create_sq(0, q, 64, (q - 1) % 16 + 1);
    endtask

    // mode 0 placed write zeroes with an identifier in a group above NRG;
    // 1 those, 2 write zeroes with DTYPE 0, each in turn with I/O Management
    // Receive MO 0h; 3 only the latter; 4 placed write zeroes with a valid
    // identifier; 5 flushes
    function hal_tb_cmd flood_cmd(int sqid, int serial);
      logic [15:0] pid = PID_W'(((1 + serial % 3) << 14) | (serial & 'h3FFF));
      u64 slba = u64'(8 * (serial % 8000));
      if (flood_mode == 3 || (flood_mode inside {1, 2} && serial % 2 == 1))
        return host.ruh_status_cmd(0, sqid, 1, 0, IO_MGMT_MO_NONE);
      case (flood_mode)
        2: return host.placed_cmd(0, sqid, OPC_IO_WRITE_ZEROES, slba, 7, DTYPE_NONE, pid);
        4: return host.placed_cmd(0, sqid, OPC_IO_WRITE_ZEROES, slba, 7);
        5: return host.io_cmd(0, sqid, OPC_IO_FLUSH, slba, 0);
        default: ;
      endcase
      invalid++;
      return host.placed_cmd(0, sqid, OPC_IO_WRITE_ZEROES, slba, 7, DTYPE_PLACEMENT, pid);
    endfunction

    // up to 512 commands of function 0 in flight; each sq is refilled by 16
    // and rung once, starting from a different sq in every pass
    task flood();
      int serial = 0;
      int first = 0;
      while (!load_stop) begin
        for (int j = 0; j < 64; j++) begin
          hal_tb_sq sq = host.fns[0].sqs[1 + (first + j) % 64];
          int added = 0;
          while (sq.free_slots() > 0 && host.fns[0].outstanding.num() < 512 && added < 16) begin
            host.submit(flood_cmd(sq.qid, serial++), 0);
            added++;
          end
          if (added > 0) host.ring_sq(0, sq.qid);
        end
        first = (first + 5) % 64;
        repeat (8) @(posedge clk);
      end
      load_running = 0;
    endtask

    // head doorbells every 128 cycles instead of after every poll, so that
    // the BAR slave keeps up with the tail doorbells
    task ring_heads();
      while (!load_stop) begin
        repeat (128) @(posedge clk);
        foreach (host.active_cqs[i]) if (host.active_cqs[i].unrung > 0) host.ring_cq(host.active_cqs[i]);
      end
      ringing = 0;
    endtask

    // per cycle from the 1,000th to the 5,000th cq entry of function 0, or
    // command of function 0 at the back end
    task rate_window(bit at_back_end);
      int count = 0;
      longint unsigned start_cycle = 0;
      for (int i = 0; i < 400000 && count < 5000; i++) begin
        @(posedge clk);
        if (at_back_end ? (be_cmd_valid && be_cmd_ready && be_cmd.fn == 0)
                        : (m_host_awvalid && m_host_awready && m_host_awuser == 0)) begin
          count++;
          if (count == 1000) start_cycle = cycle;
        end
      end
      if (count == 5000) window_rate = 4000.0 / real'(cycle - start_cycle);
      window_done = 1;
    endtask

    task start_flood(int mode, bit at_back_end);
      flood_mode = mode;
      load_stop = 0;
      load_running = 1;
      ringing = 1;
      window_done = 0;
      window_rate = 0.0;
      host.auto_head_doorbell = 0;
      fork
        flood();
        ring_heads();
        rate_window(at_back_end);
      join_none
    endtask

    task stop_flood();
      while (!window_done) @(posedge clk);
      load_stop = 1;
      while (load_running || ringing) @(posedge clk);
      host.auto_head_doorbell = 1;
      host.wait_idle();
    endtask

    task measure_flood(int mode, bit at_back_end, string what);
      start_flood(mode, at_back_end);
      stop_flood();
      if (at_back_end)
        $display("measure: %s on 64 sqs, burst 8, host reads of 2 to 4 cycles: %0.3f commands per cycle at the back-end command port, commands 1,000 to 5,000",
                 what, window_rate);
      else
        $display("measure: %s on 64 sqs, burst 8, host reads of 2 to 4 cycles: %0.3f entries decoded per cycle, cq entries 1,000 to 5,000",
                 what, window_rate);
    endtask

    virtual task run();
      real alone;
      real flooded;
      real port_rate;
      logic [31:0] lost;
      int seen;
      boot();
      setup_function(0, 0, 64, 0, 16, 0, 17, 64, 1024, 8, 64);
      setup_function(1, 64, 1, 16, 1, 17, 2, 64, 1024, 8, 64);
      host.cmd_timeout = 2_000_000;
      bring_up_quiet();
      bring_up(1, 1, 1);
      fw.fdp_standard(1, 2, 64);
      be.latency_min = 500;
      be.latency_max = 500;
      qd1_latency(1, 1, 20, alone);

      // invalid identifiers with the firmware's event service off
      fw.service_on = 0;
      start_flood(0, 1);
      repeat (5000) @(posedge clk);
      qd1_latency(1, 1, 20, flooded);
      stop_flood();
      port_rate = window_rate;
      fw.fdp_lost_events(lost);
      fw.service_on = 1;
      fw.fdp_check_events();
      seen = fw.count_events(EVT_FDP_INVALID_PID, 0);
      $display("measure: placed write zeroes with invalid identifiers on 64 sqs: %0.3f commands per cycle at the back-end command port, commands 1,000 to 5,000",
               port_rate);
      $display("measure: %0d invalid identifiers, %0d events seen, %0d counted in FW_FDP_LOST_EVENTS",
               invalid, seen, lost);
      $display("measure: QD1 4 KiB read latency of fn 1 %0.1f cycles alone, %0.1f under the flood, +%0.1f%% (target at most +25%%)",
               alone, flooded, 100.0 * (flooded - alone) / alone);
      tb_check(seen + int'(lost) == invalid, $sformatf("%0d events seen and %0d lost for %0d invalid identifiers",
                                                       seen, lost, invalid));
      tb_check(lost > 0, "no event was lost, so the flood never filled the event queue");
      tb_check(flooded <= 1.25 * alone, $sformatf("fn 1 latency %0.1f against %0.1f alone", flooded,
                                                  alone));

      // decoder rate: bursts of eight, a weight of 64 and fast host reads so
      // that fetching outpaces the decoder, and half the entries completed
      // by the decoder itself so that the back end is offered one command
      // every four cycles
      host.set_features(.fn(0), .fid(FID_ARBITRATION), .cdw11(32'h0000_0003));
      fw.weight(0, 64);
      mem.rd_latency_min = 2;
      mem.rd_latency_max = 4;
      measure_flood(1, 0, "placed write zeroes with invalid identifiers and I/O Management Receive MO 0h in turn");
      tb_check(window_rate >= 0.5, $sformatf("decoder at %0.3f entries per cycle with every write placed (target 0.5)",
                                             window_rate));
      fw.fdp_check_events();
      measure_flood(2, 0, "write zeroes with DTYPE 0 and I/O Management Receive MO 0h in turn");
      measure_flood(3, 0, "I/O Management Receive MO 0h");

      // every command going to the back end
      measure_flood(4, 1, "placed write zeroes with valid identifiers");
      measure_flood(5, 1, "flushes");
    endtask

  endclass

  class test_fdp_reset_status extends fdp_stress_test;

    task status_case(int kind);
      hal_tb_cmd cmd = host.ruh_status_cmd(0, 1 + kind, 1, 32'h7FFF);
      longint unsigned first;
      u64 written_early;
      if (kind == 2) cmd.exp_status = status_generic(SC_DATA_TRANSFER_ERROR);
      host.submit(cmd);
      wait_first_access(cmd, 1, first);
      repeat (300 + 200 * kind) @(posedge clk);
      written_early = bytes_written(cmd);
      disturb(kind, cmd);
      $display("measure: %s during a 128 KiB status read: %0d bytes reached the host before it, %0d in all",
               kind_name(kind), written_early, bytes_written(cmd));
      tb_check(bytes_written(cmd) < u64'(cmd.length),
               $sformatf("the status read got all its data across %s", kind_name(kind)));

      // function 0 reads its status again
      cmd = host.ruh_status_cmd(0, 1, 1, 32'd259);
      host.run(cmd);
      expect_status($sformatf("status read after %s", kind_name(kind)), STATUS_SUCCESS);
    endtask

    virtual task run();
      start_two();
      start_background(1, 0);
      for (int kind = 0; kind < 3; kind++) status_case(kind);
      stop_background();
    endtask

  endclass

  class test_fdp_reset_update extends fdp_stress_test;

    task update_case(int kind);
      hal_tb_cmd cmd = host.ruh_update_cmd(0, 1 + kind, 1, valid_pids(16384, kind));
      longint unsigned first;
      int beats;
      mem.rd_latency_min = 300;
      mem.rd_latency_max = 400;
      if (kind == 2) begin
        cmd.exp_status = status_generic(SC_DATA_TRANSFER_ERROR);
        cmd.exp_status_alt = STATUS_SUCCESS;
        cmd.exp_alt_valid = 1;
      end
      host.submit(cmd);
      wait_first_access(cmd, 0, first);
      repeat (100 + 250 * kind) @(posedge clk);
      disturb(kind, cmd);
      beats = beats_read(cmd);
      mem.rd_latency_min = 20;
      mem.rd_latency_max = 60;
      $display("measure: %s during a 32 KiB update: %0d of %0d data beats read from the host",
               kind_name(kind), beats, cmd.length / 64);
      if (kind == 2)
        tb_check((cmd.cqe.status == status_generic(SC_DATA_TRANSFER_ERROR)) == (beats < cmd.length / 64),
                 $sformatf("update with %0d of %0d beats read completed with %s", beats,
                           cmd.length / 64, status_text(cmd.cqe.status)));

      // function 0 updates again
      cmd = host.ruh_update_cmd(0, 1, 1, valid_pids(8, kind));
      host.run(cmd);
      expect_status($sformatf("update after %s", kind_name(kind)), STATUS_SUCCESS);
    endtask

    virtual task run();
      start_two(16'hFFFF);
      start_background(1, 1);
      for (int kind = 0; kind < 3; kind++) update_case(kind);
      stop_background();
    endtask

  endclass

  class test_fdp_ruh_first_cycle extends fdp_stress_test;

    logic [95:0] values[int];
    int first_ready;
    int accepts[$];

    // the port is low in reset and the four cycles after rst_ni rises
    localparam int ReadyEdge = 4;

    // edges from the first with rst_n high, numbered from 0
    task watch_release();
      first_ready = -1;
      accepts.delete();
      do @(posedge clk); while (rst_n);
      do @(posedge clk); while (!rst_n);
      for (int index = 0; index < 12; index++) begin
        if (index > 0) @(posedge clk);
        if (be_ruh_ready && first_ready < 0) first_ready = index;
        if (be_ruh_ready && be_ruh_valid) accepts.push_back(index);
        tb_check(be_ruh_ready == (index >= ReadyEdge),
                 $sformatf("be_ruh_ready_o %0d in cycle %0d after reset", be_ruh_ready, index));
      end
    endtask

    task reset_block(int offered);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      for (int f = 0; f < NUM_FN; f++) begin
        host.forget_function(f);
        host.fns[f].msix_addr.delete();
      end
      values.delete();
      for (int i = 0; i < offered; i++) begin
        int handle = (21 * i + 5) % FDP_HANDLES;
        logic [95:0] value = {32'hF1F1_0000 | 32'(i), 32'(handle), hash32(u64'(handle))};
        be.ruh_inject(handle / FDP_RUHS, handle % FDP_RUHS, value[95:32], value[31:0]);
        values[handle] = value;
      end
      repeat (8) @(posedge clk);
      rst_n <= 1'b1;
    endtask

    // function 0 and placement with namespace 1 on RUHIDs 0 to 7 and
    // namespace 2 on 8 to 15, so two reads cover every handle
    task start();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      bring_up(0, 8, 4);
      fw.fdp_standard(FDP_GROUPS, 4, 64);
      fw.fdp_commit(0, 8, 32'h7654_3210);
      fw.fdp_commit(1, 8, 32'hFEDC_BA98);
    endtask

    // every descriptor of both namespaces holds values[handle], or zero
    task check_reads(string when);
      for (int ns = 0; ns < 2; ns++) begin
        hal_tb_cmd cmd = host.ruh_status_cmd(0, 1 + ns, ns + 1, 32'd259);
        hal_fdp_copy_t copy;
        int wrong = 0;
        host.run(cmd);
        expect_status($sformatf("status read %s", when), STATUS_SUCCESS);
        copy = model.fdp.current().copy(ns);
        for (int k = 0; k < 32 && 32 * k + 32 <= cmd.data.size(); k++) begin
          int handle = (k / 8) * FDP_RUHS + int'(copy.row.ruhid[k % 8]);
          logic [95:0] expected = values.exists(handle) ? values[handle] : '0;
          logic [95:0] seen;
          for (int i = 0; i < 12; i++) seen[8*i+:8] = cmd.data[32 * k + 20 + i];
          if (seen !== expected) begin
            if (wrong == 0)
              tb_error($sformatf("status read %s: group %0d RUHID %0d shows RUAMW %h EARUTR %h, expected %h %h",
                                 when, handle / FDP_RUHS, handle % FDP_RUHS, seen[95:32], seen[31:0],
                                 expected[95:32], expected[31:0]));
            wrong++;
          end
        end
        tb_check(wrong == 0, $sformatf("status read %s: %0d descriptors wrong", when, wrong));
      end
    endtask

    virtual task run();
      start();
      check_reads("before any update");

      // updates of live handles, then a reset with three more offered
      for (int i = 0; i < 40; i++)
        be.ruh_inject(i % FDP_GROUPS, (7 * i) % FDP_RUHS, 64'(1000 + i), 32'(77 + i));
      while (be.ruh_pending_count() > 0) @(posedge clk);
      fork
        watch_release();
      join_none
      reset_block(3);
      wait fork;
      tb_check(first_ready == ReadyEdge && accepts.size() == 3 && accepts[0] == first_ready,
               $sformatf("be_ruh_ready_o first high in cycle %0d after reset, updates accepted in %0d cycles, the first in cycle %0d",
                         first_ready, accepts.size(), accepts.size() > 0 ? accepts[0] : -1));
      start();
      check_reads("after the updates offered at reset");

      // a reset with nothing offered
      fork
        watch_release();
      join_none
      reset_block(0);
      wait fork;
      tb_check(accepts.size() == 0, "an update accepted with none offered");
      start();
      check_reads("after a reset without updates");
    endtask

  endclass

  class test_perf_seq_write_placed extends fdp_stress_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      longint unsigned start_cycle;
      longint unsigned start_bytes;
      real rate;
      be.initial_credits = 64;
      apply_reset();
      start_fn0(4, 4);
      placement_on();
      mem.rd_latency_min = 400;
      mem.rd_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 40;
      for (int i = 0; i < 96; i++) begin
        logic [15:0] pid = PID_W'(((i % FDP_GROUPS) << 12) | ((i / FDP_GROUPS) % FDP_NS_HANDLES));
        hal_tb_cmd cmd = host.placed_cmd(0, 1 + i % 4, OPC_IO_WRITE, 256 * i, 255, DTYPE_PLACEMENT, pid);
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
      $display("measure: sequential 128 KiB placed writes, 400-cycle read latency: %0.1f bytes per cycle (target at least 40)",
               rate);
      tb_check(rate >= 40.0, $sformatf("sequential placed writes at %0.1f bytes per cycle", rate));
      foreach (cmds[i]) host.wait_done(cmds[i]);
      for (int g = 0; g < FDP_GROUPS; g++)
        tb_check(model.fdp.placed_by_group[g] > 0, $sformatf("no write placed in group %0d", g));
    endtask

  endclass

  class test_fdp_status_rate extends fdp_stress_test;

    // beats per cycle of a 128 KiB status read from beat 64 to its last
    task measure(data_form_e form, string what);
      hal_tb_cmd cmd = host.ruh_status_cmd(0, 1, 1, 32'h7FFF, IO_MGMT_MO_RUH, form);
      longint unsigned beat_cycle[$];
      int beats = cmd.length / 64;
      real rate;
      host.submit(cmd);
      for (int i = 0; i < 100000 && beat_cycle.size() < beats; i++) begin
        @(posedge clk);
        if (m_host_wvalid && m_host_wready) beat_cycle.push_back(cycle);
      end
      host.wait_done(cmd);
      expect_status(what, STATUS_SUCCESS);
      if (beat_cycle.size() < beats) begin
        tb_error($sformatf("%s: %0d of %0d data beats seen", what, beat_cycle.size(), beats));
        return;
      end
      rate = real'(beats - 1 - 64) / real'(beat_cycle[beats-1] - beat_cycle[64]);
      $display("measure: 128 KiB RUH Status, %s, host write channel always ready: %0.3f beats per cycle from beat 64 to beat %0d (target 1, at least 0.95)",
               what, rate, beats - 1);
      tb_check(rate >= 0.95, $sformatf("%s: status data at %0.3f beats per cycle", what, rate));
    endtask

    virtual task run();
      start_fn0();
      placement_on();
      mem.w_ready_pct = 100;
      mem.aw_ready_pct = 100;
      mem.wr_latency_min = 10;
      mem.wr_latency_max = 40;
      measure(FORM_AUTO_PRP, "PRP list");
      measure(FORM_SGL_DATA, "one SGL data block");
    endtask

  endclass

  class test_fdp_flood_varied_latency extends fdp_stress_test;

    logic [3:0] dtype = DTYPE_PLACEMENT;
    string what = "placed write zeroes with PID 2000h";
    int invalid;
    longint unsigned window_start;
    longint unsigned window_end;
    bit window_done;

    // function 0 with 8 sqs of 1,024 entries on 2 cqs of 4,096 that raise
    // no interrupts, so every sq takes its whole share at once and no cq
    // fills before the head doorbells
    task bring_up_deep();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11(32'h0001_0007));
      for (int q = 1; q <= 2; q++) host.create_cq(0, q, 4096, 0, 0);
      for (int q = 1; q <= 8; q++) host.create_sq(0, q, 1024, (q - 1) % 2 + 1);
      host.set_features(.fn(0), .fid(FID_ARBITRATION), .cdw11(32'h0000_0003));
      fw.weight(0, 8);
      fw.fdp_standard(1, 2, 64);
    endtask

    // commands in turn across the sqs, a one-block write zeroes when the
    // serial is even and I/O Management Receive MO 0h when odd, so that each
    // burst of 8 fetched from one sq is of one kind
    function hal_tb_cmd flood_cmd(int sqid, int serial);
      if (serial % 2 == 1) return host.ruh_status_cmd(0, sqid, 1, 0, IO_MGMT_MO_NONE);
      if (dtype == DTYPE_PLACEMENT) invalid++;
      return host.placed_cmd(0, sqid, OPC_IO_WRITE_ZEROES, u64'(serial), 0, dtype, 16'h2000);
    endfunction

    // cycles of the 500th and 2,500th write zeroes at the back-end command port
    task watch_window();
      int count = 0;
      for (int i = 0; i < 400000 && count < 2500; i++) begin
        @(posedge clk);
        if (be_cmd_valid && be_cmd_ready && be_cmd.kind == BE_CMD_IO && be_cmd.fn == 0 &&
            be_cmd.opcode == OPC_IO_WRITE_ZEROES) begin
          count++;
          if (count == 500) window_start = cycle;
          if (count == 2500) window_end = cycle;
        end
      end
      window_done = 1;
    endtask

    // 750 commands on each sq, every sq rung once all are written
    task flood();
      for (int serial = 0; serial < 6000; serial++) host.submit(flood_cmd(1 + serial % 8, serial), 0);
      window_done = 0;
      fork
        watch_window();
        shape_completions();
      join_none
      for (int sqid = 1; sqid <= 8; sqid++) host.ring_sq(0, sqid);
      while (!window_done) @(posedge clk);
      host.wait_idle();
      foreach (host.active_cqs[i]) if (host.active_cqs[i].unrung > 0) host.ring_cq(host.active_cqs[i]);
    endtask

    // completions leave the back end as they fall due
    virtual task shape_completions();
    endtask

    task check_events();
      logic [31:0] lost;
      int seen;
      fw.fdp_lost_events(lost);
      fw.fdp_check_events();
      seen = fw.count_events(EVT_FDP_INVALID_PID, 0);
      $display("measure: %0d invalid identifiers, %0d events seen, %0d counted in FW_FDP_LOST_EVENTS",
               invalid, seen, lost);
      tb_check(seen + int'(lost) == invalid, $sformatf("%0d events seen and %0d lost for %0d invalid identifiers",
                                                       seen, lost, invalid));
    endtask

    // host ready signals always high with reads answered after 20 cycles,
    // and a back end that takes every command at once
    task set_ports();
      mem.rd_latency_min = 20;
      mem.rd_latency_max = 20;
      mem.ar_ready_pct = 100;
      mem.aw_ready_pct = 100;
      mem.w_ready_pct = 100;
      mem.r_gap_pct = 0;
      mem.b_gap_pct = 0;
      be.cmd_ready_pct = 100;
      be.cpl_gap_pct = 0;
      be.latency_min = 1;
      be.latency_max = 300;
    endtask

    virtual task run();
      real rate = 0.0;
      bring_up_deep();
      set_ports();
      host.auto_head_doorbell = 0;
      flood();
      host.auto_head_doorbell = 1;
      tb_check(window_end > window_start, "fewer than 2,500 write zeroes reached the back end");
      if (window_end > window_start) rate = 4000.0 / real'(window_end - window_start);
      $display("measure: %s and I/O Management Receive MO 0h in turn on 8 sqs, back-end latency 1 to 300 cycles: %0.4f entries decoded per cycle, twice the rate of write zeroes 500 to 2,500 at the back-end command port, %0d cycles (target 0.5)",
               what, rate, window_end - window_start);
      tb_check(rate >= 0.5, $sformatf("decoder at %0.4f entries per cycle with %s (target 0.5)", rate,
                                      what));
      check_events();
    endtask

  endclass

  // the back end holds its completions for 600 cycles, then offers those
  // due for 300 cycles, in turn until the window ends
  class test_fdp_flood_batch_latency extends test_fdp_flood_varied_latency;

    function new();
      what = "placed write zeroes with PID 2000h (completions released in batches)";
    endfunction

    virtual task shape_completions();
      while (!window_done) begin
        be.cpl_gap_pct = 100;
        repeat (600) @(posedge clk);
        be.cpl_gap_pct = 0;
        repeat (300) @(posedge clk);
      end
      be.cpl_gap_pct = 0;
    endtask

  endclass

  class test_decode_flood_varied_latency extends test_fdp_flood_varied_latency;

    function new();
      dtype = DTYPE_NONE;
      what = "write zeroes with DTYPE 0";
    endfunction

  endclass

  function automatic hal_test select_fdp_stress_test(string name);
    case (name)
      "fdp_status_during_update": begin
        test_fdp_status_during_update test = new();
        return test;
      end
      "fdp_commit_during_status": begin
        test_fdp_commit_during_status test = new();
        return test;
      end
      "fdp_commit_during_write": begin
        test_fdp_commit_during_write test = new();
        return test;
      end
      "fdp_event_flood": begin
        test_fdp_event_flood test = new();
        return test;
      end
      "fdp_reset_status": begin
        test_fdp_reset_status test = new();
        return test;
      end
      "fdp_reset_update": begin
        test_fdp_reset_update test = new();
        return test;
      end
      "fdp_ruh_first_cycle": begin
        test_fdp_ruh_first_cycle test = new();
        return test;
      end
      "perf_seq_write_placed": begin
        test_perf_seq_write_placed test = new();
        return test;
      end
      "fdp_status_rate": begin
        test_fdp_status_rate test = new();
        return test;
      end
      "fdp_flood_varied_latency": begin
        test_fdp_flood_varied_latency test = new();
        return test;
      end
      "fdp_flood_batch_latency": begin
        test_fdp_flood_batch_latency test = new();
        return test;
      end
      "decode_flood_varied_latency": begin
        test_decode_flood_varied_latency test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
