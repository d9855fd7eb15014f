module hal_cq_store
  import hal_pkg::*;
  import hal_cq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // room for the jobs in the posting pipeline
    input  logic [2:0] jobs_i,
    output logic       room_o,

    // commits of the posting pipeline
    input logic       entry_valid_i,
    input logic       entry_post_i,
    input tag_t       entry_tag_i,
    input cq_entry_t  entry_i,
    input cq_slot_t   entry_slot_i,
    input cq_notice_t entry_notice_i,
    input logic       drop_valid_i,
    input logic       drop_rewrite_i,

    // retired entries to write again
    output logic     rewrite_valid_o,
    output tag_t     rewrite_tag_o,
    input  logic     rewrite_take_i,
    output cq_slot_t rewrite_slot_o,

    // entry writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,

    // freed tags and interrupt events
    output logic           free_valid_o,
    output tag_t           free_tag_o,
    output logic           irq_valid_o,
    input  logic           irq_ready_i,
    output hal_irq_event_t irq_o,

    // function state
    input  logic [NUM_FN-1:0] pcie_bme_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    input  logic [NUM_FN-1:0] fn_clear_i,
    output logic [NUM_FN-1:0] fn_hold_o,
    output logic              fatal_valid_o,
    output fn_t               fatal_fn_o
);

  `include "hal_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned DropDepth = 4;
  localparam int unsigned IrqDepth = 64;
  localparam int unsigned BeatDepth = 2;
  localparam int unsigned IssuedWidth = $clog2(IrqDepth + 1);
  localparam int unsigned FnListWidth = $clog2(NUM_FN);

  typedef logic [IssuedWidth-1:0] issued_t;

  typedef struct packed {
    cq_entry_t entry;
    cq_seq_t   seq;
  } out_t;

  logic rsp_valid_q;
  tag_t rsp_tag_q;
  hal_dma_resp_e rsp_resp_q;

  // write order of each function
  // Entries of a function are numbered as they are posted and go to the bus
  // strictly in that order. An entry whose turn has not come (one ahead of it
  // was retired) is sent round the retire list again without a bus request.
  cq_seq_t [NUM_FN-1:0] post_seq_q;
  cq_seq_t [NUM_FN-1:0] next_seq_q;
  cq_seq_t push_seq;
  cq_slot_t push_slot;

  // every job in the pipeline may need an entry, a drop and an interrupt slot,
  // and writes not yet answered hold their interrupt slot
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(DropDepth+1)-1:0] drop_count;
  logic [$clog2(IrqDepth+1)-1:0] irq_count;
  issued_t issued_q;

  assign room_o = 32'(out_count) + 32'(jobs_i) < OutDepth &&
      32'(drop_count) + 32'(jobs_i) < DropDepth &&
      32'(issued_q) + 32'(irq_count) + 32'(jobs_i) < IrqDepth;

  // retired entries, one list per function
  logic rl_append;
  fn_t rl_append_fn;
  logic [NUM_FN-1:0] rl_nonempty;
  logic [NUM_FN-1:0] rl_pop_allowed;
  logic [NUM_FN-1:0] retire_request;
  // the arbiter's one-hot grant is not needed, only its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_FN-1:0] retire_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FnListWidth-1:0] retire_index;

  hal_cq_list #(
      .LISTS(NUM_FN)
  ) u_retired (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(rl_append),
      .append_list_i (rl_append_fn),
      .append_tag_i  (rsp_tag_q),
      .pop_valid_i   (rewrite_take_i),
      .pop_list_i    (fn_t'(retire_index)),
      .pop_tag_o     (rewrite_tag_o),
      .clear_i       (fn_clear_i),
      .nonempty_o    (rl_nonempty),
      .pop_allowed_o (rl_pop_allowed)
  );

  assign retire_request = rl_nonempty & (pcie_bme_i | fn_quiesce_i) & rl_pop_allowed;

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_retire_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (retire_request),
      .advance_i    (rewrite_take_i),
      .grant_o      (retire_grant),
      .grant_index_o(retire_index),
      .grant_valid_o(rewrite_valid_o)
  );

  // slot of every post, for a rewrite to the same place
  hal_ram_1r1w #(
      .WIDTH($bits(cq_slot_t)),
      .DEPTH(NUM_TAGS)
  ) u_slot (
      .clk_i          (clk_i),
      .read_enable_i  (rewrite_take_i),
      .read_address_i (rewrite_tag_o),
      .read_data_o    (rewrite_slot_o),
      .write_enable_i (entry_post_i),
      .write_address_i(entry_tag_i),
      .write_data_i   (push_slot)
  );

  assign push_seq = entry_post_i ? post_seq_q[entry_i.req.fn] : entry_slot_i.seq;

  always_comb begin
    push_slot = entry_slot_i;
    push_slot.seq = push_seq;
  end

  // entry write requests, each followed by its one beat
  logic out_push_ready;
  logic fifo_valid;
  logic fifo_pop;
  out_t out_push;
  out_t fifo_data;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  logic beat_push_ready;
  hal_cqe_t beat_cqe;
  logic head_valid_q;
  out_t head_q;
  logic head_turn_q;
  fn_t head_fn;
  fn_t load_fn;
  logic load_turn;
  logic head_written;
  logic head_leave;
  logic req_fire;
  logic divert;

  assign out_push = '{entry: entry_i, seq: push_seq};

  hal_fifo #(
      .data_t(out_t),
      .DEPTH (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (entry_valid_i),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_push),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_data),
      .count_o    (out_count)
  );

  // The entry at the head is moved into a register with its turn worked out,
  // so that the request valid does not wait for the per-function count.
  assign head_fn = head_q.entry.req.fn;
  assign wr_req_valid_o = head_valid_q && head_turn_q && 32'(beat_count) < BeatDepth;
  assign wr_req_o = head_q.entry.req;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;

  // the dma retires a request whose function is off in the cycle it is accepted
  assign head_written = req_fire && pcie_bme_i[head_fn] && !fn_quiesce_i[head_fn];

  // an entry out of turn is answered as retired, in a cycle without a dma response
  assign divert = head_valid_q && !head_turn_q && !wr_rsp_valid_i;
  assign head_leave = req_fire || divert;
  assign fifo_pop = fifo_valid && (!head_valid_q || head_leave);

  // turn of the entry moving up, after this cycle's write
  assign load_fn = fifo_data.entry.req.fn;
  assign load_turn = (head_written && head_fn == load_fn) ?
      fifo_data.seq == next_seq_q[load_fn] + cq_seq_t'(1) : fifo_data.seq == next_seq_q[load_fn];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_turn_q  <= 1'b0;
    end else if (fifo_pop) begin
      head_valid_q <= 1'b1;
      head_turn_q  <= load_turn;
    end else if (head_leave) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      head_q <= fifo_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_seq_q <= '0;
      next_seq_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (fn_clear_i[f]) begin
          post_seq_q[f] <= '0;
          next_seq_q[f] <= '0;
        end else begin
          if (entry_post_i && entry_i.req.fn == fn_t'(f)) begin
            post_seq_q[f] <= post_seq_q[f] + cq_seq_t'(1);
          end
          if (head_written && head_fn == fn_t'(f)) begin
            next_seq_q[f] <= next_seq_q[f] + cq_seq_t'(1);
          end
        end
      end
    end
  end

  hal_fifo #(
      .data_t(hal_cqe_t),
      .DEPTH (BeatDepth)
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire),
      .in_ready_o (beat_push_ready),
      .in_data_i  (head_q.entry.cqe),
      .out_valid_o(wr_beat_valid_o),
      .out_ready_i(wr_beat_ready_i),
      .out_data_o (beat_cqe),
      .count_o    (beat_count)
  );

  // the entry is repeated in every 16-byte lane and the strobes pick one
  assign wr_beat_o.data = {(HOST_DATA_W / $bits(hal_cqe_t)) {beat_cqe}};
  assign wr_beat_o.last = 1'b1;

  // write responses
  cq_notice_t notice;
  logic rsp_free;
  logic irq_push;
  logic irq_push_ready;
  hal_irq_event_t irq_push_data;

  tag_t answer_tag;

  assign answer_tag = wr_rsp_valid_i ? tag_t'(wr_rsp_i.cookie) : tag_t'(head_q.entry.req.cookie);

  hal_ram_1r1w #(
      .WIDTH($bits(cq_notice_t)),
      .DEPTH(NUM_TAGS)
  ) u_notice (
      .clk_i          (clk_i),
      .read_enable_i  (wr_rsp_valid_i || divert),
      .read_address_i (answer_tag),
      .read_data_o    (notice),
      .write_enable_i (entry_post_i),
      .write_address_i(entry_tag_i),
      .write_data_i   (entry_notice_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_tag_q   <= '0;
      rsp_resp_q  <= DMA_OK;
    end else begin
      rsp_valid_q <= wr_rsp_valid_i || divert;
      if (wr_rsp_valid_i || divert) begin
        rsp_tag_q  <= answer_tag;
        rsp_resp_q <= wr_rsp_valid_i ? wr_rsp_i.resp : DMA_RETIRED;
      end
    end
  end

  assign rsp_free = rsp_valid_q && rsp_resp_q != DMA_RETIRED;
  assign rl_append = rsp_valid_q && rsp_resp_q == DMA_RETIRED;
  assign rl_append_fn = notice.fn;
  assign fatal_valid_o = rsp_valid_q && rsp_resp_q == DMA_ERROR;
  assign fatal_fn_o = notice.fn;

  // a function in reset gets no interrupt for its last entries
  assign irq_push = rsp_valid_q && rsp_resp_q == DMA_OK && !fn_quiesce_i[notice.fn];
  assign irq_push_data = '{
          fn: notice.fn,
          cqidx: notice.cq,
          vector: notice.vector,
          ien: notice.ien,
          admin: notice.cq >= qidx_t'(ADMIN_QIDX_BASE)
      };

  hal_fifo #(
      .data_t(hal_irq_event_t),
      .DEPTH (IrqDepth)
  ) u_irq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (irq_push),
      .in_ready_o (irq_push_ready),
      .in_data_i  (irq_push_data),
      .out_valid_o(irq_valid_o),
      .out_ready_i(irq_ready_i),
      .out_data_o (irq_o),
      .count_o    (irq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + issued_t'(entry_valid_i) - issued_t'(rsp_valid_q);
    end
  end

  // freed tags, write responses ahead of dropped completions
  logic drop_push_ready;
  logic drop_valid;
  tag_t drop_tag;

  hal_fifo #(
      .data_t(tag_t),
      .DEPTH (DropDepth)
  ) u_drop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drop_valid_i),
      .in_ready_o (drop_push_ready),
      .in_data_i  (entry_tag_i),
      .out_valid_o(drop_valid),
      .out_ready_i(!rsp_free),
      .out_data_o (drop_tag),
      .count_o    (drop_count)
  );

  assign free_valid_o = rsp_free || drop_valid;
  assign free_tag_o   = rsp_free ? rsp_tag_q : drop_tag;

  // posted entries of each function not yet answered or dropped
  // Once bus master enable is cleared, new entries of the function are held
  // until every entry posted before them is answered, so they do not circle
  // through the retire list behind a retired one.
  typedef logic [TAG_W:0] owed_t;

  owed_t [NUM_FN-1:0] owed_q;
  owed_t [NUM_FN-1:0] owed_d;
  logic [NUM_FN-1:0] hold_q;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      owed_d[f] = owed_q[f] + owed_t'(entry_post_i && entry_notice_i.fn == fn_t'(f)) -
          owed_t'(rsp_free && notice.fn == fn_t'(f)) -
          owed_t'(drop_rewrite_i && entry_notice_i.fn == fn_t'(f));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      hold_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        owed_q[f] <= fn_clear_i[f] ? '0 : owed_d[f];
        hold_q[f] <= !pcie_bme_i[f] || fn_quiesce_i[f] ||
            (hold_q[f] && owed_d[f] != '0 && !fn_clear_i[f]);
      end
    end
  end

  assign fn_hold_o = hold_q;

  // assertions

  `HAL_ASSERT_KNOWN(wr_req_valid_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(wr_beat_valid_known_a, wr_beat_valid_o)
  `HAL_ASSERT_KNOWN(free_valid_known_a, free_valid_o)
  `HAL_ASSERT_KNOWN(irq_valid_known_a, irq_valid_o)
  `HAL_ASSERT_KNOWN(fatal_valid_known_a, fatal_valid_o)
  `HAL_ASSERT_KNOWN(fn_hold_known_a, fn_hold_o)
  `HAL_ASSERT(wr_req_stable_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable
                               (wr_req_o))
  `HAL_ASSERT(wr_beat_stable_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                                (wr_beat_o))
  `HAL_ASSERT(irq_stable_a, irq_valid_o && !irq_ready_i |=> irq_valid_o && $stable(irq_o))
  `HAL_ASSERT(out_no_overflow_a, entry_valid_i |-> out_push_ready)
  `HAL_ASSERT(drop_no_overflow_a, drop_valid_i |-> drop_push_ready)
  `HAL_ASSERT(irq_no_overflow_a, irq_push |-> irq_push_ready)
  `HAL_ASSERT(beat_no_overflow_a, req_fire |-> beat_push_ready)
  `HAL_ASSERT(divert_out_of_turn_a, divert |-> head_valid_q && !head_turn_q && !req_fire)
  `HAL_ASSERT(head_turn_a, head_valid_q |-> head_turn_q == (head_q.seq == next_seq_q[head_fn]))
  `HAL_ASSERT(issued_range_a, 32'(issued_q) + 32'(irq_count) <= IrqDepth)
  `HAL_ASSERT(issued_no_underflow_a, rsp_valid_q |-> issued_q != '0)
  `HAL_ASSERT(post_is_entry_a, entry_post_i |-> entry_valid_i)
  `HAL_ASSERT(rewrite_granted_a, rewrite_take_i |-> rewrite_valid_o)
  `HAL_ASSERT(drop_rewrite_is_drop_a, drop_rewrite_i |-> drop_valid_i)
  for (genvar f = 0; f < NUM_FN; f++) begin : g_owed_checks
    `HAL_ASSERT(owed_range_a, 32'(owed_q[f]) <= NUM_TAGS)
    `HAL_ASSERT(owed_no_underflow_a, owed_q[f] == '0 |-> 32'(owed_d[f]) <= 1 || fn_clear_i[f])
    `HAL_ASSERT(retired_held_a, rl_nonempty[f] |-> hold_q[f] || fn_clear_i[f])
  end

  `HAL_COVER(divert_c, divert)
  `HAL_COVER(retire_at_accept_c, req_fire && !head_written)

`ifndef SYNTHESIS
  // writes awaiting their response
  logic [NUM_TAGS-1:0] writing_shadow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_shadow <= '0;
    end else begin
      if (entry_valid_i) begin
        writing_shadow[entry_tag_i] <= 1'b1;
      end
      if (rsp_valid_q) begin
        writing_shadow[rsp_tag_q] <= 1'b0;
      end
    end
  end

  // each tag's posted entry, which a rewrite must repeat, and whether it may be freed
  logic [NUM_TAGS-1:0] posted_shadow;
  logic [NUM_TAGS-1:0] finished_shadow;
  haddr_t post_addr_shadow[NUM_TAGS];
  logic [15:0] post_cid_shadow[NUM_TAGS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_shadow   <= '0;
      finished_shadow <= '0;
    end else begin
      if (entry_post_i) begin
        posted_shadow[entry_tag_i] <= 1'b1;
        post_addr_shadow[entry_tag_i] <= entry_i.req.addr;
        post_cid_shadow[entry_tag_i] <= entry_i.cqe.cid;
      end
      if (rsp_free) begin
        finished_shadow[rsp_tag_q] <= 1'b1;
      end
      if (drop_valid_i) begin
        finished_shadow[entry_tag_i] <= 1'b1;
      end
      if (free_valid_o) begin
        posted_shadow[free_tag_o]   <= 1'b0;
        finished_shadow[free_tag_o] <= 1'b0;
      end
    end
  end

  `HAL_ASSERT(rewrite_same_entry_a, entry_valid_i && !entry_post_i |-> posted_shadow[entry_tag_i] &&
              entry_i.req.addr == post_addr_shadow[entry_tag_i] &&
              entry_i.cqe.cid == post_cid_shadow[entry_tag_i])
  `HAL_ASSERT(free_when_finished_a, free_valid_o |-> finished_shadow[free_tag_o] ||
              (rsp_free && free_tag_o == rsp_tag_q))
  `HAL_ASSERT(response_expected_a, rsp_valid_q |-> writing_shadow[rsp_tag_q])
  `HAL_ASSERT(irq_after_response_a,
              irq_push |-> rsp_valid_q && rsp_resp_q == DMA_OK && writing_shadow[rsp_tag_q])
  `HAL_ASSERT(no_write_while_writing_a, entry_valid_i |-> !writing_shadow[entry_tag_i])

  // the dma retires exactly the requests accepted while their function is off,
  // and no entry of a function is left in the entry fifo when it is cleared
  logic [NUM_TAGS-1:0] retire_shadow;
  logic divert_shadow_q;
  int unsigned queued_shadow[NUM_FN];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_shadow   <= '0;
      divert_shadow_q <= 1'b0;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        queued_shadow[f] <= 0;
      end
    end else begin
      if (req_fire) begin
        retire_shadow[tag_t'(head_q.entry.req.cookie)] <= !head_written;
      end
      divert_shadow_q <= divert;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        queued_shadow[f] <= queued_shadow[f] +
            ((entry_valid_i && entry_i.req.fn == fn_t'(f)) ? 1 : 0) -
            (((req_fire || divert) && head_fn == fn_t'(f)) ? 1 : 0);
      end
    end
  end

  `HAL_ASSERT(retire_as_accepted_a, rsp_valid_q && !divert_shadow_q |->
              (rsp_resp_q == DMA_RETIRED) == retire_shadow[rsp_tag_q])
  for (genvar f = 0; f < NUM_FN; f++) begin : g_clear_checks
    `HAL_ASSERT(clear_fifo_empty_a, fn_clear_i[f] |-> queued_shadow[f] == 0)
  end
`endif

endmodule
