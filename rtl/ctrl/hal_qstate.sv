module hal_qstate
  import hal_pkg::*;
  import hal_qstate_pkg::*;
#(
    parameter int unsigned POOL_QUEUES = NUM_POOL_QUEUES,
    parameter int unsigned QUEUES = POOL_QUEUES + NUM_FN
) (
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
    output logic          [    QUEUES-1:0] sq_valid_o,
    output logic          [    QUEUES-1:0] cq_valid_o,
    output logic          [    QUEUES-1:0] cq_attached_o,
    output logic          [    NUM_FN-1:0] fn_has_ioq_o,
    output logic          [    QUEUES-1:0] sq_ready_o,
    output logic          [    QUEUES-1:0] sq_stopped_o,
    output hal_prio_e     [    QUEUES-1:0] sq_prio_o,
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
    output logic          [    QUEUES-1:0] cq_space_o,
    output logic                           evt_valid_o,
    input  logic                           evt_ready_i,
    output hal_event_t                     evt_o
);

  `include "hal_assert.svh"

  localparam int unsigned AttachWidth = QIDX_W;
  localparam int unsigned PoolCountWidth = QIDX_W + 1;
  localparam int unsigned IndexWidth = $clog2(QUEUES);

  typedef logic [AttachWidth-1:0] attach_t;
  typedef logic [PoolCountWidth-1:0] pool_count_t;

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

  function automatic qidx_t read_index(qidx_t [QUEUES-1:0] values, qidx_t index);
    return (32'(index) < QUEUES) ? values[index[IndexWidth-1:0]] : '0;
  endfunction

  function automatic hal_prio_e read_prio(hal_prio_e [QUEUES-1:0] values, qidx_t index);
    return (32'(index) < QUEUES) ? values[index[IndexWidth-1:0]] : PRIO_URGENT;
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
  logic [QUEUES-1:0] sq_valid_q;
  logic [QUEUES-1:0] sq_stopped_q;
  logic [QUEUES-1:0] sq_ready_q;
  hal_prio_e [QUEUES-1:0] sq_prio_q;
  fn_t [QUEUES-1:0] sq_fn_q;
  qidx_t [QUEUES-1:0] sq_cqidx_q;
  qptr_t [QUEUES-1:0] sq_size_q;
  qptr_t [QUEUES-1:0] sq_tail_q;
  qptr_t [QUEUES-1:0] sq_fptr_q;
  qptr_t [QUEUES-1:0] sq_head_q;

  logic [QUEUES-1:0] cq_valid_q;
  logic [QUEUES-1:0] cq_space_q;
  fn_t [QUEUES-1:0] cq_fn_q;
  qptr_t [QUEUES-1:0] cq_size_q;
  qptr_t [QUEUES-1:0] cq_tail_q;
  qptr_t [QUEUES-1:0] cq_head_q;
  logic [QUEUES-1:0] cq_phase_q;
  attach_t [QUEUES-1:0] cq_attach_q;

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

  // queue operation stage
  // An operation is decoded against the queue arrays in the cycle after it is accepted, so qop_i
  // reaches no more than this register. Ready is also low while aq_cfg_valid_i is high, because
  // the setup is applied in the next cycle, and an operation accepted beside it would have to
  // wait behind every setup of a run of enables.
  logic qop_fire;
  logic op_valid_q;
  hal_qop_t op_q;
  logic op_apply;

  assign qop_ready_o = active_q && !aq_pending_q && !aq_cfg_valid_i;
  assign qop_fire = qop_valid_i && qop_ready_o;
  assign op_apply = op_valid_q;

  // a clear of the function in the accept cycle cancels the operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= qop_fire && !fn_clear_i[qop_i.fn];
    end
  end

  always_ff @(posedge clk_i) begin
    if (qop_fire) begin
      op_q <= qop_i;
    end
  end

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
      sq_create_idx = qidx_t'(POOL_QUEUES) + qidx_t'(aq_q.fn);
      sq_create_fn = aq_q.fn;
      sq_create_size = aq_q.asqs;
      sq_create_cqidx = qidx_t'(POOL_QUEUES) + qidx_t'(aq_q.fn);
      sq_create_prio = PRIO_URGENT;
      sq_create_config = '{base: aq_q.asq_base, host_qid: '0};
      cq_create = 1'b1;
      cq_create_idx = qidx_t'(POOL_QUEUES) + qidx_t'(aq_q.fn);
      cq_create_fn = aq_q.fn;
      cq_create_size = aq_q.acqs;
      cq_create_config = '{base: aq_q.acq_base, vector: grant_i[aq_q.fn].vec_base, ien: 1'b1};
    end else begin
      sq_create = op_apply && op_q.op == QOP_CREATE_SQ;
      sq_create_idx = op_q.qidx;
      sq_create_fn = op_q.fn;
      sq_create_size = op_q.size;
      sq_create_cqidx = op_q.cqidx;
      sq_create_prio = op_q.prio;
      sq_create_config = '{base: op_q.base, host_qid: op_q.host_qid};
      cq_create = op_apply && op_q.op == QOP_CREATE_CQ;
      cq_create_idx = op_q.qidx;
      cq_create_fn = op_q.fn;
      cq_create_size = op_q.size;
      cq_create_config = '{base: op_q.base, vector: op_q.vector, ien: op_q.ien};
    end
  end

  assign sq_stop = op_apply && op_q.op == QOP_STOP_SQ;
  assign sq_delete = op_apply && op_q.op == QOP_DELETE_SQ && read_bit(sq_valid_q, op_q.qidx);
  assign cq_delete = op_apply && op_q.op == QOP_DELETE_CQ && read_bit(cq_valid_q, op_q.qidx);
  assign sq_delete_cqidx = read_index(sq_cqidx_q, op_q.qidx);

  // commit and land registers of u_pointer, and their sums
  logic  commit_valid_q;
  qidx_t commit_sq_q;
  qptr_t commit_fptr;
  logic  land_valid_q;
  qidx_t land_sq_q;
  qptr_t land_head;

  hal_qstate_pointer #(
      .QUEUES(QUEUES)
  ) u_pointer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_valid_i(commit_valid_i),
      .commit_sq_i   (commit_i.sq),
      .commit_count_i(commit_i.count),
      .land_valid_i  (land_valid_i),
      .land_sq_i     (land_sq_i),
      .land_count_i  (land_count_i),
      .sq_size_i     (sq_size_q),
      .sq_tail_i     (sq_tail_q),
      .sq_fptr_i     (sq_fptr_q),
      .sq_head_i     (sq_head_q),
      .commit_valid_o(commit_valid_q),
      .commit_sq_o   (commit_sq_q),
      .commit_fptr_o (commit_fptr),
      .land_valid_o  (land_valid_q),
      .land_sq_o     (land_sq_q),
      .land_head_o   (land_head)
  );

  // doorbell check stage of u_doorbell, and the writes it allows
  logic  sq_tail_write;
  logic  cq_head_write;
  qidx_t check_qidx_q;
  qptr_t check_value;

  hal_qstate_doorbell #(
      .POOL_QUEUES(POOL_QUEUES),
      .QUEUES     (QUEUES)
  ) u_doorbell (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_q),
      .db_valid_i        (db_valid_i),
      .db_ready_o        (db_ready_o),
      .db_i              (db_i),
      .grant_i           (grant_i),
      .sq_valid_i        (sq_valid_q),
      .sq_fn_i           (sq_fn_q),
      .sq_size_i         (sq_size_q),
      .sq_tail_i         (sq_tail_q),
      .sq_head_i         (sq_head_q),
      .cq_valid_i        (cq_valid_q),
      .cq_fn_i           (cq_fn_q),
      .cq_size_i         (cq_size_q),
      .cq_tail_i         (cq_tail_q),
      .cq_head_i         (cq_head_q),
      .land_valid_i      (land_valid_q),
      .land_sq_i         (land_sq_q),
      .land_head_i       (land_head),
      .tail_write_o      (sq_tail_write),
      .head_write_o      (cq_head_write),
      .write_qidx_o      (check_qidx_q),
      .write_value_o     (check_value),
      .cq_head_db_valid_o(cq_head_db_valid_o),
      .cq_head_db_idx_o  (cq_head_db_idx_o),
      .evt_valid_o       (evt_valid_o),
      .evt_ready_i       (evt_ready_i),
      .evt_o             (evt_o)
  );

  // submission queues
  for (genvar q = 0; q < QUEUES; q++) begin : g_sq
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
    assign drop = clear || (sq_delete && op_q.qidx == qidx_t'(q));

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
      if (sq_stop && op_q.qidx == qidx_t'(q)) begin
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
      detach_valid_q <= sq_delete && !fn_clear_i[op_q.fn];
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

  // attach step of an sq create
  // The step is chosen from registers, and a clear of the creating function in the same cycle only
  // selects the count without it at the end, so fn_clear_i stays off the attach adders.
  logic attach_request;
  logic attach_cancel;

  assign attach_request = op_apply && op_q.op == QOP_CREATE_SQ;
  assign attach_cancel  = fn_clear_i[op_q.fn];

  for (genvar q = 0; q < QUEUES; q++) begin : g_cq
    logic create;
    logic clear;
    logic drop;
    logic valid_d;
    qptr_t tail_d;
    qptr_t head_d;
    logic phase_d;
    attach_t attach_d;
    logic attach_hit;
    logic attach_remove;
    attach_t attach_up;
    attach_t attach_down;
    attach_t attach_stepped;
    attach_t attach_kept;
    logic tail_hit;
    logic head_hit;
    qptr_t tail_kept;
    qptr_t head_kept;
    qptr_t tail_next;
    logic space_d;

    assign create = cq_create && cq_create_idx == qidx_t'(q) && !fn_clear_i[cq_create_fn];
    assign clear = fn_clear_i[cq_fn_q[q]];
    assign drop = clear || (cq_delete && op_q.qidx == qidx_t'(q));

    assign attach_hit = attach_request && op_q.cqidx == qidx_t'(q);
    assign attach_remove = detach_valid_q && detach_cq_q == qidx_t'(q);
    assign attach_up = cq_attach_q[q] + attach_t'(1);
    assign attach_down = cq_attach_q[q] - attach_t'(1);

    always_comb begin
      attach_stepped = cq_attach_q[q];
      if (attach_hit && !attach_remove) begin
        attach_stepped = attach_up;
      end
      if (attach_remove && !attach_hit) begin
        attach_stepped = attach_down;
      end
    end

    assign attach_kept = attach_remove ? attach_down : cq_attach_q[q];

    assign tail_hit = cq_wr_valid_i && cq_wr_idx_i == qidx_t'(q);
    assign head_hit = cq_head_write && check_qidx_q == qidx_t'(q);
    assign tail_kept = tail_hit ? cq_wr_tail_i : cq_tail_q[q];
    assign head_kept = head_hit ? check_value : cq_head_q[q];

    always_comb begin
      valid_d  = cq_valid_q[q];
      tail_d   = tail_kept;
      head_d   = head_kept;
      phase_d  = tail_hit ? cq_wr_phase_i : cq_phase_q[q];
      attach_d = (attach_hit && attach_cancel) ? attach_kept : attach_stepped;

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

  assign pool_create = !aq_pending_q && op_apply && 32'(op_q.qidx) < POOL_QUEUES &&
      ((op_q.op == QOP_CREATE_SQ && !read_bit(
      sq_valid_q, op_q.qidx
  )) || (op_q.op == QOP_CREATE_CQ && !read_bit(
      cq_valid_q, op_q.qidx
  )));
  assign pool_delete = !aq_pending_q && 32'(op_q.qidx) < POOL_QUEUES && (sq_delete || cq_delete);
  assign pool_delete_fn = sq_delete ? read_fn(sq_fn_q, op_q.qidx) : read_fn(cq_fn_q, op_q.qidx);

  for (genvar f = 0; f < NUM_FN; f++) begin : g_pool_count
    logic increment;
    logic decrement;
    pool_count_t pool_up;
    pool_count_t pool_down;

    assign increment = pool_create && op_q.fn == fn_t'(f);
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

  for (genvar q = 0; q < QUEUES; q++) begin : g_attached
    assign cq_attached_o[q] = cq_attach_q[q] != '0;
  end

  // configuration memories
  sq_config_t sq_config_read;
  cq_config_t cq_config_read;

  hal_qstate_config #(
      .QUEUES(QUEUES)
  ) u_config (
      .clk_i         (clk_i),
      .sq_wr_valid_i (sq_create),
      .sq_wr_idx_i   (sq_create_idx[IndexWidth-1:0]),
      .sq_wr_config_i(sq_create_config),
      .sq_rd_valid_i (arb_rd_valid_i),
      .sq_rd_idx_i   (arb_rd_sq_i[IndexWidth-1:0]),
      .sq_rd_config_o(sq_config_read),
      .cq_wr_valid_i (cq_create),
      .cq_wr_idx_i   (cq_create_idx[IndexWidth-1:0]),
      .cq_wr_config_i(cq_create_config),
      .cq_rd_valid_i (cq_rd_valid_i),
      .cq_rd_idx_i   (cq_rd_idx_i[IndexWidth-1:0]),
      .cq_rd_config_o(cq_config_read)
  );

  // read ports, updates of the request cycle included. A commit or land of the request cycle is
  // written one cycle later, so its sum is selected at the output in the cycle it is formed. The
  // arb port leaves out the commit of its request cycle, because the arbiter forwards the fetch
  // pointer of its own last pick, and the commit sum would otherwise run into its count stage.
  hal_sq_state_t arb_state_q;
  hal_cq_state_t cq_state_q;
  qptr_t sqhd_q;
  logic arb_land_hit_q;
  logic sqhd_land_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_land_hit_q  <= 1'b0;
      sqhd_land_hit_q <= 1'b0;
    end else begin
      arb_land_hit_q  <= arb_rd_valid_i && land_valid_i && land_sq_i == arb_rd_sq_i;
      sqhd_land_hit_q <= land_valid_i && land_sq_i == sqhd_rd_sq_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_state_q <= '0;
    end else if (!arb_rd_valid_i) begin
      // keep the shown value once the sum is gone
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

  `HAL_ASSERT_KNOWN(qop_ready_known_a, qop_ready_o)
  `HAL_ASSERT(qop_index_a, qop_fire |-> 32'(qop_i.qidx) < POOL_QUEUES)
  `HAL_ASSERT(op_apart_from_setup_a, op_valid_q |-> !aq_pending_q)
  `HAL_ASSERT(create_sq_cq_valid_a, op_apply && op_q.op == QOP_CREATE_SQ |-> read_bit(cq_valid_q,
                                                                                      op_q.cqidx))
  `HAL_ASSERT(commit_valid_queue_a, commit_valid_i |-> read_bit(sq_valid_q, commit_i.sq))
  `HAL_ASSERT(commit_function_a, commit_valid_i |-> read_fn(sq_fn_q, commit_i.sq) == commit_i.fn)
  `HAL_ASSERT(land_valid_queue_a, land_valid_i |-> read_bit(sq_valid_q, land_sq_i))
  `HAL_ASSERT(cq_wr_valid_queue_a, cq_wr_valid_i |-> read_bit(cq_valid_q, cq_wr_idx_i))

  // a delayed detach never takes an attach count below zero
  `HAL_ASSERT(detach_attached_a, detach_valid_q |-> read_bit(cq_attached_o, detach_cq_q))

  // a cq write never fills the ring
  `HAL_ASSERT(cq_never_full_a, cq_wr_valid_i && read_pointer(cq_tail_q, cq_wr_idx_i
                               ) != read_pointer(cq_head_q, cq_wr_idx_i) |-> ring_distance(
                               read_pointer(cq_tail_q, cq_wr_idx_i), cq_wr_tail_i, read_pointer(
                               cq_size_q, cq_wr_idx_i)) < ring_distance(
                               read_pointer(cq_tail_q, cq_wr_idx_i), read_pointer(
                               cq_head_q, cq_wr_idx_i), read_pointer(cq_size_q, cq_wr_idx_i)))
  `HAL_ASSERT(cq_tail_range_a, cq_wr_valid_i |-> cq_wr_tail_i <= read_pointer(
                               cq_size_q, cq_wr_idx_i))

  // the arrays are indexed by the low bits of a queue index
  `HAL_ASSERT_INIT(queue_count_a, QUEUES == POOL_QUEUES + NUM_FN && QUEUES <= 2 ** QIDX_W)

`ifndef SYNTHESIS
  logic [NUM_FN-1:0] has_ioq_reference;

  always_comb begin
    has_ioq_reference = '0;
    for (int unsigned q = 0; q < POOL_QUEUES; q++) begin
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

  `HAL_COVER(land_meets_doorbell_c, db_valid_i && db_ready_o && land_valid_i)

endmodule
