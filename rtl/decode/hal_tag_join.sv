module hal_tag_join
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // transfer kind from the context write
    input logic ctx_wr_valid_i,
    input tag_t ctx_wr_tag_i,
    input logic ctx_wr_h2d_i,

    // events
    input logic        be_cpl_valid_i,
    input hal_be_cpl_t be_cpl_i,
    input logic        data_inc_valid_i,
    input tag_t        data_inc_tag_i,
    input logic        data_dec_valid_i,
    input tag_t        data_dec_tag_i,
    input logic        be_data_err_valid_i,
    input tag_t        be_data_err_tag_i,
    input logic        dma_data_err_valid_i,
    input tag_t        dma_data_err_tag_i,
    input logic        wr_issue_valid_i,
    input tag_t        wr_issue_tag_i,
    input logic        wr_done_valid_i,
    input tag_t        wr_done_tag_i,
    input logic        h2d_done_valid_i,
    input tag_t        h2d_done_tag_i,
    input logic        pi_err_valid_i,
    input hal_pi_err_t pi_err_i,

    // joined completions
    output logic         join_valid_o,
    input  logic         join_ready_i,
    output hal_cpl_req_t join_o
);

  `include "hal_assert.svh"

  localparam int unsigned DataCountWidth = 8;
  localparam int unsigned WriteCountWidth = 8;
  localparam int unsigned ResultWidth = $bits(hal_status_t) + 32;

  typedef logic [NUM_TAGS-1:0] tag_vector_t;
  typedef logic [DataCountWidth-1:0] data_count_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;

  function automatic tag_vector_t decode(logic valid, tag_t tag);
    return valid ? tag_vector_t'(1) << tag : '0;
  endfunction

  // one-hot events
  tag_vector_t ctx_hit;
  tag_vector_t be_hit;
  tag_vector_t inc_hit;
  tag_vector_t dec_hit;
  tag_vector_t error_hit;
  tag_vector_t issue_hit;
  tag_vector_t done_hit;
  tag_vector_t h2d_hit;
  tag_vector_t pi_hit;

  assign ctx_hit = decode(ctx_wr_valid_i, ctx_wr_tag_i);
  assign be_hit = decode(be_cpl_valid_i, be_cpl_i.tag);
  assign inc_hit = decode(data_inc_valid_i, data_inc_tag_i);
  assign dec_hit = decode(data_dec_valid_i, data_dec_tag_i);
  assign error_hit = decode(
      be_data_err_valid_i, be_data_err_tag_i
  ) | decode(
      dma_data_err_valid_i, dma_data_err_tag_i
  );
  assign issue_hit = decode(wr_issue_valid_i, wr_issue_tag_i);
  assign done_hit = decode(wr_done_valid_i, wr_done_tag_i);
  assign h2d_hit = decode(h2d_done_valid_i, h2d_done_tag_i);
  assign pi_hit = decode(pi_err_valid_i, pi_err_i.tag);

  // per-tag state; the counters sit in flops because every event port
  // can update a different tag in the same cycle
  tag_vector_t  need_h2d_q;
  tag_vector_t  be_done_q;
  tag_vector_t  error_q;
  tag_vector_t  h2d_done_q;
  tag_vector_t  pi_q;
  data_count_t  data_count_q [NUM_TAGS];
  write_count_t write_count_q[NUM_TAGS];
  tag_vector_t  ready_q;
  tag_vector_t  picked;
  tag_vector_t  need_h2d_d;
  tag_vector_t  be_done_d;
  tag_vector_t  h2d_done_d;
  tag_vector_t  data_zero_d;
  tag_vector_t  write_zero_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_h2d_q <= '0;
      be_done_q <= '0;
      error_q <= '0;
      h2d_done_q <= '0;
      pi_q <= '0;
    end else begin
      need_h2d_q <= need_h2d_d;
      be_done_q <= be_done_d;
      error_q <= (error_q | error_hit) & ~picked;
      h2d_done_q <= h2d_done_d;
      pi_q <= (pi_q | pi_hit) & ~picked;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        data_count_q[t]  <= '0;
        write_count_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        data_count_q[t] <= data_count_q[t] + data_count_t'(inc_hit[t]) - data_count_t'(dec_hit[t]);
        write_count_q[t] <= write_count_q[t] + write_count_t'(issue_hit[t]) -
            write_count_t'(done_hit[t]);
      end
    end
  end

  // The ready vector is registered from the next state of the flags and
  // counters, so the pick reads registers and still sees a tag in the cycle
  // after its last event. A counter is zero next when it is zero and holds,
  // or is one and only counts down.
  assign need_h2d_d = (need_h2d_q & ~ctx_hit) | (ctx_hit & {NUM_TAGS{ctx_wr_h2d_i}});
  assign be_done_d  = (be_done_q | be_hit) & ~picked;
  assign h2d_done_d = (h2d_done_q | h2d_hit) & ~picked;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      data_zero_d[t] = (data_count_q[t] == '0 && inc_hit[t] == dec_hit[t]) ||
          (data_count_q[t] == data_count_t'(1) && dec_hit[t] && !inc_hit[t]);
      write_zero_d[t] = (write_count_q[t] == '0 && issue_hit[t] == done_hit[t]) ||
          (write_count_q[t] == write_count_t'(1) && done_hit[t] && !issue_hit[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= be_done_d & data_zero_d & write_zero_d & (h2d_done_d | ~need_h2d_d);
    end
  end

  // pick one joined tag per cycle, round robin over the tags
  logic stage_valid_q;
  logic stage_error_q;
  logic stage_pi_q;
  logic stage_pi_now_q;
  logic [7:0] stage_pi_sc_q;
  tag_t stage_tag_q;
  logic stage_free;
  tag_vector_t grant;
  tag_t grant_tag;
  logic grant_valid;
  logic pick;
  logic pick_error;
  logic pick_pi;
  logic pick_pi_now;
  logic [ResultWidth-1:0] result;
  hal_status_t be_status;

  assign stage_free = !stage_valid_q || join_ready_i;

  hal_rr_arb #(
      .N(NUM_TAGS)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ready_q),
      .advance_i    (pick),
      .grant_o      (grant),
      .grant_index_o(grant_tag),
      .grant_valid_o(grant_valid)
  );

  assign pick = grant_valid && stage_free;
  assign picked = pick ? grant : '0;
  assign pick_error = |(error_q & grant) || |(error_hit & grant);
  assign pick_pi = |((pi_q | pi_hit) & grant);
  assign pick_pi_now = |(pi_hit & grant) && !(|(pi_q & grant));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      stage_tag_q <= grant_tag;
      stage_error_q <= pick_error;
      stage_pi_q <= pick_pi;
      stage_pi_now_q <= pick_pi_now;
      stage_pi_sc_q <= pi_err_i.sc;
    end
  end

  // back-end status and dw0, read when the tag is picked
  hal_ram_1r1w #(
      .WIDTH(ResultWidth),
      .DEPTH(NUM_TAGS)
  ) u_result (
      .clk_i          (clk_i),
      .read_enable_i  (pick),
      .read_address_i (grant_tag),
      .read_data_o    (result),
      .write_enable_i (be_cpl_valid_i),
      .write_address_i(be_cpl_i.tag),
      .write_data_i   ({be_cpl_i.status, be_cpl_i.dw0})
  );

  assign be_status = result[ResultWidth-1:32];

  // first protection status of each tag, written only while its flag is
  // clear; an event in the cycle of the pick is taken from the stage
  logic pi_write;
  logic [7:0] pi_sc;
  logic [7:0] pi_status_sc;

  assign pi_write = pi_err_valid_i && !pi_q[pi_err_i.tag];

  hal_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(NUM_TAGS)
  ) u_pi_status (
      .clk_i          (clk_i),
      .read_enable_i  (pick),
      .read_address_i (grant_tag),
      .read_data_o    (pi_sc),
      .write_enable_i (pi_write),
      .write_address_i(pi_err_i.tag),
      .write_data_i   (pi_err_i.sc)
  );

  assign pi_status_sc = stage_pi_now_q ? stage_pi_sc_q : pi_sc;

  // a data transfer error wins over a protection error, which wins over
  // the back end's own status
  hal_status_t join_status;

  always_comb begin
    if (stage_error_q) begin
      join_status = status_generic(SC_DATA_TRANSFER_ERROR);
    end else if (stage_pi_q) begin
      join_status = status_media(pi_status_sc);
    end else begin
      join_status = be_status;
    end
  end

  assign join_valid_o = stage_valid_q;
  assign join_o = '{tag: stage_tag_q, status: join_status, dw0: result[31:0]};

  `HAL_ASSERT_KNOWN(join_valid_known_a, join_valid_o)
  `HAL_ASSERT(join_stable_a, join_valid_o && !join_ready_i |=> join_valid_o && $stable(join_o))
`ifndef SYNTHESIS
  // the ready vector formed from the registered state
  tag_vector_t ready_now;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      ready_now[t] = be_done_q[t] && data_count_q[t] == '0 && write_count_q[t] == '0 &&
          (h2d_done_q[t] || !need_h2d_q[t]);
    end
  end

  `HAL_ASSERT(ready_current_a, ready_q == ready_now)
`endif
  `HAL_ASSERT(no_double_be_cpl_a, be_cpl_valid_i |-> !be_done_q[be_cpl_i.tag])
  `HAL_ASSERT(
      data_no_underflow_a,
      data_dec_valid_i |-> data_count_q[data_dec_tag_i] != '0 || (data_inc_valid_i && data_inc_tag_i == data_dec_tag_i))
  `HAL_ASSERT(
      data_no_overflow_a,
      data_inc_valid_i |-> data_count_q[data_inc_tag_i] != '1 || (data_dec_valid_i && data_inc_tag_i == data_dec_tag_i))
  `HAL_ASSERT(
      write_no_underflow_a,
      wr_done_valid_i |-> write_count_q[wr_done_tag_i] != '0 || (wr_issue_valid_i && wr_issue_tag_i == wr_done_tag_i))
  `HAL_ASSERT(
      write_no_overflow_a,
      wr_issue_valid_i |-> write_count_q[wr_issue_tag_i] != '1 || (wr_done_valid_i && wr_issue_tag_i == wr_done_tag_i))
  `HAL_ASSERT(no_double_h2d_done_a, h2d_done_valid_i |-> !h2d_done_q[h2d_done_tag_i])
  `HAL_ASSERT(pi_before_stage_a, pi_err_valid_i && stage_valid_q |-> pi_err_i.tag != stage_tag_q)
  `HAL_ASSERT(
      ctx_write_clean_a,
      ctx_wr_valid_i |-> !be_done_q[ctx_wr_tag_i] && !error_q[ctx_wr_tag_i] && !h2d_done_q[ctx_wr_tag_i] && !pi_q[ctx_wr_tag_i] && data_count_q[ctx_wr_tag_i] == '0 && write_count_q[ctx_wr_tag_i] == '0)
  `HAL_COVER(
      all_events_c,
      be_cpl_valid_i && data_inc_valid_i && data_dec_valid_i && wr_issue_valid_i && wr_done_valid_i && h2d_done_valid_i)
  `HAL_COVER(pi_with_be_cpl_c, pi_err_valid_i && be_cpl_valid_i && pi_err_i.tag == be_cpl_i.tag)
  `HAL_COVER(pi_at_pick_c, pick && pick_pi_now)

endmodule
