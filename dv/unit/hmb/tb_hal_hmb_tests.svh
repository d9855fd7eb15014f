  class hmb_tests extends hmb_steps;

    task defaults();
      rd_latency_min = 2;
      rd_latency_max = 40;
      wr_latency_min = 2;
      wr_latency_max = 40;
      dma_ready_percent = 80;
      beat_ready_percent = 85;
      rdata_ready_percent = 80;
      wrsp_ready_percent = 80;
      req_percent = 70;
      bme = 1'b1;
      error_low = 0;
      error_high = 0;
      racy_mask = 0;
      release_delay = 0;
      next_tag = '0;
      cc_mps = '0;
      fn_reset = 1'b0;
      close = 1'b0;
      set_valid = 1'b0;
      set = '0;
      done_ready = 1'b1;
      reg_req = '0;
      evt_ready = 1'b1;
    endtask

    task drain();
      int waited;
      waited = 0;
      while ((req_queue.size() != 0 || wbeat_queue.size() != 0 || exp_reads.size() != 0 ||
              exp_writes.size() != 0 || !host_quiet()) && waited < 400000) begin
        @(negedge clk);
        waited++;
      end
      check("all requests answered", exp_reads.size() + exp_writes.size() + req_queue.size(), 0);
      check("host quiet", host_quiet(), 1);
    endtask

    task final_checks();
      idle(4);
      check("busy low at the end", busy, fn_reset);
      check("dma reads within limit", max_reads_on_host <= HMB_READS, 1);
      check("dma writes within limit", max_writes_on_host <= HMB_WRITES, 1);
    endtask

    function longint random_offset(longint limit);
      return longint'({$urandom, $urandom} % longint'(limit));
    endfunction

    // random requests inside the buffer, some of them at the edges of a window
    task traffic(int count, int write_percent, int windows);
      longint window_list[$];
      for (int w = 0; w < windows; w++) window_list.push_back(random_offset(m_hsize) & ~longint'(511));
      for (int n = 0; n < count; n++) begin
        longint offset;
        int length;
        if (windows != 0) offset = window_list[pick(0, windows - 1)] + pick(0, 511);
        else offset = random_offset(m_hsize);
        length = chance(20) ? 512 - int'(offset % 512) : pick(1, 512 - int'(offset % 512));
        if (chance(10)) begin
          offset = offset & ~longint'(511);
          length = 512;
        end
        queue_request(chance(write_percent), chance(20), offset, length);
      end
    endtask

    task enable_ok(int count, int mps, bit mr, bit hmnare, longint list);
      desc_t descs[$];
      hal_hmb_done_t answer;
      cc_mps = 4'(mps);
      make_descs(count, mps, descs);
      enable(descs, total_pages(descs), list, mr, hmnare, answer);
      check("enable status", answer.status, STATUS_SUCCESS);
      check("enable attr ehm", attr.ehm, 1);
      check("enable attr hsize", attr.hsize, total_pages(descs));
      check("enable attr list", attr.list_addr, list & ~longint'(15));
      check("enable attr count", attr.list_count, count);
    endtask

    task check_state_bit(string what, int index, bit expected);
      logic [31:0] value;
      reg_read(FW_HMB_STATE, value);
      check(what, value[index], expected);
    endtask

    task test_enable(int count);
      int mps;
      logic [31:0] value;
      mps = count == 32 ? pick(0, 1) : pick(0, 2);
      set_limits(1, 32, 0);
      enable_ok(count, mps, 1'b0, 1'b0, ListBase + 16 * pick(0, 20));
      check_state_bit("state enabled", HMB_STATE_ENABLED, 1);
      reg_read(FW_HMB_HSIZE, value);
      check("register hsize", value, attr.hsize);
      reg_read(FW_HMB_LIST_COUNT, value);
      check("register count", value, count);
      traffic(300, 40, 0);
      traffic(100, 50, 3);
      drain();
      disable_buffer();
      check("attr zero after disable", attr, 0);
      traffic(10, 50, 0);
      drain();
      check_state_bit("record kept after disable", HMB_STATE_RECORD, 1);
    endtask

    task expect_refusal(string what, hal_hmb_set_t value, hal_status_t status,
                                  bit reads_list);
      hal_hmb_done_t answer;
      int prior;
      prior = dma_reads;
      send_set(value, answer);
      check({what, " status"}, answer.status, status);
      check({what, " list read"}, dma_reads != prior, reads_list);
    endtask

    task refuse_list(string what, desc_t descs[$], longint hsize, hal_status_t status);
      hal_hmb_done_t answer;
      enable(descs, hsize, ListBase, 1'b0, 1'b0, answer);
      check({what, " status"}, answer.status, status);
      m_record = 1'b0;
      check_state_bit({what, " record dropped"}, HMB_STATE_RECORD, 0);
    endtask

    task test_refusals();
      desc_t descs[$];
      hal_status_t invalid;
      invalid = status_generic(SC_INVALID_FIELD);
      set_limits(4, 8, 0);
      cc_mps = 4'd1;
      make_descs(4, 1, descs);
      write_list(ListBase, descs);
      expect_refusal("count 0", make_set(1, 0, 0, total_pages(descs), ListBase, 0), invalid, 0);
      expect_refusal("count above HMMAXD", make_set(1, 0, 0, 12, ListBase, 9), invalid, 0);
      expect_refusal("hsize 0", make_set(1, 0, 0, 0, ListBase, 4), invalid, 0);
      expect_refusal("below HMMIN", make_set(1, 0, 0, 1, ListBase, 4), invalid, 0);
      expect_refusal("beyond 2^40", make_set(1, 0, 0, 64'h800_0001, ListBase, 4), invalid, 0);
      cc_mps = 4'd4;
      expect_refusal("beyond 2^40 at 64 KiB", make_set(1, 0, 0, 64'h100_0001, ListBase, 4), invalid,
                     0);
      cc_mps = 4'd1;
      enable_ok(4, 1, 1'b0, 1'b0, ListBase);
      expect_refusal("enable while enabled",
                     make_set(1, 0, 0, total_pages(descs), ListBase, 4),
                     status_generic(SC_COMMAND_SEQUENCE_ERROR), 0);
      disable_buffer();
      expect_refusal("disable while disabled", make_set(0, 0, 0, 0, 0, 0), STATUS_SUCCESS, 0);
      test_list_refusals();
      test_busy_refusals();
      test_limit_register();
    endtask

    task test_list_refusals();
      desc_t descs[$];
      hal_status_t invalid;
      invalid = status_generic(SC_INVALID_FIELD);
      make_descs(4, 1, descs);
      descs[2].bsize = 0;
      refuse_list("bsize 0", descs, total_pages(descs), invalid);
      make_descs(4, 1, descs);
      descs[1].badd += 4096;
      refuse_list("badd below the page", descs, total_pages(descs), invalid);
      make_descs(4, 1, descs);
      refuse_list("sum differs", descs, total_pages(descs) + 1, invalid);
      make_descs(4, 1, descs);
      descs[3].bsize = 32'hFFFF_FFFF;
      refuse_list("sum beyond the largest buffer", descs, 64'h10, invalid);
      make_descs(4, 1, descs);
      error_low  = ListBase;
      error_high = ListBase + 512;
      refuse_list("list read error", descs, total_pages(descs),
                  status_generic(SC_DATA_TRANSFER_ERROR));
      error_high = 0;
      bme = 1'b0;
      refuse_list("bus master disabled", descs, total_pages(descs),
                  status_generic(SC_DATA_TRANSFER_ERROR));
      bme = 1'b1;
      // a list that ends below HMMINDS and crosses a 512-byte boundary
      reg_write(FW_HMB_MINDS, 32'd1024);
      make_descs(8, 1, descs);
      descs[7].bsize = 1;
      enable_ok_list(descs, ListBase + 512 - 48);
      disable_buffer();
    endtask

    task enable_ok_list(desc_t descs[$], longint list);
      hal_hmb_done_t answer;
      enable(descs, total_pages(descs), list, 1'b0, 1'b0, answer);
      check("enable status", answer.status, STATUS_SUCCESS);
    endtask

    // a set that arrives while another is in progress
    task test_busy_refusals();
      desc_t descs[$];
      hal_hmb_done_t first;
      hal_hmb_done_t second;
      set_limits(4, 32, 0);
      make_descs(16, 1, descs);
      write_list(ListBase, descs);
      rd_latency_min = 200;
      rd_latency_max = 200;
      fork
        send_set(make_set(1, 0, 0, total_pages(descs), ListBase, 16), first);
        begin
          idle(20);
          send_set(make_set(0, 0, 0, 0, 0, 0), second);
        end
      join
      check("set while enabling", second.status, status_generic(SC_COMMAND_SEQUENCE_ERROR));
      check("enable beside it", first.status, STATUS_SUCCESS);
      adopt(descs, total_pages(descs), ListBase, 0);
      rd_latency_min = 2;
      rd_latency_max = 40;
      release_delay = 40;
      fork
        disable_buffer();
        begin
          wait_event(events.size());
          idle(3);
          send_set(make_set(1, 0, 0, total_pages(descs), ListBase, 16), second);
          check("set while disabling", second.status, status_generic(SC_COMMAND_SEQUENCE_ERROR));
        end
      join
      release_delay = 0;
    endtask

    task test_limit_register();
      logic [31:0] value;
      reg_write(FW_HMB_CONFIG, 32'd33);
      check("maxd rejected", cfg_error, 1);
      reg_read(FW_HMB_CONFIG, value);
      check("maxd unchanged", value[5:0], m_hmmaxd);
      reg_write(FW_HMB_CONFIG, 32'd32 | (32'd1 << HMB_CONFIG_HMNAR));
      check("maxd taken", cfg_error, 0);
      reg_read(FW_HMB_CONFIG, value);
      check("config read", value, 32'd32 | (32'd1 << HMB_CONFIG_HMNAR));
      reg_write(FW_HMB_MINDS, 32'h1234);
      reg_read(FW_HMB_MINDS, value);
      check("minds read", value, 32'h1234);
      reg_write(FW_HMB_RELEASE, 1);
      check("release ignored while enabled or idle", done_valid, 0);
    endtask

    task returned_case(string what, desc_t descs[$], longint list, bit mr);
      hal_hmb_done_t answer;
      enable(descs, total_pages(descs), list, mr, 1'b0, answer);
      check({what, " enable"}, answer.status, STATUS_SUCCESS);
      traffic(30, 50, 0);
      drain();
      disable_buffer();
    endtask

    task test_returned();
      desc_t first[$];
      desc_t changed[$];
      set_limits(1, 32, 0);
      cc_mps = 4'd0;
      make_descs(8, 0, first);
      returned_case("first", first, ListBase, 1'b1);
      returned_case("same", first, ListBase, 1'b1);
      check_state_bit("returned bit", HMB_STATE_RETURNED, 1);
      changed = first;
      changed[5].badd += 4096;
      returned_case("one descriptor changed", changed, ListBase, 1'b1);
      returned_case("changed again", changed, ListBase, 1'b1);
      returned_case("other list address", changed, ListBase + 64, 1'b1);
      returned_case("mr clear", changed, ListBase + 64, 1'b0);
      changed[0].bsize += 1;
      returned_case("other size", changed, ListBase + 64, 1'b1);
      cc_mps = 4'd1;
      make_descs(8, 1, changed);
      returned_case("other page size", changed, ListBase + 64, 1'b1);
      returned_case("same at the other page size", changed, ListBase + 64, 1'b1);
    endtask

    task test_statuses();
      set_limits(1, 32, 1);
      enable_ok(4, 0, 1'b0, 1'b0, ListBase);
      queue_request(1'b0, 1'b0, 0, 0);
      queue_request(1'b1, 1'b0, 64, 0);
      queue_request(1'b0, 1'b0, 0, 600);
      queue_request(1'b1, 1'b0, 0, 1023);
      queue_request(1'b1, 1'b0, 63, 1023);
      queue_request(1'b0, 1'b0, 127, 1000);
      queue_request(1'b0, 1'b0, 500, 20);
      queue_request(1'b1, 1'b0, 1000, 100);
      queue_request(1'b0, 1'b0, m_hsize, 16);
      queue_request(1'b1, 1'b0, m_hsize + 512 * 5, 512);
      queue_request(1'b0, 1'b0, m_hsize - 512, 512);
      drain();
      error_low  = m_desc[1].badd;
      error_high = m_desc[1].badd + m_desc[1].bsize * m_page;
      traffic(80, 50, 0);
      drain();
      error_high = 0;
      bme = 1'b0;
      traffic(40, 50, 0);
      drain();
      bme = 1'b1;
      traffic(20, 50, 0);
      drain();
      disable_buffer();
      traffic(20, 50, 0);
      drain();
      check("out of range seen", status_seen[HMB_OUT_OF_RANGE] != 0, 1);
      check("host error seen", status_seen[HMB_HOST_ERROR] != 0, 1);
      check("disabled seen", status_seen[HMB_DISABLED] != 0, 1);
    endtask

    task test_window_order();
      set_limits(1, 32, 0);
      enable_ok(8, 0, 1'b0, 1'b0, ListBase);
      rd_latency_min = 1;
      rd_latency_max = 120;
      wr_latency_min = 1;
      wr_latency_max = 120;
      req_percent = 95;
      traffic(600, 50, 3);
      drain();
      traffic(300, 60, 1);
      drain();
      test_disable_outstanding();
    endtask

    // a disable while accesses are on the host under a long latency and more
    // requests keep coming
    task test_disable_outstanding();
      int prior;
      int refused;
      rd_latency_min = 100;
      rd_latency_max = 400;
      wr_latency_min = 100;
      wr_latency_max = 400;
      prior = accepted;
      refused = status_seen[HMB_DISABLED];
      traffic(300, 50, 0);
      wait (accepted >= prior + 100);
      disable_buffer();
      drain();
      check("requests refused after the release", status_seen[HMB_DISABLED] > refused, 1);
    endtask

    // a controller reset of function 0 with accesses on the host, then a return
    task test_reset();
      desc_t descs[$];
      hal_hmb_done_t answer;
      set_limits(1, 32, 0);
      cc_mps = 4'd0;
      make_descs(8, 0, descs);
      enable(descs, total_pages(descs), ListBase, 1'b0, 1'b0, answer);
      rd_latency_min = 20;
      rd_latency_max = 150;
      wr_latency_min = 20;
      wr_latency_max = 150;
      racy_mask = bit_of(HMB_ABORTED) | bit_of(HMB_SUCCESS);
      traffic(200, 60, 0);
      wait (accepted >= 60);
      function_reset(300);
      drain();
      racy_mask = 0;
      check("attr zero after reset", attr, 0);
      check_state_bit("record kept over reset", HMB_STATE_RECORD, 1);
      enable(descs, total_pages(descs), ListBase, 1'b1, 1'b0, answer);
      check("return after reset", answer.status, STATUS_SUCCESS);
      check_state_bit("returned after reset", HMB_STATE_RETURNED, 1);
      traffic(40, 50, 0);
      drain();
      disable_buffer();
      test_reset_in_list(descs);
      test_reset_in_disable(descs);
    endtask

    // a disable waiting for its release, and a set during the reset itself
    task test_reset_in_disable(desc_t descs[$]);
      hal_hmb_done_t answer;
      int prior;
      enable(descs, total_pages(descs), ListBase, 1'b1, 1'b0, answer);
      prior = events.size();
      fork
        send_set(make_set(0, 0, 0, 0, 0, 0), answer);
        begin
          wait_event(prior);
          idle(5);
          function_reset(20);
        end
      join
      check("disable dropped by the reset", answer.drop, 1);
      check("disabled by the reset", attr.ehm, 0);
      fork
        function_reset(60);
        begin
          idle(10);
          send_set(make_set(1, 0, 0, total_pages(descs), ListBase, descs.size()), answer);
          check("set during a reset dropped", answer.drop, 1);
        end
      join
      check_state_bit("record kept", HMB_STATE_RECORD, 1);
    endtask

    // holds reset_i until the buffer holds nothing on the host, as hal_ctrl does
    task function_reset(int least);
      int held;
      int lingering;
      @(negedge clk);
      fn_reset = 1'b1;
      m_enabled = 1'b0;
      held = 0;
      lingering = 0;
      while (held < least || busy) begin
        @(negedge clk);
        held++;
        lingering = (busy && host_quiet()) ? lingering + 1 : 0;
        if (lingering == 3) fail("busy with nothing on the host");
      end
      check("host quiet at the end of the reset", host_quiet(), 1);
      fn_reset = 1'b0;
    endtask

    task test_reset_in_list(desc_t descs[$]);
      hal_hmb_done_t answer;
      rd_latency_min = 150;
      rd_latency_max = 150;
      fork
        send_set(make_set(1, 1, 0, total_pages(descs), ListBase, descs.size()), answer);
        begin
          wait (dma_reads != 0 && rd_jobs.size() != 0);
          idle(10);
          function_reset(20);
        end
      join
      check("set dropped by the reset", answer.drop, 1);
      check_state_bit("record kept over a dropped enable", HMB_STATE_RECORD, 1);
      rd_latency_min = 2;
      rd_latency_max = 40;
      enable(descs, total_pages(descs), ListBase, 1'b1, 1'b0, answer);
      check("return after a dropped enable", answer.status, STATUS_SUCCESS);
      disable_buffer();
    endtask

    // closure for a non-operational state
    task test_closure();
      longint admin_window;
      set_limits(1, 32, 1);
      enable_ok(4, 0, 1'b0, 1'b1, ListBase);
      check("hmnare taken", attr.hmnare, 1);
      admin_window = m_hsize - 512;
      rd_latency_min = 100;
      rd_latency_max = 300;
      wr_latency_min = 100;
      wr_latency_max = 300;
      racy_mask = bit_of(HMB_RESTRICTED) | bit_of(HMB_SUCCESS);
      for (int n = 0; n < 40; n++) begin
        queue_request(chance(50), 1'b0, random_offset(admin_window), 1);
        queue_request(chance(50), 1'b1, admin_window + pick(0, 511), 1);
      end
      wait (req_queue.size() == 0);
      idle(2);
      close = 1'b1;
      m_closed = 1'b1;
      wait_closed();
      racy_mask = 0;
      traffic_closed(admin_window);
      drain();
      close = 1'b0;
      m_closed = 1'b0;
      idle(4);
      traffic(20, 50, 0);
      drain();
      disable_buffer();
      enable_ok(4, 0, 1'b0, 1'b0, ListBase);
      close = 1'b1;
      idle(3);
      check("closed without hmnare", closed, 1);
      traffic(10, 50, 0);
      drain();
      close = 1'b0;
      disable_buffer();
    endtask

    task wait_closed();
      int waited;
      waited = 0;
      while (!closed && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      check("closed reached", closed, 1);
      foreach (rd_jobs[i]) if (rd_jobs[i].addr < translate(m_hsize - 512)) fail("read on the host");
      foreach (wr_done[i]) if (wr_done[i].addr < translate(m_hsize - 512)) fail("write on the host");
      foreach (wr_open[i]) if (wr_open[i].addr < translate(m_hsize - 512)) fail("write on the host");
      @(negedge clk);
    endtask

    task traffic_closed(longint admin_window);
      for (int n = 0; n < 20; n++) begin
        queue_request(chance(50), 1'b0, random_offset(admin_window), pick(1, 64));
        queue_request(chance(50), 1'b1, admin_window, pick(1, 64));
      end
      drain();
      check("restricted seen", status_seen[HMB_RESTRICTED] >= 20, 1);
      check("closed holds", closed, 1);
    endtask

    task test_limits();
      set_limits(1, 32, 0);
      enable_ok(32, 1, 1'b0, 1'b0, ListBase);
      rd_latency_min = 400;
      rd_latency_max = 400;
      wr_latency_min = 400;
      wr_latency_max = 400;
      dma_ready_percent = 100;
      beat_ready_percent = 100;
      req_percent = 100;
      for (int n = 0; n < 80; n++) queue_request(1'b0, 1'b0, 512 * n, 64);
      drain();
      check("reads on the host reach 32", max_reads_on_host, HMB_READS);
      for (int n = 0; n < 40; n++) queue_request(1'b1, 1'b0, 512 * n, 64);
      drain();
      check("writes on the host reach 16", max_writes_on_host, HMB_WRITES);
      disable_buffer();
    endtask

    // added read latency with an idle host port, and the 512-byte rate
    task test_latency();
      int worst;
      int host;
      longint start;
      set_limits(1, 32, 0);
      enable_ok(8, 0, 1'b0, 1'b0, ListBase);
      host = 20;
      rd_latency_min = host;
      rd_latency_max = host;
      dma_ready_percent = 100;
      beat_ready_percent = 100;
      rdata_ready_percent = 100;
      wrsp_ready_percent = 100;
      req_percent = 100;
      worst = 0;
      for (int n = 0; n < 20; n++) begin
        queue_request(1'b0, 1'b0, random_offset(m_hsize - 64) & ~longint'(63), 64);
        drain();
        if (int'(last_rdata_first - last_accept) - host > worst) begin
          worst = int'(last_rdata_first - last_accept) - host;
        end
      end
      $display("read latency added by hal_hmb beyond the responder latency: %0d cycles", worst);
      check("added read latency within the limit", worst <= LatencyLimit, 1);
      start = cycle;
      for (int n = 0; n < 64; n++) queue_request(1'b0, 1'b0, 512 * n, 512);
      drain();
      $display("512-byte reads: %0d beats in %0d cycles", 64 * 8, cycle - start);
      start = cycle;
      for (int n = 0; n < 64; n++) queue_request(1'b1, 1'b0, 512 * n, 512);
      drain();
      $display("512-byte writes: %0d beats in %0d cycles", 64 * 8, cycle - start);
      disable_buffer();
    endtask

    // a request in the first cycle after reset, and traffic from the first cycle
    task test_first_cycle();
      queue_request(1'b0, 1'b0, 0, 64);
      queue_request(1'b1, 1'b0, 0, 64);
      drain();
      check("disabled before an enable", status_seen[HMB_DISABLED], 2);
      test_enable(2);
    endtask

    // a reset pulse that begins and ends inside the list read, while firmware
    // takes no event
    task test_reset_pulse();
      desc_t descs[$];
      hal_hmb_done_t answer;
      int prior_events;
      int prior_reads;
      set_limits(1, 32, 0);
      cc_mps = 4'd0;
      make_descs(8, 0, descs);
      enable(descs, total_pages(descs), ListBase, 1'b0, 1'b0, answer);
      check("first enable", answer.status, STATUS_SUCCESS);
      disable_buffer();
      rd_latency_min = 150;
      rd_latency_max = 150;
      evt_ready = 1'b0;
      prior_events = events.size();
      prior_reads = dma_reads;
      fork
        send_set_within(make_set(1, 1, 0, total_pages(descs), ListBase, descs.size()), 2000,
                        answer);
        begin
          wait (dma_reads != prior_reads && rd_jobs.size() != 0);
          idle(pick(2, 20));
          fn_reset = 1'b1;
          idle(pick(1, 5));
          fn_reset = 1'b0;
          check("pulse ends inside the list read", rd_jobs.size() != 0, 1);
        end
      join
      check("pulsed enable dropped", answer.drop, 1);
      check("no event for a dropped enable", evt_valid, 0);
      check("attr zero after a dropped enable", attr, 0);
      check_state_bit("still disabled", HMB_STATE_ENABLED, 0);
      check_state_bit("record kept over a pulsed enable", HMB_STATE_RECORD, 1);
      evt_ready = 1'b1;
      idle(4);
      check("no event taken for a dropped enable", events.size(), prior_events);
      rd_latency_min = 2;
      rd_latency_max = 40;
      traffic(10, 50, 0);
      drain();
      enable(descs, total_pages(descs), ListBase, 1'b1, 1'b0, answer);
      check("return after a pulsed enable", answer.status, STATUS_SUCCESS);
      check_state_bit("returned after a pulsed enable", HMB_STATE_RETURNED, 1);
      disable_buffer();
    endtask

    // sends one set and fails when its answer takes longer than the limit
    task send_set_within(hal_hmb_set_t value, int limit, output hal_hmb_done_t answer);
      int waited;
      @(negedge clk);
      set_valid = 1'b1;
      set = value;
      do @(posedge clk); while (!set_ready);
      @(negedge clk);
      set_valid = 1'b0;
      waited = 0;
      while (!(done_valid && done.tag == value.tag) && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      check("set answered within the limit", done_valid && done.tag == value.tag, 1);
      answer = done;
      @(negedge clk);
    endtask

    // register values after rst_ni, and HMNARE while HMNAR is clear
    task test_reset_values();
      logic [31:0] value;
      reg_read(FW_HMB_MIN, value);
      check("FW_HMB_MIN after reset", value, 0);
      reg_read(FW_HMB_MINDS, value);
      check("FW_HMB_MINDS after reset", value, 0);
      reg_read(FW_HMB_CONFIG, value);
      check("FW_HMB_CONFIG after reset", value, 0);
      reg_read(FW_HMB_STATE, value);
      check("FW_HMB_STATE after reset", value, 0);
      reg_read(FW_HMB_HSIZE, value);
      check("FW_HMB_HSIZE after reset", value, 0);
      reg_read(FW_HMB_LIST_LO, value);
      check("FW_HMB_LIST_LO after reset", value, 0);
      reg_read(FW_HMB_LIST_HI, value);
      check("FW_HMB_LIST_HI after reset", value, 0);
      reg_read(FW_HMB_LIST_COUNT, value);
      check("FW_HMB_LIST_COUNT after reset", value, 0);
      check("attr zero after reset", attr, 0);
      set_limits(1, 32, 0);
      enable_ok(4, 0, 1'b0, 1'b1, ListBase);
      check("hmnare ignored without HMNAR", attr.hmnare, 0);
      check_state_bit("hmnare not in effect", HMB_STATE_HMNARE, 0);
      close = 1'b1;
      idle(3);
      check("closed without HMNAR", closed, 1);
      traffic(20, 50, 0);
      drain();
      close = 1'b0;
      disable_buffer();
    endtask

    task run_test(string name);
      case (name)
        "enable_1": test_enable(1);
        "enable_8": test_enable(8);
        "enable_32": test_enable(32);
        "refusals": test_refusals();
        "returned": test_returned();
        "statuses": test_statuses();
        "window_order": test_window_order();
        "reset": test_reset();
        "closure": test_closure();
        "limits": test_limits();
        "latency": test_latency();
        "first_cycle": test_first_cycle();
        "reset_pulse": test_reset_pulse();
        "reset_values": test_reset_values();
        default: fail({"unknown test ", name});
      endcase
    endtask

  endclass
