  // steps shared by the tests

  bit irq_exact[NUM_FN];
  longint unsigned test_start_cycle;
  int unsigned merged_messages;

  initial foreach (irq_exact[f]) irq_exact[f] = 1;

  // the steps are class methods so that each compiles once rather than into
  // every test that calls it
  class hal_tb_steps;

    task boot();
      fw.wait_tags_ready();
      fw.write(FW_IRQ_ENABLE, 3);
      fw.namespace(0, 64'h10_0000, 9);
      fw.namespace(1, 64'h4_0000, 12);
      for (int f = 0; f < NUM_FN; f++) begin
        fw.feature_default(f, FW_FEAT_ARB_DEFAULT, FID_ARBITRATION, 32'h0000_0003);
        fw.feature_default(f, FW_FEAT_PM_DEFAULT, FID_POWER_MGMT, 32'h0);
        fw.feature_default(f, FW_FEAT_VWC_DEFAULT, FID_VWC, 32'h0);
        fw.feature_default(f, FW_FEAT_IC_DEFAULT, FID_INT_COALESCING, 32'h0);
        fw.feature_default(f, FW_FEAT_APST_DEFAULT, FID_APST, 32'h0);
        fw.feature_default(f, FW_FEAT_HCTM_DEFAULT, FID_HCTM, 32'h0);
        fw.write(FW_FEAT_BASE + FW_ADDR_W'(f * FW_FEAT_FN_STRIDE) + FW_ADDR_W'(FW_FEAT_SAVED_VALID),
                 0);
      end
      test_start_cycle = cycle;
    endtask

    // resources of one function: queues, vectors and slots
    task setup_function(int fn, int sq_base, int sq_count, int cq_base, int cq_count,
                                  int vec_base, int vec_count, int tag_min = 32, int tag_max = 1024,
                                  int seg_min = 2, int seg_max = 64);
      fw.grant(fn, sq_base, sq_count, cq_base, cq_count, vec_base, vec_count);
      fw.quota(fn, tag_min, tag_max, seg_min, seg_max);
      fw.attach(fn, 16'h0003);
      begin
        logic [31:0] value;
        fw.read(FW_CFG_ERROR, value);
        tb_check(value == 0, $sformatf("FW_CFG_ERROR %h after the grants of fn %0d", value, fn));
        fw.fn_read(fn, FW_FN_VEC_GRANT, value);
        tb_check(value == ((vec_count << 16) | vec_base),
                 $sformatf("fn %0d vector grant reads %h", fn, value));
        fw.fn_read(fn, FW_FN_SQ_GRANT, value);
        tb_check(value == ((sq_count << 16) | sq_base), $sformatf("fn %0d sq grant reads %h", fn, value));
      end
    endtask

    // enabled function with its i/o queues, sq q completing on cq (q - 1) % ncq + 1
    task bring_up(int fn, int nsq, int ncq, int sq_entries = 64, int cq_entries = 64,
                            int ams = 0);
      host.enable(fn, 32, 32, 0, ams);
      host.set_features(.fn(fn), .fid(FID_NUM_QUEUES), .cdw11(((ncq - 1) << 16) | (nsq - 1)));
      for (int q = 1; q <= ncq; q++) host.create_cq(fn, q, cq_entries);
      for (int q = 1; q <= nsq; q++) host.create_sq(fn, q, sq_entries, (q - 1) % ncq + 1);
    endtask

    // the usual start: function 0 with 8 sqs, 4 cqs and 5 vectors
    task start_fn0(int nsq = 8, int ncq = 4);
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      bring_up(0, nsq, ncq);
    endtask

    task report_outstanding();
      int shown = 0;
      foreach (host.fns[f])
        foreach (host.fns[f].outstanding[key]) begin
          hal_tb_cmd cmd = host.fns[f].outstanding[key];
          if (shown++ < 12)
            $display("  outstanding: %s submitted at cycle %0d", cmd.describe(), cmd.submit_cycle);
        end
    endtask

    // every vector that got an entry gets a message after its last entry; a
    // count below one message per entry is reported, and the tests that send
    // entries one at a time check that count exactly
    task check_interrupts();
      foreach (host.fns[f]) begin
        if (!host.fns[f].enabled || !irq_exact[f]) continue;
        for (int v = 0; v < model.fc[f].vec_count; v++) begin
          int key = vector_key(f, v);
          longint unsigned entries = host_memory.cq_acked_by_vector.exists(key) ?
              host_memory.cq_acked_by_vector[key] : 0;
          longint unsigned messages = host_memory.msix_count.exists(key) ? host_memory.msix_count[key] : 0;
          if (entries == messages || !mem.last_entry_cycle.exists(key)) continue;
          tb_check(messages > 0 && mem.msix_last_cycle[key] >= mem.last_entry_cycle[key],
                   $sformatf("fn %0d vector %0d: no message after its last entry", f, v));
          if (messages != entries) begin
            merged_messages += entries - messages;
            $display("measure: fn %0d vector %0d: %0d messages for %0d entries", f, v, messages,
                     entries);
          end
        end
      end
    endtask

    function bit interrupts_settled();
      foreach (host.fns[f]) begin
        if (!host.fns[f].enabled || !irq_exact[f]) continue;
        for (int v = 0; v < model.fc[f].vec_count; v++) begin
          int key = vector_key(f, v);
          longint unsigned entries = host_memory.cq_acked_by_vector.exists(key) ?
              host_memory.cq_acked_by_vector[key] : 0;
          longint unsigned messages = host_memory.msix_count.exists(key) ? host_memory.msix_count[key] : 0;
          if (entries != messages && mem.last_entry_cycle.exists(key) &&
              (!mem.msix_last_cycle.exists(key) || mem.msix_last_cycle[key] < mem.last_entry_cycle[key]))
            return 0;
        end
      end
      return 1;
    endfunction

    task finish_test();
      host.wait_idle();
      repeat (300) @(posedge clk);
      // a message leaves only after its entry's write response, so the wait
      // covers two host write latencies
      for (int i = 0; i < 20 + 2 * mem.wr_latency_max / 100 && !interrupts_settled(); i++)
        repeat (100) @(posedge clk);
      check_interrupts();
      if (model.fdp.placed.size() > 0 || model.fdp.seen.size() > 0) fw.fdp_check_events();
      $display("summary: %0d completions, %0d checks, host reads %0d writes %0d, back end %0d commands",
               host.completed, check_count, mem.reads_accepted, mem.writes_accepted, be.commands);
      if (error_count == 0 && check_count > 0) $display("TEST PASSED");
      else begin
        if (check_count == 0) $display("ERROR: no check ran");
        $error("TEST FAILED: %0d errors", error_count);
      end
      $finish;
    endtask

    task expect_status(string what, hal_status_t expected);
      tb_check(host.last_status == expected, $sformatf("%s: status %s, expected %s", what,
                                                       status_text(host.last_status),
                                                       status_text(expected)));
    endtask

    task expect_dw0(string what, logic [31:0] expected);
      tb_check(host.last_dw0 == expected, $sformatf("%s: dw0 %h, expected %h", what, host.last_dw0,
                                                    expected));
    endtask

    // a write followed by a read of the same blocks
    task write_read(int fn, int sqid, u64 slba, int nlb, int nsid = 1, int offset = 0,
                              int form = 0, int list_offset = 0);
      host.io(fn, sqid, OPC_IO_WRITE, slba, nlb, nsid, offset, data_form_e'(form),
              list_offset);
      expect_status($sformatf("write lba %0d", slba), STATUS_SUCCESS);
      host.io(fn, sqid, OPC_IO_READ, slba, nlb, nsid, offset, data_form_e'(form),
              list_offset);
      expect_status($sformatf("read lba %0d", slba), STATUS_SUCCESS);
    endtask

  endclass

  hal_tb_steps steps = new();

  // tests are classes so that each body compiles into a function of its own
  virtual class hal_test extends hal_tb_steps;
    pure virtual task run();
  endclass

  // tests that time events on the host port
  virtual class watched_test extends hal_test;

    bit watching;
    int fetch_fn_log[$];
    bit log_fetch_fn;
    u64 aw_queue[int][$];
    u64 watch_cq_base;
    u64 watch_cq_end;
    u64 watch_message_line;
    longint unsigned entry_ack_cycles[$];
    longint unsigned message_aw_cycles[$];
    longint unsigned message_ack_cycles[$];

    // host port monitor: fetched entries by function, and the handshakes of
    // one cq's entry writes and of one vector's messages
    task watch_host();
      watching = 1;
      forever begin
        @(posedge clk);
        if (!rst_n) continue;
        if (log_fetch_fn && m_host_arvalid && m_host_arready)
          for (int b = 0; b <= int'(m_host_arlen); b++) fetch_fn_log.push_back(int'(m_host_aruser));
        if (m_host_awvalid && m_host_awready) begin
          aw_queue[int'(m_host_awid)].push_back(m_host_awaddr);
          if (m_host_awaddr == watch_message_line) message_aw_cycles.push_back(cycle);
        end
        if (m_host_bvalid && m_host_bready && aw_queue.exists(int'(m_host_bid)) &&
            aw_queue[int'(m_host_bid)].size() > 0) begin
          u64 address = aw_queue[int'(m_host_bid)].pop_front();
          if (address >= watch_cq_base && address < watch_cq_end) entry_ack_cycles.push_back(cycle);
          if (address == watch_message_line) message_ack_cycles.push_back(cycle);
        end
      end
    endtask

    task start_watch();
      if (watching) return;
      fork
        watch_host();
      join_none
      #0;
    endtask

  endclass
