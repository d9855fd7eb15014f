module hal_msix
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // table and pba accesses from the bar
    input  logic                     bar_req_valid_i,
    output logic                     bar_req_ready_o,
    input  hal_msix_bar_req_t        bar_req_i,
    output logic                     bar_rsp_valid_o,
    output logic              [31:0] bar_rsp_rdata_o,

    // acknowledged cq entries
    input  logic           irq_valid_i,
    output logic           irq_ready_o,
    input  hal_irq_event_t irq_i,

    // configuration and features
    input hal_grant_t    [     NUM_FN-1:0] grant_i,
    input hal_coalesce_t [     NUM_FN-1:0] coalesce_i,
    input logic          [NUM_VECTORS-1:0] vector_cd_i,
    input logic                            us_tick_i,

    // function state
    input  logic [NUM_FN-1:0] pcie_msix_en_i,
    input  logic [NUM_FN-1:0] pcie_msix_fmask_i,
    input  logic [NUM_FN-1:0] pcie_bme_i,
    input  logic [NUM_FN-1:0] fn_clear_i,
    input  logic [NUM_FN-1:0] fn_flr_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    output logic [NUM_FN-1:0] fn_busy_o,

    // message writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,

    // firmware events
    output logic       evt_valid_o,
    input  logic       evt_ready_i,
    output hal_event_t evt_o
);

  `include "hal_assert.svh"

  localparam int unsigned OutDepth = 2;
  localparam int unsigned EventDepth = 32;
  localparam int unsigned InitWidth = $clog2(NUM_VECTORS);
  localparam int unsigned OutstandingWidth = $clog2(EventDepth + 1);
  localparam int unsigned MessageBytes = 4;
  localparam int unsigned PbaWords = (NUM_VECTORS + 31) / 32 + 1;
  localparam int unsigned PickGroup = 16;

  localparam logic [BAR_OFF_W-1:0] TableEnd = REG_MSIX_TABLE_END;

  typedef struct packed {
    logic [31:0] data;
    logic [31:0] address_high;
    logic [31:0] address_low;
  } entry_t;

  typedef struct packed {
    fn_t  fn;
    vec_t vector;
  } error_t;

  typedef enum logic [1:0] {
    TargetNone,
    TargetEntry,
    TargetControl,
    TargetPba
  } target_e;

  typedef logic [InitWidth-1:0] init_t;
  typedef logic [OutstandingWidth-1:0] outstanding_t;

  // table clear after reset
  logic  init_q;
  init_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_index_q <= '0;
    end else if (init_q) begin
      init_index_q <= init_index_q + init_t'(1);
      if (init_index_q == init_t'(NUM_VECTORS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  // function state
  logic [NUM_FN-1:0] fn_open;
  fn_t [NUM_VECTORS-1:0] vector_fn_q;
  logic [NUM_VECTORS-1:0] quiesced;

  assign fn_open = pcie_msix_en_i & ~pcie_msix_fmask_i & pcie_bme_i;

  // coalescing, events of a function in reset are dropped
  logic coalesce_valid;
  logic seen_valid;
  vec_t seen_vector;
  fn_t seen_fn;
  logic [NUM_VECTORS-1:0] fire;
  logic [NUM_VECTORS-1:0] clear_vectors_q;
  logic [NUM_VECTORS-1:0] drop_vectors;

  // the owner is learned from the events, so in the cycle of an event its own
  // function decides. otherwise a vector's first event would be dropped by a
  // reset of function 0, the owner that the flops hold after reset.
  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_quiesced
    logic seen_here;
    fn_t  owner;

    assign seen_here   = seen_valid && seen_vector == vec_t'(v);
    assign owner       = seen_here ? seen_fn : vector_fn_q[v];
    assign quiesced[v] = fn_quiesce_i[owner];
  end

  assign coalesce_valid = irq_valid_i && !fn_quiesce_i[irq_i.fn];
  assign drop_vectors   = clear_vectors_q | quiesced;

  hal_msix_coalesce u_coalesce (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .irq_valid_i  (coalesce_valid),
      .irq_ready_o  (irq_ready_o),
      .irq_i        (irq_i),
      .coalesce_i   (coalesce_i),
      .vector_cd_i  (vector_cd_i),
      .us_tick_i    (us_tick_i),
      .clear_i      (drop_vectors),
      .seen_valid_o (seen_valid),
      .seen_vector_o(seen_vector),
      .seen_fn_o    (seen_fn),
      .fire_o       (fire)
  );

  // function resets, one function per cycle by its vector grant. the picked
  // range and then its vectors are registered, so the state drops two cycles
  // after fn_clear, before the reset is reported.
  logic [NUM_FN-1:0] clear_pending_q;
  logic [NUM_FN-1:0] flr_pending_q;
  logic [NUM_FN-1:0] clear_request;
  logic [NUM_FN-1:0] flr_request;
  logic [NUM_FN-1:0] clear_select;
  fn_t clear_fn;
  logic clear_valid_q;
  logic clear_flr_q;
  vec_t clear_low_q;
  logic [VEC_W:0] clear_high_q;
  logic [NUM_VECTORS-1:0] clear_range;
  logic flr_vectors_q;

  assign clear_request = clear_pending_q | fn_clear_i;
  assign flr_request   = flr_pending_q | (fn_clear_i & fn_flr_i);
  assign clear_select  = clear_request & ~(clear_request - NUM_FN'(1));

  always_comb begin
    clear_fn = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      clear_fn |= clear_select[f] ? fn_t'(f) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '0;
      flr_pending_q   <= '0;
      clear_valid_q   <= 1'b0;
      clear_flr_q     <= 1'b0;
      clear_low_q     <= '0;
      clear_high_q    <= '0;
    end else begin
      clear_pending_q <= clear_request & ~clear_select;
      flr_pending_q <= flr_request & ~clear_select;
      clear_valid_q <= |clear_request;
      clear_flr_q <= |(flr_request & clear_select);
      clear_low_q <= grant_i[clear_fn].vec_base;
      clear_high_q    <= (VEC_W + 1)'(grant_i[clear_fn].vec_base) +
          (VEC_W + 1)'(grant_i[clear_fn].vec_count);
    end
  end

  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_clear
    assign clear_range[v] = vec_t'(v) >= clear_low_q && (VEC_W + 1)'(v) < clear_high_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_vectors_q <= '0;
      flr_vectors_q   <= 1'b0;
    end else begin
      clear_vectors_q <= clear_valid_q ? clear_range : '0;
      flr_vectors_q   <= clear_flr_q;
    end
  end

  // bar request decode
  logic bar_fire;
  logic bar_busy_q;
  logic message_busy;
  logic [9:0] local_vector;
  logic [VEC_W:0] global_vector;
  logic in_table;
  logic in_pba;
  logic entry_granted;
  target_e target;
  logic [1:0] dword;

  assign local_vector = bar_req_i.offset[BAR_OFF_W-1:4] - REG_MSIX_TABLE_BASE[BAR_OFF_W-1:4];
  assign dword = bar_req_i.offset[3:2];
  assign in_table = bar_req_i.offset >= REG_MSIX_TABLE_BASE && bar_req_i.offset <= TableEnd;
  assign in_pba = bar_req_i.offset >= REG_MSIX_PBA_BASE;
  assign entry_granted = 10'(grant_i[bar_req_i.fn].vec_count) > local_vector;
  assign global_vector = (VEC_W + 1)'(grant_i[bar_req_i.fn].vec_base) + (VEC_W + 1)'(local_vector);

  always_comb begin
    if (in_table && entry_granted) begin
      target = (dword == 2'd3) ? TargetControl : TargetEntry;
    end else if (in_pba) begin
      target = TargetPba;
    end else begin
      target = TargetNone;
    end
  end

  // a table write waits until no message is between its check and the dma,
  // so that a mask written by the host holds for every later message
  assign bar_req_ready_o = !init_q && !bar_busy_q && !(bar_req_i.write && message_busy);
  assign bar_fire = bar_req_valid_i && bar_req_ready_o;

  logic bar_write_q;
  fn_t bar_fn_q;
  target_e bar_target_q;
  vec_t bar_vector_q;
  logic [1:0] bar_dword_q;
  logic [31:0] bar_wdata_q;
  logic [3:0] bar_wstrb_q;
  logic [8:0] pba_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_busy_q <= 1'b0;
    end else begin
      bar_busy_q <= bar_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bar_fire) begin
      bar_write_q <= bar_req_i.write;
      bar_fn_q <= bar_req_i.fn;
      bar_target_q <= target;
      bar_vector_q <= vec_t'(global_vector);
      bar_dword_q <= dword;
      bar_wdata_q <= bar_req_i.wdata;
      bar_wstrb_q <= bar_req_i.wstrb;
      pba_index_q <= bar_req_i.offset[10:2];
    end
  end

  // table memory: clear, bar read-modify-write and message reads
  logic   table_read;
  vec_t   table_read_vector;
  entry_t table_read_data;
  logic   table_write;
  vec_t   table_write_vector;
  entry_t table_write_data;
  logic   message_read;
  vec_t   send_vector_q;
  entry_t merged;

  assign table_read = (bar_fire && target == TargetEntry) || message_read;
  assign table_read_vector = bar_fire ? vec_t'(global_vector) : send_vector_q;

  always_comb begin
    merged = table_read_data;
    for (int unsigned b = 0; b < 4; b++) begin
      if (bar_wstrb_q[b]) begin
        merged[32*bar_dword_q+8*b+:8] = bar_wdata_q[8*b+:8];
      end
    end
  end

  assign table_write = init_q || (bar_busy_q && bar_write_q && bar_target_q == TargetEntry);
  assign table_write_vector = init_q ? vec_t'(init_index_q) : bar_vector_q;
  assign table_write_data = init_q ? '0 : merged;

  hal_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(NUM_VECTORS)
  ) u_table (
      .clk_i          (clk_i),
      .read_enable_i  (table_read),
      .read_address_i (table_read_vector),
      .read_data_o    (table_read_data),
      .write_enable_i (table_write),
      .write_address_i(table_write_vector),
      .write_data_i   (table_write_data)
  );

  // per-vector state: mask, owed message, owning function
  logic [NUM_VECTORS-1:0] mask_q;
  logic [NUM_VECTORS-1:0] owed_q;
  logic [NUM_VECTORS-1:0] pick_grant;
  logic [NUM_VECTORS-1:0] open_q;
  logic mask_write;
  logic pick_load;
  vec_t pick_vector;
  logic check_return;
  vec_t check_vector_q;
  logic retire_valid;
  logic retire_owed;
  vec_t response_vector;

  assign mask_write = bar_busy_q && bar_write_q && bar_target_q == TargetControl && bar_wstrb_q[0];

  // an event taken just before its function's reset began still fires once
  logic seen_quiesced;

  assign seen_quiesced = seen_valid && fn_quiesce_i[seen_fn];

  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_vector
    logic owe;

    assign owe = fire[v] || (check_return && check_vector_q == vec_t'(v)) ||
        (retire_valid && response_vector == vec_t'(v) && !quiesced[v]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q[v] <= 1'b1;
        owed_q[v] <= 1'b0;
        open_q[v] <= 1'b0;
        vector_fn_q[v] <= '0;
      end else begin
        if (clear_vectors_q[v] && flr_vectors_q) begin
          mask_q[v] <= 1'b1;
        end else if (mask_write && bar_vector_q == vec_t'(v)) begin
          mask_q[v] <= bar_wdata_q[0];
        end
        if (drop_vectors[v] || (seen_quiesced && seen_vector == vec_t'(v))) begin
          owed_q[v] <= 1'b0;
        end else if (owe) begin
          owed_q[v] <= 1'b1;
        end else if (pick_load && pick_grant[v]) begin
          owed_q[v] <= 1'b0;
        end
        open_q[v] <= fn_open[vector_fn_q[v]];
        if (seen_valid && seen_vector == vec_t'(v)) begin
          vector_fn_q[v] <= seen_fn;
        end
      end
    end
  end

  // reads by vector index see the flops padded to 512 entries, so that an
  // index past the table reads 0 rather than an undefined value
  localparam int unsigned VectorSpan = 2 ** VEC_W;

  logic [VectorSpan-1:0] mask_span;
  fn_t  [VectorSpan-1:0] vector_fn_span;

  assign mask_span = VectorSpan'(mask_q);

  always_comb begin
    vector_fn_span = '0;
    vector_fn_span[NUM_VECTORS-1:0] = vector_fn_q;
  end

  // pending bits of the function's window, 32 vectors from base + 32k
  logic [PbaWords*32-1:0] pending_padded;
  logic [PbaWords*32-1:0] mask_padded;
  logic [VEC_W+5:0] pba_first;
  logic [8:0] pba_word;
  logic [4:0] pba_shift;
  logic [63:0] pending_pair;
  logic [63:0] mask_pair;
  logic [31:0] pending_window;
  logic [31:0] blocked_window;
  logic [31:0] pba_valid;
  logic [31:0] pba_value;

  assign pending_padded = (PbaWords * 32)'(owed_q);
  assign mask_padded = (PbaWords * 32)'(mask_q);
  assign pba_first = (VEC_W + 6)'(grant_i[bar_fn_q].vec_base) + {pba_index_q, 5'b0};
  assign pba_word = 9'(pba_first >> 5);
  assign pba_shift = pba_first[4:0];

  always_comb begin
    pending_pair = '0;
    mask_pair = '0;
    for (int unsigned w = 0; w + 1 < PbaWords; w++) begin
      if (pba_word == 9'(w)) begin
        pending_pair = pending_padded[32*w+:64];
        mask_pair = mask_padded[32*w+:64];
      end
    end
  end

  assign pending_window = 32'(pending_pair >> pba_shift);
  assign blocked_window = 32'(mask_pair >> pba_shift) | {32{!fn_open[bar_fn_q]}};

  always_comb begin
    for (int unsigned j = 0; j < 32; j++) begin
      pba_valid[j] = 32'({pba_index_q, 5'b0}) + j < 32'(grant_i[bar_fn_q].vec_count);
    end
  end

  assign pba_value = pending_window & blocked_window & pba_valid;

  // bar response
  logic [31:0] entry_dword;
  logic [31:0] read_value;

  always_comb begin
    unique case (bar_dword_q)
      2'd0: entry_dword = table_read_data.address_low;
      2'd1: entry_dword = table_read_data.address_high;
      default: entry_dword = table_read_data.data;
    endcase
  end

  always_comb begin
    unique case (bar_target_q)
      TargetEntry: read_value = entry_dword;
      TargetControl: read_value = {31'b0, mask_span[bar_vector_q]};
      TargetPba: read_value = pba_value;
      default: read_value = '0;
    endcase
    if (bar_write_q) begin
      read_value = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_rsp_valid_o <= 1'b0;
      bar_rsp_rdata_o <= '0;
    end else begin
      bar_rsp_valid_o <= bar_busy_q;
      if (bar_busy_q) begin
        bar_rsp_rdata_o <= read_value;
      end
    end
  end

  // message candidates, claimed by the pick
  logic [NUM_VECTORS-1:0] candidate;
  logic [NUM_VECTORS-1:0] allowed_q;
  logic pick_valid;
  logic pick_any;
  logic send_valid_q;
  logic check_valid_q;
  outstanding_t outstanding_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(EventDepth+1)-1:0] event_count;
  logic message_room;

  // the pick sees a quiesce two cycles late for timing, and a message it takes
  // in those cycles is dropped at the check
  logic [NUM_VECTORS-1:0] quiesced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesced_q <= '0;
    end else begin
      quiesced_q <= quiesced;
    end
  end

  // The mask, function and reset terms reach the pick one cycle late, so
  // that only the owed bits lie in front of its group search. A message
  // picked on a stale term is sent back or dropped at the check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= '0;
    end else begin
      allowed_q <= open_q & ~mask_q & ~clear_vectors_q & ~quiesced_q;
    end
  end

  assign candidate = owed_q & allowed_q;

  hal_rr_arb_staged #(
      .N    (NUM_VECTORS),
      .GROUP(PickGroup)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (candidate),
      .advance_i    (pick_load),
      .grant_o      (pick_grant),
      .grant_index_o(pick_vector),
      .grant_valid_o(pick_valid)
  );

  // The staged pick grants a candidate registered one cycle earlier. A vector
  // dropped, claimed or blocked since then is not taken, and its group loads a
  // current candidate in the next cycle.
  assign pick_any = pick_valid && |(pick_grant & candidate);

  // each message in flight holds an event entry in case it fails
  assign message_room = 32'(out_count) + 32'(check_valid_q) < OutDepth &&
      32'(outstanding_q) + 32'(event_count) + 32'(check_valid_q) < EventDepth;
  assign message_read = send_valid_q && !init_q && !bar_busy_q && !bar_fire && message_room;
  assign pick_load = pick_any && (!send_valid_q || message_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q  <= 1'b0;
      send_vector_q <= '0;
    end else if (pick_load) begin
      send_valid_q  <= 1'b1;
      send_vector_q <= pick_vector;
    end else if (message_read) begin
      send_valid_q <= 1'b0;
    end
  end

  // check against the mask and function state as the message leaves
  fn_t check_fn;
  logic check_blocked;
  logic check_drop;
  logic out_push;
  logic out_push_ready;
  hal_dma_wr_req_t out_push_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      check_vector_q <= '0;
    end else begin
      check_valid_q <= message_read;
      if (message_read) begin
        check_vector_q <= send_vector_q;
      end
    end
  end

  assign check_fn = vector_fn_span[check_vector_q];
  assign check_blocked = mask_span[check_vector_q] || !fn_open[check_fn];
  assign check_drop = check_valid_q && fn_quiesce_i[check_fn];
  assign check_return = check_valid_q && check_blocked && !check_drop;
  assign out_push = check_valid_q && !check_blocked && !check_drop;

  always_comb begin
    out_push_req.addr = {table_read_data.address_high, table_read_data.address_low[31:2], 2'b00};
    out_push_req.length = CHUNK_LEN_W'(MessageBytes);
    out_push_req.fn = check_fn;
    out_push_req.cookie = DMA_COOKIE_W'(check_vector_q);
  end

  // message writes, each followed by its one beat
  logic send_drop;
  logic send_busy;
  logic req_fire;
  vec_t request_vector;

  hal_msix_send #(
      .Depth(OutDepth)
  ) u_send (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (out_push),
      .push_ready_o   (out_push_ready),
      .push_req_i     (out_push_req),
      .push_data_i    (table_read_data.data),
      .count_o        (out_count),
      .drop_o         (send_drop),
      .busy_o         (send_busy),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_beat_valid_o(wr_beat_valid_o),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (wr_beat_o),
      .fn_quiesce_i   (fn_quiesce_i),
      .fn_busy_o      (fn_busy_o)
  );

  assign req_fire = wr_req_valid_o && wr_req_ready_i;
  assign request_vector = wr_req_o.cookie[VEC_W-1:0];
  assign message_busy = check_valid_q || send_busy;

  // responses, a message retired during a reset of its function is not owed again
  fn_t response_fn;
  logic error_push;
  logic error_push_ready;
  logic error_valid;
  logic error_ready;
  error_t error_head;
  logic evt_valid_q;
  error_t evt_error_q;

  assign response_vector = vec_t'(wr_rsp_i.cookie[VEC_W-1:0]);
  assign response_fn = vector_fn_span[response_vector];
  assign retire_valid = wr_rsp_valid_i && wr_rsp_i.resp == DMA_RETIRED;
  assign retire_owed = retire_valid && !fn_quiesce_i[response_fn];
  assign error_push = wr_rsp_valid_i && wr_rsp_i.resp == DMA_ERROR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + outstanding_t'(out_push) - outstanding_t'(wr_rsp_valid_i) -
          outstanding_t'(send_drop);
    end
  end

  hal_fifo #(
      .data_t(error_t),
      .DEPTH (EventDepth)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (error_push),
      .in_ready_o (error_push_ready),
      .in_data_i  ('{fn: response_fn, vector: response_vector}),
      .out_valid_o(error_valid),
      .out_ready_i(error_ready),
      .out_data_o (error_head),
      .count_o    (event_count)
  );

  // The event leaves from a register, because its valid must reach the port
  // early in the cycle. The register is a slot beyond the queue, so the
  // reserve for messages in flight still holds.
  assign error_ready = !evt_valid_q || evt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_error_q <= '0;
    end else if (error_ready) begin
      evt_valid_q <= error_valid;
      if (error_valid) begin
        evt_error_q <= error_head;
      end
    end
  end

  assign evt_valid_o = evt_valid_q;

  always_comb begin
    evt_o = '0;
    evt_o.kind = EVT_MSIX_WRITE_ERROR;
    evt_o.fn = evt_error_q.fn;
    evt_o.arg0 = 16'(evt_error_q.vector);
  end

  // assertions

  `HAL_ASSERT_KNOWN(bar_ready_known_a, bar_req_ready_o)
  `HAL_ASSERT_KNOWN(bar_rsp_known_a, bar_rsp_valid_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(out_no_overflow_a, out_push |-> out_push_ready)
  `HAL_ASSERT(error_no_overflow_a, error_push |-> error_push_ready)
  `HAL_ASSERT(outstanding_no_underflow_a, wr_rsp_valid_i |-> outstanding_q != '0)
  `HAL_ASSERT(one_bar_access_a, bar_busy_q |-> !bar_req_ready_o)
  `HAL_ASSERT(table_port_free_a, !(bar_fire && message_read))
  `HAL_ASSERT(pick_owed_a, pick_load |-> owed_q[pick_vector])
  `HAL_ASSERT(pick_current_a, pick_load |-> candidate[pick_vector])
  `HAL_ASSERT(no_masked_message_a, req_fire |-> !mask_q[request_vector])
  `HAL_ASSERT(no_quiesced_owed_a, (owed_q & quiesced & $past(quiesced)) == '0)
  `HAL_ASSERT(clear_in_table_a, clear_valid_q |-> clear_high_q <= (VEC_W + 1)'(NUM_VECTORS))
  `HAL_ASSERT(no_table_write_in_flight_a, table_write && !init_q |-> !message_busy)
  `HAL_ASSERT(
      vector_range_a,
      bar_fire && target != TargetNone && target != TargetPba |-> global_vector < (VEC_W + 1)'(NUM_VECTORS))
  `HAL_COVER(pending_sent_c, pick_load && !fire[pick_vector])
  `HAL_COVER(blocked_at_check_c, check_return)
  `HAL_COVER(retire_owed_c, retire_owed)
  `HAL_COVER(flr_clear_c, clear_vectors_q != '0 && flr_vectors_q)
  `HAL_COVER(clear_queued_c, $countones(clear_request) > 1)
  `HAL_COVER(quiesce_drop_check_c, check_drop)
  `HAL_COVER(stale_pick_c, pick_valid && !pick_any)
  `HAL_COVER(quiesce_retire_c, wr_rsp_valid_i && wr_rsp_i.resp == DMA_RETIRED && !retire_owed)

`ifndef SYNTHESIS
  // a message goes out only for a vector that fired or was pending
  int unsigned claimed_shadow[NUM_VECTORS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
        claimed_shadow[v] <= 0;
      end
    end else begin
      for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
        claimed_shadow[v] <= claimed_shadow[v] + ((pick_load && pick_vector == vec_t'(v)) ? 1 : 0) -
            (((out_push || check_return || check_drop) && check_vector_q == vec_t'(v)) ? 1 : 0);
      end
    end
  end

  `HAL_ASSERT(message_claimed_a, out_push |-> claimed_shadow[check_vector_q] != 0)
`endif

endmodule
