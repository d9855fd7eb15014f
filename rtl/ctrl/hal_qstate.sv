module hal_qstate
  import hal_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           db_valid_i,
    output logic                           db_ready_o,
    input  hal_doorbell_t                  db_i,
    input  logic                           aq_cfg_valid_i,
    input  hal_aq_cfg_t                    aq_cfg_i,
    input  logic          [    NUM_FN-1:0] fn_clear_i,
    input  hal_grant_t    [    NUM_FN-1:0] grant_i,
    input  logic                           qop_valid_i,
    output logic                           qop_ready_o,
    input  hal_qop_t                       qop_i,
    output logic          [NUM_QUEUES-1:0] sq_valid_o,
    output logic          [NUM_QUEUES-1:0] cq_valid_o,
    output logic          [NUM_QUEUES-1:0] cq_attached_o,
    output logic          [    NUM_FN-1:0] fn_has_ioq_o,
    output logic          [NUM_QUEUES-1:0] sq_ready_o,
    output logic          [NUM_QUEUES-1:0] sq_stopped_o,
    output hal_prio_e     [NUM_QUEUES-1:0] sq_prio_o,
    input  logic                           arb_rd_valid_i,
    input  qidx_t                          arb_rd_sq_i,
    output hal_sq_state_t                  arb_rd_state_o,
    input  logic                           commit_valid_i,
    input  hal_reserve_t                   commit_i,
    input  logic                           land_valid_i,
    input  qidx_t                          land_sq_i,
    input  logic          [PICK_CNT_W-1:0] land_count_i,
    input  logic                           cq_rd_valid_i,
    input  qidx_t                          cq_rd_idx_i,
    output hal_cq_state_t                  cq_rd_state_o,
    input  qidx_t                          sqhd_rd_sq_i,
    output qptr_t                          sqhd_rd_head_o,
    input  logic                           cq_wr_valid_i,
    input  qidx_t                          cq_wr_idx_i,
    input  qptr_t                          cq_wr_tail_i,
    input  logic                           cq_wr_phase_i,
    output logic                           cq_head_db_valid_o,
    output qidx_t                          cq_head_db_idx_o,
    output logic          [NUM_QUEUES-1:0] cq_space_o,
    output logic                           evt_valid_o,
    input  logic                           evt_ready_i,
    output hal_event_t                     evt_o
);

  `include "hal_assert.svh"

  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);
  localparam int unsigned AttachWidth = QIDX_W;
  localparam int unsigned PoolCountWidth = QIDX_W + 1;

  typedef logic [AttachWidth-1:0] attach_t;
  typedef logic [PoolCountWidth-1:0] pool_count_t;

  // queue configuration kept in memory
  typedef struct packed {
    page_addr_t base;
    logic [HOST_QID_W-1:0] host_qid;
  } sq_config_t;

  typedef struct packed {
    page_addr_t base;
    vec_t vector;
    logic ien;
  } cq_config_t;

  // modulo arithmetic on a ring of size + 1 entries

  // the wrapped sum is formed beside the plain one and chosen by its sign, which keeps the
  // add, compare and subtract off one chain. Adding ~size subtracts size + 1.
  function automatic qptr_t ring_advance(qptr_t pointer, logic [PICK_CNT_W-1:0] count, qptr_t size);
    qptr_t sum;
    logic [QPTR_W+1:0] wrapped;
    sum = pointer + qptr_t'(count);
    wrapped = {2'b00, pointer} + (QPTR_W + 2)'(count) + {2'b11, ~size};
    return wrapped[QPTR_W+1] ? sum : qptr_t'(wrapped);
  endfunction

  function automatic logic [QPTR_W:0] ring_distance(qptr_t from, qptr_t to, qptr_t size);
    logic [QPTR_W:0] difference;
    difference = {1'b0, to} - {1'b0, from};
    if (to < from) begin
      difference = difference + {1'b0, size} + (QPTR_W + 1)'(1);
    end
    return difference;
  endfunction

  // value lies in the half-open ring range [first, last), equal bounds span the ring
  function automatic logic in_ring_open(qptr_t value, qptr_t first, qptr_t last);
    if (first == last) begin
      return 1'b1;
    end
    if (first < last) begin
      return value >= first && value < last;
    end
    return value >= first || value < last;
  endfunction

  // value lies in the closed ring range [first, last]
  function automatic logic in_ring_closed(qptr_t value, qptr_t first, qptr_t last);
    if (first <= last) begin
      return value >= first && value <= last;
    end
    return value >= first || value <= last;
  endfunction

  // reads of the per-queue arrays, an index past the last queue reads zero

  function automatic logic read_bit(logic [NUM_QUEUES-1:0] values, qidx_t index);
    return (32'(index) < NUM_QUEUES) ? values[index] : 1'b0;
  endfunction

  function automatic qptr_t read_pointer(qptr_t [NUM_QUEUES-1:0] values, qidx_t index);
    return (32'(index) < NUM_QUEUES) ? values[index] : '0;
  endfunction

  function automatic fn_t read_fn(fn_t [NUM_QUEUES-1:0] values, qidx_t index);
    return (32'(index) < NUM_QUEUES) ? values[index] : '0;
  endfunction

  function automatic qidx_t read_index(qidx_t [NUM_QUEUES-1:0] values, qidx_t index);
    return (32'(index) < NUM_QUEUES) ? values[index] : '0;
  endfunction

  function automatic hal_prio_e read_prio(hal_prio_e [NUM_QUEUES-1:0] values, qidx_t index);
    return (32'(index) < NUM_QUEUES) ? values[index] : PRIO_URGENT;
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // per-queue state
  logic [NUM_QUEUES-1:0] sq_valid_q;
  logic [NUM_QUEUES-1:0] sq_stopped_q;
  logic [NUM_QUEUES-1:0] sq_ready_q;
  hal_prio_e [NUM_QUEUES-1:0] sq_prio_q;
  fn_t [NUM_QUEUES-1:0] sq_fn_q;
  qidx_t [NUM_QUEUES-1:0] sq_cqidx_q;
  qptr_t [NUM_QUEUES-1:0] sq_size_q;
  qptr_t [NUM_QUEUES-1:0] sq_tail_q;
  qptr_t [NUM_QUEUES-1:0] sq_fptr_q;
  qptr_t [NUM_QUEUES-1:0] sq_head_q;

  logic [NUM_QUEUES-1:0] cq_valid_q;
  logic [NUM_QUEUES-1:0] cq_space_q;
  fn_t [NUM_QUEUES-1:0] cq_fn_q;
  qptr_t [NUM_QUEUES-1:0] cq_size_q;
  qptr_t [NUM_QUEUES-1:0] cq_tail_q;
  qptr_t [NUM_QUEUES-1:0] cq_head_q;
  logic [NUM_QUEUES-1:0] cq_phase_q;
  attach_t [NUM_QUEUES-1:0] cq_attach_q;

  pool_count_t [NUM_FN-1:0] pool_count_q;

  // admin queue setup, held one cycle so it never meets a queue operation
  logic aq_pending_q;
  hal_aq_cfg_t aq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aq_pending_q <= 1'b0;
    end else begin
      aq_pending_q <= aq_cfg_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aq_cfg_valid_i) begin
      aq_q <= aq_cfg_i;
    end
  end

  logic qop_fire;

  assign qop_ready_o = active_q && !aq_pending_q;
  assign qop_fire = qop_valid_i && qop_ready_o;

  // creates, stops and deletes
  logic sq_create;
  qidx_t sq_create_idx;
  fn_t sq_create_fn;
  qptr_t sq_create_size;
  qidx_t sq_create_cqidx;
  hal_prio_e sq_create_prio;
  sq_config_t sq_create_config;
  logic cq_create;
  qidx_t cq_create_idx;
  fn_t cq_create_fn;
  qptr_t cq_create_size;
  cq_config_t cq_create_config;
  logic sq_stop;
  logic sq_delete;
  logic cq_delete;
  qidx_t sq_delete_cqidx;

  always_comb begin
    if (aq_pending_q) begin
      sq_create = 1'b1;
      sq_create_idx = qidx_t'(ADMIN_QIDX_BASE) + qidx_t'(aq_q.fn);
      sq_create_fn = aq_q.fn;
      sq_create_size = aq_q.asqs;
      sq_create_cqidx = qidx_t'(ADMIN_QIDX_BASE) + qidx_t'(aq_q.fn);
      sq_create_prio = PRIO_URGENT;
      sq_create_config = '{base: aq_q.asq_base, host_qid: '0};
      cq_create = 1'b1;
      cq_create_idx = qidx_t'(ADMIN_QIDX_BASE) + qidx_t'(aq_q.fn);
      cq_create_fn = aq_q.fn;
      cq_create_size = aq_q.acqs;
      cq_create_config = '{base: aq_q.acq_base, vector: grant_i[aq_q.fn].vec_base, ien: 1'b1};
    end else begin
      sq_create = qop_fire && qop_i.op == QOP_CREATE_SQ;
      sq_create_idx = qop_i.qidx;
      sq_create_fn = qop_i.fn;
      sq_create_size = qop_i.size;
      sq_create_cqidx = qop_i.cqidx;
      sq_create_prio = qop_i.prio;
      sq_create_config = '{base: qop_i.base, host_qid: qop_i.host_qid};
      cq_create = qop_fire && qop_i.op == QOP_CREATE_CQ;
      cq_create_idx = qop_i.qidx;
      cq_create_fn = qop_i.fn;
      cq_create_size = qop_i.size;
      cq_create_config = '{base: qop_i.base, vector: qop_i.vector, ien: qop_i.ien};
    end
  end

  assign sq_stop = qop_fire && qop_i.op == QOP_STOP_SQ;
  assign sq_delete = qop_fire && qop_i.op == QOP_DELETE_SQ && read_bit(sq_valid_q, qop_i.qidx);
  assign cq_delete = qop_fire && qop_i.op == QOP_DELETE_CQ && read_bit(cq_valid_q, qop_i.qidx);
  assign sq_delete_cqidx = read_index(sq_cqidx_q, qop_i.qidx);

  // commits and lands are taken in one cycle and written in the next, so that the sum starts
  // from registers. A second update of the same SQ starts from the one being written.
  logic commit_valid_q;
  qidx_t commit_sq_q;
  logic [PICK_CNT_W-1:0] commit_count_q;
  qptr_t commit_base_q;
  qptr_t commit_size_q;
  qptr_t commit_fptr;
  logic land_valid_q;
  qidx_t land_sq_q;
  logic [PICK_CNT_W-1:0] land_count_q;
  qptr_t land_base_q;
  qptr_t land_size_q;
  qptr_t land_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      land_valid_q   <= 1'b0;
    end else begin
      commit_valid_q <= commit_valid_i;
      land_valid_q   <= land_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      commit_sq_q <= commit_i.sq;
      commit_count_q <= commit_i.count;
      commit_base_q <= (commit_valid_q && commit_sq_q == commit_i.sq) ? commit_fptr : read_pointer(
          sq_fptr_q, commit_i.sq
      );
      commit_size_q <= read_pointer(sq_size_q, commit_i.sq);
    end
    if (land_valid_i) begin
      land_sq_q <= land_sq_i;
      land_count_q <= land_count_i;
      land_base_q <= (land_valid_q && land_sq_q == land_sq_i) ? land_head : read_pointer(
          sq_head_q, land_sq_i
      );
      land_size_q <= read_pointer(sq_size_q, land_sq_i);
    end
  end

  assign commit_fptr = ring_advance(commit_base_q, commit_count_q, commit_size_q);
  assign land_head   = ring_advance(land_base_q, land_count_q, land_size_q);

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
      db_qidx   = qidx_t'(ADMIN_QIDX_BASE) + qidx_t'(db_i.fn);
    end else if (POOL_CNT_W'(db_qid) <= db_count && db_pool < (QIDX_W + 1)'(NUM_POOL_QUEUES)) begin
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
  assign check_sq_head = (land_valid_q && land_sq_q == check_qidx_q) ? land_head : read_pointer(
      sq_head_q, check_qidx_q
  );
  assign check_range = check_db_q.value[15:QPTR_W] == '0;

  // the two checks are kept apart, so that the forwarded land stays off the cq head write
  always_comb begin
    sq_reason = DB_OK;
    if (!check_exists_q || !read_bit(
            sq_valid_q, check_qidx_q
        ) || read_fn(
            sq_fn_q, check_qidx_q
        ) != check_db_q.fn) begin
      sq_reason = DB_NO_QUEUE;
    end else if (!check_range || check_value > read_pointer(sq_size_q, check_qidx_q)) begin
      sq_reason = DB_TAIL_RANGE;
    end else if (!in_ring_open(
            check_value, read_pointer(sq_tail_q, check_qidx_q), check_sq_head
        )) begin
      sq_reason = DB_TAIL_LAPS;
    end
  end

  always_comb begin
    cq_reason = DB_OK;
    if (!check_exists_q || !read_bit(
            cq_valid_q, check_qidx_q
        ) || read_fn(
            cq_fn_q, check_qidx_q
        ) != check_db_q.fn) begin
      cq_reason = DB_NO_QUEUE;
    end else if (!check_range || check_value > read_pointer(cq_size_q, check_qidx_q)) begin
      cq_reason = DB_HEAD_RANGE;
    end else if (!in_ring_closed(
            check_value,
            read_pointer(
                cq_head_q, check_qidx_q
            ),
            read_pointer(
                cq_tail_q, check_qidx_q)
        )) begin
      cq_reason = DB_HEAD_BEYOND_TAIL;
    end
  end

  assign check_reason  = check_is_cq_q ? cq_reason : sq_reason;
  assign sq_tail_write = check_valid_q && !check_is_cq_q && sq_reason == DB_OK;
  assign cq_head_write = check_valid_q && check_is_cq_q && cq_reason == DB_OK;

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
  assign db_ready_o = active_q &&
      ({1'b0, event_count} + (EventCountWidth + 1)'(check_valid_q) +
       (EventCountWidth + 1)'(event_valid_q)) < (EventCountWidth + 1)'(EventDepth);

  // submission queues
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sq
    logic  create;
    logic  clear;
    logic  drop;
    logic  valid_d;
    logic  stopped_d;
    qptr_t tail_d;
    qptr_t fptr_d;
    qptr_t head_d;
    qptr_t fptr_kept;

    assign fptr_kept = (commit_valid_q && commit_sq_q == qidx_t'(q)) ? commit_fptr : sq_fptr_q[q];

    assign create = sq_create && sq_create_idx == qidx_t'(q) && !fn_clear_i[sq_create_fn];
    assign clear = fn_clear_i[sq_fn_q[q]];
    assign drop = clear || (sq_delete && qop_i.qidx == qidx_t'(q));

    always_comb begin
      valid_d = sq_valid_q[q];
      stopped_d = sq_stopped_q[q];
      tail_d = sq_tail_q[q];
      fptr_d = fptr_kept;
      head_d = sq_head_q[q];

      if (sq_tail_write && check_qidx_q == qidx_t'(q)) begin
        tail_d = check_value;
      end
      if (land_valid_q && land_sq_q == qidx_t'(q)) begin
        head_d = land_head;
      end
      if (sq_stop && qop_i.qidx == qidx_t'(q)) begin
        stopped_d = 1'b1;
      end

      if (drop) begin
        valid_d   = 1'b0;
        stopped_d = 1'b0;
      end
      if (create) begin
        valid_d = 1'b1;
        stopped_d = 1'b0;
        tail_d = '0;
        fptr_d = '0;
        head_d = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_valid_q[q] <= 1'b0;
        sq_stopped_q[q] <= 1'b0;
        sq_ready_q[q] <= 1'b0;
        sq_prio_q[q] <= PRIO_URGENT;
        sq_fn_q[q] <= '0;
        sq_cqidx_q[q] <= '0;
        sq_size_q[q] <= '0;
        sq_tail_q[q] <= '0;
        sq_fptr_q[q] <= '0;
        sq_head_q[q] <= '0;
      end else begin
        sq_valid_q[q] <= valid_d;
        sq_stopped_q[q] <= stopped_d;
        // the tail is compared as registered, so ready follows a tail write one cycle late. A
        // create clears both pointers.
        sq_ready_q[q] <= valid_d && !stopped_d && !create && fptr_kept != sq_tail_q[q];
        sq_tail_q[q] <= tail_d;
        sq_fptr_q[q] <= fptr_d;
        sq_head_q[q] <= head_d;
        if (create) begin
          sq_prio_q[q] <= sq_create_prio;
          sq_fn_q[q] <= sq_create_fn;
          sq_cqidx_q[q] <= sq_create_cqidx;
          sq_size_q[q] <= sq_create_size;
        end
      end
    end
  end

  // the attach count of a deleted SQ's CQ drops one cycle later, once the CQ index has been
  // looked up. A delete in the cycle that clears its function is dropped, because the clear
  // zeroes the counts.
  logic  detach_valid_q;
  qidx_t detach_cq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detach_valid_q <= 1'b0;
    end else begin
      detach_valid_q <= sq_delete && !fn_clear_i[qop_i.fn];
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_delete) begin
      detach_cq_q <= sq_delete_cqidx;
    end
  end

  // completion queues
  logic cq_create_space;

  // a new ring has tail and head 0, so it has room unless it holds a single entry
  assign cq_create_space = cq_create_size != '0;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cq
    logic create;
    logic clear;
    logic drop;
    logic valid_d;
    qptr_t tail_d;
    qptr_t head_d;
    logic phase_d;
    attach_t attach_d;
    logic attach_add;
    logic attach_remove;
    logic tail_hit;
    logic head_hit;
    qptr_t tail_kept;
    qptr_t head_kept;
    qptr_t tail_next;
    logic space_d;

    assign create = cq_create && cq_create_idx == qidx_t'(q) && !fn_clear_i[cq_create_fn];
    assign clear = fn_clear_i[cq_fn_q[q]];
    assign drop = clear || (cq_delete && qop_i.qidx == qidx_t'(q));

    assign attach_add = sq_create && !aq_pending_q && sq_create_cqidx == qidx_t'(q) &&
        !fn_clear_i[sq_create_fn];
    assign attach_remove = detach_valid_q && detach_cq_q == qidx_t'(q);

    assign tail_hit = cq_wr_valid_i && cq_wr_idx_i == qidx_t'(q);
    assign head_hit = cq_head_write && check_qidx_q == qidx_t'(q);
    assign tail_kept = tail_hit ? cq_wr_tail_i : cq_tail_q[q];
    assign head_kept = head_hit ? check_value : cq_head_q[q];

    always_comb begin
      valid_d  = cq_valid_q[q];
      tail_d   = tail_kept;
      head_d   = head_kept;
      phase_d  = tail_hit ? cq_wr_phase_i : cq_phase_q[q];
      attach_d = cq_attach_q[q];

      if (attach_add && !attach_remove) begin
        attach_d = attach_d + attach_t'(1);
      end
      if (attach_remove && !attach_add) begin
        attach_d = attach_d - attach_t'(1);
      end

      if (drop) begin
        valid_d = 1'b0;
      end
      if (clear) begin
        attach_d = '0;
      end
      if (create) begin
        valid_d  = 1'b1;
        tail_d   = '0;
        head_d   = '0;
        phase_d  = 1'b1;
        // the admin sq is created together with its cq
        attach_d = attach_t'(aq_pending_q);
      end
    end

    // space is formed apart from the create, which would otherwise sit ahead of the compares
    assign tail_next = (tail_kept == cq_size_q[q]) ? '0 : tail_kept + qptr_t'(1);
    assign space_d   = create ? cq_create_space : cq_valid_q[q] && !drop && tail_next != head_kept;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_valid_q[q] <= 1'b0;
        cq_space_q[q] <= 1'b0;
        cq_fn_q[q] <= '0;
        cq_size_q[q] <= '0;
        cq_tail_q[q] <= '0;
        cq_head_q[q] <= '0;
        cq_phase_q[q] <= 1'b0;
        cq_attach_q[q] <= '0;
      end else begin
        cq_valid_q[q]  <= valid_d;
        cq_tail_q[q]   <= tail_d;
        cq_head_q[q]   <= head_d;
        cq_phase_q[q]  <= phase_d;
        cq_attach_q[q] <= attach_d;
        if (create) begin
          cq_fn_q[q]   <= cq_create_fn;
          cq_size_q[q] <= cq_create_size;
        end
        cq_space_q[q] <= space_d;
      end
    end
  end

  // pool queues owned by each function
  logic pool_create;
  logic pool_delete;
  fn_t  pool_delete_fn;

  assign pool_create = !aq_pending_q && qop_fire && 32'(qop_i.qidx) < NUM_POOL_QUEUES &&
      ((qop_i.op == QOP_CREATE_SQ && !read_bit(
      sq_valid_q, qop_i.qidx
  )) || (qop_i.op == QOP_CREATE_CQ && !read_bit(
      cq_valid_q, qop_i.qidx
  )));
  assign pool_delete = !aq_pending_q && 32'(qop_i.qidx) < NUM_POOL_QUEUES &&
      (sq_delete || cq_delete);
  assign pool_delete_fn = sq_delete ? read_fn(sq_fn_q, qop_i.qidx) : read_fn(cq_fn_q, qop_i.qidx);

  for (genvar f = 0; f < NUM_FN; f++) begin : g_pool_count
    logic increment;
    logic decrement;
    pool_count_t pool_up;
    pool_count_t pool_down;

    assign increment = pool_create && qop_i.fn == fn_t'(f);
    assign decrement = pool_delete && pool_delete_fn == fn_t'(f);
    assign pool_up   = pool_count_q[f] + pool_count_t'(1);
    assign pool_down = pool_count_q[f] - pool_count_t'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pool_count_q[f] <= '0;
      end else if (fn_clear_i[f]) begin
        pool_count_q[f] <= '0;
      end else if (increment) begin
        pool_count_q[f] <= pool_up;
      end else if (decrement) begin
        pool_count_q[f] <= pool_down;
      end
    end

    assign fn_has_ioq_o[f] = pool_count_q[f] != '0;
  end

  assign sq_valid_o = sq_valid_q;
  assign sq_stopped_o = sq_stopped_q;
  assign sq_ready_o = sq_ready_q;
  assign sq_prio_o = sq_prio_q;
  assign cq_valid_o = cq_valid_q;
  assign cq_space_o = cq_space_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_attached
    assign cq_attached_o[q] = cq_attach_q[q] != '0;
  end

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

  // configuration memories
  sq_config_t sq_config_read;
  cq_config_t cq_config_read;

  hal_ram_1r1w #(
      .WIDTH($bits(sq_config_t)),
      .DEPTH(NUM_QUEUES)
  ) u_sq_config (
      .clk_i          (clk_i),
      .read_enable_i  (arb_rd_valid_i),
      .read_address_i (arb_rd_sq_i),
      .read_data_o    (sq_config_read),
      .write_enable_i (sq_create),
      .write_address_i(sq_create_idx),
      .write_data_i   (sq_create_config)
  );

  hal_ram_1r1w #(
      .WIDTH($bits(cq_config_t)),
      .DEPTH(NUM_QUEUES)
  ) u_cq_config (
      .clk_i          (clk_i),
      .read_enable_i  (cq_rd_valid_i),
      .read_address_i (cq_rd_idx_i),
      .read_data_o    (cq_config_read),
      .write_enable_i (cq_create),
      .write_address_i(cq_create_idx),
      .write_data_i   (cq_create_config)
  );

  // read ports, updates of the request cycle included. A commit or land of the request cycle is
  // written one cycle later, so its sum is selected at the output in the cycle it is formed.
  hal_sq_state_t arb_state_q;
  hal_cq_state_t cq_state_q;
  qptr_t sqhd_q;
  logic arb_commit_hit_q;
  logic arb_land_hit_q;
  logic sqhd_land_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_commit_hit_q <= 1'b0;
      arb_land_hit_q   <= 1'b0;
      sqhd_land_hit_q  <= 1'b0;
    end else begin
      arb_commit_hit_q <= arb_rd_valid_i && commit_valid_i && commit_i.sq == arb_rd_sq_i;
      arb_land_hit_q   <= arb_rd_valid_i && land_valid_i && land_sq_i == arb_rd_sq_i;
      sqhd_land_hit_q  <= land_valid_i && land_sq_i == sqhd_rd_sq_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_state_q <= '0;
    end else if (!arb_rd_valid_i) begin
      // keep the shown value once the sum is gone
      if (arb_commit_hit_q) begin
        arb_state_q.fptr <= commit_fptr;
      end
      if (arb_land_hit_q) begin
        arb_state_q.head <= land_head;
      end
    end else begin
      arb_state_q.base <= '0;
      arb_state_q.host_qid <= '0;
      arb_state_q.size <= read_pointer(sq_size_q, arb_rd_sq_i);
      arb_state_q.fptr <= (commit_valid_q && commit_sq_q == arb_rd_sq_i) ? commit_fptr :
          read_pointer(
          sq_fptr_q, arb_rd_sq_i
      );
      arb_state_q.tail <= (sq_tail_write && check_qidx_q == arb_rd_sq_i) ? check_value :
          read_pointer(
          sq_tail_q, arb_rd_sq_i
      );
      arb_state_q.head <= (land_valid_q && land_sq_q == arb_rd_sq_i) ? land_head : read_pointer(
          sq_head_q, arb_rd_sq_i
      );
      arb_state_q.cqidx <= read_index(sq_cqidx_q, arb_rd_sq_i);
      arb_state_q.fn <= read_fn(sq_fn_q, arb_rd_sq_i);
      arb_state_q.prio <= read_prio(sq_prio_q, arb_rd_sq_i);
      arb_state_q.valid <= read_bit(sq_valid_q, arb_rd_sq_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_state_q <= '0;
    end else if (cq_rd_valid_i) begin
      cq_state_q.base <= '0;
      cq_state_q.size <= read_pointer(cq_size_q, cq_rd_idx_i);
      cq_state_q.tail <= (cq_wr_valid_i && cq_wr_idx_i == cq_rd_idx_i) ? cq_wr_tail_i :
          read_pointer(
          cq_tail_q, cq_rd_idx_i
      );
      cq_state_q.phase <= (cq_wr_valid_i && cq_wr_idx_i == cq_rd_idx_i) ? cq_wr_phase_i : read_bit(
          cq_phase_q, cq_rd_idx_i
      );
      cq_state_q.head <= (cq_head_write && check_qidx_q == cq_rd_idx_i) ? check_value :
          read_pointer(
          cq_head_q, cq_rd_idx_i
      );
      cq_state_q.ien <= 1'b0;
      cq_state_q.vector <= '0;
      cq_state_q.fn <= read_fn(cq_fn_q, cq_rd_idx_i);
      cq_state_q.valid <= read_bit(cq_valid_q, cq_rd_idx_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sqhd_q <= '0;
    end else begin
      sqhd_q <= (land_valid_q && land_sq_q == sqhd_rd_sq_i) ? land_head :
          read_pointer(sq_head_q, sqhd_rd_sq_i);
    end
  end

  // the memories are not reset, so a queue that was never created reads zero
  sq_config_t sq_config_shown;
  cq_config_t cq_config_shown;

  assign sq_config_shown = arb_state_q.valid ? sq_config_read : '0;
  assign cq_config_shown = cq_state_q.valid ? cq_config_read : '0;

  always_comb begin
    arb_rd_state_o = arb_state_q;
    arb_rd_state_o.fptr = arb_commit_hit_q ? commit_fptr : arb_state_q.fptr;
    arb_rd_state_o.head = arb_land_hit_q ? land_head : arb_state_q.head;
    arb_rd_state_o.base = sq_config_shown.base;
    arb_rd_state_o.host_qid = sq_config_shown.host_qid;
    cq_rd_state_o = cq_state_q;
    cq_rd_state_o.base = cq_config_shown.base;
    cq_rd_state_o.vector = cq_config_shown.vector;
    cq_rd_state_o.ien = cq_config_shown.ien;
  end

  assign sqhd_rd_head_o = sqhd_land_hit_q ? land_head : sqhd_q;

  // assertions

  `HAL_ASSERT_KNOWN(db_ready_known_a, db_ready_o)
  `HAL_ASSERT_KNOWN(qop_ready_known_a, qop_ready_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(head_db_valid_known_a, cq_head_db_valid_o)
  `HAL_ASSERT(event_no_overflow_a, event_valid_q |-> event_ready)
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(qop_index_a, qop_fire |-> 32'(qop_i.qidx) < NUM_POOL_QUEUES)
  `HAL_ASSERT(create_sq_cq_valid_a,
              qop_fire && qop_i.op == QOP_CREATE_SQ |-> cq_valid_q[qop_i.cqidx])
  `HAL_ASSERT(commit_valid_queue_a, commit_valid_i |-> sq_valid_q[commit_i.sq])
  `HAL_ASSERT(commit_function_a, commit_valid_i |-> sq_fn_q[commit_i.sq] == commit_i.fn)
  `HAL_ASSERT(land_valid_queue_a, land_valid_i |-> sq_valid_q[land_sq_i])
  `HAL_ASSERT(cq_wr_valid_queue_a, cq_wr_valid_i |-> cq_valid_q[cq_wr_idx_i])

  // fetch pointer never passes the tail, head never passes the fetch pointer
  `HAL_ASSERT(fptr_within_tail_a, commit_valid_q |-> (QPTR_W + 1)'(commit_count_q) <= ring_distance(
                                  commit_base_q, sq_tail_q[commit_sq_q], commit_size_q))
  `HAL_ASSERT(head_within_fptr_a, land_valid_q |-> (QPTR_W + 1)'(land_count_q) <= ring_distance(
                                  land_base_q, sq_fptr_q[land_sq_q], land_size_q))

  // a delayed detach never takes an attach count below zero
  `HAL_ASSERT(detach_attached_a, detach_valid_q |-> cq_attach_q[detach_cq_q] != '0)

  // a cq write never fills the ring
  `HAL_ASSERT(cq_never_full_a,
              cq_wr_valid_i && cq_tail_q[cq_wr_idx_i] != cq_head_q[cq_wr_idx_i] |-> ring_distance(
              cq_tail_q[cq_wr_idx_i], cq_wr_tail_i, cq_size_q[cq_wr_idx_i]) < ring_distance(
              cq_tail_q[cq_wr_idx_i], cq_head_q[cq_wr_idx_i], cq_size_q[cq_wr_idx_i]))
  `HAL_ASSERT(cq_tail_range_a, cq_wr_valid_i |-> cq_wr_tail_i <= cq_size_q[cq_wr_idx_i])

`ifndef SYNTHESIS
  logic [NUM_FN-1:0] has_ioq_reference;

  always_comb begin
    has_ioq_reference = '0;
    for (int unsigned q = 0; q < NUM_POOL_QUEUES; q++) begin
      if (sq_valid_q[q]) begin
        has_ioq_reference[sq_fn_q[q]] = 1'b1;
      end
      if (cq_valid_q[q]) begin
        has_ioq_reference[cq_fn_q[q]] = 1'b1;
      end
    end
  end

  `HAL_ASSERT(has_ioq_matches_a, fn_has_ioq_o == has_ioq_reference)
`endif

  `HAL_COVER(tail_laps_c, event_push && check_reason == DB_TAIL_LAPS)
  `HAL_COVER(land_meets_doorbell_c, db_fire && land_valid_i)

endmodule
