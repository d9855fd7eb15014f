  // floods of function 0, waiting order at dispatch and early update completions

  typedef enum int {
    FLOOD_MGMT_RECV,
    FLOOD_DECODE_ERROR,
    FLOOD_FLUSH,
    FLOOD_WRITE
  } flood_mix_e;

  // function 0 floods 64 sqs with one kind of command while function 1 reads
  // 4 KiB at queue depth one; with interrupts every cq of function 0 sends
  // messages on a vector of its own
  class flood_mix_test extends hal_test;

    flood_mix_e mix;
    string what;
    int serial;
    bit load_stop;
    bit load_running;
    bit ringing;
    bit interrupts;

    function new(flood_mix_e mix, string what, bit interrupts = 0);
      this.mix = mix;
      this.what = what;
      this.interrupts = interrupts;
    endfunction

    // 64 sqs on 16 cqs; without interrupts every host write of the flood is a
    // cq entry or its data
    task bring_up_flood_queues();
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11(32'h000F_003F));
      for (int q = 1; q <= 16; q++) host.create_cq(0, q, 256, interrupts ? q : 0, interrupts);
      for (int q = 1; q <= 64; q++) host.create_sq(0, q, 64, (q - 1) % 16 + 1);
    endtask

    // acknowledged entries and messages of the i/o vectors of function 0
    function void io_vector_counts(output longint unsigned entries, output longint unsigned messages);
      entries = 0;
      messages = 0;
      for (int v = 1; v <= 16; v++) begin
        int key = vector_key(0, v);
        if (host_memory.cq_acked_by_vector.exists(key)) entries += host_memory.cq_acked_by_vector[key];
        if (host_memory.msix_count.exists(key)) messages += host_memory.msix_count[key];
      end
    endfunction

    function hal_tb_cmd flood_cmd(int sqid);
      hal_tb_cmd cmd;
      u64 slba = u64'(8 * (serial % 8000));
      serial++;
      case (mix)
        FLOOD_MGMT_RECV: cmd = host.ruh_status_cmd(0, sqid, 1, 0, IO_MGMT_MO_NONE);
        FLOOD_DECODE_ERROR: begin
          cmd = host.new_cmd(0, sqid, 8'h80, "opcode 80");
          cmd.sqe.nsid = 1;
          cmd.nsid = 1;
          host.expect_io(cmd);
        end
        FLOOD_FLUSH: cmd = host.io_cmd(0, sqid, OPC_IO_FLUSH, 0, 0);
        default: cmd = host.io_cmd(0, sqid, OPC_IO_WRITE, slba, 7);
      endcase
      return cmd;
    endfunction

    // up to 512 commands in flight; each sq is refilled by up to 16 and rung
    // once, from a different first sq in every pass
    task flood();
      int first = 0;
      while (!load_stop) begin
        for (int j = 0; j < 64; j++) begin
          hal_tb_sq sq = host.fns[0].sqs[1 + (first + j) % 64];
          int added = 0;
          while (sq.free_slots() > 0 && host.fns[0].outstanding.num() < 512 && added < 16) begin
            host.submit(flood_cmd(sq.qid), 0);
            added++;
          end
          if (added > 0) host.ring_sq(0, sq.qid);
        end
        first = (first + 5) % 64;
        repeat (8) @(posedge clk);
      end
      load_running = 0;
    endtask

    // head doorbells every 128 cycles rather than after every poll, so that
    // the BAR slave keeps up with the tail doorbells
    task ring_heads();
      while (!load_stop) begin
        repeat (128) @(posedge clk);
        foreach (host.active_cqs[i]) if (host.active_cqs[i].unrung > 0) host.ring_cq(host.active_cqs[i]);
      end
      ringing = 0;
    endtask

    virtual task run();
      real alone;
      real flooded;
      longint unsigned start_cycle;
      longint unsigned start_done;
      longint unsigned entries[2];
      longint unsigned messages[2];
      real rate;
      string sign;
      boot();
      setup_function(0, 0, 64, 0, 16, 0, 17, 64, 1024, 8, 64);
      setup_function(1, 64, 1, 16, 1, 17, 2, 64, 1024, 8, 64);
      fw.weight(0, 64);
      fw.weight(1, 64);
      fw.rd_limit(0, 0);
      host.cmd_timeout = 2_000_000;
      bring_up_flood_queues();
      bring_up(1, 1, 1);
      host.set_features(.fn(0), .fid(FID_ARBITRATION), .cdw11(32'h0000_0003));
      be.latency_min = 500;
      be.latency_max = 500;
      qd1_latency(1, 1, 20, alone);

      // the flood, then function 1 once it has settled
      load_stop = 0;
      load_running = 1;
      ringing = 1;
      host.auto_head_doorbell = 0;
      fork
        flood();
        ring_heads();
      join_none
      repeat (5000) @(posedge clk);
      start_cycle = cycle;
      start_done = host.completed;
      io_vector_counts(entries[0], messages[0]);
      qd1_latency(1, 1, 20, flooded);
      rate = 100.0 * real'(host.completed - start_done - 20) / real'(cycle - start_cycle);
      io_vector_counts(entries[1], messages[1]);
      load_stop = 1;
      while (load_running || ringing) @(posedge clk);
      host.auto_head_doorbell = 1;

      sign = (flooded >= alone) ? "+" : "";
      $display("measure: %s from 64 sqs of fn 0 (%0.1f completions per 100 cycles): QD1 4 KiB read latency of fn 1 %0.1f cycles alone, %0.1f under the flood, %s%0.1f%% (target at most +25%%)",
               what, rate, alone, flooded, sign, 100.0 * (flooded - alone) / alone);
      if (interrupts) begin
        $display("measure: %0d msi-x messages of fn 0 for %0d cq entries while fn 1 was measured",
                 messages[1] - messages[0], entries[1] - entries[0]);
        tb_check(messages[1] > messages[0], "no msi-x message of fn 0 during the flood");
      end
      tb_check(flooded <= 1.25 * alone, $sformatf("%s: fn 1 latency %0.1f against %0.1f alone", what,
                                                  flooded, alone));
      host.wait_idle();
    endtask

  endclass

  // each of four functions keeps commands waiting at dispatch for a
  // translation row or a status job place; freed room must go round robin
  // over the waiting functions
  class test_fdp_wait_order extends hal_test;

    localparam int Functions = 4;
    // a command counts as waiting at dispatch this long after its fetch
    localparam int DecodeMargin = 128;

    bit load_stop;
    int load_running;
    bit status_phase;
    hal_tb_cmd phase_cmds[Functions][$];
    int order[$];
    // per turn, the commands of each function waiting just before it
    int waiting[$];
    int served[Functions];

    // kept busy with commands of the phase; function 0 puts a 4 KiB read
    // before each, so that its commands of the phase reach dispatch fresh
    task keep_busy(int fn, int depth);
      hal_tb_cmd inflight[$];
      int count = 0;
      while (!load_stop) begin
        hal_tb_cmd cmd;
        int sqid = 1 + count % 4;
        for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        if (inflight.size() >= depth || host.fns[fn].sqs[sqid].free_slots() == 0) begin
          @(posedge clk);
          continue;
        end
        if (fn == 0 && count % 2 == 0)
          cmd = host.io_cmd(0, sqid, OPC_IO_READ, u64'(8 * (count % 4096)), 7);
        else if (status_phase) begin
          cmd = host.ruh_status_cmd(fn, sqid, 1, 32'd511);
          phase_cmds[fn].push_back(cmd);
        end else begin
          pid_q_t pids;
          for (int i = 0; i < 4; i++)
            pids.push_back(PID_W'((((count + i) % FDP_GROUPS) << 12) | ((count + 3 * i) % 8)));
          cmd = host.ruh_update_cmd(fn, sqid, 1, pids);
          phase_cmds[fn].push_back(cmd);
        end
        count++;
        host.submit(cmd);
        inflight.push_back(cmd);
      end
      foreach (inflight[k]) host.wait_done(inflight[k]);
      load_running--;
    endtask

    // commands of the phase fetched a while ago, less the updates served; a
    // status read leaves the list when its data starts
    function void snapshot(int fn);
      for (int f = 0; f < Functions; f++) begin
        int fetched = 0;
        for (int i = 0; i < phase_cmds[f].size(); i++)
          if (phase_cmds[f][i].fetch_cycle != 0 && phase_cmds[f][i].fetch_cycle + DecodeMargin <= cycle)
            fetched++;
        waiting.push_back(status_phase ? fetched : fetched - served[f]);
      end
      order.push_back(fn);
      served[fn]++;
    endfunction

    function bit data_hits(hal_tb_cmd cmd, u64 address);
      foreach (cmd.data_regions[i])
        if (address + 63 >= cmd.data_regions[i].base &&
            address < cmd.data_regions[i].base + cmd.data_regions[i].size)
          return 1;
      return 0;
    endfunction

    // updates in the order they reach the back end, status reads in the
    // order their data starts, which is the order of their jobs
    task watch(int count);
      while (order.size() < count) begin
        @(posedge clk);
        if (!status_phase && be_cmd_valid && be_cmd_ready && be_cmd.kind == BE_CMD_IO &&
            be_cmd.opcode == OPC_IO_MGMT_SEND)
          snapshot(int'(be_cmd.fn));
        if (status_phase && m_host_awvalid && m_host_awready)
          for (int f = 0; f < Functions; f++) begin
            int hit = -1;
            for (int i = 0; i < phase_cmds[f].size() && hit < 0; i++)
              if (phase_cmds[f][i].fetch_cycle != 0 && data_hits(phase_cmds[f][i], m_host_awaddr))
                hit = i;
            if (hit >= 0) begin
              snapshot(f);
              phase_cmds[f].delete(hit);
            end
          end
      end
    endtask

    // gaps between turns of a function that waited all along; a status job
    // waits only behind the jobs already queued, so it needs more ahead
    function void judge(string what, int skip, int ahead);
      int worst[Functions];
      int last[Functions];
      int judged = 0;
      foreach (last[f]) last[f] = -1;
      for (int k = skip; k < order.size(); k++) begin
        int fn = order[k];
        if (last[fn] >= 0) begin
          bit all_along = 1;
          for (int j = last[fn] + 1; j <= k; j++) if (waiting[Functions * j + fn] < ahead) all_along = 0;
          if (all_along) begin
            string between = "";
            judged++;
            if (k - last[fn] > worst[fn]) worst[fn] = k - last[fn];
            for (int j = last[fn]; j <= k; j++) between = {between, $sformatf(" %0d", order[j])};
            tb_check(k - last[fn] <= Functions,
                     $sformatf("%s: fn %0d served at turn %0d, %0d turns after its previous one, waiting all along with %0d functions (fns served:%s)",
                               what, fn, k, k - last[fn], Functions, between));
          end
        end
        last[fn] = k;
      end
      $display("measure: %s: turns of a waiting function at most %0d, %0d, %0d and %0d apart for fns 0 to 3 (bound %0d), %0d gaps judged of %0d turns",
               what, worst[0], worst[1], worst[2], worst[3], Functions, judged, order.size() - skip);
      tb_check(judged > 20, $sformatf("%s: only %0d gaps with the function waiting all along", what,
                                      judged));
    endfunction

    task phase(bit status, int count);
      status_phase = status;
      order.delete();
      waiting.delete();
      foreach (served[f]) served[f] = 0;
      load_stop = 0;
      load_running = Functions;
      for (int f = 0; f < Functions; f++) begin
        automatic int fn = f;
        fork
          keep_busy(fn, fn == 0 ? 8 : 10);
        join_none
      end
      watch(count);
      load_stop = 1;
      while (load_running > 0) @(posedge clk);
      for (int f = 0; f < Functions; f++) phase_cmds[f].delete();
    endtask

    virtual task run();
      boot();
      for (int f = 0; f < Functions; f++) setup_function(f, 4 * f, 4, 2 * f, 2, 3 * f, 3);
      for (int f = 0; f < Functions; f++) bring_up(f, 4, 2);
      fw.fdp_standard(FDP_GROUPS, 4, 64);
      fw.fdp_commit(0, 8, 32'h7654_3210);

      // every translation row held for 2,000 cycles
      be.latency_min = 2000;
      be.latency_max = 2000;
      phase(0, 200);
      judge("RUH Update waiting for a translation row", 32, 1);

      // status transfers at a fifth of the host write rate
      be.latency_min = 100;
      be.latency_max = 200;
      mem.w_ready_pct = 20;
      phase(1, 160);
      mem.w_ready_pct = 100;
      judge("RUH Status waiting for a job place", 16, 5);
    endtask

  endclass

  // the back end completes each update after its first packet; every
  // identifier that follows must still be translated from its own row
  class test_fdp_update_early_complete extends hal_test;

    int dispatched;
    int beside_tail;
    longint unsigned identifiers;
    bit load_stop;
    bit toggling;
    int commits;

    task watch_dispatch();
      forever begin
        @(posedge clk);
        if (be_cmd_valid && be_cmd_ready && be_cmd.kind == BE_CMD_IO &&
            be_cmd.opcode == OPC_IO_MGMT_SEND) begin
          dispatched++;
          if (be.tails_open > 0) beside_tail++;
        end
      end
    endtask

    // namespace 1 between two rows of eight handles, so that every
    // identifier stays valid and only its RUHID depends on the row
    task toggle_rows();
      while (!load_stop) begin
        repeat ($urandom_range(600, 100)) @(posedge clk);
        if (load_stop) break;
        commits++;
        fw.fdp_commit(0, 8, (commits % 2) ? 32'h0123_4567 : 32'h7654_3210);
      end
      toggling = 0;
    endtask

    task update_load(int count);
      hal_tb_cmd inflight[$];
      for (int i = 0; i < count; i++) begin
        int fn = i % 2;
        int sqid = 1 + (i / 2) % 4;
        int npid = 767 + (37 * i) % 600;
        pid_q_t pids;
        hal_tb_cmd cmd;
        for (int k = 0; k <= npid; k++)
          pids.push_back(PID_W'(($urandom_range(FDP_GROUPS - 1) << 12) | $urandom_range(7)));
        cmd = host.ruh_update_cmd(fn, sqid, 1 + (i / 2) % 2, pids);
        while (inflight.size() >= 24 || host.fns[fn].sqs[sqid].free_slots() == 0) begin
          @(posedge clk);
          for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        end
        identifiers += npid + 1;
        host.submit(cmd);
        inflight.push_back(cmd);
      end
      foreach (inflight[k]) host.wait_done(inflight[k]);
    endtask

    virtual task run();
      longint unsigned ids_before;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 8, 4);
      bring_up(1, 4, 2);
      fw.fdp_standard(FDP_GROUPS, 4, 16'hFFFF);
      fw.fdp_commit(0, 8, 32'h7654_3210);
      fw.fdp_commit(1, 8, 32'hFEDC_BA98);
      be.update_early_bytes = CHUNK_BYTES;
      be.latency_min = 20;
      be.latency_max = 60;
      mem.rd_latency_min = 200;
      mem.rd_latency_max = 400;
      ids_before = be.update_ids;
      fork
        watch_dispatch();
      join_none
      load_stop = 0;
      toggling = 1;
      fork
        toggle_rows();
      join_none
      update_load(120);
      load_stop = 1;
      while (toggling) @(posedge clk);
      be.update_early_bytes = 0;

      $display("measure: %0d updates with %0d identifiers, %0d completed by the back end before their data ended, %0d beats after such a completion, %0d of %0d dispatches while such data was open, %0d row commits",
               120, identifiers, be.early_updates, be.tail_beats, beside_tail, dispatched, commits);
      tb_check(be.update_ids - ids_before == identifiers,
               $sformatf("the back end checked %0d of %0d identifiers", be.update_ids - ids_before,
                         identifiers));
      tb_check(be.early_updates > 0 && be.tail_beats > 0, "no update data came after its completion");
      tb_check(beside_tail > 0, "no update was dispatched while the data of an early completion was open");
      tb_check(commits > 0, "no row was committed during the updates");
    endtask

  endclass

  function automatic hal_test select_flood_test(string name);
    case (name)
      "flood_mgmt_recv": begin
        flood_mix_test test = new(FLOOD_MGMT_RECV, "I/O Management Receive MO 0h");
        return test;
      end
      "flood_mgmt_recv_msix": begin
        flood_mix_test test = new(FLOOD_MGMT_RECV, "I/O Management Receive MO 0h with interrupts", 1);
        return test;
      end
      "flood_decode_error": begin
        flood_mix_test test = new(FLOOD_DECODE_ERROR, "opcode 80h, failing decode");
        return test;
      end
      "flood_flush": begin
        flood_mix_test test = new(FLOOD_FLUSH, "flushes");
        return test;
      end
      "flood_write": begin
        flood_mix_test test = new(FLOOD_WRITE, "4 KiB writes");
        return test;
      end
      "fdp_wait_order": begin
        test_fdp_wait_order test = new();
        return test;
      end
      "fdp_update_early_complete": begin
        test_fdp_update_early_complete test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
