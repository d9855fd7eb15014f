module tb_arb_pick_hold;

  import hal_pkg::*;

  localparam int Picks = 40;
  localparam int CycleLimit = 20000;
  localparam int FormLimit = 64;
  localparam int Entries = 16;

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
      .fn_prefetch_full_i('0),
      .pick_allow_i      (1'b1),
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

  int errors;
  int cycle;
  int commits;
  int fptr[2];
  int tail[2];
  int waited;
  hal_pick_t held;

  function automatic int available(int q);
    return (tail[q] - fptr[q] + Entries) % Entries;
  endfunction

  // one running function in round robin owns pool SQs 0 and 1
  always_comb begin
    grant = '0;
    grant[0].sq_base = '0;
    grant[0].sq_count = POOL_CNT_W'(2);
    fn_running = '0;
    fn_running[0] = 1'b1;
    cc_ams = '0;
    arb_feat = '0;
    fn_weight = '0;
    slot_headroom = '0;
    slot_headroom[0] = TAG_CNT_W'(1000);
    sq_prio = '0;
    sq_ready = '0;
    for (int q = 0; q < 2; q++) begin
      sq_prio[q] = PRIO_LOW;
      sq_ready[q] = available(q) != 0;
    end
  end

  // queue state read, one cycle after the request
  always @(posedge clk) begin
    sq_rd_state <= '0;
    if (sq_rd_valid && int'(sq_rd_sq) < 2) begin
      sq_rd_state.valid <= 1'b1;
      sq_rd_state.base <= page_addr_t'(64'h1000 * (64'(sq_rd_sq) + 1));
      sq_rd_state.size <= qptr_t'(Entries - 1);
      sq_rd_state.fptr <= qptr_t'(fptr[int'(sq_rd_sq)]);
      sq_rd_state.head <= qptr_t'(fptr[int'(sq_rd_sq)]);
      sq_rd_state.tail <= qptr_t'(tail[int'(sq_rd_sq)]);
      sq_rd_state.host_qid <= (HOST_QID_W)'(sq_rd_sq + 1);
      sq_rd_state.prio <= PRIO_LOW;
    end
  end

  // a formed pick must not wait for ready, and must hold until it is taken
  logic waiting_q;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (waiting_q && (!pick_valid || pick != held)) begin
        $error("pick dropped or changed while it waited for ready");
        errors++;
      end
      waiting_q <= pick_valid && !pick_ready;
      held <= pick;
      if (commit_valid) begin
        int q;
        q = int'(commit.sq);
        commits <= commits + 1;
        if (q > 1 || int'(pick.start) != fptr[q] || commit.count == '0 ||
            int'(commit.count) > available(q)) begin
          $error("commit %0d: queue %0d start %0d count %0d, fetch pointer %0d tail %0d",
                 commits, q, pick.start, commit.count, fptr[q], tail[q]);
          errors++;
        end else begin
          fptr[q] = (fptr[q] + int'(commit.count)) % Entries;
          tail[q] = (tail[q] + int'(commit.count)) % Entries;
        end
      end
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    commits = 0;
    pick_ready = 1'b0;
    waiting_q = 1'b0;
    fptr = '{0, 5};
    tail = '{12, 1};
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (commits < Picks && cycle < CycleLimit) begin
      waited = 0;
      while (!pick_valid && waited < FormLimit) begin
        @(posedge clk);
        waited++;
      end
      if (!pick_valid) begin
        $error("no pick presented in %0d cycles with pick_ready_i low and SQs ready", FormLimit);
        errors++;
        break;
      end
      repeat ($urandom_range(6, 1)) @(posedge clk);
      pick_ready <= 1'b1;
      @(posedge clk);
      pick_ready <= 1'b0;
      @(posedge clk);
    end

    if (cycle >= CycleLimit) $fatal(1, "watchdog: %0d commits in %0d cycles", commits, cycle);
    $display("%0d commits in %0d cycles", commits, cycle);
    if (errors == 0 && commits >= Picks) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors, %0d commits", errors, commits);
    end
    $finish;
  end

endmodule
