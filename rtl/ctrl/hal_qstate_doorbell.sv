module hal_qstate_doorbell
  import hal_pkg::*;
  import hal_qstate_pkg::*;
#(
    parameter int unsigned POOL_QUEUES = NUM_POOL_QUEUES,
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       active_i,
    input  logic                       db_valid_i,
    output logic                       db_ready_o,
    input  hal_doorbell_t              db_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // vector grants are not used here
    input  hal_grant_t    [NUM_FN-1:0] grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [QUEUES-1:0] sq_valid_i,
    input  fn_t           [QUEUES-1:0] sq_fn_i,
    input  qptr_t         [QUEUES-1:0] sq_size_i,
    input  qptr_t         [QUEUES-1:0] sq_tail_i,
    input  qptr_t         [QUEUES-1:0] sq_head_i,
    input  logic          [QUEUES-1:0] cq_valid_i,
    input  fn_t           [QUEUES-1:0] cq_fn_i,
    input  qptr_t         [QUEUES-1:0] cq_size_i,
    input  qptr_t         [QUEUES-1:0] cq_tail_i,
    input  qptr_t         [QUEUES-1:0] cq_head_i,
    input  logic                       land_valid_i,
    input  qidx_t                      land_sq_i,
    input  qptr_t                      land_head_i,
    output logic                       tail_write_o,
    output logic                       head_write_o,
    output qidx_t                      write_qidx_o,
    output qptr_t                      write_value_o,
    output logic                       cq_head_db_valid_o,
    output qidx_t                      cq_head_db_idx_o,
    output logic                       evt_valid_o,
    input  logic                       evt_ready_i,
    output hal_event_t                 evt_o
);

  `include "hal_assert.svh"

  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);
  localparam int unsigned IndexWidth = $clog2(QUEUES);

  // per-queue array reads, an index past the last queue reads zero
  function automatic logic read_bit(logic [QUEUES-1:0] values, qidx_t index);
    return (32'(index) < QUEUES) ? values[index[IndexWidth-1:0]] : 1'b0;
  endfunction

  function automatic qptr_t read_pointer(qptr_t [QUEUES-1:0] values, qidx_t index);
    return (32'(index) < QUEUES) ? values[index[IndexWidth-1:0]] : '0;
  endfunction

  function automatic fn_t read_fn(fn_t [QUEUES-1:0] values, qidx_t index);
    return (32'(index) < QUEUES) ? values[index[IndexWidth-1:0]] : '0;
  endfunction

  // doorbell mapping, in the cycle the doorbell is taken
  logic db_fire;
  logic db_is_cq;
  logic [HOST_QID_W-1:0] db_qid;
  logic [POOL_CNT_W-1:0] db_count;
  logic [POOL_IDX_W-1:0] db_base;
  logic [QIDX_W:0] db_pool;
  logic db_exists;
  qidx_t db_qidx;

  assign db_fire  = db_valid_i && db_ready_o;
  assign db_is_cq = db_i.index[0];
  assign db_qid   = HOST_QID_W'(db_i.index[9:1]);
  assign db_count = db_is_cq ? grant_i[db_i.fn].cq_count : grant_i[db_i.fn].sq_count;
  assign db_base  = db_is_cq ? grant_i[db_i.fn].cq_base : grant_i[db_i.fn].sq_base;
  assign db_pool  = (QIDX_W + 1)'(db_base) + (QIDX_W + 1)'(db_qid) - (QIDX_W + 1)'(1);

  always_comb begin
    db_exists = 1'b0;
    db_qidx   = '0;
    if (db_qid == '0) begin
      db_exists = 1'b1;
      db_qidx   = qidx_t'(POOL_QUEUES) + qidx_t'(db_i.fn);
    end else if (POOL_CNT_W'(db_qid) <= db_count && db_pool < (QIDX_W + 1)'(POOL_QUEUES)) begin
      db_exists = 1'b1;
      db_qidx   = qidx_t'(db_pool);
    end
  end

  // doorbell check stage, sees every land and cq write up to the cycle the doorbell was taken
  logic check_valid_q;
  hal_doorbell_t check_db_q;
  logic check_is_cq_q;
  logic check_exists_q;
  qidx_t check_qidx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= db_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (db_fire) begin
      check_db_q <= db_i;
      check_is_cq_q <= db_is_cq;
      check_exists_q <= db_exists;
      check_qidx_q <= db_qidx;
    end
  end

  qptr_t check_value;
  logic check_range;
  hal_db_reason_e sq_reason;
  hal_db_reason_e cq_reason;
  hal_db_reason_e check_reason;
  logic sq_tail_write;
  logic cq_head_write;

  qptr_t check_sq_head;

  assign check_value = qptr_t'(check_db_q.value);
  assign check_sq_head = (land_valid_i && land_sq_i == check_qidx_q) ? land_head_i : read_pointer(
      sq_head_i, check_qidx_q
  );
  assign check_range = check_db_q.value[15:QPTR_W] == '0;

  // the two checks are kept apart, so that the forwarded land stays off the cq head write
  always_comb begin
    sq_reason = DB_OK;
    if (!check_exists_q || !read_bit(
            sq_valid_i, check_qidx_q
        ) || read_fn(
            sq_fn_i, check_qidx_q
        ) != check_db_q.fn) begin
      sq_reason = DB_NO_QUEUE;
    end else if (!check_range || check_value > read_pointer(sq_size_i, check_qidx_q)) begin
      sq_reason = DB_TAIL_RANGE;
    end else if (!in_ring_open(
            check_value, read_pointer(sq_tail_i, check_qidx_q), check_sq_head
        )) begin
      sq_reason = DB_TAIL_LAPS;
    end
  end

  always_comb begin
    cq_reason = DB_OK;
    if (!check_exists_q || !read_bit(
            cq_valid_i, check_qidx_q
        ) || read_fn(
            cq_fn_i, check_qidx_q
        ) != check_db_q.fn) begin
      cq_reason = DB_NO_QUEUE;
    end else if (!check_range || check_value > read_pointer(cq_size_i, check_qidx_q)) begin
      cq_reason = DB_HEAD_RANGE;
    end else if (!in_ring_closed(
            check_value,
            read_pointer(
                cq_head_i, check_qidx_q
            ),
            read_pointer(
                cq_tail_i, check_qidx_q)
        )) begin
      cq_reason = DB_HEAD_BEYOND_TAIL;
    end
  end

  assign check_reason  = check_is_cq_q ? cq_reason : sq_reason;
  assign sq_tail_write = check_valid_q && !check_is_cq_q && sq_reason == DB_OK;
  assign cq_head_write = check_valid_q && check_is_cq_q && cq_reason == DB_OK;

  assign tail_write_o  = sq_tail_write;
  assign head_write_o  = cq_head_write;
  assign write_qidx_o  = check_qidx_q;
  assign write_value_o = check_value;

  // bad doorbell events, registered once because the reason comes late in the check cycle
  logic event_push;
  logic event_ready;
  hal_event_t event_data;
  logic event_valid_q;
  hal_event_t event_q;
  logic [EventCountWidth-1:0] event_count;

  assign event_push = check_valid_q && check_reason != DB_OK;

  always_comb begin
    event_data = '0;
    event_data.kind = EVT_BAD_DOORBELL;
    event_data.reason = check_reason;
    event_data.fn = check_db_q.fn;
    event_data.arg0 = 16'(check_db_q.index);
    event_data.arg1 = 32'(check_db_q.value);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= event_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_push) begin
      event_q <= event_data;
    end
  end

  hal_fifo #(
      .data_t(hal_event_t),
      .DEPTH (EventDepth)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (event_valid_q),
      .in_ready_o (event_ready),
      .in_data_i  (event_q),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o),
      .count_o    (event_count)
  );

  // room for the doorbells in the check stage and the event register and for this one
  assign db_ready_o = active_i &&
      ({1'b0, event_count} + (EventCountWidth + 1)'(check_valid_q) +
       (EventCountWidth + 1)'(event_valid_q)) < (EventCountWidth + 1)'(EventDepth);

  // head doorbell notice, in the first cycle the new head is in effect
  logic  head_db_valid_q;
  qidx_t head_db_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_db_valid_q <= 1'b0;
      head_db_idx_q   <= '0;
    end else begin
      head_db_valid_q <= cq_head_write;
      if (cq_head_write) begin
        head_db_idx_q <= check_qidx_q;
      end
    end
  end

  assign cq_head_db_valid_o = head_db_valid_q;
  assign cq_head_db_idx_o   = head_db_idx_q;

  `HAL_ASSERT_KNOWN(db_ready_known_a, db_ready_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(head_db_valid_known_a, cq_head_db_valid_o)
  `HAL_ASSERT(event_no_overflow_a, event_valid_q |-> event_ready)
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))

  `HAL_COVER(tail_laps_c, event_push && check_reason == DB_TAIL_LAPS)

endmodule
