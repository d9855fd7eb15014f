module arb_wrr_formal
  import hal_pkg::*;
#(
    parameter int unsigned FUNCTION = 1,
    localparam int unsigned Classes = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] high_weight_i,
    input logic [1:0] medium_weight_i,
    input logic [1:0] low_weight_i,
    input logic       burst_i,
    input logic [1:0] fn_weight_i,
    input logic       pick_ready_i
);

  typedef logic [PICK_CNT_W-1:0] count_t;
  typedef logic [3:0] tally_t;

  // one function with one backlogged queue in each weighted class: 0 high, 1 medium, 2 low
  logic [NUM_QUEUES-1:0] sq_ready;
  hal_prio_e [NUM_QUEUES-1:0] sq_prio;
  hal_grant_t [NUM_FN-1:0] grant;
  logic [NUM_FN-1:0] running;
  logic [NUM_FN-1:0][2:0] ams;
  hal_arb_feat_t [NUM_FN-1:0] feature;
  logic [NUM_FN-1:0][7:0] weight;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] headroom;

  always_comb begin
    sq_ready = '0;
    sq_prio = '0;
    grant = '0;
    running = '0;
    ams = '0;
    feature = '0;
    weight = '0;
    headroom = '0;
    for (int unsigned q = 0; q < Classes; q++) begin
      sq_ready[q] = 1'b1;
      sq_prio[q] = hal_prio_e'(q + 1);
    end
    grant[FUNCTION].sq_base = '0;
    grant[FUNCTION].sq_count = POOL_CNT_W'(Classes);
    running[FUNCTION] = 1'b1;
    ams[FUNCTION] = AMS_WRR_URGENT;
    feature[FUNCTION].ab = 3'(burst_i);
    feature[FUNCTION].hpw = 8'(high_weight_i);
    feature[FUNCTION].mpw = 8'(medium_weight_i);
    feature[FUNCTION].lpw = 8'(low_weight_i);
    weight[FUNCTION] = 8'(fn_weight_i);
    headroom[FUNCTION] = TAG_CNT_W'(64);
  end

  logic sq_rd_valid;
  qidx_t sq_rd_sq;
  hal_sq_state_t sq_state_q;
  logic pick_valid;
  hal_pick_t pick;
  logic commit_valid;
  hal_reserve_t commit;
  logic [NUM_FN-1:0] unused_has_ready;

  hal_arb u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sq_ready_i        (sq_ready),
      .sq_prio_i         (sq_prio),
      .grant_i           (grant),
      .fn_running_i      (running),
      .cc_ams_i          (ams),
      .arb_feat_i        (feature),
      .fn_weight_i       (weight),
      .slot_headroom_i   (headroom),
      .fn_prefetch_full_i('0),
      .pick_allow_i      (1'b1),
      .sq_rd_valid_o     (sq_rd_valid),
      .sq_rd_sq_o        (sq_rd_sq),
      .sq_rd_state_i     (sq_state_q),
      .pick_valid_o      (pick_valid),
      .pick_ready_i      (pick_ready_i),
      .pick_o            (pick),
      .commit_valid_o    (commit_valid),
      .commit_o          (commit),
      .fn_has_ready_o    (unused_has_ready)
  );

  // queue state: fetch pointers move with the commits, the tail stays 64 entries ahead
  qptr_t [Classes-1:0] fptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fptr_q <= '0;
    end else if (commit_valid && 32'(commit.sq) < Classes) begin
      fptr_q[commit.sq] <= fptr_q[commit.sq] + qptr_t'(commit.count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_rd_valid) begin
      sq_state_q <= '0;
      sq_state_q.size <= '1;
      if (32'(sq_rd_sq) < Classes) begin
        sq_state_q.fptr <= fptr_q[sq_rd_sq];
        sq_state_q.tail <= fptr_q[sq_rd_sq] + qptr_t'(64);
        sq_state_q.fn <= fn_t'(FUNCTION);
        sq_state_q.prio <= hal_prio_e'(sq_rd_sq + 1);
        sq_state_q.valid <= 1'b1;
      end
    end
  end

  // entries per class in the current round, a round ends when every class has had its weight
  tally_t [Classes-1:0] tally_q;
  tally_t [Classes-1:0] class_weight;
  tally_t [Classes-1:0] tally_next;
  logic round_end;
  logic commit_known;

  assign class_weight[0] = tally_t'(high_weight_i) + 1'b1;
  assign class_weight[1] = tally_t'(medium_weight_i) + 1'b1;
  assign class_weight[2] = tally_t'(low_weight_i) + 1'b1;
  assign commit_known = 32'(commit.sq) < Classes && commit.fn == fn_t'(FUNCTION);

  always_comb begin
    tally_next = tally_q;
    if (commit_valid && commit_known) begin
      tally_next[commit.sq] = tally_q[commit.sq] + tally_t'(commit.count);
    end
    round_end = tally_next == class_weight;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_q <= '0;
    end else begin
      tally_q <= round_end ? '0 : tally_next;
    end
  end

  // weights and features are set before the function runs and kept
  logic [8:0] setting_q;
  logic setting_stable;

  always_ff @(posedge clk_i) begin
    setting_q <= {high_weight_i, medium_weight_i, low_weight_i, burst_i, fn_weight_i};
  end

  assign setting_stable = setting_q == {high_weight_i, medium_weight_i, low_weight_i, burst_i,
                                        fn_weight_i};

  // properties
  logic commit_in_function;
  logic within_weight;

  assign commit_in_function = !commit_valid || commit_known;

  always_comb begin
    within_weight = 1'b1;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (tally_next[c] > class_weight[c]) begin
        within_weight = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (setting_stable);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (commit_in_function);
      assert (within_weight);
    end
  end
`endif

endmodule
