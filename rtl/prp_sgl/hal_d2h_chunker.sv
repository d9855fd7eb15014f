module hal_d2h_chunker
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // packets from the back-end port
    input  logic         rd_beat_valid_i,
    output logic         rd_beat_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // read packets carry no poison
    input  hal_be_beat_t rd_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

  typedef enum logic [2:0] {
    PacketIdle,
    PacketContext,
    PacketSegment,
    PacketSegmentData,
    PacketStream
  } packet_state_e;

  typedef struct packed {
    logic [SEG_NUM_W-1:0] index;
    seg_len_t offset;
  } position_t;

  typedef struct packed {
    logic marker;
    logic [CHUNK_BUF_W-1:0] buffer;
    haddr_t addr;
    logic [CHUNK_LEN_W-1:0] length;
    tag_t tag;
    fn_t fn;
    logic decrement;
    logic release_slot;
    logic [SEG_SLOT_W-1:0] slot;
  } staged_t;

  localparam int unsigned StagedDepth = 2 * CHUNK_BUFFERS;

  packet_state_e state_q;
  tag_t tag_q;
  hal_ctx_data_t ctx_q;
  logic has_slot_q;
  logic [SEG_SLOT_W-1:0] slot_q;
  logic drop_q;
  seg_len_t base_q;
  seg_len_t next_q;
  position_t position_q;
  haddr_t seg_addr_q;
  seg_len_t seg_left_q;
  seg_len_t xfer_left_q;
  logic open_q;
  logic [CHUNK_BUF_W-1:0] buffer_q;
  haddr_t chunk_addr_q;
  seg_len_t chunk_start_q;
  logic [CHUNK_LEN_W:0] chunk_span_q;
  logic [CHUNK_BUFFERS-1:0] buffer_busy_q;
  position_t saved_position;
  logic staged_ready;

  // packet setup
  logic packet_start;

  assign packet_start   = state_q == PacketIdle && rd_beat_valid_i;
  assign ctx_rd_valid_o = packet_start;
  assign ctx_rd_tag_o   = rd_beat_i.tag;
  assign lookup_tag_o   = tag_q;

  // segment cursors per tag
  logic position_write;
  position_t position_write_data;

  hal_ram_1r1w #(
      .WIDTH($bits(position_t)),
      .DEPTH(NUM_TAGS)
  ) u_positions (
      .clk_i          (clk_i),
      .read_enable_i  (packet_start),
      .read_address_i (rd_beat_i.tag),
      .read_data_o    (saved_position),
      .write_enable_i (position_write),
      .write_address_i(tag_q),
      .write_data_i   (position_write_data)
  );

  // current beat
  typedef logic [CHUNK_LEN_W:0] span_t;

  logic [LANE_W-1:0] top_lane;
  logic [LANE_W-1:0] beat_top;
  span_t base_from_start;
  span_t beat_span;
  span_t chunk_span;
  span_t piece_span;
  logic [LANE_W-1:0] chunk_top;
  seg_len_t piece_end;
  seg_len_t base_next;
  seg_len_t beat_end;
  seg_len_t chunk_end;
  logic beat_done;
  logic chunk_done;
  logic packet_end;
  logic [LANE_W:0] first_lane;
  logic [LANE_W:0] last_lane;
  lane_mask_t source_mask;
  logic [8:0] lane0_host;
  logic [CHUNK_BUFFERS-1:0] buffer_free;
  logic [CHUNK_BUF_W-1:0] free_buffer;
  logic open;
  logic write;
  logic drop_beat;
  logic close;
  logic push_marker;
  seg_len_t chunk_length;
  seg_len_t seg_left_after;
  seg_len_t xfer_left_after;
  logic segment_exhausted;
  logic segment_end;
  logic transfer_end;

  always_comb begin
    top_lane = '0;
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      if (rd_beat_i.keep[l]) begin
        top_lane = LANE_W'(l);
      end
    end
  end

  always_comb begin
    free_buffer = '0;
    for (int b = CHUNK_BUFFERS - 1; b >= 0; b--) begin
      buffer_free[b] = !buffer_busy_q[b];
      if (!buffer_busy_q[b]) begin
        free_buffer = CHUNK_BUF_W'(b);
      end
    end
  end

  // piece bounds are taken relative to the chunk start in a few bits, so the
  // beat's keep and last reach the segment counters through one short add.
  assign beat_top = rd_beat_i.last ? top_lane : LANE_W'(HOST_STRB_W - 1);
  assign base_from_start = span_t'(base_q) - span_t'(chunk_start_q);
  assign chunk_span = chunk_span_q;
  assign chunk_top = LANE_W'(chunk_start_q) + LANE_W'(chunk_span_q) - LANE_W'(base_q) - LANE_W'(1);
  assign beat_span = base_from_start + span_t'(beat_top) + span_t'(1);
  assign beat_done = beat_span <= chunk_span;
  assign chunk_done = chunk_span <= beat_span;
  assign piece_span = beat_done ? beat_span : chunk_span;
  assign base_next = base_q + seg_len_t'(HOST_STRB_W);
  assign beat_end = (beat_top == LANE_W'(HOST_STRB_W - 1)) ? base_next :
      {base_q[SEG_LEN_W-1:LANE_W], beat_top + LANE_W'(1)};
  assign chunk_end = chunk_start_q + seg_len_t'(chunk_span_q);
  assign piece_end = beat_done ? beat_end : chunk_end;
  assign first_lane = (LANE_W + 1)'(next_q - base_q);
  assign last_lane = {1'b0, beat_done ? beat_top : chunk_top};
  assign source_mask = lane_range(first_lane, last_lane);
  assign lane0_host = chunk_addr_q[8:0] + 9'(base_q) - 9'(chunk_start_q);

  assign drop_beat = state_q == PacketStream && rd_beat_valid_i &&
      (drop_q || xfer_left_q == '0) && (!rd_beat_i.last || staged_ready);
  assign open = state_q == PacketStream && rd_beat_valid_i && !drop_q && xfer_left_q != '0 &&
      !open_q && buffer_free != '0;
  assign write = state_q == PacketStream && rd_beat_valid_i && open_q && staged_ready;

  assign packet_end = (write && beat_done && rd_beat_i.last) || (drop_beat && rd_beat_i.last);
  assign close = write && (chunk_done || (beat_done && rd_beat_i.last));
  assign push_marker = drop_beat && rd_beat_i.last;
  assign rd_beat_ready_o = drop_beat || (write && beat_done);

  assign chunk_length = seg_len_t'(piece_span);
  assign seg_left_after = seg_left_q - chunk_length;
  assign xfer_left_after = xfer_left_q - chunk_length;
  assign segment_end = seg_left_q == chunk_length;
  assign transfer_end = xfer_left_q == chunk_length;
  assign segment_exhausted = close && segment_end && !transfer_end;

  // staging buffers
  logic [ROW_W-1:0] drain_row;
  beat_data_t drain_data[CHUNK_BUFFERS];
  logic [CHUNK_BUF_W-1:0] drain_buffer;
  beat_data_t rotated;
  lane_mask_t rotated_mask;

  assign rotated = rotate_bytes(rd_beat_i.data, lane0_host[LANE_W-1:0]);
  assign rotated_mask = rotate_lanes(source_mask, lane0_host[LANE_W-1:0]);

  for (genvar b = 0; b < CHUNK_BUFFERS; b++) begin : g_buffers
    hal_chunk_buffer u_buffer (
        .clk_i      (clk_i),
        .write_i    (write && buffer_q == CHUNK_BUF_W'(b)),
        .row_i      (lane0_host[8:6]),
        .split_i    (lane0_host[LANE_W-1:0]),
        .data_i     (rotated),
        .mask_i     (rotated_mask),
        .read_row_i (drain_row),
        .read_data_o(drain_data[b])
    );
  end

  // packet state
  seg_t context_seg;
  logic [SEG_NUM_W-1:0] next_index;

  assign context_seg = context_segment(ctx_q, position_q.index);
  assign seg_read_valid_o = state_q == PacketSegment && !drop_q && !segment_in_context(
      ctx_q.form, position_q.index
  );
  assign seg_read_row_o = slot_row(slot_q, ctx_q.form, position_q.index);
  assign next_index = position_q.index + SEG_NUM_W'(1);

  always_comb begin
    position_write = packet_end && !drop_q;
    position_write_data = position_q;
    if (close) begin
      position_write_data.offset = position_q.offset + chunk_length;
      if (segment_exhausted) begin
        position_write_data.index  = next_index;
        position_write_data.offset = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PacketIdle;
      tag_q <= '0;
      ctx_q <= '0;
      has_slot_q <= 1'b0;
      slot_q <= '0;
      drop_q <= 1'b0;
      base_q <= '0;
      next_q <= '0;
      position_q <= '0;
      seg_addr_q <= '0;
      seg_left_q <= '0;
      xfer_left_q <= '0;
      open_q <= 1'b0;
      buffer_q <= '0;
      chunk_addr_q <= '0;
      chunk_start_q <= '0;
      chunk_span_q <= '0;
    end else begin
      case (state_q)
        PacketIdle: begin
          if (packet_start) begin
            state_q <= PacketContext;
            tag_q   <= rd_beat_i.tag;
            next_q  <= seg_len_t'(rd_beat_i.offset);
            base_q  <= seg_len_t'({rd_beat_i.offset[XFER_OFF_W-1:LANE_W], LANE_W'(0)});
          end
        end
        PacketContext: begin
          ctx_q <= ctx_i;
          has_slot_q <= lookup_hit_i;
          slot_q <= lookup_slot_i;
          position_q <= (next_q == '0) ? '0 : saved_position;
          xfer_left_q <= (next_q < ctx_i.length) ? ctx_i.length - next_q : '0;
          drop_q <= ctx_i.dir != DIR_D2H || ctx_i.form == FORM_NONE || next_q >= ctx_i.length ||
              (slot_form(
              ctx_i.form
          ) && !lookup_hit_i);
          state_q <= PacketSegment;
        end
        PacketSegment: begin
          if (drop_q) begin
            state_q <= PacketStream;
          end else if (segment_in_context(ctx_q.form, position_q.index)) begin
            seg_addr_q <= context_seg.addr + haddr_t'(position_q.offset);
            seg_left_q <= context_seg.length - position_q.offset;
            state_q <= PacketStream;
          end else if (seg_read_ready_i) begin
            state_q <= PacketSegmentData;
          end
        end
        PacketSegmentData: begin
          if (seg_read_data_valid_i) begin
            seg_addr_q <= seg_read_seg_i.addr + haddr_t'(position_q.offset);
            seg_left_q <= seg_read_seg_i.length - position_q.offset;
            state_q <= PacketStream;
          end
        end
        default: begin
          if (open) begin
            open_q <= 1'b1;
            buffer_q <= free_buffer;
            chunk_addr_q <= seg_addr_q;
            chunk_start_q <= next_q;
            chunk_span_q <= (CHUNK_LEN_W + 1)'(min_len(
                min_len(
                    seg_left_q, xfer_left_q
                ),
                seg_len_t'(CHUNK_BYTES) - seg_len_t'(seg_addr_q[8:0])
            ));
          end
          if (write) begin
            next_q <= piece_end;
          end
          if (rd_beat_ready_o) begin
            base_q <= base_next;
          end
          if (close) begin
            open_q <= 1'b0;
            seg_addr_q <= seg_addr_q + haddr_t'(chunk_length);
            seg_left_q <= seg_left_after;
            xfer_left_q <= xfer_left_after;
            position_q <= position_write_data;
          end
          if (packet_end) begin
            state_q <= PacketIdle;
          end else if (segment_exhausted) begin
            state_q <= PacketSegment;
          end
        end
      endcase
    end
  end

  // chunks ready to write
  logic staged_valid;
  staged_t staged_head;
  logic staged_pop;
  staged_t staged_in;
  logic [$clog2(StagedDepth+1)-1:0] staged_count;

  assign staged_in = '{
          marker: push_marker,
          buffer: buffer_q,
          addr: chunk_addr_q,
          length: CHUNK_LEN_W'(chunk_length),
          tag: tag_q,
          fn: ctx_q.fn,
          decrement: packet_end,
          release_slot: !push_marker && transfer_end && has_slot_q,
          slot: slot_q
      };

  hal_fifo #(
      .data_t(staged_t),
      .DEPTH (StagedDepth)
  ) u_staged (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (close || push_marker),
      .in_ready_o (staged_ready),
      .in_data_i  (staged_in),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_pop),
      .out_data_o (staged_head),
      .count_o    (staged_count)
  );

  // drain, request then beats
  typedef enum logic [1:0] {
    DrainIdle,
    DrainRequest,
    DrainBeats
  } drain_state_e;

  drain_state_e drain_q;
  logic [ROW_W:0] drain_beat_q;
  logic [ROW_W:0] drain_beats;
  logic drain_last;
  logic [LANE_W:0] drain_first;
  logic [LANE_W:0] drain_final;
  lane_mask_t drain_mask;
  logic request_accept;
  logic beat_accept;

  assign drain_buffer = staged_head.buffer;
  assign drain_beats = beat_count(staged_head.addr[LANE_W-1:0], staged_head.length);
  assign drain_last = drain_beat_q == drain_beats - (ROW_W + 1)'(1);
  assign drain_row = staged_head.addr[8:6] + ROW_W'(drain_beat_q);
  assign drain_first = (drain_beat_q == '0) ? (LANE_W + 1)'(staged_head.addr[LANE_W-1:0]) : '0;
  assign drain_final = drain_last ? final_lane(
      staged_head.addr[LANE_W-1:0], staged_head.length[LANE_W-1:0]
  ) : (LANE_W + 1)'(HOST_STRB_W - 1);
  assign drain_mask = lane_range(drain_first, drain_final);

  assign wr_req_valid_o = drain_q == DrainRequest;
  assign wr_req_o = '{
          addr: staged_head.addr,
          length: staged_head.length,
          fn: staged_head.fn,
          cookie: DMA_COOKIE_W'(staged_head.tag)
      };
  assign wr_beat_valid_o = drain_q == DrainBeats;

  always_comb begin
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      wr_beat_o.data[l*8+:8] = drain_mask[l] ? drain_data[drain_buffer][l*8+:8] : 8'h00;
    end
    wr_beat_o.last = drain_last;
  end

  assign request_accept = wr_req_valid_o && wr_req_ready_i;
  assign beat_accept = wr_beat_valid_o && wr_beat_ready_i;
  assign staged_pop = (drain_q == DrainIdle && staged_valid && staged_head.marker) ||
      (beat_accept && drain_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= DrainIdle;
      drain_beat_q <= '0;
    end else begin
      case (drain_q)
        DrainIdle: begin
          if (staged_valid && !staged_head.marker) begin
            drain_q <= DrainRequest;
          end
        end
        DrainRequest: begin
          if (wr_req_ready_i) begin
            drain_q <= DrainBeats;
            drain_beat_q <= '0;
          end
        end
        default: begin
          if (beat_accept) begin
            drain_beat_q <= drain_beat_q + (ROW_W + 1)'(1);
            if (drain_last) begin
              drain_q <= DrainIdle;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_busy_q <= '0;
    end else begin
      for (int unsigned b = 0; b < CHUNK_BUFFERS; b++) begin
        if (open && free_buffer == CHUNK_BUF_W'(b)) begin
          buffer_busy_q[b] <= 1'b1;
        end else if (beat_accept && drain_last && drain_buffer == CHUNK_BUF_W'(b)) begin
          buffer_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  // events
  assign data_dec_valid_o = (request_accept && staged_head.decrement) ||
      (drain_q == DrainIdle && staged_valid && staged_head.marker);
  assign data_dec_tag_o = staged_head.tag;
  assign wr_issue_valid_o = request_accept;
  assign wr_issue_tag_o = staged_head.tag;
  assign free_valid_o = request_accept && staged_head.release_slot;
  assign free_slot_o = staged_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_o <= 1'b0;
      wr_done_tag_o <= '0;
      error_valid_o <= 1'b0;
      error_tag_o <= '0;
    end else begin
      wr_done_valid_o <= wr_rsp_valid_i;
      wr_done_tag_o <= tag_t'(wr_rsp_i.cookie);
      error_valid_o <= wr_rsp_valid_i && wr_rsp_i.resp != DMA_OK;
      error_tag_o <= tag_t'(wr_rsp_i.cookie);
    end
  end

  // checks
  `HAL_ASSERT(req_stable_a, wr_req_valid_o && !wr_req_ready_i |=> $stable(wr_req_o))
  `HAL_ASSERT(req_hold_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o)
  `HAL_ASSERT(beat_hold_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                           (wr_beat_o.last) && $stable(drain_row))
  `HAL_ASSERT_KNOWN(req_valid_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(beat_valid_known_a, wr_beat_valid_o)
  `HAL_ASSERT_KNOWN(ready_known_a, rd_beat_ready_o)
  `HAL_ASSERT(
      req_boundary_a,
      wr_req_valid_o |-> 32'(wr_req_o.addr[8:0]) + 32'(wr_req_o.length) <= CHUNK_BYTES && wr_req_o.length != '0)
  `HAL_ASSERT(no_excess_data_a, !drop_beat)
  `HAL_ASSERT(piece_nonempty_a, write |-> piece_end > next_q)
  `HAL_ASSERT(chunk_bound_a, write |-> piece_end - chunk_start_q <= seg_len_t'(CHUNK_BYTES))
  `HAL_ASSERT(
      segment_nonzero_a,
      state_q == PacketSegmentData && seg_read_data_valid_i |-> seg_read_seg_i.length > position_q.offset)
  `HAL_ASSERT(staged_room_a, close |-> staged_ready)
  `HAL_ASSERT(staged_bound_a, 32'(staged_count) <= StagedDepth)
  `HAL_COVER(all_buffers_busy_c, buffer_busy_q == '1)
  `HAL_COVER(two_chunks_in_beat_c, close && !beat_done)

endmodule
