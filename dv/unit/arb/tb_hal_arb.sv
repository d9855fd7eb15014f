module tb_hal_arb;

  import hal_pkg::*;

  localparam int Queues = NUM_QUEUES;
  localparam int Functions = NUM_FN;

  logic clk;
  logic rst_n;

  logic [NUM_QUEUES-1:0] sq_ready;
  hal_prio_e [NUM_QUEUES-1:0] sq_prio;
  hal_grant_t [NUM_FN-1:0] grant;
  logic [NUM_FN-1:0] fn_running;
  logic [NUM_FN-1:0][2:0] cc_ams;
  hal_arb_feat_t [NUM_FN-1:0] arb_feat;
  logic [NUM_FN-1:0][7:0] fn_weight;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] slot_headroom;
  logic [NUM_FN-1:0] prefetch_full;
  logic pick_allow;
  logic sq_rd_valid;
  qidx_t sq_rd_sq;
  hal_sq_state_t sq_rd_state;
  logic pick_valid;
  logic pick_ready;
  hal_pick_t pick;
  logic commit_valid;
  hal_reserve_t commit;
  logic [NUM_FN-1:0] fn_has_ready;

  hal_arb u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sq_ready_i        (sq_ready),
      .sq_prio_i         (sq_prio),
      .grant_i           (grant),
      .fn_running_i      (fn_running),
      .cc_ams_i          (cc_ams),
      .arb_feat_i        (arb_feat),
      .fn_weight_i       (fn_weight),
      .slot_headroom_i   (slot_headroom),
      .fn_prefetch_full_i(prefetch_full),
      .pick_allow_i      (pick_allow),
      .sq_rd_valid_o     (sq_rd_valid),
      .sq_rd_sq_o        (sq_rd_sq),
      .sq_rd_state_i     (sq_rd_state),
      .pick_valid_o      (pick_valid),
      .pick_ready_i      (pick_ready),
      .pick_o            (pick),
      .commit_valid_o    (commit_valid),
      .commit_o          (commit),
      .fn_has_ready_o    (fn_has_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // test configuration
  string test_name;
  int seed;
  int errors;
  int cycle;
  bit backlogged;
  int ready_percent;
  int doorbell_percent;
  int release_percent;
  int allow_percent;
  bit model_check;
  int commit_delay_max;
  int headroom_delay_max;

  // queue state model
  bit q_valid[Queues];
  longint unsigned q_base[Queues];
  int q_size[Queues];
  int q_fptr_seen[Queues];
  int q_fptr[Queues];
  int q_tail[Queues];
  int q_fn[Queues];
  hal_prio_e q_prio[Queues];

  // slot model
  int quota[Functions];
  int reserved[Functions];
  int reserved_seen[Functions];

  // statistics
  int commits;
  int sq_commands[Queues];
  int fn_commands[Functions];
  int class_commands[4];
  int last_commit_cycle;
  int first_commit_cycle;

  // delayed effects of a commit
  typedef struct {
    int due;
    int sq;
    int fn;
    int count;
  } delayed_t;
  delayed_t fptr_queue[$];
  delayed_t headroom_queue[$];

  function automatic int entries_of(int q);
    return q_size[q] + 1;
  endfunction

  function automatic int available(int q, int fptr);
    return (q_tail[q] - fptr + entries_of(q)) % entries_of(q);
  endfunction

  function automatic void add_queue(int q, int fn, hal_prio_e prio, int size);
    q_valid[q] = 1'b1;
    q_base[q] = 64'h10_0000 + 64'(q) * 64'h40;
    q_size[q] = size;
    q_fptr[q] = (q * 37) % (size + 1);
    q_fptr_seen[q] = q_fptr[q];
    q_tail[q] = q_fptr[q];
    q_fn[q] = fn;
    q_prio[q] = prio;
  endfunction

  function automatic hal_sq_state_t state_of(int q);
    hal_sq_state_t state;
    state = '0;
    state.valid = q_valid[q];
    state.base = page_addr_t'(q_base[q]);
    state.size = qptr_t'(q_size[q]);
    state.fptr = qptr_t'(q_fptr_seen[q]);
    state.tail = qptr_t'(q_tail[q]);
    state.head = qptr_t'(q_fptr_seen[q]);
    state.cqidx = qidx_t'(q % 256);
    state.host_qid = (HOST_QID_W)'(q + 1);
    state.fn = fn_t'(q_fn[q]);
    state.prio = q_prio[q];
    return state;
  endfunction

  // reference model of the arbitration rules, for backlogged queues
  int m_fn_credit[Functions];
  int m_fn_turn;
  int m_class_credit[Functions][4];
  int m_ptr[Functions][4];
  int m_burst[Functions][4];

  function automatic void model_reset();
    for (int f = 0; f < Functions; f++) begin
      m_fn_credit[f] = 0;
      for (int c = 0; c < 4; c++) begin
        m_class_credit[f][c] = 0;
        m_ptr[f][c] = 256;
        m_burst[f][c] = 0;
      end
    end
    m_fn_turn = Functions - 1;
  endfunction

  function automatic int weight_of(int f);
    return (fn_weight[f] == 0) ? 1 : int'(fn_weight[f]);
  endfunction

  function automatic int class_weight(int f, int c);
    case (c)
      1: return int'(arb_feat[f].hpw) + 1;
      2: return int'(arb_feat[f].mpw) + 1;
      default: return int'(arb_feat[f].lpw) + 1;
    endcase
  endfunction

  function automatic int burst_of(int f);
    return (arb_feat[f].ab >= 3) ? 8 : (1 << arb_feat[f].ab);
  endfunction

  // queue q of function f as a slot: pool index, or 256 for the admin queue
  function automatic int slot_queue(int f, int slot);
    return (slot == 256) ? 256 + f : slot;
  endfunction

  function automatic bit queue_ready(int q);
    return q_valid[q] && available(q, q_fptr[q]) != 0;
  endfunction

  function automatic bit slot_member(int f, int slot, bit wrr, int lane);
    int q;
    q = slot_queue(f, slot);
    if (slot < 256 && (slot < int'(grant[f].sq_base) ||
                       slot >= int'(grant[f].sq_base) + int'(grant[f].sq_count))) begin
      return 0;
    end
    if (!queue_ready(q)) return 0;
    if (!wrr) return 1;
    if (slot == 256) return 0;
    return int'(q_prio[q]) == lane;
  endfunction

  function automatic bit fn_ready(int f);
    for (int slot = 0; slot <= 256; slot++) begin
      if (slot_member(f, slot, 1'b0, 0)) return 1;
    end
    return 0;
  endfunction

  function automatic bit lane_ready(int f, int lane);
    for (int slot = 0; slot < 256; slot++) begin
      if (slot_member(f, slot, 1'b1, lane)) return 1;
    end
    return 0;
  endfunction

  // predicts the next pick and applies it to the model state
  function automatic void model_next(output int sq, output int count);
    bit eligible[Functions];
    bit any_credit;
    bit reload;
    int f;
    bit wrr;
    int lane;
    bit admin;
    bit limited;
    int slot;
    int burst;
    int fn_cap;
    int class_cap;
    bit class_reload;
    bit resumed;

    any_credit = 0;
    for (int i = 0; i < Functions; i++) begin
      eligible[i] = fn_running[i] && fn_ready(i);
      if (eligible[i] && m_fn_credit[i] > 0) any_credit = 1;
    end
    reload = !any_credit;
    if (!reload && eligible[m_fn_turn] && m_fn_credit[m_fn_turn] > 0) begin
      f = m_fn_turn;
    end else begin
      f = -1;
      for (int step = 1; step <= Functions; step++) begin
        int candidate;
        candidate = (m_fn_turn + step) % Functions;
        if (eligible[candidate] && (reload || m_fn_credit[candidate] > 0)) begin
          f = candidate;
          break;
        end
      end
    end
    if (f < 0) begin
      sq = -1;
      count = 0;
      return;
    end
    if (reload) begin
      for (int i = 0; i < Functions; i++) m_fn_credit[i] = weight_of(i);
    end

    wrr = cc_ams[f] == AMS_WRR_URGENT;
    admin = wrr && queue_ready(256 + f);
    limited = 0;
    class_reload = 0;
    lane = 0;
    if (wrr && !admin) begin
      if (lane_ready(f, 0)) begin
        lane = 0;
      end else begin
        bit found;
        limited = 1;
        found   = 0;
        for (int c = 1; c <= 3; c++) begin
          if (lane_ready(f, c) && m_class_credit[f][c] > 0) begin
            lane  = c;
            found = 1;
            break;
          end
        end
        if (!found) begin
          class_reload = 1;
          for (int c = 1; c <= 3; c++) m_class_credit[f][c] = class_weight(f, c);
          for (int c = 1; c <= 3; c++) begin
            if (lane_ready(f, c)) begin
              lane = c;
              break;
            end
          end
        end
      end
    end

    resumed = 0;
    if (admin) begin
      slot  = 256;
      burst = burst_of(f);
    end else begin
      slot = -1;
      if (m_burst[f][lane] > 0 && slot_member(f, m_ptr[f][lane], wrr, lane)) begin
        slot = m_ptr[f][lane];
        resumed = 1;
      end else begin
        for (int step = 1; step <= 257; step++) begin
          int candidate;
          candidate = (m_ptr[f][lane] + step) % 257;
          if (slot_member(f, candidate, wrr, lane)) begin
            slot = candidate;
            break;
          end
        end
      end
      burst = resumed ? m_burst[f][lane] : burst_of(f);
    end

    sq = slot_queue(f, slot);
    fn_cap = m_fn_credit[f];
    class_cap = limited ? m_class_credit[f][lane] : 8;
    count = burst;
    if (fn_cap < count) count = fn_cap;
    if (class_cap < count) count = class_cap;
    if (8 < count) count = 8;
    if (available(sq, q_fptr[sq]) < count) count = available(sq, q_fptr[sq]);

    m_fn_credit[f] -= count;
    m_fn_turn = f;
    if (limited) m_class_credit[f][lane] -= count;
    if (!admin) begin
      m_ptr[f][lane] = slot;
      m_burst[f][lane] = (count == burst || count == available(sq, q_fptr[sq])) ? 0 : burst - count;
    end
  endfunction

  // environment: queue state, slots, fetch stand-in
  hal_sq_state_t read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_ready <= 1'b0;
      pick_allow <= 1'b1;
      sq_ready <= '0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // commit checks against the true fetch pointer and slot count
      if (commit_valid) begin
        int q;
        int f;
        int count;
        q = int'(commit.sq);
        f = int'(commit.fn);
        count = int'(commit.count);
        commits++;
        if (commits == 1) first_commit_cycle = cycle;
        last_commit_cycle = cycle;
        if (commit.sq != pick.sq || commit.fn != pick.fn || commit.count != pick.count) begin
          $error("commit %0d does not match the pick", commits);
          errors++;
        end
        if (!q_valid[q] || q_fn[q] != f) begin
          $error("commit %0d: queue %0d does not belong to function %0d", commits, q, f);
          errors++;
        end
        if (int'(pick.start) != q_fptr[q]) begin
          $error("commit %0d: queue %0d start %0d, fetch pointer %0d", commits, q, pick.start,
                 q_fptr[q]);
          errors++;
        end
        if (count < 1 || count > 8 || count > available(q, q_fptr[q])) begin
          $error("commit %0d: queue %0d count %0d with %0d available", commits, q, count,
                 available(q, q_fptr[q]));
          errors++;
        end
        if (reserved[f] + count > quota[f]) begin
          $error("commit %0d: function %0d reserves %0d over headroom %0d", commits, f, count,
                 quota[f] - reserved[f]);
          errors++;
        end
        if (pick.size != qptr_t'(q_size[q]) || pick.base != page_addr_t'(q_base[q]) ||
            pick.host_qid != (HOST_QID_W)'(q + 1) || pick.cqidx != qidx_t'(q % 256)) begin
          $error("commit %0d: queue fields of %0d wrong", commits, q);
          errors++;
        end
        if ($test$plusargs("trace")) begin
          $display("%0d: commit %0d queue %0d fn %0d start %0d count %0d credit %0d", cycle,
                   commits, q, f, pick.start, count, m_fn_credit[f]);
        end
        if (model_check) begin
          int expected_sq;
          int expected_count;
          model_next(expected_sq, expected_count);
          if (expected_sq != q || expected_count != count) begin
            $error("commit %0d: model expects queue %0d count %0d, seen %0d count %0d", commits,
                   expected_sq, expected_count, q, count);
            errors++;
          end
        end
        q_fptr[q] = (q_fptr[q] + count) % entries_of(q);
        reserved[f] += count;
        sq_commands[q] += count;
        fn_commands[f] += count;
        class_commands[(q>=256)?0 : int'(q_prio[q])] += count;
        fptr_queue.push_back('{due: cycle + 1 + $urandom_range(commit_delay_max, 0), sq: q,
                             fn: f, count: count});
        headroom_queue.push_back('{due: cycle + 1 + $urandom_range(headroom_delay_max, 0), sq: q,
                                 fn: f, count: count});
      end

      // qstate shows the new fetch pointer a cycle or two after the commit
      while (fptr_queue.size() != 0 && fptr_queue[0].due <= cycle) begin
        delayed_t item;
        item = fptr_queue.pop_front();
        q_fptr_seen[item.sq] = (q_fptr_seen[item.sq] + item.count) % entries_of(item.sq);
      end
      while (headroom_queue.size() != 0 && headroom_queue[0].due <= cycle) begin
        delayed_t item;
        item = headroom_queue.pop_front();
        reserved_seen[item.fn] += item.count;
      end

      // slots come back as commands complete
      for (int f = 0; f < Functions; f++) begin
        if (reserved_seen[f] > 0 && $urandom_range(99, 0) < release_percent) begin
          int amount;
          amount = $urandom_range(reserved_seen[f] < 4 ? reserved_seen[f] : 4, 1);
          reserved[f] -= amount;
          reserved_seen[f] -= amount;
        end
      end

      // doorbells
      for (int q = 0; q < Queues; q++) begin
        if (!q_valid[q]) continue;
        if (backlogged) begin
          // stays clear of the older pointer that qstate may still show
          q_tail[q] = (q_fptr[q] + entries_of(q) - 10) % entries_of(q);
        end else if ($urandom_range(999, 0) < doorbell_percent) begin
          int room;
          room = entries_of(q) - 1 - available(q, q_fptr_seen[q]);
          if (room > 0) begin
            q_tail[q] = (q_tail[q] + $urandom_range(room < 12 ? room : 12, 1)) % entries_of(q);
          end
        end
      end

      // registered ready, as qstate shows it
      for (int q = 0; q < Queues; q++) begin
        sq_ready[q] <= q_valid[q] && q_fptr_seen[q] != q_tail[q];
      end

      for (int f = 0; f < Functions; f++) begin
        slot_headroom[f] <= TAG_CNT_W'(quota[f] - reserved_seen[f]);
      end

      if (sq_rd_valid) begin
        read_data <= state_of(int'(sq_rd_sq));
      end else begin
        read_data <= 'x;
      end

      pick_ready <= $urandom_range(99, 0) < ready_percent;
      // the model starts from every queue ready, so picks wait for the first doorbells
      pick_allow <= $urandom_range(99, 0) < allow_percent && (!model_check || cycle > 40);
    end
  end

  assign sq_rd_state = read_data;

  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      sq_prio[q] = q_valid[q] ? q_prio[q] : PRIO_URGENT;
    end
  end

  // configuration helpers
  task automatic set_function(int f, int base, int count, bit wrr, logic [31:0] arbitration,
                              int weight);
    grant[f].sq_base = POOL_IDX_W'(base);
    grant[f].sq_count = POOL_CNT_W'(count);
    cc_ams[f] = wrr ? AMS_WRR_URGENT : AMS_RR;
    arb_feat[f].ab = arbitration[2:0];
    arb_feat[f].lpw = arbitration[15:8];
    arb_feat[f].mpw = arbitration[23:16];
    arb_feat[f].hpw = arbitration[31:24];
    fn_weight[f] = 8'(weight);
    fn_running[f] = 1'b1;
  endtask

  task automatic clear_config();
    prefetch_full = '0;
    for (int q = 0; q < Queues; q++) begin
      q_valid[q] = 1'b0;
      q_size[q] = 15;
      q_fptr[q] = 0;
      q_fptr_seen[q] = 0;
      q_tail[q] = 0;
      q_fn[q] = 0;
      q_prio[q] = PRIO_URGENT;
      q_base[q] = 0;
      sq_commands[q] = 0;
    end
    for (int f = 0; f < Functions; f++) begin
      grant[f] = '0;
      cc_ams[f] = AMS_RR;
      arb_feat[f] = '0;
      fn_weight[f] = '0;
      fn_running[f] = 1'b0;
      quota[f] = 1024;
      reserved[f] = 0;
      reserved_seen[f] = 0;
      fn_commands[f] = 0;
    end
    for (int c = 0; c < 4; c++) class_commands[c] = 0;
    backlogged = 1'b1;
    ready_percent = 70;
    doorbell_percent = 0;
    release_percent = 100;
    allow_percent = 100;
    model_check = 1'b1;
    commit_delay_max = 1;
    headroom_delay_max = 1;
  endtask

  // pool queues base..base+count-1 of function f with the given classes in turn
  task automatic add_pool(int f, int base, int count, hal_prio_e prios[$], int size);
    for (int i = 0; i < count; i++) begin
      add_queue(base + i, f, prios[i%prios.size()], size);
    end
  endtask

  task automatic run_commits(int target, int limit);
    int start_cycle;
    start_cycle = cycle;
    while (commits < target) begin
      @(posedge clk);
      if (cycle - last_commit_cycle > 2000) begin
        $error("no commit for 2000 cycles after %0d commits", commits);
        errors++;
        break;
      end
      if (cycle - start_cycle > limit) begin
        $error("watchdog: %0d commits in %0d cycles", commits, limit);
        errors++;
        break;
      end
    end
  endtask

  // per-round counts from the commit stream
  int round_window[$];

  task automatic check_share(string what, int seen, real ideal, int tolerance);
    real difference;
    difference = real'(seen) - ideal;
    if (difference < 0.0) difference = -difference;
    $display("%s: %0d commands, ideal %0.1f", what, seen, ideal);
    if (difference > real'(tolerance)) begin
      $error("%s: %0d commands is more than %0d from the ideal %0.1f", what, seen, tolerance,
             ideal);
      errors++;
    end
  endtask

  // prefetch share flags: each listed function holds its flag for 60 cycles at
  // random times, and no pick of it may commit after the first 10 of those
  bit toggle_full;
  int full_since[NUM_FN];
  int full_commits;

  always @(posedge clk) begin
    if (!rst_n || !toggle_full) begin
      for (int f = 0; f < Functions; f++) full_since[f] <= 0;
    end else begin
      for (int f = 0; f < Functions; f++) begin
        if (prefetch_full[f]) begin
          if (cycle - full_since[f] >= 60) prefetch_full[f] <= 1'b0;
        end else if (fn_running[f] && $urandom_range(99, 0) < 2) begin
          prefetch_full[f] <= 1'b1;
          full_since[f] <= cycle + 1;
        end
      end
      if (commit_valid && prefetch_full[commit.fn] && cycle - full_since[commit.fn] >= 10) begin
        $error("commit of function %0d, %0d cycles after its prefetch share was reached",
               commit.fn, cycle - full_since[commit.fn]);
        errors++;
      end
      if (commit_valid && prefetch_full[commit.fn]) full_commits++;
    end
  end

  // every queue of a class recorded per commit, for round checks
  int log_sq[$];
  int log_count[$];

  always @(posedge clk) begin
    if (rst_n && commit_valid) begin
      log_sq.push_back(int'(commit.sq));
      log_count.push_back(int'(commit.count));
    end
  end

  // splits the log into rounds of `round` commands and checks each key's count
  task automatic check_rounds(string what, int round, int key_of_queue[int], int expected[int]);
    int total;
    int counts [int];
    int rounds;
    total  = 0;
    rounds = 0;
    foreach (log_sq[i]) begin
      int key;
      key = key_of_queue[log_sq[i]];
      counts[key] = counts.exists(key) ? counts[key] + log_count[i] : log_count[i];
      total += log_count[i];
      if (total > round) begin
        $error("%s: round %0d overruns %0d commands", what, rounds, round);
        errors++;
        return;
      end
      if (total == round) begin
        foreach (expected[key]) begin
          int seen;
          seen = counts.exists(key) ? counts[key] : 0;
          if (seen != expected[key]) begin
            $error("%s: round %0d gives %0d commands to %0d, weight %0d", what, rounds, seen, key,
                   expected[key]);
            errors++;
          end
        end
        counts.delete();
        total = 0;
        rounds++;
      end
    end
    $display("%s: %0d full rounds checked", what, rounds);
    if (rounds < 10) begin
      $error("%s: only %0d rounds", what, rounds);
      errors++;
    end
  endtask

  initial begin
    int key_of_queue[int];
    int expected[int];
    hal_prio_e prios[$];

    if (!$value$plusargs("test=%s", test_name)) test_name = "rr_rounds";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    toggle_full = 1'b0;
    full_commits = 0;
    commits = 0;
    last_commit_cycle = 0;
    model_reset();
    clear_config();
    rst_n = 1'b0;

    case (test_name)
      // round robin, bursts of 4: each queue gets one burst per round
      "rr_rounds": begin
        set_function(0, 10, 5, 1'b0, 32'h0703_0302, 255);
        prios = '{PRIO_HIGH, PRIO_LOW, PRIO_MEDIUM};
        add_pool(0, 10, 5, prios, 4095);
        add_queue(256, 0, PRIO_URGENT, 31);
        ready_percent = 100;
      end
      // weighted round robin 07030302h: 8, 4 and 4 commands per round
      "wrr_rounds": begin
        set_function(0, 0, 6, 1'b1, 32'h0703_0302, 255);
        prios = '{PRIO_HIGH, PRIO_MEDIUM, PRIO_LOW};
        add_pool(0, 0, 6, prios, 4095);
      end
      // two high queues with HPW=4 and AB=2 must split evenly
      "wrr_share_high": begin
        set_function(3, 40, 2, 1'b1, 32'h0400_0002, 255);
        prios = '{PRIO_HIGH};
        add_pool(3, 40, 2, prios, 255);
      end
      "wrr_share_mixed": begin
        set_function(2, 100, 4, 1'b1, 32'h0401_0102, 255);
        prios = '{PRIO_HIGH, PRIO_HIGH, PRIO_MEDIUM, PRIO_LOW};
        add_pool(2, 100, 4, prios, 1023);
      end
      // function weight 6 with two queues against weight 2 with one
      "fn_share": begin
        set_function(0, 0, 2, 1'b0, 32'h0000_0002, 6);
        set_function(1, 2, 1, 1'b0, 32'h0000_0002, 2);
        prios = '{PRIO_LOW};
        add_pool(0, 0, 2, prios, 511);
        add_pool(1, 2, 1, prios, 511);
      end
      // function weights 0 (taken as 1), 3, 5 and 8
      "fn_weights": begin
        set_function(1, 0, 2, 1'b0, 32'h0000_0003, 0);
        set_function(4, 2, 1, 1'b0, 32'h0000_0003, 3);
        set_function(9, 3, 2, 1'b1, 32'h0101_0103, 5);
        set_function(15, 5, 1, 1'b0, 32'h0000_0003, 8);
        prios = '{PRIO_HIGH, PRIO_MEDIUM};
        add_pool(1, 0, 2, prios, 63);
        add_pool(4, 2, 1, prios, 63);
        add_pool(9, 3, 2, prios, 63);
        add_pool(15, 5, 1, prios, 63);
      end
      // the same weights while functions reach their prefetch share at random
      "fn_weights_full": begin
        set_function(1, 0, 2, 1'b0, 32'h0000_0003, 0);
        set_function(4, 2, 1, 1'b0, 32'h0000_0003, 3);
        set_function(9, 3, 2, 1'b1, 32'h0101_0103, 5);
        set_function(15, 5, 1, 1'b0, 32'h0000_0003, 8);
        prios = '{PRIO_HIGH, PRIO_MEDIUM};
        add_pool(1, 0, 2, prios, 63);
        add_pool(4, 2, 1, prios, 63);
        add_pool(9, 3, 2, prios, 63);
        add_pool(15, 5, 1, prios, 63);
        ready_percent = 100;
        model_check   = 1'b0;
        toggle_full   = 1'b1;
      end
      // random doorbells, tight headroom, stalls and gating
      "stress": begin
        set_function(0, 0, 4, 1'b0, 32'h0000_0001, 4);
        set_function(5, 4, 6, 1'b1, 32'h0201_0007, 2);
        set_function(7, 10, 3, 1'b1, 32'h0000_0003, 0);
        set_function(12, 200, 56, 1'b0, 32'h0000_0002, 9);
        prios = '{PRIO_URGENT, PRIO_HIGH, PRIO_MEDIUM, PRIO_LOW, PRIO_HIGH};
        add_pool(0, 0, 4, prios, 15);
        add_pool(5, 4, 6, prios, 9);
        add_pool(7, 10, 3, prios, 4095);
        add_pool(12, 200, 56, prios, 2);
        add_queue(256, 0, PRIO_URGENT, 7);
        add_queue(256 + 5, 5, PRIO_URGENT, 3);
        add_queue(256 + 12, 12, PRIO_URGENT, 12);
        quota[0] = 12;
        quota[5] = 9;
        quota[7] = 40;
        quota[12] = 3;
        backlogged = 1'b0;
        doorbell_percent = 20;
        release_percent = 20;
        ready_percent = 60;
        allow_percent = 85;
        model_check = 1'b0;
        headroom_delay_max = 1;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    for (int f = 0; f < Functions; f++) begin
      slot_headroom[f] = TAG_CNT_W'(quota[f]);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "rr_rounds": begin
        run_commits(2000, 40000);
        for (int q = 10; q < 15; q++) key_of_queue[q] = q;
        key_of_queue[256] = 256;
        for (int q = 10; q < 15; q++) expected[q] = 4;
        expected[256] = 4;
        check_rounds("round robin", 24, key_of_queue, expected);
        // with pick_ready always high a pick commits every 4 cycles
        if (last_commit_cycle - first_commit_cycle > 4 * (commits - 1)) begin
          $error("%0d commits took %0d cycles", commits, last_commit_cycle - first_commit_cycle);
          errors++;
        end
        $display("%0d commits in %0d cycles", commits, last_commit_cycle - first_commit_cycle);
      end
      "wrr_rounds": begin
        run_commits(3000, 60000);
        for (int q = 0; q < 6; q++) key_of_queue[q] = int'(q_prio[q]);
        expected[PRIO_HIGH] = 8;
        expected[PRIO_MEDIUM] = 4;
        expected[PRIO_LOW] = 4;
        check_rounds("weighted round robin", 16, key_of_queue, expected);
        for (int q = 0; q < 6; q++) begin
          check_share($sformatf("queue %0d", q), sq_commands[q],
                      real'(fn_commands[0]) * ((q % 3 == 0) ? 0.25 : 0.125), 4);
        end
      end
      "wrr_share_high": begin
        while (fn_commands[3] < 10000) run_commits(commits + 1, 100000);
        check_share("queue 40", sq_commands[40], real'(fn_commands[3]) / 2.0, 4);
        check_share("queue 41", sq_commands[41], real'(fn_commands[3]) / 2.0, 4);
      end
      "wrr_share_mixed": begin
        while (fn_commands[2] < 10000) run_commits(commits + 1, 100000);
        check_share("queue 100", sq_commands[100], real'(fn_commands[2]) * 5.0 / 18.0, 4);
        check_share("queue 101", sq_commands[101], real'(fn_commands[2]) * 5.0 / 18.0, 4);
        check_share("queue 102", sq_commands[102], real'(fn_commands[2]) * 4.0 / 18.0, 4);
        check_share("queue 103", sq_commands[103], real'(fn_commands[2]) * 4.0 / 18.0, 4);
      end
      "fn_share": begin
        while (fn_commands[0] + fn_commands[1] < 10000) run_commits(commits + 1, 100000);
        check_share("function 0", fn_commands[0], real'(commits_total()) * 0.75, 4);
        check_share("queue 0", sq_commands[0], real'(commits_total()) * 0.375, 4);
        check_share("queue 1", sq_commands[1], real'(commits_total()) * 0.375, 4);
        check_share("queue 2", sq_commands[2], real'(commits_total()) * 0.25, 4);
      end
      "fn_weights": begin
        run_commits(3000, 60000);
        for (int q = 0; q < 6; q++) key_of_queue[q] = q_fn[q];
        expected[1]  = 1;
        expected[4]  = 3;
        expected[9]  = 5;
        expected[15] = 8;
        check_rounds("function weights", 17, key_of_queue, expected);
      end
      "fn_weights_full": begin
        run_commits(3000, 60000);
        for (int q = 0; q < 6; q++) key_of_queue[q] = q_fn[q];
        expected[1]  = 1;
        expected[4]  = 3;
        expected[9]  = 5;
        expected[15] = 8;
        check_rounds("function weights with prefetch shares", 17, key_of_queue, expected);
        $display("%0d commits in the first cycles of a share", full_commits);
      end
      "stress": begin
        for (int phase = 0; phase < 8; phase++) begin
          int earlier;
          earlier = commits;
          ready_percent = (phase % 3 == 0) ? 5 : 60;
          fn_running[7] = phase % 4 != 1;
          fn_running[0] = phase % 5 != 2;
          repeat (5000) @(posedge clk);
          $display("phase %0d: %0d commits", phase, commits - earlier);
        end
        fn_running = '0;
        repeat (50) @(posedge clk);
        if (commits < 2000) begin
          $error("only %0d commits under stress", commits);
          errors++;
        end
        for (int f = 0; f < Functions; f++) begin
          if (fn_commands[f] != 0) $display("function %0d: %0d commands", f, fn_commands[f]);
        end
      end
      default: ;
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  function automatic int commits_total();
    int total;
    total = 0;
    for (int f = 0; f < Functions; f++) total += fn_commands[f];
    return total;
  endfunction


  initial begin
    #50_000_000;
    $fatal(1, "simulation time limit");
  end

endmodule
