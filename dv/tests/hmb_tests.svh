  // host memory buffer tests share the start of function 0, the buffer
  // limits and the random accesses of the back end
  virtual class hmb_test extends hal_test;
    hal_tb_hmb_list list;
    string name = "buffer";

    // function 0 at the given mps with two sqs, then the buffer limits
    task hmb_start(int mps = 0, int hmmin = 1, int hmmaxd = 32, bit hmnar = 0, int hmminds = 1);
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      fn0_up(mps);
      fw.hmb_limits(hmmin, hmminds, hmmaxd, hmnar);
    endtask

    task fn0_up(int mps);
      host.enable(0, 32, 32, mps);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11(32'h0001_0001));
      host.create_cq(0, 1, 64);
      host.create_cq(0, 2, 64);
      host.create_sq(0, 1, 64, 1);
      host.create_sq(0, 2, 64, 2);
    endtask

    // count sizes from 1 to most pages, a fixed mix for the seed
    static function void mixed_pages(int count, int most, ref int unsigned pages[$]);
      pages.delete();
      for (int i = 0; i < count; i++) pages.push_back($urandom_range(most, 1));
    endfunction

    function hal_tb_hmb_list mixed_list(int count, int most, int mps = 0, int list_offset = 0);
      int unsigned pages[$];
      mixed_pages(count, most, pages);
      return host.hmb_list(mps, pages, list_offset);
    endfunction

    task enable_buffer(hal_tb_hmb_list with_list, bit mr = 0, bit hmnare = 0,
                       bit want_returned = 0);
      host.hmb_set(0, 1, with_list, mr, hmnare);
      expect_status("buffer enable", STATUS_SUCCESS);
      tb_check(model.hmb.last_returned == want_returned,
               $sformatf("the model reports the enable as %sreturned, the test expects %sreturned",
                         model.hmb.last_returned ? "" : "not ", want_returned ? "" : "not "));
      fw.wait_event(EVT_HMB_ENABLED, 0, model.hmb.enables, 2000);
      fw.hmb_check_registers();
    endtask

    task disable_buffer();
      host.hmb_set(0, 0);
      expect_status("buffer disable", STATUS_SUCCESS);
      fw.hmb_check_registers();
    endtask

    // count random accesses over the buffer with up to depth outstanding
    task traffic(int count, int write_pct = 50, int admin_pct = 0, int depth = 16, u64 span = 0);
      if (span == 0) span = model.hmb.buffer_bytes();
      if (span == 0) span = 65536;
      for (int i = 0; i < count; i++) begin
        while (hmb_port.outstanding() >= depth) @(posedge clk);
        hmb_port.post(hmb_port.random_req(span, write_pct, admin_pct));
      end
    endtask

    task wait_req(hal_tb_hmb_req req, int limit = 50000);
      int waited = 0;
      while (!req.done && !req.lost && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      tb_check(req.done, $sformatf("%s not answered after %0d cycles", req.describe(), limit));
    endtask

    function void expect_req(hal_tb_hmb_req req, hal_hmb_status_e status);
      tb_check(req.done && req.status == status && (req.write || !req.any_status(HMB_SUCCESS) ||
               status == HMB_SUCCESS),
               $sformatf("%s: %s, expected %s", req.describe(), req.done ? req.status.name() :
                         "unanswered", status.name()));
    endfunction

    // one access, answered, with the given status
    task access(bit write, u64 offset, int length, hal_hmb_status_e status, bit admin = 0);
      hal_tb_hmb_req req = hmb_port.issue(write, offset, length, admin);
      wait_req(req);
      expect_req(req, status);
    endtask

    // no region of the list touched so far
    function void expect_untouched(string what, hal_tb_hmb_list of = null);
      if (of == null) of = list;
      foreach (of.regions[i])
        tb_check(of.regions[i].fetch_count == 0 && of.regions[i].bytes_written == 0,
                 $sformatf("%s: the block touched %s", what, of.regions[i].name));
    endfunction

    task hmb_finish();
      hmb_port.wait_quiet();
      repeat (200) @(posedge clk);
      if (model.hmb.ehm) hmb_port.check_placement();
      model.hmb.check_events_done();
      fw.hmb_check_registers();
      hmb_port.report(name);
    endtask
  endclass

  class test_hmb_enable extends hmb_test;
    int count;

    function new(int count_);
      count = count_;
    endfunction

    virtual task run();
      hmb_start();
      list = mixed_list(count, (count == 1) ? 4 : 6, 0, 16 * $urandom_range(200));
      enable_buffer(list);
      host.hmb_get(0, 0);
      traffic(60 * count + 100, 50, 10);
      hmb_port.wait_quiet();
      hmb_port.check_placement();
      disable_buffer();
      host.hmb_get(0, 0);
      if (count < 32) begin
        // returned, with the contents the back end left
        enable_buffer(list, 1, 0, 1);
        traffic(100, 30);
        hmb_port.wait_quiet();
        disable_buffer();
      end else begin
        // the same count of descriptors at 16 KiB pages
        host.disable_fn(0);
        fn0_up(2);
        list = mixed_list(count, 3, 2);
        enable_buffer(list);
        traffic(60 * count, 50, 10);
        hmb_port.wait_quiet();
        hmb_port.check_placement();
        disable_buffer();
      end
      hmb_finish();
    endtask
  endclass

  class test_hmb_refusals extends hmb_test;

    task refused(string what, hal_status_t want, int fn = 0, bit sv = 0, longint hsize = -1,
                 longint count = -1, hal_tb_hmb_list with_list = null);
      host.hmb_set(fn, 1, (with_list == null) ? list : with_list, 0, 0, sv, hsize, count);
      expect_status(what, want);
      tb_check(model.hmb.phase == HMB_OFF || model.hmb.phase == HMB_ON,
               $sformatf("%s: the model is left in phase %s", what, model.hmb.phase.name()));
      expect_untouched(what, (with_list == null) ? list : with_list);
    endtask

    virtual task run();
      hal_tb_hmb_list bad;
      hal_tb_cmd first;
      hal_tb_cmd second;
      int unsigned pages[$] = '{2, 3, 1, 4};
      hmb_start(0, 4, 8);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      host.enable(1);
      list = host.hmb_list(0, pages);

      // checks before the list read
      refused("HMDLEC 0", status_generic(SC_INVALID_FIELD), 0, 0, -1, 0);
      refused("HMDLEC above HMMAXD", status_generic(SC_INVALID_FIELD), 0, 0, -1, 9);
      refused("HSIZE 0", status_generic(SC_INVALID_FIELD), 0, 0, 0);
      refused("HSIZE below HMMIN", status_generic(SC_INVALID_FIELD), 0, 0, 3);
      refused("HSIZE beyond 2^40", status_generic(SC_INVALID_FIELD), 0, 0, (longint'(1) << 28) + 1);
      refused("SV set", status_specific(SC_FEATURE_NOT_SAVEABLE), 0, 1);
      refused("virtual function", status_generic(SC_INVALID_FIELD), 1);
      host.hmb_get(1, 0);
      steps.expect_status("get on a virtual function", status_generic(SC_INVALID_FIELD));
      tb_check(list.regions[0].fetch_count == 0, "a refused enable read the list");

      // checks of the entries
      pages = '{2, 0, 1, 4};
      bad = host.hmb_list(0, pages);
      refused("zero BSIZE", status_generic(SC_INVALID_FIELD), 0, 0, -1, -1, bad);
      pages = '{2, 3, 1, 4};
      bad = host.hmb_list(0, pages);
      bad.descs[2].badd += 64'h200;
      bad.store();
      refused("BADD off the page", status_generic(SC_INVALID_FIELD), 0, 0, -1, -1, bad);
      refused("sum unequal", status_generic(SC_INVALID_FIELD), 0, 0, 11);
      fw.hmb_check_registers();

      // sequence errors
      enable_buffer(list);
      refused("enable while enabled", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      fw.hmb_release_delay = 3000;
      host.hmb_set_submit(first, 0, 0);
      repeat (500) @(posedge clk);
      host.hmb_set_submit(second, 0, 1, list);
      host.hmb_set_finish(second);
      steps.expect_status("enable during a disable", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      host.hmb_set_submit(second, 0, 0);
      host.hmb_set_finish(second);
      steps.expect_status("disable during a disable", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      host.hmb_set_finish(first);
      steps.expect_status("disable", STATUS_SUCCESS);
      fw.hmb_release_delay = 50;

      // a set while the list read waits on a slow host
      bad = host.hmb_list(0, pages);
      mem.slow_read_lines[bad.list_addr >> 6] = 3000;
      host.hmb_set_submit(first, 0, 1, bad);
      repeat (600) @(posedge clk);
      host.hmb_set_submit(second, 0, 1, list);
      host.hmb_set_finish(second);
      steps.expect_status("enable during an enable", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      host.hmb_set_submit(second, 0, 0);
      host.hmb_set_finish(second);
      steps.expect_status("disable during an enable", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      host.hmb_set_finish(first);
      steps.expect_status("slow enable", STATUS_SUCCESS);
      disable_buffer();
      host.hmb_set(0, 0);
      steps.expect_status("disable while disabled", STATUS_SUCCESS);
      hmb_finish();
    endtask
  endclass

  class test_hmb_list_error extends hmb_test;

    virtual task run();
      hal_tb_cmd cmd;
      hmb_start();
      list = mixed_list(6, 3);

      // a failed enable drops the kept record
      enable_buffer(list);
      disable_buffer();
      host_memory.read_error_lines[(list.list_addr >> 6) + 1] = 1;
      host.hmb_set(0, 1, list, 1);
      steps.expect_status("list read error", status_generic(SC_DATA_TRANSFER_ERROR));
      expect_untouched("list read error");
      fw.hmb_check_registers();
      // the command must be fetched before the clear, so the enable is cleared
      // a few cycles after the fetch has landed and before the list read
      host.hmb_set_submit(cmd, 0, 1, list, 1);
      while (cmd.fetch_cycle == 0) @(posedge clk);
      while (!host.fns[0].sqs[0].slots[cmd.sq_slot].landed) @(posedge clk);
      repeat (4) @(posedge clk);
      host.bme_o[0] = 1'b0;
      model.hmb.fail_pending();
      cmd.exp_status = status_generic(SC_DATA_TRANSFER_ERROR);
      repeat (400) @(posedge clk);
      host.bme_o[0] = 1'b1;
      host.hmb_set_finish(cmd);
      steps.expect_status("list read with bus master enable clear", status_generic(SC_DATA_TRANSFER_ERROR));
      enable_buffer(list, 1, 0, 0);
      traffic(100);
      hmb_finish();
    endtask
  endclass

  class test_hmb_return extends hmb_test;

    // the list at a new address with the same entries
    function hal_tb_hmb_list moved(hal_tb_hmb_list from);
      hal_tb_hmb_list copy = new();
      copy.mps = from.mps;
      copy.list_addr = host.alloc(HMB_LIST_BYTES, 4096) + 64'h40;
      copy.descs = from.descs;
      copy.regions = from.regions;
      copy.store();
      return copy;
    endfunction

    virtual task run();
      hal_tb_hmb_list other;
      int unsigned pages[$];
      hmb_start();
      mixed_pages(5, 3, pages);
      // pages at 8 KiB boundaries so that the same entries are valid at mps 1
      list = host.hmb_list(1, pages);
      list.mps = 0;
      enable_buffer(list, 1, 0, 0);
      traffic(150, 70);
      hmb_port.wait_quiet();
      disable_buffer();
      enable_buffer(list, 1, 0, 1);
      traffic(150, 30);
      hmb_port.wait_quiet();
      disable_buffer();

      // one descriptor changed
      list.descs[3].badd = host.alloc(u64'(list.descs[3].bsize) * 8192, 8192);
      list.regions[3] = host_memory.add(list.descs[3].badd, u64'(list.descs[3].bsize) * 4096,
                                        RG_HMB, 0, "buffer descriptor 3 moved");
      list.store();
      enable_buffer(list, 1, 0, 0);
      traffic(50);
      hmb_port.wait_quiet();
      disable_buffer();

      // another size
      list.descs[4].bsize += 1;
      list.store();
      enable_buffer(list, 1, 0, 0);
      hmb_port.wait_quiet();
      disable_buffer();

      // another list address, then MR clear, then a return
      other = moved(list);
      enable_buffer(other, 1, 0, 0);
      disable_buffer();
      enable_buffer(other, 0, 0, 0);
      disable_buffer();
      enable_buffer(other, 1, 0, 1);
      traffic(100);
      hmb_port.wait_quiet();
      disable_buffer();

      // another page size with the same entries
      host.disable_fn(0);
      fn0_up(1);
      other.mps = 1;
      foreach (other.descs[i])
        other.regions[i] = host_memory.add(other.descs[i].badd, u64'(other.descs[i].bsize) * 8192,
                                           RG_HMB, 0, $sformatf("buffer descriptor %0d at 8 KiB", i));
      enable_buffer(other, 1, 0, 0);
      traffic(100);
      hmb_finish();
    endtask
  endclass

  class test_hmb_return_after_reset extends hmb_test;

    task after_reset(bit flr);
      if (flr) host.flr(0);
      else host.disable_fn(0);
      fw.hmb_check_registers();
      tb_check(model.hmb.record_valid, "the model lost the record in a reset");
      fn0_up(0);
      host.hmb_get(0, 0);
      enable_buffer(list, 1, 0, 1);
      traffic(150, 20);
      hmb_port.wait_quiet();
    endtask

    virtual task run();
      hmb_start();
      list = mixed_list(8, 4);
      enable_buffer(list);
      traffic(200, 80);
      hmb_port.wait_quiet();
      after_reset(0);
      traffic(100, 80);
      hmb_port.wait_quiet();
      after_reset(1);
      hmb_finish();
    endtask
  endclass

  class test_hmb_disable_outstanding extends hmb_test;

    virtual task run();
      hal_tb_hmb_req early[$];
      hal_tb_cmd cmd;
      hmb_start();
      list = mixed_list(8, 4);
      enable_buffer(list);
      mem.rd_latency_min = 2000;
      mem.rd_latency_max = 2000;
      mem.wr_latency_min = 2000;
      mem.wr_latency_max = 2000;
      fw.hmb_release_delay = 10;
      for (int i = 0; i < 40; i++) early.push_back(hmb_port.random_req(model.hmb.buffer_bytes()));
      foreach (early[i]) hmb_port.post(early[i]);
      repeat (100) @(posedge clk);
      host.hmb_set_submit(cmd, 0, 0);
      host.hmb_set_finish(cmd, 100000);
      steps.expect_status("disable with accesses outstanding", STATUS_SUCCESS);
      foreach (early[i])
        if (early[i].accepted)
          tb_check(early[i].done && early[i].done_cycle <= cmd.done_cycle,
                   $sformatf("%s accepted at cycle %0d and answered after the disable completed",
                             early[i].describe(), early[i].accept_cycle));
      tb_check(hmb_port.lost == 0, "requests lost");
      mem.rd_latency_min = 20;
      mem.rd_latency_max = 60;
      mem.wr_latency_min = 10;
      mem.wr_latency_max = 40;
      access(0, 0, 64, HMB_DISABLED);
      access(1, 512, 100, HMB_DISABLED);
      hmb_finish();
    endtask
  endclass

  class test_hmb_requests_disabled extends hmb_test;

    virtual task run();
      hmb_start();
      access(0, 0, 512, HMB_DISABLED);
      access(1, 64, 448, HMB_DISABLED);
      access(0, 5, 3, HMB_DISABLED, 1);
      access(1, 1000, 24, HMB_DISABLED, 1);
      list = mixed_list(4, 2);
      enable_buffer(list);
      traffic(50);
      hmb_port.wait_quiet();
      disable_buffer();
      for (int i = 0; i < 20; i++) hmb_port.post(hmb_port.random_req(64'h10_0000, 50, 20));
      hmb_port.wait_quiet();
      tb_check(hmb_port.by_status[0][HMB_DISABLED] + hmb_port.by_status[1][HMB_DISABLED] >= 24,
               "requests while disabled were not answered as disabled");
      hmb_finish();
    endtask
  endclass

  class test_hmb_out_of_range extends hmb_test;

    virtual task run();
      u64 size;
      hmb_start();
      list = mixed_list(3, 2);
      enable_buffer(list);
      size = model.hmb.buffer_bytes();
      access(0, size, 64, HMB_OUT_OF_RANGE);
      access(1, size + 4096, 512, HMB_OUT_OF_RANGE);
      access(0, 64'hFF_FFFF_FE00, 512, HMB_OUT_OF_RANGE);
      access(0, 500, 20, HMB_OUT_OF_RANGE);
      access(1, 4000, 200, HMB_OUT_OF_RANGE);
      access(1, 508, 8, HMB_OUT_OF_RANGE, 1);
      access(0, 0, 600, HMB_OUT_OF_RANGE);
      access(1, 1024, 513, HMB_OUT_OF_RANGE);
      expect_untouched("out of range");
      access(0, size - 64, 64, HMB_SUCCESS);
      access(1, size - 512, 512, HMB_SUCCESS);
      access(0, size - 512, 512, HMB_SUCCESS);
      traffic(100);
      hmb_finish();
    endtask
  endclass

  class test_hmb_host_errors extends hmb_test;

    virtual task run();
      hal_tb_hmb_req bad[$];
      hmb_start();
      list = mixed_list(4, 2);
      enable_buffer(list);
      traffic(100);
      hmb_port.wait_quiet();
      model.hmb.host_error_ok = 1;
      for (int i = 0; i < 8; i++) begin
        u64 offset = u64'(HMB_WINDOW_BYTES) * (2 * i + 1);
        u64 address;
        int descriptor;
        bit write = i % 2;
        void'(model.hmb.translate(offset, address, descriptor));
        if (write) host_memory.write_error_lines[address >> 6] = 1;
        else host_memory.read_error_lines[address >> 6] = 1;
        bad.push_back(hmb_port.issue(write, offset, HMB_WINDOW_BYTES));
      end
      foreach (bad[i]) wait_req(bad[i]);
      model.hmb.host_error_ok = 0;
      foreach (bad[i])
        tb_check(bad[i].any_status(HMB_HOST_ERROR), $sformatf("%s: no host error", bad[i].describe()));
      traffic(100);
      hmb_finish();
    endtask
  endclass

  class test_hmb_bme_clear extends hmb_test;

    virtual task run();
      hmb_start();
      list = mixed_list(6, 3);
      enable_buffer(list);
      mem.rd_latency_min = 300;
      mem.rd_latency_max = 600;
      fork
        traffic(300, 50, 10, 24);
        begin
          repeat (1500) @(posedge clk);
          model.hmb.host_error_ok = 1;
          hmb_port.widen(hmb_bit(HMB_HOST_ERROR));
          host.bme_o[0] = 1'b0;
          repeat (2000) @(posedge clk);
          host.bme_o[0] = 1'b1;
        end
      join
      hmb_port.wait_quiet();
      model.hmb.host_error_ok = 0;
      tb_check(hmb_port.by_status[0][HMB_HOST_ERROR] + hmb_port.by_status[1][HMB_HOST_ERROR] > 0,
               "no host error while bus master enable was clear");
      tb_check(model.hmb.ehm, "buffer no longer enabled in the model");
      fw.hmb_check_registers();
      traffic(100);
      hmb_finish();
    endtask
  endclass

  class test_hmb_get_sel extends hmb_test;

    task every_sel();
      for (int sel = 0; sel < 4; sel++) begin
        host.hmb_get(0, sel, 0);
        host.hmb_get(0, sel, 4096 - 256);
      end
    endtask

    virtual task run();
      hmb_start();
      every_sel();
      list = mixed_list(3, 2, 0, 48);
      enable_buffer(list);
      // the 4 KiB of attributes data against slow host write responses
      mem.wr_latency_min = 600;
      mem.wr_latency_max = 900;
      every_sel();
      mem.wr_latency_min = 10;
      mem.wr_latency_max = 40;
      disable_buffer();
      host.hmb_set(0, 1, list, 1, 1);
      steps.expect_status("enable with MR and HMNARE", STATUS_SUCCESS);
      every_sel();
      disable_buffer();
      fw.hmb_limits(1, 1, 32, 1);
      enable_buffer(list, 1, 1, 1);
      every_sel();
      hmb_finish();
    endtask
  endclass

  // HMB1: HMNARE with accesses on the host when a non-operational state is
  // requested; admin-flagged requests pass in the state
  class test_hmb_hmnare_closure extends hmb_test;

    int admin_pages;

    task admin_traffic(int count);
      u64 span = u64'(list.descs[0].bsize) * 4096;
      for (int i = 0; i < count; i++) begin
        while (hmb_port.outstanding() >= 8) @(posedge clk);
        hmb_port.post(hmb_port.random_req(span, 50, 100));
      end
    endtask

    // plain accesses stay off descriptor 0, which only admin requests reach
    task plain_traffic(int count, int depth);
      u64 first = u64'(list.descs[0].bsize) * 4096;
      u64 span = model.hmb.buffer_bytes() - first;
      for (int i = 0; i < count; i++) begin
        hal_tb_hmb_req req = hmb_port.random_req(span, 50, 0);
        req.offset += first;
        while (hmb_port.outstanding() >= depth) @(posedge clk);
        hmb_port.post(req);
      end
    endtask

    virtual task run();
      int changes;
      hmb_start(0, 1, 32, 1);
      changes = pm_changes.size();
      power_states(4, 32'b11100);
      list = mixed_list(6, 3);
      enable_buffer(list, 0, 1);
      model.hmb.buffer_regions[0].hmb_admin = 1;
      mem.rd_latency_min = 2000;
      mem.rd_latency_max = 2000;
      mem.wr_latency_min = 2000;
      mem.wr_latency_max = 2000;
      fork
        plain_traffic(60, 48);
        begin
          repeat (300) @(posedge clk);
          model.hmb.close(1);
          hmb_port.widen(hmb_bit(HMB_RESTRICTED), 1);
          host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(4));
        end
      join
      while (!(pm_req && pm_ps == 4) && pm_changes.size() == changes) @(posedge clk);
      model.hmb.settle();
      tb_check(hmb_stay_requests == 1, "the non-operational request was not seen with HMNARE");
      plain_traffic(40, 8);
      admin_traffic(40);
      hmb_port.wait_quiet(200000);
      repeat (3000) @(posedge clk);
      tb_check(pm_changes.size() == changes + 1 && pm_changes[$] == 4,
               $sformatf("power changes %p during buffer traffic in PS4", pm_changes));
      tb_check(hmb_port.by_status[0][HMB_RESTRICTED] + hmb_port.by_status[1][HMB_RESTRICTED] >= 40,
               "plain requests in PS4 were not restricted");
      model.hmb.close(0);
      changes = pm_changes.size();
      host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(0));
      while (pm_changes.size() == changes) @(posedge clk);
      tb_check(pm_changes[$] == 0, $sformatf("power changes %p after PS0 was set", pm_changes));
      repeat (50) @(posedge clk);
      model.hmb.settle();
      mem.rd_latency_min = 20;
      mem.rd_latency_max = 60;
      mem.wr_latency_min = 10;
      mem.wr_latency_max = 40;
      plain_traffic(50, 16);
      hmb_finish();
    endtask
  endclass

  // HMB2: writes and reads of one window while the host completes writes
  // out of order
  class test_hmb_window_order extends hmb_test;

    virtual task run();
      hmb_start();
      list = mixed_list(4, 4);
      enable_buffer(list);
      mem.wr_latency_min = 10;
      mem.wr_latency_max = 1500;
      mem.rd_latency_min = 10;
      mem.rd_latency_max = 800;
      for (int round = 0; round < 60; round++) begin
        u64 window = u64'(HMB_WINDOW_BYTES) * $urandom_range(int'(model.hmb.buffer_bytes() / HMB_WINDOW_BYTES) - 1);
        int start = 64 * $urandom_range(3);
        void'(hmb_port.issue(1, window + u64'(start), 256));
        void'(hmb_port.issue(1, window + u64'(start) + 64, 128));
        if (round % 2) void'(hmb_port.issue(0, window, HMB_WINDOW_BYTES));
        if (round % 8 == 0) hmb_port.wait_quiet();
      end
      hmb_port.wait_quiet();
      hmb_port.check_placement();
      traffic(200, 60, 0, 32, 8 * HMB_WINDOW_BYTES);
      hmb_finish();
    endtask
  endclass

  // HMB3: writes on the bus when function 0 is reset are answered with their
  // outcome, and a return with MR sees what landed
  class test_hmb_reset_on_bus extends hmb_test;

    virtual task run();
      hal_tb_hmb_req writes[$];
      logic [7:0] previous[$][];
      hmb_start();
      list = mixed_list(4, 4);
      enable_buffer(list);
      mem.wr_latency_min = 2000;
      mem.wr_latency_max = 2000;
      for (int i = 0; i < 24; i++) begin
        u64 offset = u64'(HMB_WINDOW_BYTES) * i;
        logic [7:0] old[] = new[HMB_WINDOW_BYTES];
        foreach (old[k]) begin
          u64 address;
          int descriptor;
          void'(model.hmb.translate(offset + u64'(k), address, descriptor));
          old[k] = host_memory.get_byte(address);
        end
        previous.push_back(old);
        writes.push_back(hmb_port.issue(1, offset, HMB_WINDOW_BYTES));
      end
      while (mem.hmb_writes < 8) @(posedge clk);
      host.disable_fn(0);
      hmb_port.wait_quiet();
      foreach (writes[i]) begin
        int landed = 0;
        for (int k = 0; k < HMB_WINDOW_BYTES; k++) begin
          u64 address = list.descs[0].badd;
          void'(translate_record(u64'(HMB_WINDOW_BYTES) * i + u64'(k), address));
          if (host_memory.get_byte(address) == writes[i].data[k] && previous[i][k] != writes[i].data[k])
            landed++;
        end
        if (writes[i].status == HMB_ABORTED)
          tb_check(landed == 0, $sformatf("%s answered aborted but %0d bytes landed", writes[i].describe(),
                                          landed));
        else if (writes[i].status == HMB_SUCCESS)
          tb_check(landed > 0 || writes[i].data.size() == 0,
                   $sformatf("%s answered success but did not land", writes[i].describe()));
      end
      mem.wr_latency_min = 10;
      mem.wr_latency_max = 40;
      fn0_up(0);
      enable_buffer(list, 1, 0, 1);
      for (int i = 0; i < 24; i++) void'(hmb_port.issue(0, u64'(HMB_WINDOW_BYTES) * i, HMB_WINDOW_BYTES));
      hmb_finish();
    endtask

    // the record's translation, while the buffer is disabled
    function bit translate_record(u64 offset, output u64 address);
      u64 start = 0;
      foreach (list.descs[i]) begin
        u64 size = u64'(list.descs[i].bsize) * 4096;
        if (offset < start + size) begin
          address = list.descs[i].badd + offset - start;
          return 1;
        end
        start += size;
      end
      return 0;
    endfunction
  endclass

  // HMB4: a driver-style list whose last entry is below HMMINDS, at 16 KiB
  // pages, with HMMIN equal to the whole buffer in 4 KiB units
  class test_hmb_small_last_entry extends hmb_test;

    virtual task run();
      int unsigned pages[$] = '{256, 256, 128};
      hmb_start(2, 2560, 8, 0, 1024);
      list = host.hmb_list(2, pages, 0, 0);
      enable_buffer(list);
      traffic(200, 50, 0, 16);
      for (int i = 0; i < 20; i++)
        void'(hmb_port.issue(i % 2, model.hmb.buffer_bytes() - u64'(HMB_WINDOW_BYTES) * (i + 1),
                             HMB_WINDOW_BYTES));
      hmb_finish();
    endtask
  endclass

  class test_hmb_vf_reset extends hmb_test;

    virtual task run();
      hmb_start();
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(1, 2, 1);
      list = mixed_list(8, 3);
      enable_buffer(list);
      fork
        traffic(600, 50, 10, 24);
        begin
          host.traffic(1, 1, 2, 30, 8);
          host.disable_fn(1);
          bring_up(1, 2, 1);
          host.traffic(1, 1, 2, 30, 8);
          host.flr(1);
          bring_up(1, 2, 1);
        end
      join
      hmb_port.wait_quiet();
      for (int status = 1; status < 6; status++)
        tb_check(hmb_port.by_status[0][status] + hmb_port.by_status[1][status] == 0,
                 $sformatf("%0d buffer beats or responses with status %0d during the resets of function 1",
                           hmb_port.by_status[0][status] + hmb_port.by_status[1][status], status));
      hmb_finish();
    endtask
  endclass

  // a request waits on the port through rst_ni and through the end of
  // function 0's reset, and is taken in the first cycle the port allows
  class test_hmb_first_cycle extends hmb_test;

    virtual task run();
      hal_tb_hmb_req req;
      longint unsigned rise;
      hmb_start();
      list = mixed_list(2, 2);
      enable_buffer(list);
      traffic(40);
      hmb_port.wait_quiet();

      @(posedge clk);
      rst_n <= 1'b0;
      model.hmb.power_on();
      repeat (4) @(posedge clk);
      req = hmb_port.issue(0, 0, 64);
      repeat (6) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      rise = cycle;
      wait_req(req, 2000);
      expect_req(req, HMB_DISABLED);
      tb_check(req.accept_cycle >= rise + 2, $sformatf("request taken %0d cycles after reset ended",
                                                      req.accept_cycle - rise));
      $display("measure: a request waiting through rst_ni was accepted %0d cycles after the reset ended",
               req.accept_cycle - rise);

      host.forget_function(0);
      host.fns[0].msix_addr.delete();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      fn0_up(0);
      fw.hmb_limits(1, 1, 32);
      list = mixed_list(2, 2);
      enable_buffer(list);
      traffic(40);
      hmb_port.wait_quiet();
      host.disable_fn(0);
      req = hmb_port.issue(1, 64, 64);
      wait_req(req, 2000);
      expect_req(req, HMB_DISABLED);
      fn0_up(0);
      enable_buffer(list, 1, 0, 1);
      traffic(40);
      hmb_finish();
    endtask
  endclass

  // requests of length 0, alone and among ordinary accesses, with write
  // data offered after and ahead of the request
  class test_hmb_zero_length extends hmb_test;

    task zeros(hal_hmb_status_e status, u64 base = 0);
      int offsets[$] = '{0, 5, 63, 64, 200, 511};
      foreach (offsets[i]) access(i % 2, base + u64'(offsets[i]), 0, status, i % 3 == 0);
    endtask

    // one zero-length request in three, the others random in the buffer
    task mixed(int count, int depth);
      hal_tb_hmb_req zero[$];
      u64 size = model.hmb.buffer_bytes();
      for (int i = 0; i < count; i++) begin
        hal_tb_hmb_req req;
        if (i % 3 == 0) begin
          req = hmb_port.make($urandom_range(1), u64'($urandom_range(int'(size) - 1)), 0,
                              $urandom_range(3) == 0);
          zero.push_back(req);
        end else req = hmb_port.random_req(size, 60, 10);
        while (hmb_port.outstanding() >= depth) @(posedge clk);
        hmb_port.post(req);
      end
      hmb_port.wait_quiet();
      foreach (zero[i]) expect_req(zero[i], HMB_OUT_OF_RANGE);
      hmb_port.check_placement();
    endtask

    virtual task run();
      longint unsigned reads;
      longint unsigned writes;
      hmb_start();
      zeros(HMB_DISABLED);
      list = mixed_list(4, 3);
      enable_buffer(list);

      // out of range before any other check, with no host access
      reads = mem.hmb_reads;
      writes = mem.hmb_writes;
      zeros(HMB_OUT_OF_RANGE);
      zeros(HMB_OUT_OF_RANGE, model.hmb.buffer_bytes() - 512);
      access(0, model.hmb.buffer_bytes(), 0, HMB_OUT_OF_RANGE);
      access(1, model.hmb.buffer_bytes() + 100, 0, HMB_OUT_OF_RANGE, 1);
      tb_check(mem.hmb_reads == reads && mem.hmb_writes == writes,
               $sformatf("requests of length 0 made %0d host reads and %0d host writes",
                         mem.hmb_reads - reads, mem.hmb_writes - writes));

      // the keep-zero beat of a write must not shift the data of the next
      mixed(150, 1);
      hmb_port.wdata_gap_pct = 30;
      hmb_port.rdata_ready_pct = 70;
      mixed(300, 16);
      hmb_port.wdata_early = 1;
      mixed(300, 16);
      hmb_port.wdata_early = 0;
      hmb_port.wdata_gap_pct = 0;
      hmb_port.rdata_ready_pct = 100;

      disable_buffer();
      zeros(HMB_DISABLED, 4096);
      hmb_finish();
    endtask
  endclass

  // a set features 0dh dropped by a reset of function 0: while an enable
  // waits for its list read and while a disable waits for the release.
  // Function 0 has a single tag, so a tag that the drop kept would stall
  // every later command of the function.
  class test_hmb_drop_unit_scope extends hmb_test;

    u64 list_line;
    longint unsigned list_ar_cycle;
    longint unsigned list_done_cycle;

    // the host read of the list line and the cycle of its last beat
    task watch_list();
      int id = -1;
      forever begin
        @(posedge clk);
        if (m_host_rvalid && m_host_rready && m_host_rlast && int'(m_host_rid) == id) begin
          list_done_cycle = cycle;
          id = -1;
        end
        if (m_host_arvalid && m_host_arready && list_line != 0 &&
            (u64'(m_host_araddr) >> 6) <= list_line &&
            (u64'(m_host_araddr) >> 6) + u64'(m_host_arlen) >= list_line) begin
          id = int'(m_host_arid);
          list_ar_cycle = cycle;
        end
      end
    endtask

    // cc.en cleared, or flr; returns the cycle at which the end was seen
    task reset_fn0(bit flr, output longint unsigned ended);
      longint unsigned start = cycle;
      if (flr) begin
        pcie_flr[0] = 1'b1;
        host.hmb_reset_begin();
        while (!pcie_flr_done[0] && cycle < start + 200000) @(posedge clk);
        tb_check(pcie_flr_done[0], "FLR of fn 0 never done");
        ended = cycle;
        @(posedge clk);
        pcie_flr[0] = 1'b0;
        @(posedge clk);
        host.forget_function(0);
        host.fns[0].msix_addr.delete();
      end else begin
        logic [31:0] value;
        host.reg_read(0, REG_CC, value);
        host.reg_write(0, REG_CC, value & ~32'h1);
        host.hmb_reset_begin();
        do begin
          host.reg_read(0, REG_CSTS, value);
          ended = cycle;
        end while (value[0] && cycle < start + 200000);
        tb_check(!value[0], "fn 0 still ready after CC.EN cleared");
        host.forget_function(0);
      end
    endtask

    function string kind(bit flr);
      if (flr) return "an FLR";
      return "a controller reset";
    endfunction

    // an enable of another list, dropped while its list read is on the host
    task drop_enable(bit flr);
      hal_tb_hmb_list other = mixed_list(5, 2);
      hal_tb_cmd cmd;
      longint unsigned ended;
      longint unsigned reset_cycle;
      int enabled = fw.count_events(EVT_HMB_ENABLED, 0);
      list_line = other.list_addr >> 6;
      list_ar_cycle = 0;
      list_done_cycle = 0;
      mem.slow_read_lines[list_line] = 3000;
      host.hmb_set_submit(cmd, 0, 1, other);
      while (list_ar_cycle == 0 && !cmd.done) @(posedge clk);
      repeat (100) @(posedge clk);
      reset_cycle = cycle;
      reset_fn0(flr, ended);
      tb_check(cmd.done_cycle == 0, $sformatf("enable with its list read on the host completed with %s before %s ended",
                                    status_text(cmd.cqe.status), kind(flr)));
      tb_check(list_done_cycle != 0 && list_done_cycle < ended,
               $sformatf("%s ended at cycle %0d, the list read's last beat came at cycle %0d", kind(flr),
                         ended, list_done_cycle));
      $display("measure: %s began %0d cycles after the list read was issued and ended %0d cycles after its last beat",
               kind(flr), reset_cycle - list_ar_cycle, ended - list_done_cycle);
      repeat (200) @(posedge clk);
      tb_check(fw.count_events(EVT_HMB_ENABLED, 0) == enabled,
               $sformatf("a dropped enable raised EVT_HMB_ENABLED after %s", kind(flr)));
      mem.slow_read_lines.delete(list_line);
      list_line = 0;
      fw.hmb_check_registers();
    endtask

    // a disable dropped while firmware holds the release
    task drop_disable(bit flr);
      hal_tb_cmd cmd;
      longint unsigned ended;
      int requests = fw.count_events(EVT_HMB_DISABLE_REQUEST, 0);
      fw.hmb_release_delay = -1;
      fork
        traffic(120, 50, 10, 16);
        begin
          host.hmb_set_submit(cmd, 0, 0);
          fw.wait_event(EVT_HMB_DISABLE_REQUEST, 0, requests + 1);
          repeat (300) @(posedge clk);
          reset_fn0(flr, ended);
        end
      join
      tb_check(cmd.done_cycle == 0, $sformatf("disable waiting for the release completed with %s before %s ended",
                                    status_text(cmd.cqe.status), kind(flr)));
      hmb_port.wait_quiet();
      // the release comes too late and is ignored
      fw.hmb_release();
      fw.hmb_release_delay = 50;
      repeat (200) @(posedge clk);
      fw.hmb_check_registers();
    endtask

    // the next set of the function is served and returns the kept record
    task next_set();
      fn0_up(0);
      host.hmb_get(0, 0);
      enable_buffer(list, 1, 0, 1);
      traffic(100, 50, 10);
      hmb_port.wait_quiet();
    endtask

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5, 1, 1);
      fn0_up(0);
      fw.hmb_limits(1, 1, 32);
      fork
        watch_list();
      join_none
      list = mixed_list(6, 3);
      enable_buffer(list);
      traffic(150, 60, 10);
      hmb_port.wait_quiet();
      disable_buffer();

      drop_enable(0);
      next_set();
      disable_buffer();
      drop_enable(1);
      next_set();
      drop_disable(0);
      next_set();
      drop_disable(1);
      next_set();
      tb_check(host.dropped >= 4, $sformatf("%0d commands dropped, expected the four sets", host.dropped));
      hmb_finish();
    endtask
  endclass

  // a second set features 0dh while an enable waits for its list read and
  // while a disable waits for the release, with admin commands of other
  // functions and of function 0 served meanwhile
  class test_hmb_set_ready_wait extends hmb_test;

    hal_tb_cmd others[$];

    task identify(int fn);
      hal_tb_cmd cmd = host.new_cmd(fn, 0, OPC_ADM_IDENTIFY, "identify");
      cmd.sqe.cdw10 = 1;
      host.build_data(cmd, 4096, DIR_D2H);
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      host.run(cmd);
      others.push_back(cmd);
    endtask

    task admin_of(int fn, int round);
      host.get_features(fn, FID_ARBITRATION);
      others.push_back(host.last_cmd);
      host.set_features(.fn(fn), .fid(FID_ARBITRATION), .cdw11(32'h0000_0003 | (round << 8)));
      others.push_back(host.last_cmd);
      identify(fn);
      if (round == 0) begin
        host.set_features(.fn(fn), .fid(FID_NUM_QUEUES), .cdw11(32'h0));
        others.push_back(host.last_cmd);
      end
      host.create_cq(fn, 1, 16);
      others.push_back(host.last_cmd);
      host.create_sq(fn, 1, 16, 1);
      others.push_back(host.last_cmd);
      host.io(fn, 1, OPC_IO_WRITE, 64 * round, 7);
      others.push_back(host.last_cmd);
      host.delete_sq(fn, 1);
      others.push_back(host.last_cmd);
      host.delete_cq(fn, 1);
      others.push_back(host.last_cmd);
      host.hmb_set(fn, 1, list);
      others.push_back(host.last_cmd);
    endtask

    // second sets of function 0, then admin commands of functions 0 to 2
    task meanwhile(int round, hal_tb_cmd first);
      hal_tb_cmd second;
      others.delete();
      host.hmb_set_submit(second, 0, 1, list);
      host.hmb_set_finish(second);
      steps.expect_status("second enable", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      others.push_back(second);
      host.hmb_set_submit(second, 0, 0);
      host.hmb_set_finish(second);
      steps.expect_status("second disable", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      others.push_back(second);
      fork
        admin_of(1, round);
        admin_of(2, round);
        begin
          host.hmb_get(0, 0);
          others.push_back(host.last_cmd);
          host.get_features(0, FID_POWER_MGMT);
          others.push_back(host.last_cmd);
          host.io(0, 1, OPC_IO_READ, 8 * round, 7);
          others.push_back(host.last_cmd);
        end
      join
      tb_check(!first.done, $sformatf("round %0d: the first set completed before the other commands",
                                      round));
      foreach (others[i])
        tb_check(others[i].done && others[i].cqe.status == others[i].exp_status,
                 $sformatf("round %0d: %s of fn %0d %s", round, others[i].describe(), others[i].fn,
                           others[i].done ? status_text(others[i].cqe.status) : "not done"));
      $display("measure: %0d admin and i/o commands served while a set features 0dh waited (round %0d), the last %0d cycles after it",
               others.size(), round, cycle - first.submit_cycle);
    endtask

    virtual task run();
      hal_tb_cmd first;
      hmb_start();
      setup_function(1, 8, 4, 4, 2, 5, 3);
      setup_function(2, 12, 4, 6, 2, 8, 3);
      host.enable(1);
      host.enable(2);
      list = mixed_list(6, 3);

      for (int round = 0; round < 2; round++) begin
        // an enable whose list read the host holds
        mem.slow_read_lines[list.list_addr >> 6] = 40000;
        host.hmb_set_submit(first, 0, 1, list, round);
        repeat (200) @(posedge clk);
        meanwhile(2 * round, first);
        host.hmb_set_finish(first, 100000);
        steps.expect_status("enable after the wait", STATUS_SUCCESS);
        mem.slow_read_lines.delete(list.list_addr >> 6);
        fw.wait_event(EVT_HMB_ENABLED, 0, model.hmb.enables, 2000);
        traffic(100, 50, 10);
        hmb_port.wait_quiet();

        // a disable whose release firmware holds
        fw.hmb_release_delay = -1;
        host.hmb_set_submit(first, 0, 0);
        fork
          traffic(60, 50, 10);
        join_none
        fw.wait_event(EVT_HMB_DISABLE_REQUEST, 0, model.hmb.disables);
        meanwhile(2 * round + 1, first);
        fw.hmb_release_delay = 50;
        fw.hmb_release();
        host.hmb_set_finish(first);
        steps.expect_status("disable after the release", STATUS_SUCCESS);
        hmb_port.wait_quiet();
        fw.hmb_check_registers();
      end
      hmb_finish();
    endtask
  endclass

  // non-admin requests in every cycle around the start of a closure and
  // around the opening that ends the stay. Each request reads or writes its
  // own 64-byte line, so a line reached on the host tells which request
  // reached it.
  class test_hmb_status_at_issue extends hmb_test;

    bit touched[u64];
    longint unsigned nonop_cycle;
    longint unsigned op_ack_cycle;
    int next_line;
    int admin_line;
    int plain_windows;
    bit streaming;
    hal_tb_hmb_req stream_reqs[$];

    // 64-byte host lines reached by reads and writes, and the power handshake
    task watch();
      bit pm_req_seen = 0;
      forever begin
        @(posedge clk);
        if (m_host_arvalid && m_host_arready)
          for (int b = 0; b <= int'(m_host_arlen); b++) touched[(u64'(m_host_araddr) >> 6) + u64'(b)] = 1;
        if (m_host_awvalid && m_host_awready)
          for (int b = 0; b <= int'(m_host_awlen); b++) touched[(u64'(m_host_awaddr) >> 6) + u64'(b)] = 1;
        if (pm_req && !pm_req_seen && model.ps_nonop[pm_ps] && nonop_cycle == 0) nonop_cycle = cycle;
        if (pm_ack && !model.ps_nonop[pm_ps] && op_ack_cycle == 0) op_ack_cycle = cycle;
        pm_req_seen = pm_req;
      end
    endtask

    function u64 host_line(hal_tb_hmb_req req);
      u64 address;
      int descriptor;
      void'(model.hmb.translate(req.offset, address, descriptor));
      return address >> 6;
    endfunction

    // plain requests take lines outside descriptor 0 in turn over the
    // windows, so that two requests of one window are far apart
    function hal_tb_hmb_req next_request(int write_pct, int admin_pct);
      u64 first = u64'(list.descs[0].bsize) * 4096;
      bit write = $urandom_range(99) < write_pct;
      if ($urandom_range(99) < admin_pct) begin
        int line = admin_line++;
        int windows = int'(first / HMB_WINDOW_BYTES);
        return hmb_port.make(write, u64'(HMB_WINDOW_BYTES * (line % windows) + 64 * ((line / windows) % 8)),
                             64, 1);
      end else begin
        int line = next_line++;
        u64 window = u64'(line % plain_windows);
        u64 offset = first + window * HMB_WINDOW_BYTES + u64'(64 * (line / plain_windows));
        tb_check(line < plain_windows * 8, "the test ran out of buffer lines");
        return hmb_port.make(write, offset, 64);
      end
    endfunction

    task stream(int write_pct, int admin_pct);
      while (streaming) begin
        if (hmb_port.queued.size() < 2) begin
          hal_tb_hmb_req req = next_request(write_pct, admin_pct);
          hmb_port.post(req);
          stream_reqs.push_back(req);
        end
        @(posedge clk);
      end
    endtask

    // checks of one stream against the rule: in acceptance order the plain
    // requests switch once between served and restricted, and a restricted
    // one reached no host line
    task judge(string what, bit closing, longint unsigned mark);
      int served = 0;
      int refused = 0;
      int switches = 0;
      longint unsigned last_served = 0;
      longint unsigned first_refused = 0;
      longint unsigned last_refused = 0;
      longint unsigned first_served = 0;
      hal_hmb_status_e previous = closing ? HMB_SUCCESS : HMB_RESTRICTED;
      foreach (stream_reqs[i]) begin
        hal_tb_hmb_req req = stream_reqs[i];
        bit reached = touched.exists(host_line(req));
        if (!req.done) begin
          tb_error($sformatf("%s: %s unanswered", what, req.describe()));
          continue;
        end
        if (req.admin) begin
          expect_req(req, HMB_SUCCESS);
          continue;
        end
        tb_check(req.status inside {HMB_SUCCESS, HMB_RESTRICTED},
                 $sformatf("%s: %s: %s", what, req.describe(), req.status.name()));
        if (req.status != previous) switches++;
        previous = req.status;
        if (req.status == HMB_RESTRICTED) begin
          refused++;
          if (first_refused == 0) first_refused = req.accept_cycle;
          last_refused = req.accept_cycle;
          tb_check(!reached, $sformatf("%s: %s accepted at cycle %0d was restricted but reached the host",
                                       what, req.describe(), req.accept_cycle));
        end else begin
          served++;
          if (first_served == 0) first_served = req.accept_cycle;
          last_served = req.accept_cycle;
          tb_check(reached, $sformatf("%s: %s was served without a host access", what, req.describe()));
        end
        if (closing)
          tb_check(req.accept_cycle < mark || req.status == HMB_RESTRICTED,
                   $sformatf("%s: %s accepted at cycle %0d, %0d cycles after pm_req_o asked for the state, was served",
                             what, req.describe(), req.accept_cycle, req.accept_cycle - mark));
        else
          tb_check(req.accept_cycle <= mark || req.status == HMB_SUCCESS,
                   $sformatf("%s: %s accepted at cycle %0d, %0d cycles after the acknowledge, was restricted",
                             what, req.describe(), req.accept_cycle, req.accept_cycle - mark));
      end
      tb_check(switches == 1, $sformatf("%s: the plain requests switched %0d times between served and restricted",
                                        what, switches));
      tb_check(served > 0 && refused > 0, $sformatf("%s: %0d served and %0d restricted, the stream missed the change",
                                                    what, served, refused));
      if (closing)
        $display("measure: %s: %0d served, %0d restricted; last served accepted at %0d, first restricted at %0d, pm_req_o for the state at %0d",
                 what, served, refused, last_served, first_refused, mark);
      else
        $display("measure: %s: %0d served, %0d restricted; last restricted accepted at %0d, first served at %0d, acknowledge of the operational state at %0d",
                 what, served, refused, last_refused, first_served, mark);
    endtask

    // the submission of the set that asks for ps4 to pm_req_o, with no traffic
    task calibrate(output int lead);
      longint unsigned start = cycle;
      nonop_cycle = 0;
      model.hmb.close(1);
      host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(4));
      while (nonop_cycle == 0) @(posedge clk);
      model.hmb.settle();
      lead = int'(nonop_cycle - start);
      wake();
    endtask

    task wake();
      op_ack_cycle = 0;
      model.hmb.close(0);
      hmb_port.widen(hmb_bit(HMB_SUCCESS), 1);
      host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(0));
      while (op_ack_cycle == 0) @(posedge clk);
      repeat (20) @(posedge clk);
      model.hmb.settle();
    endtask

    task round(int number, int lead, int write_pct, int admin_pct);
      string what = $sformatf("round %0d", number);
      // closure: the stream starts ahead of the expected closure
      nonop_cycle = 0;
      stream_reqs.delete();
      model.hmb.close(1);
      hmb_port.widen(hmb_bit(HMB_RESTRICTED), 1);
      fork
        host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(4));
        begin
          repeat ((lead > 100) ? lead - 100 : 0) @(posedge clk);
          streaming = 1;
          fork
            stream(write_pct, admin_pct);
          join_none
          while (nonop_cycle == 0) @(posedge clk);
          repeat (40) @(posedge clk);
          streaming = 0;
        end
      join
      hmb_port.wait_quiet();
      model.hmb.settle();
      judge({what, ", closure"}, 1, nonop_cycle);

      // opening: the stream runs from the set that wakes the device
      stream_reqs.delete();
      op_ack_cycle = 0;
      model.hmb.close(0);
      hmb_port.widen(hmb_bit(HMB_SUCCESS), 1);
      streaming = 1;
      fork
        stream(write_pct, admin_pct);
      join_none
      host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(0));
      while (op_ack_cycle == 0) @(posedge clk);
      repeat (40) @(posedge clk);
      streaming = 0;
      hmb_port.wait_quiet();
      model.hmb.settle();
      judge({what, ", opening"}, 0, op_ack_cycle);
    endtask

    virtual task run();
      int unsigned pages[$] = '{4, 8, 8, 8, 4};
      int lead;
      hmb_start(0, 1, 32, 1);
      power_states(4, 32'b11100);
      pm_delay_min = 10;
      pm_delay_max = 40;
      list = host.hmb_list(0, pages);
      enable_buffer(list, 0, 1);
      model.hmb.buffer_regions[0].hmb_admin = 1;
      plain_windows = int'((model.hmb.buffer_bytes() - u64'(pages[0]) * 4096) / HMB_WINDOW_BYTES);
      fork
        watch();
      join_none
      calibrate(lead);
      $display("measure: pm_req_o asked for PS4 %0d cycles after the set was submitted, with no buffer traffic",
               lead);
      round(0, lead, 0, 0);
      round(1, lead, 100, 0);
      round(2, lead, 50, 0);
      round(3, lead, 50, 20);
      hmb_finish();
    endtask
  endclass

  function automatic hal_test select_hmb_test(string name);
    case (name)
      "hmb_enable_1": begin
        test_hmb_enable test = new(1);
        return test;
      end
      "hmb_enable_8": begin
        test_hmb_enable test = new(8);
        return test;
      end
      "hmb_enable_32": begin
        test_hmb_enable test = new(32);
        return test;
      end
      "hmb_refusals": begin
        test_hmb_refusals test = new();
        return test;
      end
      "hmb_list_error": begin
        test_hmb_list_error test = new();
        return test;
      end
      "hmb_return": begin
        test_hmb_return test = new();
        return test;
      end
      "hmb_return_after_reset": begin
        test_hmb_return_after_reset test = new();
        return test;
      end
      "hmb_disable_outstanding": begin
        test_hmb_disable_outstanding test = new();
        return test;
      end
      "hmb_requests_disabled": begin
        test_hmb_requests_disabled test = new();
        return test;
      end
      "hmb_out_of_range": begin
        test_hmb_out_of_range test = new();
        return test;
      end
      "hmb_host_errors": begin
        test_hmb_host_errors test = new();
        return test;
      end
      "hmb_bme_clear": begin
        test_hmb_bme_clear test = new();
        return test;
      end
      "hmb_get_sel": begin
        test_hmb_get_sel test = new();
        return test;
      end
      "hmb_hmnare_closure": begin
        test_hmb_hmnare_closure test = new();
        return test;
      end
      "hmb_window_order": begin
        test_hmb_window_order test = new();
        return test;
      end
      "hmb_reset_on_bus": begin
        test_hmb_reset_on_bus test = new();
        return test;
      end
      "hmb_small_last_entry": begin
        test_hmb_small_last_entry test = new();
        return test;
      end
      "hmb_vf_reset": begin
        test_hmb_vf_reset test = new();
        return test;
      end
      "hmb_first_cycle": begin
        test_hmb_first_cycle test = new();
        return test;
      end
      "hmb_zero_length": begin
        test_hmb_zero_length test = new();
        return test;
      end
      "hmb_drop_unit_scope": begin
        test_hmb_drop_unit_scope test = new();
        return test;
      end
      "hmb_set_ready_wait": begin
        test_hmb_set_ready_wait test = new();
        return test;
      end
      "hmb_status_at_issue": begin
        test_hmb_status_at_issue test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
