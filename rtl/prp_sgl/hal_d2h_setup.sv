module hal_d2h_setup
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
  import hal_d2h_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // first beat of a packet at the stream input
    input  logic                  probe_valid_i,
    input  tag_t                  probe_tag_i,
    input  logic [XFER_OFF_W-1:0] probe_offset_i,
    output logic                  probe_ready_o,
    output logic                  probe_follow_o,

    // packet ends, registered by the stream stage
    input logic        end_valid_i,
    input tag_t        end_tag_i,
    input logic        end_write_i,
    input d2h_cursor_t end_cursor_i,

    // context, slot and segments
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

    // read-ahead of the stream stage, after the setup reads
    input  logic                      ahead_valid_i,
    input  logic [SEG_RAM_ADDR_W-1:0] ahead_row_i,
    output logic                      ahead_grant_o,

    // finished setups in packet order
    output logic       setup_valid_o,
    input  logic       setup_ready_i,
    output d2h_setup_t setup_o
);

  `include "hal_assert.svh"

  typedef logic [D2H_PACKETS-1:0] packet_mask_t;

  // packets between their first beat and their cursor write
  packet_mask_t flight_valid_q;
  tag_t [D2H_PACKETS-1:0] flight_tag_q;
  logic last_valid_q;
  tag_t last_tag_q;
  packet_mask_t probe_match;
  packet_mask_t end_match;
  packet_mask_t end_clear;
  packet_mask_t flight_set;
  logic [D2H_PACKET_W-1:0] free_entry;
  logic probe_hazard;
  logic start;
  logic setup_start;
  logic a_valid_q;

  always_comb begin
    free_entry = '0;
    for (int e = D2H_PACKETS - 1; e >= 0; e--) begin
      if (!flight_valid_q[e]) begin
        free_entry = D2H_PACKET_W'(e);
      end
    end
    for (int unsigned e = 0; e < D2H_PACKETS; e++) begin
      probe_match[e] = flight_valid_q[e] && flight_tag_q[e] == probe_tag_i;
      end_match[e]   = flight_valid_q[e] && flight_tag_q[e] == end_tag_i;
    end
    end_clear = '0;
    for (int e = D2H_PACKETS - 1; e >= 0; e--) begin
      if (end_match[e]) begin
        end_clear = packet_mask_t'(1) << e;
      end
    end
    end_clear &= {D2H_PACKETS{end_valid_i}};
    flight_set = start ? packet_mask_t'(1) << free_entry : '0;
  end

  // a packet of the tag just ahead continues from the stream stage, and any
  // other packet of a tag still in flight waits for that packet's cursor
  // write, because the saved cursor is stale until then.
  assign probe_follow_o = last_valid_q && last_tag_q == probe_tag_i && probe_offset_i != '0;
  assign probe_hazard = probe_offset_i != '0 && probe_match != '0;
  assign probe_ready_o = flight_valid_q != '1 && (probe_follow_o || (!probe_hazard && !a_valid_q));
  assign start = probe_valid_i && probe_ready_o;
  assign setup_start = start && !probe_follow_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      last_valid_q   <= 1'b0;
      last_tag_q     <= '0;
    end else begin
      flight_valid_q <= (flight_valid_q & ~end_clear) | flight_set;
      if (start) begin
        last_valid_q <= 1'b1;
        last_tag_q   <= probe_tag_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      flight_tag_q[free_entry] <= probe_tag_i;
    end
  end

  // saved cursors
  d2h_cursor_t saved_cursor;

  hal_ram_1r1w #(
      .WIDTH($bits(d2h_cursor_t)),
      .DEPTH(NUM_TAGS)
  ) u_cursors (
      .clk_i          (clk_i),
      .read_enable_i  (setup_start),
      .read_address_i (probe_tag_i),
      .read_data_o    (saved_cursor),
      .write_enable_i (end_valid_i && end_write_i),
      .write_address_i(end_tag_i),
      .write_data_i   (end_cursor_i)
  );

  assign ctx_rd_valid_o = setup_start;
  assign ctx_rd_tag_o   = probe_tag_i;

  // stage a: context, cursor and slot lookup
  tag_t a_tag_q;
  seg_len_t a_offset_q;

  assign lookup_tag_o = a_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      a_tag_q    <= '0;
      a_offset_q <= '0;
    end else begin
      a_valid_q <= setup_start;
      if (setup_start) begin
        a_tag_q    <= probe_tag_i;
        a_offset_q <= seg_len_t'(probe_offset_i);
      end
    end
  end

  // stage b: cursor and drop decision
  logic b_valid_q;
  tag_t b_tag_q;
  seg_len_t b_offset_q;
  hal_ctx_data_t b_ctx_q;
  logic b_drop_q;
  logic b_has_slot_q;
  logic [SEG_SLOT_W-1:0] b_slot_q;
  d2h_cursor_t b_cursor_q;
  logic a_list_form;
  logic a_drop;

  assign a_list_form = slot_form(ctx_i.form);
  assign a_drop = ctx_i.dir != DIR_D2H || ctx_i.form == FORM_NONE || a_offset_q >= ctx_i.length ||
      (a_list_form && !lookup_hit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_tag_q <= '0;
      b_offset_q <= '0;
      b_ctx_q <= '0;
      b_drop_q <= 1'b0;
      b_has_slot_q <= 1'b0;
      b_slot_q <= '0;
      b_cursor_q <= '0;
    end else begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        b_tag_q <= a_tag_q;
        b_offset_q <= a_offset_q;
        b_ctx_q <= ctx_i;
        b_drop_q <= a_drop;
        b_has_slot_q <= lookup_hit_i;
        b_slot_q <= lookup_slot_i;
        b_cursor_q <= (a_offset_q == '0) ? '0 : saved_cursor;
      end
    end
  end

  // stage c: read of the current segment
  logic c_valid_q;
  tag_t c_tag_q;
  seg_len_t c_offset_q;
  hal_ctx_data_t c_ctx_q;
  logic c_drop_q;
  logic c_has_slot_q;
  logic [SEG_SLOT_W-1:0] c_slot_q;
  d2h_cursor_t c_cursor_q;
  logic c_read_q;
  seg_t c_context_seg_q;
  logic c_read;

  assign c_read = b_valid_q && !b_drop_q && !segment_in_context(b_ctx_q.form, b_cursor_q.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_tag_q <= '0;
      c_offset_q <= '0;
      c_ctx_q <= '0;
      c_drop_q <= 1'b0;
      c_has_slot_q <= 1'b0;
      c_slot_q <= '0;
      c_cursor_q <= '0;
      c_read_q <= 1'b0;
      c_context_seg_q <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      c_read_q  <= c_read;
      if (b_valid_q) begin
        c_tag_q <= b_tag_q;
        c_offset_q <= b_offset_q;
        c_ctx_q <= b_ctx_q;
        c_drop_q <= b_drop_q;
        c_has_slot_q <= b_has_slot_q;
        c_slot_q <= b_slot_q;
        c_cursor_q <= b_cursor_q;
        c_context_seg_q <= context_segment(b_ctx_q, b_cursor_q.index);
      end
    end
  end

  // stage d: current segment, read of the next one
  logic d_valid_q;
  tag_t d_tag_q;
  seg_len_t d_offset_q;
  fn_t d_fn_q;
  hal_form_e d_form_q;
  seg_len_t d_length_q;
  logic d_drop_q;
  logic d_has_slot_q;
  logic [SEG_SLOT_W-1:0] d_slot_q;
  d2h_cursor_t d_cursor_q;
  d2h_seg_t d_current_q;
  logic d_next_context_q;
  seg_t d_context_seg_q;
  logic d_read_q;
  logic [SEG_NUM_W-1:0] c_next_index;
  seg_t c_current_seg;
  logic d_read;

  assign c_next_index = c_cursor_q.index + SEG_NUM_W'(1);
  assign c_current_seg = c_read_q ? seg_read_seg_i : c_context_seg_q;
  assign d_read = c_valid_q && !c_drop_q && slot_form(c_ctx_q.form);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_tag_q <= '0;
      d_offset_q <= '0;
      d_fn_q <= '0;
      d_form_q <= FORM_NONE;
      d_length_q <= '0;
      d_drop_q <= 1'b0;
      d_has_slot_q <= 1'b0;
      d_slot_q <= '0;
      d_cursor_q <= '0;
      d_current_q <= '0;
      d_next_context_q <= 1'b0;
      d_context_seg_q <= '0;
      d_read_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
      d_read_q  <= d_read;
      if (c_valid_q) begin
        d_tag_q <= c_tag_q;
        d_offset_q <= c_offset_q;
        d_fn_q <= c_ctx_q.fn;
        d_form_q <= c_ctx_q.form;
        d_length_q <= c_ctx_q.length;
        d_drop_q <= c_drop_q;
        d_has_slot_q <= c_has_slot_q;
        d_slot_q <= c_slot_q;
        d_cursor_q <= c_cursor_q;
        d_current_q <= offset_segment(c_current_seg, c_cursor_q.start, c_ctx_q.length);
        d_next_context_q <= segment_in_context(c_ctx_q.form, c_next_index);
        d_context_seg_q <= context_segment(c_ctx_q, c_next_index);
      end
    end
  end

  // stage e: next segment and first chunk end
  d2h_setup_t setup_in;
  seg_t d_next_seg;
  logic setup_push_ready;
  logic [$clog2(D2H_PACKETS+1)-1:0] setup_count;

  assign d_next_seg = d_read_q ? seg_read_seg_i : d_context_seg_q;

  // a stale cursor that does not hold the packet's first byte drops it
  always_comb begin
    setup_in = '{
        tag: d_tag_q,
        fn: d_fn_q,
        form: d_form_q,
        length: d_length_q,
        drop: d_drop_q || d_offset_q < d_cursor_q.start || d_offset_q >= d_current_q.limit,
        has_slot: d_has_slot_q,
        slot: d_slot_q,
        cursor: d_cursor_q,
        current: d_current_q,
        next: offset_segment(d_next_seg, d_current_q.limit, d_length_q),
        next_chunk_end: first_chunk_end(d_next_seg, d_current_q.limit, d_length_q),
        next_valid: d_read_q || d_next_context_q,
        chunk_end: chunk_limit(d_offset_q, d_current_q)
    };
  end

  hal_fifo #(
      .data_t(d2h_setup_t),
      .DEPTH (D2H_PACKETS)
  ) u_setups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (d_valid_q),
      .in_ready_o (setup_push_ready),
      .in_data_i  (setup_in),
      .out_valid_o(setup_valid_o),
      .out_ready_i(setup_ready_i),
      .out_data_o (setup_o),
      .count_o    (setup_count)
  );

  // segment port, setup reads first
  logic setup_read;
  logic [SEG_RAM_ADDR_W-1:0] c_row;
  logic [SEG_RAM_ADDR_W-1:0] d_row;

  assign setup_read = c_read || d_read;
  assign seg_read_valid_o = setup_read || ahead_valid_i;
  assign c_row = slot_row(b_slot_q, b_ctx_q.form, b_cursor_q.index);
  assign d_row = slot_row(c_slot_q, c_ctx_q.form, c_next_index);
  assign seg_read_row_o = c_read ? c_row : (d_read ? d_row : ahead_row_i);
  assign ahead_grant_o = ahead_valid_i && !setup_read && seg_read_ready_i;

  // checks
  `HAL_ASSERT(setup_reads_apart_a, !(c_read && d_read))
  `HAL_ASSERT(setup_read_granted_a, setup_read |-> seg_read_ready_i)
  `HAL_ASSERT(setup_data_a, (c_read_q || d_read_q) |-> seg_read_data_valid_i)
  `HAL_ASSERT(setup_room_a, d_valid_q |-> setup_push_ready)
  `HAL_ASSERT(setup_bound_a, 32'(setup_count) <= 32'($countones(flight_valid_q)))
  `HAL_ASSERT(end_in_flight_a, end_valid_i |-> end_match != '0)
  `HAL_ASSERT(segment_nonzero_a, c_valid_q && !c_drop_q |-> c_current_seg.length != '0)
  `HAL_ASSERT(probe_ready_known_a, probe_valid_i |-> !$isunknown(probe_ready_o))
  `HAL_ASSERT_KNOWN(seg_read_known_a, seg_read_valid_o)
  `HAL_COVER(hazard_wait_c, probe_valid_i && probe_hazard && !probe_follow_o)
  `HAL_COVER(follow_c, start && probe_follow_o)
  `HAL_COVER(flight_full_c, flight_valid_q == '1)

endmodule
