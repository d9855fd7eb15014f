module hal_d2h_chunker
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
  import hal_d2h_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // packets from the back-end port
    input  logic         rd_beat_valid_i,
    output logic         rd_beat_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // read packets carry no poison, and their metadata was taken before
    input  hal_be_beat_t rd_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // gathered metadata writes
    input  logic            meta_wr_valid_i,
    output logic            meta_wr_ready_o,
    input  hal_pi_meta_wr_t meta_wr_i,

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

    // host writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,

    // events
    output logic data_dec_valid_o,
    output tag_t data_dec_tag_o,
    output logic wr_issue_valid_o,
    output tag_t wr_issue_tag_o,
    output logic wr_done_valid_o,
    output tag_t wr_done_tag_o,
    output logic error_valid_o,
    output tag_t error_tag_o
);

  `include "hal_assert.svh"

  localparam int unsigned StagedDepth = 2 * CHUNK_BUFFERS;

  // stream input
  logic expect_first_q;
  logic probe_ready;
  logic probe_follow;
  logic beat_push_ready;
  logic [LANE_W-1:0] top_lane;
  logic [LANE_W:0] beat_lanes;
  d2h_beat_t beat_in;
  logic beat_valid;
  d2h_beat_t beat;
  logic beat_pop;
  logic [$clog2(D2H_BEATS+1)-1:0] beat_fill;

  always_comb begin
    top_lane = '0;
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      if (rd_beat_i.keep[l]) begin
        top_lane = LANE_W'(l);
      end
    end
  end

  // the probe is ignored while no beat is offered, because the tag and offset
  // it compares are undefined then
  assign rd_beat_ready_o = beat_push_ready && (!expect_first_q || !rd_beat_valid_i || probe_ready);

  assign beat_lanes = rd_beat_i.last ? {1'b0, top_lane} + (LANE_W + 1)'(1) :
      (LANE_W + 1)'(HOST_STRB_W);

  assign beat_in = '{
          data: rd_beat_i.data,
          lanes: beat_lanes,
          tag: rd_beat_i.tag,
          offset: rd_beat_i.offset,
          first: expect_first_q,
          follow: probe_follow,
          last: rd_beat_i.last,
          no_write: rd_beat_i.no_write
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_first_q <= 1'b1;
    end else if (rd_beat_valid_i && rd_beat_ready_o) begin
      expect_first_q <= rd_beat_i.last;
    end
  end

  hal_fifo #(
      .data_t(d2h_beat_t),
      .DEPTH (D2H_BEATS)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_beat_valid_i && rd_beat_ready_o),
      .in_ready_o (beat_push_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat),
      .count_o    (beat_fill)
  );

  // packet setup
  logic end_valid_q;
  tag_t end_tag_q;
  logic end_write_q;
  d2h_cursor_t end_cursor_q;
  logic ahead_valid;
  logic [SEG_RAM_ADDR_W-1:0] ahead_row;
  logic ahead_grant;
  logic setup_valid;
  logic setup_pop;
  d2h_setup_t setup;

  hal_d2h_setup u_setup (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .probe_valid_i        (rd_beat_valid_i && expect_first_q && beat_push_ready),
      .probe_tag_i          (rd_beat_i.tag),
      .probe_offset_i       (rd_beat_i.offset),
      .probe_ready_o        (probe_ready),
      .probe_follow_o       (probe_follow),
      .end_valid_i          (end_valid_q),
      .end_tag_i            (end_tag_q),
      .end_write_i          (end_write_q),
      .end_cursor_i         (end_cursor_q),
      .ctx_rd_valid_o       (ctx_rd_valid_o),
      .ctx_rd_tag_o         (ctx_rd_tag_o),
      .ctx_i                (ctx_i),
      .lookup_tag_o         (lookup_tag_o),
      .lookup_hit_i         (lookup_hit_i),
      .lookup_slot_i        (lookup_slot_i),
      .seg_read_valid_o     (seg_read_valid_o),
      .seg_read_ready_i     (seg_read_ready_i),
      .seg_read_row_o       (seg_read_row_o),
      .seg_read_data_valid_i(seg_read_data_valid_i),
      .seg_read_seg_i       (seg_read_seg_i),
      .ahead_valid_i        (ahead_valid),
      .ahead_row_i          (ahead_row),
      .ahead_grant_o        (ahead_grant),
      .setup_valid_o        (setup_valid),
      .setup_ready_i        (setup_pop),
      .setup_o              (setup)
  );

  // packet state of the stream stage
  logic state_valid_q;
  tag_t tag_q;
  fn_t fn_q;
  hal_form_e form_q;
  seg_len_t length_q;
  logic drop_q;
  logic has_slot_q;
  logic [SEG_SLOT_W-1:0] slot_q;
  d2h_cursor_t cursor_q;
  d2h_seg_t current_q;
  d2h_seg_t next_q;
  seg_len_t next_chunk_end_q;
  logic next_valid_q;
  seg_len_t chunk_start_q;
  seg_len_t chunk_end_q;
  logic chunk_open_q;
  logic [CHUNK_BUF_W-1:0] buffer_q;
  seg_len_t base_q;
  seg_len_t position_q;
  logic partial_q;
  logic ahead_pending_q;
  logic [CHUNK_BUFFERS-1:0] buffer_busy_q;
  logic chunk_empty_q;
  seg_len_t written_end_q;

  // values of this cycle, from the setup at a packet's first beat
  logic fresh;
  logic load;
  logic drop;
  fn_t fn;
  seg_len_t length;
  logic has_slot;
  logic [SEG_SLOT_W-1:0] slot;
  d2h_cursor_t cursor;
  d2h_seg_t current;
  d2h_seg_t next;
  seg_len_t next_first_end;
  logic next_valid;
  seg_len_t chunk_start;
  seg_len_t chunk_end;
  seg_len_t beat_base;
  seg_len_t position;
  logic misplaced;

  assign fresh = beat.first && !partial_q;
  assign load = fresh && !beat.follow;
  assign fn = load ? setup.fn : fn_q;
  assign length = load ? setup.length : length_q;
  assign has_slot = load ? setup.has_slot : has_slot_q;
  assign slot = load ? setup.slot : slot_q;
  assign cursor = load ? setup.cursor : cursor_q;
  assign current = load ? setup.current : current_q;
  assign next = load ? setup.next : next_q;
  assign next_first_end = load ? setup.next_chunk_end : next_chunk_end_q;
  assign next_valid = load ? setup.next_valid : next_valid_q;
  assign chunk_start = fresh ? seg_len_t'(beat.offset) : chunk_start_q;
  assign chunk_end = load ? setup.chunk_end : chunk_end_q;
  assign beat_base = fresh ? seg_len_t'({beat.offset[XFER_OFF_W-1:LANE_W], LANE_W'(0)}) : base_q;
  assign position = fresh ? seg_len_t'(beat.offset) : position_q;

  // a packet that follows its tag must start inside the open chunk's range
  assign misplaced = fresh && beat.follow &&
      (seg_len_t'(beat.offset) < chunk_start_q || seg_len_t'(beat.offset) >= chunk_end_q);
  assign drop = (load ? setup.drop : drop_q) || misplaced;

  // A metadata write moves to the staged queue when its tag is that of the
  // beat at the stream stage or of the packet the stage is in, which gives
  // it the function. The stage stands still in that cycle, and a packet's
  // last beat waits while a write of its tag has not moved, so the write is
  // staged ahead of the packet's last chunk.
  typedef logic [1:0][HOST_DATA_W-1:0] meta_data_t;

  logic setup_ok;
  logic staged_ready;

  localparam int unsigned MetaDepth = 2;

  logic meta_valid;
  hal_pi_meta_wr_t meta_head;
  logic meta_move;
  logic meta_data_ready;
  logic meta_data_valid;
  meta_data_t meta_data;
  logic meta_data_pop;
  logic meta_late;
  logic meta_head_match;
  logic meta_state_match;
  fn_t meta_fn;
  logic [$clog2(MetaDepth+1)-1:0] meta_count;
  logic [$clog2(MetaDepth+1)-1:0] meta_data_count;

  hal_fifo #(
      .data_t(hal_pi_meta_wr_t),
      .DEPTH (MetaDepth)
  ) u_meta_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (meta_wr_valid_i),
      .in_ready_o (meta_wr_ready_o),
      .in_data_i  (meta_wr_i),
      .out_valid_o(meta_valid),
      .out_ready_i(meta_move),
      .out_data_o (meta_head),
      .count_o    (meta_count)
  );

  hal_fifo #(
      .data_t(meta_data_t),
      .DEPTH (MetaDepth)
  ) u_meta_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (meta_move),
      .in_ready_o (meta_data_ready),
      .in_data_i  (meta_head.data),
      .out_valid_o(meta_data_valid),
      .out_ready_i(meta_data_pop),
      .out_data_o (meta_data),
      .count_o    (meta_data_count)
  );

  assign meta_head_match = beat_valid && setup_ok && beat.tag == meta_head.tag;
  assign meta_state_match = state_valid_q && tag_q == meta_head.tag;
  assign meta_move = meta_valid && (meta_head_match || meta_state_match) && staged_ready &&
      meta_data_ready;
  assign meta_fn = meta_head_match ? fn : fn_q;
  assign meta_late = beat.last && ((meta_valid && meta_head.tag == beat.tag) ||
      (meta_wr_valid_i && !meta_wr_ready_o && meta_wr_i.tag == beat.tag));

  // pieces: the part of the beat inside the open chunk, one per cycle
  seg_len_t beat_end;
  seg_len_t piece_end;
  seg_len_t next_chunk_end;
  seg_len_t end_in_current;
  logic chunk_done;
  logic beat_done;
  logic excess;
  logic drop_beat;
  logic segment_switch;
  logic close;
  logic transfer_end;
  logic [CHUNK_BUFFERS-1:0] buffer_free;
  logic [CHUNK_BUF_W-1:0] free_buffer;
  logic [CHUNK_BUF_W-1:0] write_buffer;
  logic write;
  logic skip;
  logic packet_end;
  logic push_marker;

  always_comb begin
    free_buffer = '0;
    for (int b = CHUNK_BUFFERS - 1; b >= 0; b--) begin
      buffer_free[b] = !buffer_busy_q[b];
      if (!buffer_busy_q[b]) begin
        free_buffer = CHUNK_BUF_W'(b);
      end
    end
  end

  assign beat_end = beat_base + seg_len_t'(beat.lanes);
  assign chunk_done = chunk_end <= beat_end;
  assign beat_done = beat_end <= chunk_end;
  assign piece_end = chunk_done ? chunk_end : beat_end;
  assign excess = position >= length;
  assign drop_beat = drop || excess;
  assign transfer_end = chunk_end == length;
  assign segment_switch = chunk_done && chunk_end == current.limit && !transfer_end;
  // a chunk that ends inside its segment ends at a host boundary, so the
  // next one ends 512 bytes later at most. The first chunk end of the next
  // segment is computed when that segment is loaded.
  assign end_in_current = min_len(current.limit, chunk_end + seg_len_t'(CHUNK_BYTES));
  assign next_chunk_end = segment_switch ? next_first_end : end_in_current;
  assign close = chunk_done || (beat_done && beat.last);
  assign write_buffer = chunk_open_q ? buffer_q : free_buffer;

  assign setup_ok = !load || setup_valid;
  assign write = beat_valid && setup_ok && !drop_beat && !meta_move && !meta_late &&
      (chunk_open_q || beat.no_write || buffer_free != '0) && (!close || staged_ready) &&
      (!segment_switch || next_valid);
  assign skip = beat_valid && setup_ok && drop_beat && !meta_move && !meta_late &&
      (!beat.last || staged_ready);
  assign beat_pop = skip || (write && beat_done);
  assign packet_end = beat_pop && beat.last;
  assign push_marker = skip && beat.last;

  // Beats that must not be written still move the chunk positions. A chunk
  // with no byte to write closes as a marker and never takes a buffer, and a
  // chunk that does is cut after its last written byte.
  logic chunk_empty;
  seg_len_t chunk_written_end;

  assign chunk_empty = chunk_open_q ? chunk_empty_q && beat.no_write : beat.no_write;
  assign chunk_written_end = beat.no_write ? written_end_q : piece_end;
  assign setup_pop = (write || skip) && load;

  // read-ahead of the next segment
  logic ahead_needed;
  seg_len_t ahead_limit;

  assign ahead_needed = !next_valid_q && !ahead_pending_q && current_q.limit < length_q;
  assign ahead_valid = state_valid_q && !drop_q && slot_form(form_q) && ahead_needed;
  assign ahead_row = slot_row(slot_q, form_q, cursor_q.index + SEG_NUM_W'(1));
  assign ahead_limit = current_q.limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_valid_q <= 1'b0;
      tag_q <= '0;
      fn_q <= '0;
      form_q <= FORM_NONE;
      length_q <= '0;
      drop_q <= 1'b0;
      has_slot_q <= 1'b0;
      slot_q <= '0;
      cursor_q <= '0;
      current_q <= '0;
      next_q <= '0;
      next_chunk_end_q <= '0;
      next_valid_q <= 1'b0;
      chunk_start_q <= '0;
      chunk_end_q <= '0;
      chunk_open_q <= 1'b0;
      buffer_q <= '0;
      base_q <= '0;
      position_q <= '0;
      partial_q <= 1'b0;
      ahead_pending_q <= 1'b0;
      chunk_empty_q <= 1'b0;
      written_end_q <= '0;
    end else begin
      ahead_pending_q <= ahead_grant && !setup_pop;
      if (setup_pop) begin
        state_valid_q <= 1'b1;
        form_q <= setup.form;
      end
      if (write || skip) begin
        tag_q <= beat.tag;
        fn_q <= fn;
        length_q <= length;
        has_slot_q <= has_slot;
        slot_q <= slot;
        drop_q <= drop;
        if (write && segment_switch) begin
          cursor_q.index <= cursor.index + SEG_NUM_W'(1);
          cursor_q.start <= current.limit;
          current_q <= next;
          next_valid_q <= 1'b0;
        end else begin
          cursor_q <= cursor;
          current_q <= current;
          next_q <= next;
          next_chunk_end_q <= next_first_end;
          next_valid_q <= next_valid;
        end
        chunk_end_q   <= chunk_end;
        chunk_start_q <= chunk_start;
      end
      if (ahead_pending_q && !setup_pop) begin
        next_q <= offset_segment(seg_read_seg_i, ahead_limit, length_q);
        next_chunk_end_q <= first_chunk_end(seg_read_seg_i, ahead_limit, length_q);
        next_valid_q <= 1'b1;
      end
      if (write) begin
        partial_q <= !beat_done;
        chunk_open_q <= !close;
        buffer_q <= write_buffer;
        chunk_empty_q <= chunk_empty;
        written_end_q <= chunk_written_end;
        if (close) begin
          chunk_start_q <= piece_end;
        end
        if (chunk_done) begin
          chunk_end_q <= next_chunk_end;
        end
      end
      if (skip) begin
        partial_q <= 1'b0;
      end
      if (beat_pop) begin
        base_q <= beat_base + seg_len_t'(BEAT_BYTES);
        position_q <= beat_base + seg_len_t'(BEAT_BYTES);
      end else if (write) begin
        base_q <= beat_base;
        position_q <= piece_end;
      end
    end
  end

  // cursor write at the packet end
  d2h_cursor_t end_cursor;

  always_comb begin
    end_cursor = cursor;
    if (write && segment_switch) begin
      end_cursor.index = cursor.index + SEG_NUM_W'(1);
      end_cursor.start = current.limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q  <= 1'b0;
      end_tag_q    <= '0;
      end_write_q  <= 1'b0;
      end_cursor_q <= '0;
    end else begin
      end_valid_q <= packet_end;
      if (packet_end) begin
        end_tag_q <= beat.tag;
        end_write_q <= !drop;
        end_cursor_q <= end_cursor;
      end
    end
  end

  // buffer writes, one cycle after the piece
  logic write_q;
  logic [CHUNK_BUF_W-1:0] write_buffer_q;
  logic [ROW_W-1:0] write_row_q;
  logic [LANE_W-1:0] write_split_q;
  beat_data_t write_data_q;
  lane_mask_t write_mask_q;
  logic [8:0] lane0_host;
  lane_mask_t source_mask;
  logic [LANE_W-1:0] piece_last;

  assign lane0_host  = beat_base[8:0] + current.delta[8:0];
  assign piece_last  = LANE_W'(piece_end - seg_len_t'(1));
  assign source_mask = lane_range({1'b0, position[LANE_W-1:0]}, {1'b0, piece_last});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write && !beat.no_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      write_buffer_q <= write_buffer;
      write_row_q <= lane0_host[8:6];
      write_split_q <= lane0_host[LANE_W-1:0];
      write_data_q <= rotate_bytes(beat.data, lane0_host[LANE_W-1:0]);
      write_mask_q <= rotate_lanes(source_mask, lane0_host[LANE_W-1:0]);
    end
  end

  logic [CHUNK_BUF_W-1:0] drain_buffer;
  logic [ROW_W-1:0] drain_row;
  logic drain_meta;
  beat_data_t drain_data[CHUNK_BUFFERS];

  for (genvar b = 0; b < CHUNK_BUFFERS; b++) begin : g_buffers
    hal_chunk_buffer u_buffer (
        .clk_i      (clk_i),
        .write_i    (write_q && write_buffer_q == CHUNK_BUF_W'(b)),
        .row_i      (write_row_q),
        .split_i    (write_split_q),
        .data_i     (write_data_q),
        .mask_i     (write_mask_q),
        .read_row_i (drain_row),
        .read_data_o(drain_data[b])
    );
  end

  // closed chunks
  logic staged_valid;
  d2h_staged_t staged_head;
  logic staged_pop;
  d2h_staged_t staged_in;
  logic [$clog2(StagedDepth+1)-1:0] staged_count;
  logic release_valid;
  logic [CHUNK_BUF_W-1:0] release_buffer;

  always_comb begin
    if (meta_move) begin
      staged_in = '{
          meta: 1'b1,
          marker: 1'b0,
          buffer: '0,
          addr: meta_head.addr,
          length: CHUNK_LEN_W'(meta_head.length),
          tag: meta_head.tag,
          fn: meta_fn,
          decrement: 1'b0,
          release_slot: 1'b0,
          slot: '0
      };
    end else begin
      staged_in = '{
          meta: 1'b0,
          marker: push_marker || chunk_empty,
          buffer: write_buffer,
          addr: host_address(current.delta, chunk_start),
          length: CHUNK_LEN_W'(chunk_written_end - chunk_start),
          tag: beat.tag,
          fn: fn,
          decrement: packet_end,
          release_slot: !push_marker && has_slot && chunk_done && transfer_end,
          slot: slot
      };
    end
  end

  hal_fifo #(
      .data_t(d2h_staged_t),
      .DEPTH (StagedDepth)
  ) u_staged (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i ((write && close) || push_marker || meta_move),
      .in_ready_o (staged_ready),
      .in_data_i  (staged_in),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_pop),
      .out_data_o (staged_head),
      .count_o    (staged_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_busy_q <= '0;
    end else begin
      for (int unsigned b = 0; b < CHUNK_BUFFERS; b++) begin
        if (write && !chunk_open_q && !beat.no_write && free_buffer == CHUNK_BUF_W'(b)) begin
          buffer_busy_q[b] <= 1'b1;
        end else if (release_valid && release_buffer == CHUNK_BUF_W'(b)) begin
          buffer_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  hal_d2h_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .staged_valid_i  (staged_valid),
      .staged_pop_o    (staged_pop),
      .staged_i        (staged_head),
      .meta_data_i     (meta_data),
      .meta_pop_o      (meta_data_pop),
      .read_meta_o     (drain_meta),
      .read_buffer_o   (drain_buffer),
      .read_row_o      (drain_row),
      .read_data_i     (drain_data[drain_buffer]),
      .release_valid_o (release_valid),
      .release_buffer_o(release_buffer),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_beat_valid_o (wr_beat_valid_o),
      .wr_beat_ready_i (wr_beat_ready_i),
      .wr_beat_o       (wr_beat_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_i        (wr_rsp_i),
      .data_dec_valid_o(data_dec_valid_o),
      .data_dec_tag_o  (data_dec_tag_o),
      .wr_issue_valid_o(wr_issue_valid_o),
      .wr_issue_tag_o  (wr_issue_tag_o),
      .wr_done_valid_o (wr_done_valid_o),
      .wr_done_tag_o   (wr_done_tag_o),
      .error_valid_o   (error_valid_o),
      .error_tag_o     (error_tag_o),
      .free_valid_o    (free_valid_o),
      .free_slot_o     (free_slot_o)
  );

  // checks
  seg_len_t switch_end;

  assign switch_end = chunk_limit(chunk_end, next);

  `HAL_ASSERT_KNOWN(ready_known_a, rd_beat_ready_o)
  `HAL_ASSERT(ready_offered_known_a, rd_beat_valid_i |-> !$isunknown(rd_beat_ready_o))
  `HAL_ASSERT(no_excess_data_a, !skip)
  `HAL_ASSERT(setup_tag_a, beat_valid && load && setup_valid |-> setup.tag == beat.tag)
  `HAL_ASSERT(fresh_closed_a, beat_valid && fresh |-> !chunk_open_q)
  `HAL_ASSERT(
      follow_contiguous_a,
      beat_valid && fresh && beat.follow && !drop_q |-> seg_len_t'(beat.offset) == chunk_start_q)
  `HAL_ASSERT(piece_nonempty_a, write |-> piece_end > position && position >= chunk_start)
  `HAL_ASSERT(chunk_bound_a, write |-> piece_end - chunk_start <= seg_len_t'(CHUNK_BYTES))
  `HAL_ASSERT(chunk_in_segment_a, write |-> chunk_end <= current.limit && chunk_end <= length)
  `HAL_ASSERT(ahead_data_a, ahead_pending_q |-> seg_read_data_valid_i)
  `HAL_ASSERT(switch_ready_a, write && segment_switch |-> next_valid)
  `HAL_ASSERT(
      host_boundary_a,
      write && chunk_done && chunk_end < current.limit |-> 9'(chunk_end[8:0] + current.delta[8:0]) == '0)
  `HAL_ASSERT(first_end_a, write && segment_switch |-> next_first_end == switch_end)
  `HAL_ASSERT(staged_bound_a, 32'(staged_count) <= StagedDepth)
  `HAL_ASSERT(beat_bound_a, 32'(beat_fill) <= D2H_BEATS)
  `HAL_ASSERT(written_before_read_a,
              write_q && wr_beat_valid_o && !drain_meta |-> write_buffer_q != drain_buffer)
  `HAL_ASSERT(meta_data_order_a, meta_data_pop |-> meta_data_valid)
  `HAL_ASSERT(meta_bound_a, 32'(meta_count) <= MetaDepth && 32'(meta_data_count) <= MetaDepth)
  `HAL_ASSERT(meta_length_a, meta_wr_valid_i |-> meta_wr_i.length != '0 &&
                             32'(meta_wr_i.addr[8:0]) + 32'(meta_wr_i.length) <= CHUNK_BYTES)
  `HAL_ASSERT(meta_stable_a, meta_wr_valid_i && !meta_wr_ready_o |=> meta_wr_valid_i && $stable
                             (meta_wr_i))
  // once a beat of a chunk goes unwritten, the rest of its packet does too
  `HAL_ASSERT(no_write_suffix_a, write && chunk_open_q && chunk_empty_q |-> beat.no_write)
  `HAL_COVER(meta_move_c, meta_move)
  `HAL_COVER(meta_late_c, beat_valid && meta_late)
  `HAL_COVER(meta_state_move_c, meta_move && !meta_head_match)
  `HAL_COVER(empty_chunk_c, write && close && chunk_empty)
  `HAL_COVER(cut_chunk_c, write && close && !chunk_empty && beat.no_write)
  `HAL_COVER(all_buffers_busy_c, buffer_busy_q == '1)
  `HAL_COVER(two_chunks_in_beat_c, write && close && !beat_done)
  `HAL_COVER(switch_in_packet_c, write && segment_switch && !beat.last)
  `HAL_COVER(switch_wait_c, beat_valid && setup_ok && !drop_beat && segment_switch && !next_valid)

endmodule
