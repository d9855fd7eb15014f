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

    // ready queue writes: the count before this cycle modulo 2 x NUM_TAGS,
    // the writes of this cycle, and none possible in this cycle
    output logic [TAG_W:0] queued_o,
    output logic [  2:0] queue_writes_o,
    output logic         queue_quiet_o,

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
  // counters, so it is current in the cycle after the last event of a tag.
  // A counter is zero next when it is zero and holds, or is one and only
  // counts down.
  tag_vector_t ready_d;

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

  assign ready_d = be_done_d & data_zero_d & write_zero_d & (h2d_done_d | ~need_h2d_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // Only the back-end completion, the data count, the write count and the
  // host-to-device done can make a tag ready, so at most four tags become
  // ready in a cycle. Each port's tag is registered with its ready bit from
  // before the event, and the tag is queued when its ready bit has risen.
  localparam int unsigned FinishPorts = 4;
  localparam int unsigned QueueBanks = 4;
  localparam int unsigned BankWidth = $clog2(QueueBanks);
  localparam int unsigned RowWidth = TAG_W - BankWidth;
  localparam int unsigned QueueRows = NUM_TAGS / QueueBanks;
  localparam int unsigned PointerWidth = TAG_W + 1;

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [$clog2(FinishPorts+1)-1:0] push_count_t;

  logic [FinishPorts-1:0] finish_valid;
  tag_t [FinishPorts-1:0] finish_tag;
  logic [FinishPorts-1:0] finish_valid_q;
  tag_t [FinishPorts-1:0] finish_tag_q;
  logic [FinishPorts-1:0] finish_was_ready_q;

  // same-cycle order: back end, data count, write count, host-to-device
  assign finish_valid = {h2d_done_valid_i, wr_done_valid_i, data_dec_valid_i, be_cpl_valid_i};
  assign finish_tag   = {h2d_done_tag_i, wr_done_tag_i, data_dec_tag_i, be_cpl_i.tag};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_valid_q <= '0;
    end else begin
      finish_valid_q <= finish_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < FinishPorts; p++) begin
      finish_tag_q[p] <= finish_tag[p];
      finish_was_ready_q[p] <= ready_q[finish_tag[p]];
    end
  end

  // newly ready tags, each once, packed in port order
  logic [FinishPorts-1:0] rise;
  logic [FinishPorts-1:0] push;
  bank_t [FinishPorts-1:0] push_rank;
  push_count_t push_count;
  tag_t [FinishPorts-1:0] slot_tag;

  always_comb begin
    for (int unsigned p = 0; p < FinishPorts; p++) begin
      rise[p] = finish_valid_q[p] && ready_q[finish_tag_q[p]] && !finish_was_ready_q[p];
    end
    for (int unsigned p = 0; p < FinishPorts; p++) begin
      push[p] = rise[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (rise[q] && finish_tag_q[q] == finish_tag_q[p]) begin
          push[p] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    push_count = '0;
    for (int unsigned p = 0; p < FinishPorts; p++) begin
      push_rank[p] = bank_t'(push_count);
      push_count += push_count_t'(push[p]);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < FinishPorts; r++) begin
      slot_tag[r] = '0;
      for (int unsigned p = 0; p < FinishPorts; p++) begin
        slot_tag[r] |= finish_tag_q[p] & {TAG_W{push[p] && push_rank[p] == bank_t'(r)}};
      end
    end
  end

  // Ready order queue in four banks, entry i in bank i mod 4, so that each
  // bank takes at most one write per cycle. Every bank reads the row of its
  // entry among the four from the read pointer, which covers the head of the
  // next cycle whether or not the head is popped now. A write to the row
  // being read is forwarded, because the read returns the old entry.
  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  logic head_valid;
  tag_t head_tag;
  bank_t head_bank;
  logic [QueueBanks-1:0] bank_write;
  row_t [QueueBanks-1:0] bank_write_row;
  tag_t [QueueBanks-1:0] bank_write_tag;
  row_t [QueueBanks-1:0] bank_read_row;
  tag_t [QueueBanks-1:0] bank_read_tag;
  logic [QueueBanks-1:0] bypass_q;
  tag_t [QueueBanks-1:0] bypass_tag_q;
  logic pick;

  // a bank below the pointer's own holds its entry in the next row
  always_comb begin
    for (int unsigned k = 0; k < QueueBanks; k++) begin
      bank_t write_offset;
      write_offset = bank_t'(k) - write_pointer_q[BankWidth-1:0];
      bank_write[k] = push_count > push_count_t'(write_offset);
      bank_write_row[k] = write_pointer_q[BankWidth+:RowWidth] +
          row_t'(bank_t'(k) < write_pointer_q[BankWidth-1:0]);
      bank_write_tag[k] = slot_tag[write_offset];
      bank_read_row[k] = read_pointer_q[BankWidth+:RowWidth] +
          row_t'(bank_t'(k) < read_pointer_q[BankWidth-1:0]);
    end
  end

  for (genvar k = 0; k < QueueBanks; k++) begin : g_bank
    hal_ram_1r1w #(
        .WIDTH(TAG_W),
        .DEPTH(QueueRows)
    ) u_order (
        .clk_i          (clk_i),
        .read_enable_i  (1'b1),
        .read_address_i (bank_read_row[k]),
        .read_data_o    (bank_read_tag[k]),
        .write_enable_i (bank_write[k]),
        .write_address_i(bank_write_row[k]),
        .write_data_i   (bank_write_tag[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= '0;
    end else begin
      for (int unsigned k = 0; k < QueueBanks; k++) begin
        bypass_q[k] <= bank_write[k] && bank_write_row[k] == bank_read_row[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_tag_q <= bank_write_tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + pointer_t'(push_count);
      read_pointer_q  <= read_pointer_q + pointer_t'(pick);
    end
  end

  assign queued_o = write_pointer_q;
  assign queue_writes_o = 3'(push_count);
  assign queue_quiet_o = finish_valid_q == '0;

  assign head_valid = read_pointer_q != write_pointer_q;
  assign head_bank  = read_pointer_q[BankWidth-1:0];
  assign head_tag   = bypass_q[head_bank] ? bypass_tag_q[head_bank] : bank_read_tag[head_bank];

  // pick the head of the queue, one tag per cycle
  logic stage_valid_q;
  logic stage_error_q;
  logic stage_pi_q;
  logic stage_pi_now_q;
  logic [7:0] stage_pi_sc_q;
  tag_t stage_tag_q;
  logic stage_free;
  logic pick_error;
  logic pick_pi;
  logic pick_pi_now;
  logic [ResultWidth-1:0] result;
  hal_status_t be_status;

  assign stage_free = !stage_valid_q || join_ready_i;

  assign pick = head_valid && stage_free;
  assign picked = decode(pick, head_tag);
  assign pick_error = error_q[head_tag] ||
      (be_data_err_valid_i && be_data_err_tag_i == head_tag) ||
      (dma_data_err_valid_i && dma_data_err_tag_i == head_tag);
  assign pick_pi = pi_q[head_tag] || (pi_err_valid_i && pi_err_i.tag == head_tag);
  assign pick_pi_now = pi_err_valid_i && pi_err_i.tag == head_tag && !pi_q[head_tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      stage_tag_q <= head_tag;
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
      .read_address_i (head_tag),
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
      .read_address_i (head_tag),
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

  // every rise of a ready bit is queued in the cycle it is seen
  tag_vector_t ready_last_q;
  tag_vector_t pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_last_q <= '0;
    end else begin
      ready_last_q <= ready_q;
    end
  end

  always_comb begin
    pushed = '0;
    for (int unsigned p = 0; p < FinishPorts; p++) begin
      pushed |= decode(push[p], finish_tag_q[p]);
    end
  end

  `HAL_ASSERT(rise_queued_a, (ready_q & ~ready_last_q) == pushed)
`endif
  `HAL_ASSERT(ready_falls_at_pick_a, (ready_q & ~ready_d) == picked)
  `HAL_ASSERT(head_ready_a, head_valid |-> ready_q[head_tag])
  `HAL_ASSERT(queue_no_overflow_a,
              32'(pointer_t'(write_pointer_q - read_pointer_q)) + 32'(push_count) <= NUM_TAGS)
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
  `HAL_COVER(four_ready_c, push == '1)
  `HAL_COVER(shared_ready_c, rise[0] && rise[1] && !push[1])
  `HAL_COVER(head_forwarded_c, pick && bypass_q[head_bank])

endmodule
