module tb_hal_sq_fetch;

  import hal_pkg::*;

  localparam int Queues = 6;

  logic clk;
  logic rst_n;

  logic pick_valid;
  logic pick_ready;
  hal_pick_t pick;
  logic rd_req_valid;
  logic rd_req_ready;
  hal_dma_rd_req_t rd_req;
  logic rd_beat_valid;
  logic rd_beat_ready;
  hal_dma_rd_beat_t rd_beat;
  logic land_valid;
  qidx_t land_sq;
  logic [PICK_CNT_W-1:0] land_count;
  logic sqe_valid;
  logic sqe_ready;
  hal_sqe_msg_t sqe;
  logic unreserve_valid;
  hal_reserve_t unreserve;
  logic [NUM_QUEUES-1:0] sq_stopped;
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0] pcie_bme;
  logic fatal_valid;
  fn_t fatal_fn;
  logic [NUM_FN-1:0] fn_fetch_busy;
  logic [NUM_FN-1:0] fn_prefetch_full;

  hal_sq_fetch u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pick_valid_i      (pick_valid),
      .pick_ready_o      (pick_ready),
      .pick_i            (pick),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_beat_valid_i   (rd_beat_valid),
      .rd_beat_ready_o   (rd_beat_ready),
      .rd_beat_i         (rd_beat),
      .land_valid_o      (land_valid),
      .land_sq_o         (land_sq),
      .land_count_o      (land_count),
      .sqe_valid_o       (sqe_valid),
      .sqe_ready_i       (sqe_ready),
      .sqe_o             (sqe),
      .unreserve_valid_o (unreserve_valid),
      .unreserve_o       (unreserve),
      .sq_stopped_i      (sq_stopped),
      .fn_quiesce_i      (fn_quiesce),
      .pcie_bme_i        (pcie_bme),
      .fatal_valid_o     (fatal_valid),
      .fatal_fn_o        (fatal_fn),
      .fn_fetch_busy_o   (fn_fetch_busy),
      .fn_prefetch_full_o(fn_prefetch_full)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  string test_name;
  int seed;
  int errors;
  int cycle;

  // knobs
  int pick_percent;
  int req_ready_percent;
  int beat_percent;
  int sqe_ready_percent;
  int latency_max;
  int error_permille;
  bit picks_on;
  bit allow_skips;
  int count_max;
  int picks_made;
  int pick_limit;
  int victim;
  bit [Queues-1:0] excluded;

  // queues under test
  int q_index[Queues] = '{3, 40, 41, 100, 258, 200};
  int q_fn[Queues] = '{0, 1, 1, 2, 2, 3};
  int q_size[Queues] = '{5, 20, 7, 100, 3, 4095};
  longint unsigned q_base[Queues];
  int q_fptr[Queues];

  // scoreboard per queue: entry indices in pick order
  int expected[Queues][$];
  int picked[Queues];
  int delivered[Queues];
  int dropped[Queues];
  int landed[Queues];
  int land_pending[Queues][$];
  int fatal_seen[NUM_FN];
  int errors_injected[NUM_FN];
  int retired_reads;

  function automatic int slot_of(int sq);
    for (int i = 0; i < Queues; i++) begin
      if (q_index[i] == sq) return i;
    end
    return -1;
  endfunction

  function automatic logic [HOST_DATA_W-1:0] content(longint unsigned address);
    logic [HOST_DATA_W-1:0] data;
    for (int w = 0; w < 8; w++) begin
      data[w*64+:64] = address * 64'd31 + 64'(w) + 64'h5a5a_0000_0000_0000;
    end
    return data;
  endfunction

  // pick source, as the arbiter presents committed picks
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      if (pick_valid && pick_ready) begin
        int i;
        i = slot_of(int'(pick.sq));
        for (int k = 0; k < int'(pick.count); k++) begin
          expected[i].push_back((int'(pick.start) + k) % (q_size[i] + 1));
        end
        picked[i] += int'(pick.count);
        land_pending[i].push_back(int'(pick.count));
        picks_made++;
      end
      if (!pick_valid || pick_ready) begin
        pick_valid <= 1'b0;
        if (picks_on && picks_made < pick_limit && $urandom_range(99, 0) < pick_percent) begin
          int i;
          int count;
          i = $urandom_range(Queues - 1, 0);
          // the victim queue has at most one pick in the unit
          if (!sq_stopped[q_index[i]] && !fn_quiesce[q_fn[i]] && !excluded[i] &&
              !(i == victim && (expected[i].size() != 0 || (pick_valid && !pick_ready)))) begin
            count = $urandom_range((q_size[i] + 1 < count_max) ? q_size[i] + 1 : count_max, 1);
            pick_valid <= 1'b1;
            pick.sq <= qidx_t'(q_index[i]);
            pick.fn <= fn_t'(q_fn[i]);
            pick.host_qid <= (HOST_QID_W)'(i + 1);
            pick.cqidx <= qidx_t'(q_index[i] + 7);
            pick.base <= page_addr_t'(q_base[i] >> 12);
            pick.size <= qptr_t'(q_size[i]);
            pick.start <= qptr_t'(q_fptr[i]);
            pick.count <= (PICK_CNT_W)'(count);
            q_fptr[i] = (q_fptr[i] + count) % (q_size[i] + 1);
          end
        end
      end
    end
  end

  // host read model: issue-order data after a random latency
  typedef struct {
    longint unsigned address;
    int beats;
    int due;
    hal_dma_resp_e resp;
  } read_t;
  read_t reads[$];
  int beat_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
      beat_index = 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (rd_req_valid && rd_req_ready) begin
        read_t item;
        int i;
        longint unsigned offset;
        item.address = rd_req.addr;
        item.beats = int'(rd_req.length) / 64;
        item.due = cycle + $urandom_range(latency_max, 2);
        if (!pcie_bme[rd_req.fn] || fn_quiesce[rd_req.fn]) begin
          item.resp = DMA_RETIRED;
          retired_reads++;
        end else if ($urandom_range(999, 0) < error_permille) begin
          item.resp = DMA_ERROR;
          errors_injected[rd_req.fn]++;
        end else begin
          item.resp = DMA_OK;
        end
        if (rd_req.addr[5:0] != 0 || rd_req.length == 0 || rd_req.length[5:0] != 0 ||
            int'(rd_req.addr[8:0]) + int'(rd_req.length) > 512) begin
          $error("read %h length %0d is not aligned or crosses 512 bytes", rd_req.addr,
                 rd_req.length);
          errors++;
        end
        i = -1;
        for (int k = 0; k < Queues; k++) begin
          if (rd_req.addr >= q_base[k] && rd_req.addr < q_base[k] + 64 * (q_size[k] + 1)) i = k;
        end
        if (i < 0 || int'(rd_req.fn) != q_fn[i]) begin
          $error("read %h of function %0d is outside every queue", rd_req.addr, rd_req.fn);
          errors++;
        end else begin
          offset = rd_req.addr - q_base[i];
          if (offset + rd_req.length > 64 * (q_size[i] + 1)) begin
            $error("read %h runs past the end of queue %0d", rd_req.addr, q_index[i]);
            errors++;
          end
        end
        reads.push_back(item);
      end

      // beats
      if (rd_beat_valid && rd_beat_ready) begin
        beat_index++;
        if (beat_index == reads[0].beats) begin
          void'(reads.pop_front());
          beat_index = 0;
        end
      end
      if ((!rd_beat_valid || rd_beat_ready) && reads.size() != 0 && reads[0].due <= cycle &&
          $urandom_range(
              99, 0
          ) < beat_percent && !(rd_beat_valid && beat_index == 0 && reads.size() == 0)) begin
        rd_beat_valid <= 1'b1;
        rd_beat.resp <= reads[0].resp;
        rd_beat.last <= beat_index == reads[0].beats - 1;
        rd_beat.data <= (reads[0].resp == DMA_OK) ? content(
            reads[0].address + 64 * longint'(beat_index)
        ) : 'x;
      end else if (rd_beat_ready) begin
        rd_beat_valid <= 1'b0;
      end

      rd_req_ready <= $urandom_range(99, 0) < req_ready_percent;
      sqe_ready <= $urandom_range(99, 0) < sqe_ready_percent;
    end
  end

  // deliveries, lands, drops and fatal events
  always @(posedge clk) begin
    if (rst_n) begin
      if (sqe_valid && sqe_ready) begin
        int i;
        int index;
        int skipped;
        i = slot_of(int'(sqe.sq));
        skipped = 0;
        if (i < 0) begin
          $error("entry of unknown queue %0d", sqe.sq);
          errors++;
        end else begin
          index = -1;
          while (expected[i].size() != 0) begin
            int head;
            head = expected[i].pop_front();
            if (sqe.sqe == hal_sqe_t'(content(q_base[i] + 64 * longint'(head)))) begin
              index = head;
              break;
            end
            skipped++;
          end
          if (index < 0 || (skipped != 0 && !allow_skips)) begin
            $error("queue %0d: entry out of order or wrong data (%0d skipped)", q_index[i],
                   skipped);
            errors++;
          end
          if (sqe.fn != fn_t'(q_fn[i]) || sqe.host_qid != (HOST_QID_W)'(i + 1) ||
              sqe.cqidx != qidx_t'(q_index[i] + 7)) begin
            $error("queue %0d: entry routed with wrong fields", q_index[i]);
            errors++;
          end
          delivered[i]++;
        end
      end

      if (land_valid) begin
        int i;
        i = slot_of(int'(land_sq));
        if (i < 0 || land_pending[i].size() == 0) begin
          $error("land of queue %0d without a pick", land_sq);
          errors++;
        end else if (!allow_skips && land_pending[i][0] != int'(land_count)) begin
          $error("queue %0d lands %0d, oldest pick has %0d", land_sq, land_count,
                 land_pending[i][0]);
          errors++;
        end else begin
          void'(land_pending[i].pop_front());
          landed[i] += int'(land_count);
        end
      end

      if (unreserve_valid) begin
        int i;
        i = slot_of(int'(unreserve.sq));
        if (!allow_skips) begin
          $error("unexpected unreserve of queue %0d", unreserve.sq);
          errors++;
        end
        if (i < 0 || unreserve.fn != fn_t'(q_fn[i])) begin
          $error("unreserve with wrong queue or function");
          errors++;
        end else begin
          dropped[i] += int'(unreserve.count);
        end
      end

      if (fatal_valid) begin
        fatal_seen[fatal_fn]++;
        if (errors_injected[fatal_fn] == 0) begin
          $error("fatal event for function %0d without a read error", fatal_fn);
          errors++;
        end
      end
    end
  end

  // Entries of other functions that reach the decoder between the land of a
  // victim pick and its first entry. Every other function may send one block
  // of up to 8 entries ahead of it, and two entries can already wait in the
  // output queue.
  bit victim_waiting;
  int victim_ahead;
  int victim_ahead_max;
  int victim_picks;
  int victim_bound;

  always @(posedge clk) begin
    if (rst_n && victim >= 0) begin
      if (sqe_valid && sqe_ready && victim_waiting) begin
        if (int'(sqe.sq) == q_index[victim]) begin
          if (victim_ahead > victim_bound) begin
            $error("%0d entries of other functions passed a landed entry of queue %0d (bound %0d)",
                   victim_ahead, q_index[victim], victim_bound);
            errors++;
          end
          if (victim_ahead > victim_ahead_max) victim_ahead_max = victim_ahead;
          victim_picks++;
          victim_waiting = 1'b0;
        end else if (int'(sqe.fn) != q_fn[victim]) begin
          victim_ahead++;
        end
      end
      if (land_valid && int'(land_sq) == q_index[victim]) begin
        victim_waiting = 1'b1;
        victim_ahead   = 0;
      end
    end
  end

  // delivery times while a backlog drains
  int sent_count;
  int sent_first;
  int sent_last;

  always @(posedge clk) begin
    if (rst_n && sqe_valid && sqe_ready) begin
      if (sent_count == 0) sent_first = cycle;
      sent_last = cycle;
      sent_count++;
    end
  end

  task automatic wait_landed(int limit);
    int waited;
    waited = 0;
    while (waited < limit && (reads.size() != 0 || pick_valid)) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
  endtask

  // fill the prefetch while the decoder is stalled, then drain it at full rate
  task automatic backlog_rate(string what);
    int landed_total;
    int expected_cycles;
    // fewer picks than blocks, so that none waits for a block
    sqe_ready_percent = 0;
    pick_limit = picks_made + PF_BLOCKS - 2;
    picks_on = 1'b1;
    repeat (3000) @(posedge clk);
    picks_on = 1'b0;
    wait_landed(5000);
    sent_count = 0;
    sqe_ready_percent = 100;
    repeat (4000) @(posedge clk);
    expected_cycles = 2 * (sent_count - 1);
    $display("%s: %0d entries in %0d cycles after the decoder opened", what, sent_count,
             sent_last - sent_first);
    if (sent_count < PF_BLOCKS - 2) begin
      $error("%s: only %0d entries were waiting", what, sent_count);
      errors++;
    end
    if (sent_last - sent_first > expected_cycles) begin
      $error("%s: %0d entries took %0d cycles, more than one every two cycles", what, sent_count,
             sent_last - sent_first);
      errors++;
    end
  endtask

  task automatic drain(int limit);
    int waited;
    picks_on = 1'b0;
    waited   = 0;
    while (waited < limit && (fn_fetch_busy != '0 || reads.size() != 0 || pick_valid)) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    if (fn_fetch_busy != '0) begin
      $error("fetch still busy after %0d cycles: %b", limit, fn_fetch_busy);
      errors++;
    end
  endtask

  task automatic check_totals();
    for (int i = 0; i < Queues; i++) begin
      $display("queue %0d: picked %0d delivered %0d dropped %0d landed %0d", q_index[i], picked[i],
               delivered[i], dropped[i], landed[i]);
      if (picked[i] != delivered[i] + dropped[i]) begin
        $error("queue %0d: %0d picked, %0d delivered, %0d dropped", q_index[i], picked[i],
               delivered[i], dropped[i]);
        errors++;
      end
      if (landed[i] < delivered[i]) begin
        $error("queue %0d: %0d delivered but only %0d landed", q_index[i], delivered[i], landed[i]);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    retired_reads = 0;
    for (int i = 0; i < Queues; i++) begin
      q_base[i] = 64'h0000_0004_0000_0000 + 64'(i) * 64'h10_0000 + 64'(i * 3) * 64'h1000;
      q_fptr[i] = (i * 5) % (q_size[i] + 1);
      picked[i] = 0;
      delivered[i] = 0;
      dropped[i] = 0;
      landed[i] = 0;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      fatal_seen[f] = 0;
      errors_injected[f] = 0;
    end
    pick_percent = 60;
    req_ready_percent = 70;
    beat_percent = 80;
    sqe_ready_percent = 60;
    latency_max = 40;
    error_permille = 0;
    allow_skips = 1'b0;
    picks_on = 1'b1;
    count_max = 8;
    picks_made = 0;
    pick_limit = 1 << 30;
    victim = -1;
    excluded = '0;
    victim_waiting = 1'b0;
    victim_ahead = 0;
    victim_ahead_max = 0;
    victim_picks = 0;
    sent_count = 0;
    sq_stopped = '0;
    fn_quiesce = '0;
    pcie_bme = '1;
    sqe_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      // wraps, 512-byte splits, back-pressure everywhere
      "basic": begin
        for (int phase = 0; phase < 6; phase++) begin
          sqe_ready_percent = (phase % 2 == 0) ? 100 : 30;
          latency_max = (phase % 3 == 0) ? 400 : 30;
          repeat (4000) @(posedge clk);
        end
        drain(20000);
      end
      // a stopped queue and a quiesced function drop their entries
      "drop": begin
        allow_skips = 1'b1;
        repeat (3000) @(posedge clk);
        sqe_ready_percent = 20;
        sq_stopped[41] = 1'b1;
        repeat (3000) @(posedge clk);
        fn_quiesce[2] = 1'b1;
        repeat (1000) @(posedge clk);
        while (fn_fetch_busy[2]) @(posedge clk);
        fn_quiesce[2] = 1'b0;
        sqe_ready_percent = 80;
        repeat (3000) @(posedge clk);
        drain(20000);
      end
      // read errors are fatal for their function only
      "error": begin
        allow_skips = 1'b1;
        error_permille = 20;
        repeat (6000) @(posedge clk);
        error_permille = 0;
        for (int f = 0; f < 4; f++) fn_quiesce[f] = 1'b1;
        repeat (200) @(posedge clk);
        drain(20000);
        fn_quiesce = '0;
        for (int f = 0; f < NUM_FN; f++) begin
          if (errors_injected[f] != 0 && fatal_seen[f] == 0) begin
            $error("function %0d had %0d read errors and no fatal event", f, errors_injected[f]);
            errors++;
          end
          if (fatal_seen[f] > errors_injected[f]) begin
            $error("function %0d: %0d fatal events for %0d errors", f, fatal_seen[f],
                   errors_injected[f]);
            errors++;
          end
        end
      end
      // bus master enable cleared and set again: retired reads are issued again
      "retired": begin
        for (int phase = 0; phase < 6; phase++) begin
          pcie_bme[1] = phase % 2 == 1;
          pcie_bme[3] = phase % 3 != 2;
          repeat (3000) @(posedge clk);
        end
        pcie_bme = '1;
        drain(20000);
        if (retired_reads == 0) begin
          $error("no read was retired");
          errors++;
        end
      end
      // one queue with one pick at a time against floods of the other three functions
      "fair": begin
        if (!$value$plusargs("victim=%d", victim)) victim = Queues - 1;
        for (int i = 0; i < Queues; i++) excluded[i] = i != victim && q_fn[i] == q_fn[victim];
        victim_bound = 3 * PF_BLOCK_ENTRIES + 2;
        pick_percent = 100;
        latency_max  = 60;
        for (int phase = 0; phase < 4; phase++) begin
          sqe_ready_percent = (phase % 2 == 0) ? 25 : 60;
          repeat (6000) @(posedge clk);
        end
        drain(20000);
        $display("%0d victim picks, at most %0d entries of other functions ahead (bound %0d)",
                 victim_picks, victim_ahead_max, victim_bound);
        if (victim_picks < 20) begin
          $error("only %0d victim picks were delivered", victim_picks);
          errors++;
        end
      end
      // one entry every two cycles from single-entry picks, then from full picks
      "rate": begin
        pick_percent = 100;
        req_ready_percent = 100;
        beat_percent = 100;
        latency_max = 20;
        count_max = 1;
        backlog_rate("single-entry picks");
        count_max = 8;
        backlog_rate("picks of up to 8 entries");
        pick_limit = 1 << 30;
        drain(20000);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check_totals();
    for (int i = 0; i < Queues; i++) begin
      if (!allow_skips && expected[i].size() != 0) begin
        $error("queue %0d: %0d entries never delivered", q_index[i], expected[i].size());
        errors++;
      end
    end
    $display("%0d reads retired", retired_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "simulation time limit");
  end

endmodule
