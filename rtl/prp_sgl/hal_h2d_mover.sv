module hal_h2d_mover
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NUM_FN-1:0] fn_quiesce_i,

    // commands from the back-end port
    input logic                           start_valid_i,
    input hal_h2d_start_t                 start_i,
    input logic                           abort_valid_i,
    input tag_t                           abort_tag_i,
    input logic                           credit_valid_i,
    input logic         [BE_CREDIT_W-1:0] credit_count_i,

    // context and segments
    output logic                               ctx_rd_valid_o,
    output tag_t                               ctx_rd_tag_o,
    input  hal_ctx_data_t                      ctx_i,
    output tag_t                               lookup_tag_o,
    input  logic                               lookup_hit_i,
    input  logic          [    SEG_SLOT_W-1:0] lookup_slot_i,
    output logic                               seg_read_valid_o,
    input  logic                               seg_read_ready_i,
    output logic          [SEG_RAM_ADDR_W-1:0] seg_read_row_o,
    input  logic                               seg_read_data_valid_i,
    input  seg_t                               seg_read_seg_i,
    output logic                               free_valid_o,
    output logic          [    SEG_SLOT_W-1:0] free_slot_o,

    // host reads
    output logic             rd_req_valid_o,
    input  logic             rd_req_ready_i,
    output hal_dma_rd_req_t  rd_req_o,
    input  logic             rd_beat_valid_i,
    output logic             rd_beat_ready_o,
    input  hal_dma_rd_beat_t rd_beat_i,

    // packets to the back-end port
    output logic         wr_beat_valid_o,
    input  logic         wr_beat_ready_i,
    output hal_be_beat_t wr_beat_o,

    // events
    output logic [NUM_FN-1:0] fn_busy_o,
    input  logic              error_space_i,
    output logic              error_valid_o,
    output tag_t              error_tag_o,
    output logic              done_valid_o,
    output tag_t              done_tag_o
);

  `include "hal_assert.svh"

  typedef enum logic [1:0] {
    CursorIdle,
    CursorLoad,
    CursorSegment,
    CursorReady
  } cursor_state_e;

  localparam int unsigned MetaW = XFER_LEN_W - LBADS_512 + $clog2(PI_BYTES);
  localparam int unsigned GroupShift = $clog2(META_GROUP_BYTES);

  typedef logic [MetaW-1:0] meta_len_t;

  // meta_due: transfer offset of the first block of the next metadata group
  typedef struct packed {
    haddr_t addr;
    meta_len_t offset;
    meta_len_t left;
    seg_len_t due;
    logic big_blocks;
  } meta_cursor_t;

  typedef struct packed {
    cursor_state_e state;
    tag_t tag;
    hal_form_e form;
    logic has_slot;
    logic [SEG_SLOT_W-1:0] slot;
    logic [SEG_NUM_W-1:0] index;
    haddr_t addr;
    seg_len_t segment_left;
    logic [XFER_OFF_W-1:0] offset;
    seg_len_t left;
    meta_cursor_t meta;
  } cursor_t;

  typedef struct packed {
    logic marker;
    tag_t tag;
    fn_t fn;
    logic [XFER_OFF_W-1:0] offset;
    logic [CHUNK_LEN_W-1:0] length;
    logic [LANE_W-1:0] host_lane;
    logic done;
    logic meta;
    logic has_slot;
    logic [SEG_SLOT_W-1:0] slot;
  } chunk_t;

  typedef struct packed {
    logic [CHUNK_LEN_W-1:0] length;
    haddr_t addr;
    logic [XFER_OFF_W-1:0] offset;
    seg_len_t left;
    seg_len_t segment_left;
  } step_t;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchContext,
    FetchSlot,
    FetchSlotData
  } fetch_state_e;

  typedef logic [$clog2(H2D_CHUNKS+1)-1:0] chunk_count_t;

  localparam int unsigned ChunkShift = $clog2(CHUNK_BYTES);

  typedef logic [HOST_ADDR_W-ChunkShift-1:0] block_t;

  cursor_t cursor_q[NUM_FN];
  cursor_t cursor_d[NUM_FN];
  logic [NUM_TAGS-1:0] active_q;
  logic [NUM_TAGS-1:0] aborted_q;
  logic [CREDIT_CNT_W-1:0] credit_q;
  chunk_count_t [NUM_FN-1:0] busy_q;

  // write-data lists
  logic [NUM_FN-1:0] list_valid;
  tag_t [NUM_FN-1:0] list_tag;
  logic pop;
  fn_t pop_fn;

  hal_tag_list u_lists (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(start_valid_i),
      .append_tag_i  (start_i.tag),
      .append_fn_i   (start_i.fn),
      .pop_valid_i   (pop),
      .pop_fn_i      (pop_fn),
      .head_valid_o  (list_valid),
      .head_tag_o    (list_tag)
  );

  // metadata address of each started tag, read with the context
  haddr_t meta_addr;

  hal_ram_1r1w #(
      .WIDTH(HOST_ADDR_W),
      .DEPTH(NUM_TAGS)
  ) u_meta_addr (
      .clk_i          (clk_i),
      .read_enable_i  (ctx_rd_valid_o),
      .read_address_i (ctx_rd_tag_o),
      .read_data_o    (meta_addr),
      .write_enable_i (start_valid_i),
      .write_address_i(start_i.tag),
      .write_data_i   (start_i.meta_addr)
  );

  always_comb begin
    pop = 1'b0;
    pop_fn = '0;
    for (int f = NUM_FN - 1; f >= 0; f--) begin
      if (list_valid[f] && cursor_q[f].state == CursorIdle) begin
        pop = 1'b1;
        pop_fn = fn_t'(f);
      end
    end
  end

  // segment fetch, one function at a time
  fetch_state_e fetch_q;
  fn_t fetch_fn_q;
  logic fetch_start;
  fn_t fetch_start_fn;
  cursor_t fetching;
  cursor_t loaded;
  logic [SEG_RAM_ADDR_W-1:0] fetch_row_q;

  always_comb begin
    fetch_start = 1'b0;
    fetch_start_fn = '0;
    for (int f = NUM_FN - 1; f >= 0; f--) begin
      if (cursor_q[f].state == CursorLoad || cursor_q[f].state == CursorSegment) begin
        fetch_start = fetch_q == FetchIdle;
        fetch_start_fn = fn_t'(f);
      end
    end
  end

  assign fetching = cursor_q[fetch_fn_q];
  assign ctx_rd_valid_o = fetch_start;
  assign ctx_rd_tag_o = cursor_q[fetch_start_fn].tag;
  assign lookup_tag_o = fetching.tag;
  assign seg_read_valid_o = fetch_q == FetchSlot;
  assign seg_read_row_o = fetch_row_q;

  always_comb begin
    seg_t segment;
    loaded = fetching;
    if (fetching.state == CursorLoad) begin
      loaded.form = ctx_i.form;
      loaded.has_slot = lookup_hit_i;
      loaded.slot = lookup_slot_i;
      loaded.index = '0;
      loaded.offset = '0;
      loaded.left = (ctx_i.dir == DIR_H2D && ctx_i.form != FORM_NONE) ? ctx_i.length : '0;
      if (slot_form(ctx_i.form) && !lookup_hit_i) begin
        loaded.left = '0;
      end
      loaded.meta.addr = meta_addr;
      loaded.meta.offset = '0;
      loaded.meta.due = '0;
      loaded.meta.big_blocks = ctx_i.lbads == 4'(LBADS_4K);
      if (!ctx_i.meta || loaded.left == '0) begin
        loaded.meta.left = '0;
      end else if (loaded.meta.big_blocks) begin
        loaded.meta.left = meta_len_t'(ctx_i.length >> (LBADS_4K - $clog2(PI_BYTES)));
      end else begin
        loaded.meta.left = meta_len_t'(ctx_i.length >> (LBADS_512 - $clog2(PI_BYTES)));
      end
    end
    // The second context segment is what is left of the transfer after the
    // first, so the cursor's count is taken rather than subtracting again.
    segment = first_segment(ctx_i);
    loaded.addr = (loaded.index == '0) ? segment.addr : ctx_i.dptr2;
    loaded.segment_left = (loaded.index == '0) ? segment.length : fetching.left;
    if (loaded.left == '0 || segment_in_context(loaded.form, loaded.index)) begin
      loaded.state = CursorReady;
    end else begin
      loaded.state = CursorSegment;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= FetchIdle;
      fetch_fn_q <= '0;
      fetch_row_q <= '0;
    end else begin
      case (fetch_q)
        FetchIdle: begin
          if (fetch_start) begin
            fetch_q <= FetchContext;
            fetch_fn_q <= fetch_start_fn;
          end
        end
        FetchContext: begin
          if (loaded.state == CursorReady) begin
            fetch_q <= FetchIdle;
          end else begin
            fetch_q <= FetchSlot;
            fetch_row_q <= slot_row(loaded.slot, loaded.form, loaded.index);
          end
        end
        FetchSlot: begin
          if (seg_read_ready_i) begin
            fetch_q <= FetchSlotData;
          end
        end
        default: begin
          if (seg_read_data_valid_i) begin
            fetch_q <= FetchIdle;
          end
        end
      endcase
    end
  end

  // chunk issue: pick, length stage on a copy of the cursor, issue stage
  logic [NUM_FN-1:0] discard;
  logic [NUM_FN-1:0] pick_request;
  /* verilator lint_off UNUSEDSIGNAL */
  // the arbiter's index output is used instead of its one-hot grant
  logic [NUM_FN-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  fn_t pick_fn;
  logic pick_any;
  logic pick;
  logic stage_valid_q;
  fn_t stage_fn_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the issue stage reads every cursor field but the state and form
  cursor_t stage_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHUNK_LEN_W:0] to_boundary;
  block_t stage_block;
  step_t boundary_step;
  step_t segment_step;
  step_t left_step;
  step_t step;
  logic chunk_last;
  logic segment_end;
  logic stage_aborted;
  logic issue_valid_q;
  logic discard_q;
  logic chunk_last_q;
  logic segment_end_q;
  step_t step_q;
  logic stage_discard;
  logic issue;
  logic stage_done;
  logic req_valid_q;
  hal_dma_rd_req_t req_q;
  logic chunks_ready;
  chunk_count_t chunks_count;
  logic chunks_valid;
  chunk_t chunks_head;
  logic chunks_pop;
  chunk_t pushed;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      discard[f] = aborted_q[cursor_q[f].tag] || fn_quiesce_i[f] || cursor_q[f].left == '0;
      pick_request[f] = cursor_q[f].state == CursorReady && (credit_q != '0 || discard[f]);
    end
  end

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_pick_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pick_request),
      .advance_i    (pick),
      .grant_o      (pick_grant),
      .grant_index_o(pick_fn),
      .grant_valid_o(pick_any)
  );

  assign pick = pick_any && !stage_valid_q && !issue_valid_q &&
      chunks_count < chunk_count_t'(H2D_CHUNKS - 1);

  // chunk length, the least of segment, transfer and boundary, by parallel compares
  logic segment_first;
  logic reaches_boundary;

  assign to_boundary = (CHUNK_LEN_W + 1)'(CHUNK_BYTES) - (CHUNK_LEN_W + 1)'(stage_q.addr[ChunkShift-1:0]);
  assign segment_first = stage_q.segment_left <= stage_q.left;
  assign reaches_boundary = stage_q.segment_left >= seg_len_t'(to_boundary) &&
      stage_q.left >= seg_len_t'(to_boundary);
  assign chunk_last = stage_q.left <= seg_len_t'(to_boundary) && stage_q.left <= stage_q.segment_left;
  assign segment_end = stage_q.segment_left <= seg_len_t'(to_boundary) && segment_first;

  /* verilator lint_off UNUSEDSIGNAL */
  // a step reads only the position fields of the cursor
  function automatic step_t step_by(cursor_t cursor, logic [CHUNK_LEN_W-1:0] length);
    /* verilator lint_on UNUSEDSIGNAL */
    step_t result;
    result.length = length;
    result.addr = {
      cursor.addr[HOST_ADDR_W-1:ChunkShift], cursor.addr[ChunkShift-1:0] + length[ChunkShift-1:0]
    };
    result.offset = cursor.offset + XFER_OFF_W'(length);
    result.left = cursor.left - seg_len_t'(length);
    result.segment_left = cursor.segment_left - seg_len_t'(length);
    return result;
  endfunction

  // Each bit of the increment is its own reduction, because synthesis builds
  // a plain add of one as a ripple chain, which is too slow at this width.
  function automatic block_t next_block(block_t block);
    block_t result;
    for (int unsigned i = 0; i < $bits(block_t); i++) begin
      result[i] = block[i] ^ (i == 0 || &(block | ~((block_t'(1) << i) - block_t'(1))));
    end
    return result;
  endfunction

  // The next cursor is worked out for each of the three lengths beside the
  // compares and then selected, to keep compare and subtract out of series.
  assign stage_block = stage_q.addr[HOST_ADDR_W-1:ChunkShift];

  always_comb begin
    boundary_step = step_by(stage_q, CHUNK_LEN_W'(to_boundary));
    boundary_step.addr = {next_block(stage_block), ChunkShift'(0)};
    segment_step = step_by(stage_q, CHUNK_LEN_W'(stage_q.segment_left));
    left_step = step_by(stage_q, CHUNK_LEN_W'(stage_q.left));
  end

  // a chunk that stops short of the boundary ends its segment or transfer
  always_comb begin
    if (reaches_boundary) begin
      step = boundary_step;
    end else if (segment_first) begin
      step = segment_step;
    end else begin
      step = left_step;
    end
  end

  // The metadata group of block 8j is read ahead of the first data chunk that
  // holds a byte of block 8j. That chunk's length is not known yet, so the
  // distance to the group is held against each of the three limits instead.
  seg_len_t meta_gap;
  logic meta_now;
  logic [GroupShift:0] group_room;
  logic [CHUNK_LEN_W:0] host_room;
  meta_len_t meta_length;
  meta_cursor_t meta_step;
  logic meta_q;
  meta_len_t meta_length_q;
  meta_cursor_t meta_step_q;

  assign meta_gap = stage_q.meta.due - seg_len_t'(stage_q.offset);
  assign meta_now = stage_q.meta.left != '0 && meta_gap < seg_len_t'(to_boundary) &&
      meta_gap < stage_q.segment_left && meta_gap < stage_q.left;

  // group, transfer and 512-byte host boundary, whichever comes first
  assign group_room = (GroupShift + 1)'(META_GROUP_BYTES) -
      (GroupShift + 1)'(stage_q.meta.offset[GroupShift-1:0]);
  assign host_room = (CHUNK_LEN_W + 1)'(CHUNK_BYTES) -
      (CHUNK_LEN_W + 1)'(stage_q.meta.addr[ChunkShift-1:0]);

  always_comb begin
    meta_length = meta_len_t'(group_room);
    if (stage_q.meta.left < meta_length) begin
      meta_length = stage_q.meta.left;
    end
    if (meta_len_t'(host_room) < meta_length) begin
      meta_length = meta_len_t'(host_room);
    end
  end

  always_comb begin
    logic [ChunkShift:0] low;
    meta_step = stage_q.meta;
    low = (ChunkShift + 1)'(stage_q.meta.addr[ChunkShift-1:0]) + (ChunkShift + 1)'(meta_length);
    if (low[ChunkShift]) begin
      meta_step.addr = {next_block(stage_q.meta.addr[HOST_ADDR_W-1:ChunkShift]), ChunkShift'(0)};
    end else begin
      meta_step.addr = {stage_q.meta.addr[HOST_ADDR_W-1:ChunkShift], low[ChunkShift-1:0]};
    end
    meta_step.offset = stage_q.meta.offset + meta_length;
    meta_step.left = stage_q.meta.left - meta_length;
    if (meta_len_t'(group_room) == meta_length) begin
      meta_step.due = stage_q.meta.due + (stage_q.meta.big_blocks ?
          seg_len_t'(META_GROUP_BLOCKS << LBADS_4K) : seg_len_t'(META_GROUP_BLOCKS << LBADS_512));
    end
  end

  // An abort in this cycle is not yet in aborted_q, so it is matched against
  // the copy's tag to give the issue stage the aborts a direct read would see.
  assign stage_aborted = aborted_q[stage_q.tag] || (abort_valid_i && abort_tag_i == stage_q.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_fn_q <= '0;
    end else begin
      stage_valid_q <= pick;
      if (pick) begin
        stage_fn_q <= pick_fn;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      stage_q <= cursor_q[pick_fn];
    end
  end

  // registered chunk and next cursor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      discard_q <= 1'b0;
      chunk_last_q <= 1'b0;
      segment_end_q <= 1'b0;
      meta_q <= 1'b0;
    end else if (stage_valid_q) begin
      issue_valid_q <= 1'b1;
      discard_q <= stage_aborted || stage_q.left == '0;
      chunk_last_q <= chunk_last;
      segment_end_q <= segment_end;
      meta_q <= meta_now;
    end else if (stage_done) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      step_q <= step;
      meta_length_q <= meta_length;
      meta_step_q <= meta_step;
    end
  end

  assign stage_discard = discard_q || fn_quiesce_i[stage_fn_q];
  // a metadata chunk takes a read slot but no credit, it never becomes a packet
  assign issue = issue_valid_q && !stage_discard && (meta_q || credit_q != '0) &&
      (!req_valid_q || rd_req_ready_i);
  assign stage_done = issue_valid_q && (stage_discard || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q.addr <= meta_q ? stage_q.meta.addr : stage_q.addr;
      req_q.length <= meta_q ? CHUNK_LEN_W'(meta_length_q) : step_q.length;
      req_q.fn <= stage_fn_q;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // a metadata chunk carries its metadata offset, so that the realignment
  // puts metadata byte 64j + i on lane i
  assign pushed = '{
          marker: stage_discard,
          tag: stage_q.tag,
          fn: stage_fn_q,
          offset: meta_q ? XFER_OFF_W'(stage_q.meta.offset) : stage_q.offset,
          length: meta_q ? CHUNK_LEN_W'(meta_length_q) : step_q.length,
          host_lane: meta_q ? stage_q.meta.addr[LANE_W-1:0] : stage_q.addr[LANE_W-1:0],
          done: stage_discard || (chunk_last_q && !meta_q),
          meta: meta_q && !stage_discard,
          has_slot: stage_q.has_slot,
          slot: stage_q.slot
      };

  hal_fifo #(
      .data_t(chunk_t),
      .DEPTH (H2D_CHUNKS)
  ) u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stage_done),
      .in_ready_o (chunks_ready),
      .in_data_i  (pushed),
      .out_valid_o(chunks_valid),
      .out_ready_i(chunks_pop),
      .out_data_o (chunks_head),
      .count_o    (chunks_count)
  );

  // cursor updates
  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      cursor_d[f] = cursor_q[f];
    end

    if (pop) begin
      cursor_d[pop_fn].state = CursorLoad;
      cursor_d[pop_fn].tag   = list_tag[pop_fn];
    end

    if (fetch_q == FetchContext) begin
      cursor_d[fetch_fn_q] = loaded;
    end
    if (fetch_q == FetchSlotData && seg_read_data_valid_i) begin
      cursor_d[fetch_fn_q].addr = seg_read_seg_i.addr;
      cursor_d[fetch_fn_q].segment_left = seg_read_seg_i.length;
      cursor_d[fetch_fn_q].state = CursorReady;
    end

    if (stage_done) begin
      if (stage_discard || (chunk_last_q && !meta_q)) begin
        cursor_d[stage_fn_q].state = CursorIdle;
      end else if (meta_q) begin
        cursor_d[stage_fn_q].meta = meta_step_q;
      end else begin
        cursor_d[stage_fn_q].addr = step_q.addr;
        cursor_d[stage_fn_q].offset = step_q.offset;
        cursor_d[stage_fn_q].left = step_q.left;
        cursor_d[stage_fn_q].segment_left = step_q.segment_left;
        if (segment_end_q) begin
          cursor_d[stage_fn_q].index = stage_q.index + SEG_NUM_W'(1);
          cursor_d[stage_fn_q].state = CursorSegment;
        end
      end
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_cursors
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cursor_q[f] <= '0;
      end else begin
        cursor_q[f] <= cursor_d[f];
      end
    end
  end

  // credits, one per packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (credit_valid_i ? CREDIT_CNT_W'(credit_count_i) : '0) -
          CREDIT_CNT_W'(issue && !meta_q);
    end
  end

  // realign host beats to transfer offsets
  logic out_valid_q;
  hal_be_beat_t out_q;
  logic out_marker_q;
  logic out_done_q;
  logic out_error_q;
  fn_t out_fn_q;
  logic out_has_slot_q;
  logic [SEG_SLOT_W-1:0] out_slot_q;
  logic out_retire;
  logic out_load;
  logic [ROW_W:0] in_count_q;
  logic [ROW_W:0] out_count_q;
  logic poison_q;
  beat_data_t hold_q;
  logic [LANE_W-1:0] data_lane;
  logic [LANE_W-1:0] shift;
  logic lead;
  logic [ROW_W:0] in_beats;
  logic [ROW_W:0] out_beats;
  logic need_input;
  logic lead_step;
  logic produce;
  logic consume;
  logic beat_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the lower half of the shifted window is a beat
  logic [2*HOST_DATA_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic last_out;
  lane_mask_t keep;
  logic [LANE_W:0] first_lane;
  logic [LANE_W:0] last_lane;

  assign data_lane = chunks_head.offset[LANE_W-1:0];
  assign shift = chunks_head.host_lane - data_lane;
  assign lead = chunks_head.host_lane >= data_lane;
  assign in_beats = beat_count(chunks_head.host_lane, chunks_head.length);
  assign out_beats = beat_count(data_lane, chunks_head.length);
  assign need_input = in_count_q < in_beats;
  assign out_retire = out_valid_q && (out_marker_q || wr_beat_ready_i);
  assign out_load = !out_valid_q || out_retire;
  assign last_out = out_count_q == out_beats - (ROW_W + 1)'(1);

  assign lead_step = chunks_valid && !chunks_head.marker && lead && in_count_q == '0 &&
      out_count_q == '0 && rd_beat_valid_i;
  assign produce = chunks_valid && out_load && !lead_step &&
      (chunks_head.marker ||
       ((!need_input || rd_beat_valid_i) && (!last_out || error_space_i)));
  assign consume = lead_step || (produce && !chunks_head.marker && need_input);
  assign chunks_pop = produce && (chunks_head.marker || last_out);
  assign rd_beat_ready_o = consume;
  assign beat_poison = rd_beat_i.resp != DMA_OK;

  assign window = {need_input ? rd_beat_i.data : hold_q, hold_q} >> (32'(shift) * 8);
  assign first_lane = (out_count_q == '0) ? (LANE_W + 1)'(data_lane) : '0;
  assign last_lane = last_out ? final_lane(
      data_lane, chunks_head.length[LANE_W-1:0]
  ) : (LANE_W + 1)'(HOST_STRB_W - 1);
  assign keep = lane_range(first_lane, last_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      poison_q <= 1'b0;
    end else if (chunks_pop) begin
      in_count_q <= '0;
      out_count_q <= '0;
      poison_q <= 1'b0;
    end else begin
      if (consume) begin
        in_count_q <= in_count_q + (ROW_W + 1)'(1);
        poison_q   <= poison_q || beat_poison;
      end
      if (produce) begin
        out_count_q <= out_count_q + (ROW_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (consume) begin
      hold_q <= rd_beat_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_marker_q <= 1'b0;
      out_done_q <= 1'b0;
      out_error_q <= 1'b0;
      out_fn_q <= '0;
      out_has_slot_q <= 1'b0;
      out_slot_q <= '0;
      out_q <= '0;
    end else if (out_load) begin
      out_valid_q <= produce;
      if (produce) begin
        out_marker_q <= chunks_head.marker;
        out_done_q <= chunks_head.done && (chunks_head.marker || last_out);
        out_error_q <= !chunks_head.marker && last_out && (poison_q || (consume && beat_poison));
        out_fn_q <= chunks_head.fn;
        out_has_slot_q <= chunks_head.has_slot;
        out_slot_q <= chunks_head.slot;
        out_q.data <= window[HOST_DATA_W-1:0];
        out_q.keep <= keep;
        out_q.tag <= chunks_head.tag;
        out_q.offset <= chunks_head.offset;
        out_q.poison <= poison_q || (consume && beat_poison);
        out_q.last <= last_out;
        out_q.meta_valid <= 1'b0;
        out_q.meta <= '0;
        out_q.meta_chunk <= chunks_head.meta;
        out_q.no_write <= 1'b0;
      end
    end
  end

  assign wr_beat_valid_o = out_valid_q && !out_marker_q;
  assign wr_beat_o = out_q;

  // retire events
  logic packet_end;

  assign packet_end = out_retire && !out_marker_q && out_q.last;
  assign done_valid_o = out_retire && out_done_q;
  assign done_tag_o = out_q.tag;
  assign free_valid_o = done_valid_o && out_has_slot_q;
  assign free_slot_o = out_slot_q;
  assign error_valid_o = packet_end && out_error_q;
  assign error_tag_o = out_q.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      aborted_q <= '0;
    end else begin
      if (abort_valid_i && active_q[abort_tag_i]) begin
        aborted_q[abort_tag_i] <= 1'b1;
      end
      if (start_valid_i) begin
        active_q[start_i.tag]  <= 1'b1;
        aborted_q[start_i.tag] <= 1'b0;
      end
      if (done_valid_o) begin
        active_q[done_tag_o]  <= 1'b0;
        aborted_q[done_tag_o] <= 1'b0;
      end
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_busy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[f] <= '0;
      end else begin
        busy_q[f] <= busy_q[f] + chunk_count_t'(issue && stage_fn_q == fn_t'(f)) -
            chunk_count_t'(packet_end && out_fn_q == fn_t'(f));
      end
    end
    assign fn_busy_o[f] = busy_q[f] != '0;
  end

  // checks
  `HAL_ASSERT(req_stable_a, rd_req_valid_o && !rd_req_ready_i |=> $stable(rd_req_o))
  `HAL_ASSERT(req_hold_a, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o)
  `HAL_ASSERT(beat_stable_a, wr_beat_valid_o && !wr_beat_ready_i |=> $stable(wr_beat_o))
  `HAL_ASSERT(beat_hold_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o)
  `HAL_ASSERT_KNOWN(req_valid_known_a, rd_req_valid_o)
  `HAL_ASSERT_KNOWN(beat_valid_known_a, wr_beat_valid_o)
  `HAL_ASSERT_KNOWN(done_known_a, done_valid_o)
  `HAL_ASSERT(
      req_boundary_a,
      rd_req_valid_o |-> 32'(rd_req_o.addr[8:0]) + 32'(rd_req_o.length) <= CHUNK_BYTES && rd_req_o.length != '0)
  `HAL_ASSERT(credit_underflow_a, issue && !meta_q |-> credit_q != '0)
  `HAL_ASSERT(meta_ahead_a,
              stage_valid_q && stage_q.meta.left != '0 |-> stage_q.meta.due >= seg_len_t'(stage_q.offset))
  `HAL_ASSERT(meta_one_beat_a, chunks_valid && chunks_head.meta |-> out_beats == (ROW_W + 1)'(1))
  `HAL_ASSERT(meta_not_done_a, chunks_valid && chunks_head.meta |-> !chunks_head.done)
  `HAL_COVER(meta_chunk_c, issue && meta_q)
  `HAL_COVER(meta_split_c, issue && meta_q && meta_length_q < meta_len_t'(group_room) &&
                           meta_length_q < stage_q.meta.left)
  `HAL_ASSERT(credit_overflow_a,
              credit_valid_i |-> 32'(credit_q) + 32'(credit_count_i) < (1 << CREDIT_CNT_W))
  `HAL_ASSERT(chunks_room_a, stage_done |-> chunks_ready)
  `HAL_ASSERT(beat_expected_a, rd_beat_valid_i |-> chunks_valid)
  `HAL_ASSERT(beat_last_a, consume |-> rd_beat_i.last == (in_count_q == in_beats - (ROW_W + 1)'(1)))
  `HAL_ASSERT(
      slot_found_a,
      fetch_q == FetchContext && fetching.state == CursorLoad && ctx_i.dir == DIR_H2D && slot_form(
      ctx_i.form) |-> lookup_hit_i)
  `HAL_ASSERT(stage_copy_a, stage_valid_q || issue_valid_q |-> cursor_q[stage_fn_q] == stage_q)
  `HAL_ASSERT(stage_single_a, !(stage_valid_q && issue_valid_q))
  `HAL_ASSERT(next_block_a, stage_valid_q |-> next_block(stage_block) == stage_block + block_t'(1))
`ifndef SYNTHESIS
  // the second context segment as the package works it out
  logic context_fetch;
  logic in_context;
  seg_t context_expected;

  assign in_context = segment_in_context(fetching.form, fetching.index);
  assign context_fetch = fetch_q == FetchContext && fetching.state == CursorSegment && in_context;
  assign context_expected = context_segment(ctx_i, fetching.index);
`endif
  `HAL_ASSERT(
      second_segment_a,
      context_fetch |-> loaded.addr == context_expected.addr && loaded.segment_left == context_expected.length)
  `HAL_ASSERT(segment_nonzero_a,
              fetch_q == FetchSlotData && seg_read_data_valid_i |-> seg_read_seg_i.length != '0)
  // registered so that the check reads the table before the start lands
  logic start_active_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_active_q <= 1'b0;
    end else begin
      start_active_q <= start_valid_i && active_q[start_i.tag];
    end
  end
  `HAL_ASSERT(start_inactive_a, !start_active_q)
  `HAL_COVER(abort_c, abort_valid_i && active_q[abort_tag_i])

endmodule
