module be_merge_formal #(
    parameter int unsigned TAG_BITS = 3,
    parameter int unsigned OFFSET_BITS = 4,
    localparam int unsigned Tags = 1 << TAG_BITS
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   a_valid_i,
    output logic                   a_ready_o,
    input  logic [   TAG_BITS-1:0] a_tag_i,
    input  logic [OFFSET_BITS-1:0] a_offset_i,
    input  logic                   a_last_i,
    input  logic                   b_valid_i,
    output logic                   b_ready_o,
    input  logic [   TAG_BITS-1:0] b_tag_i,
    input  logic [OFFSET_BITS-1:0] b_offset_i,
    input  logic                   b_last_i,
    input  logic                   out_ready_i,
    // tags of source b, the others belong to source a
    input  logic [       Tags-1:0] b_tags_i,
    // a tag whose command ended, so its offsets start again
    input  logic                   restart_valid_i,
    input  logic [   TAG_BITS-1:0] restart_tag_i
);

  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;

  // the data of a beat is abstracted to its tag and offset
  typedef struct packed {
    tag_t    tag;
    offset_t offset;
  } beat_t;

  beat_t a_beat;
  beat_t b_beat;
  logic  out_valid;
  beat_t out_data;
  logic  out_first;
  logic  out_b;

  assign a_beat = '{tag: a_tag_i, offset: a_offset_i};
  assign b_beat = '{tag: b_tag_i, offset: b_offset_i};

  hal_be_merge #(
      .data_t(beat_t)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (a_valid_i),
      .a_ready_o  (a_ready_o),
      .a_data_i   (a_beat),
      .a_last_i   (a_last_i),
      .b_valid_i  (b_valid_i),
      .b_ready_o  (b_ready_o),
      .b_data_i   (b_beat),
      .b_last_i   (b_last_i),
      .out_ready_i(out_ready_i),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .out_first_o(out_first),
      .out_b_o    (out_b)
  );

  logic a_fire;
  logic b_fire;

  assign a_fire = a_valid_i && a_ready_o;
  assign b_fire = b_valid_i && b_ready_o;

  // sources: each holds a beat until it is taken, keeps its packets whole
  // and sends each of its tags in rising offset order
  logic checked_q;
  logic a_held_q;
  logic b_held_q;
  beat_t a_beat_q;
  beat_t b_beat_q;
  logic a_last_q;
  logic b_last_q;
  logic a_in_packet_q;
  logic b_in_packet_q;
  beat_t a_packet_q;
  beat_t b_packet_q;
  logic [Tags-1:0] sent_q;
  offset_t [Tags-1:0] sent_offset_q;
  logic [Tags-1:0] b_tags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      a_held_q <= 1'b0;
      b_held_q <= 1'b0;
      a_in_packet_q <= 1'b0;
      b_in_packet_q <= 1'b0;
      sent_q <= '0;
    end else begin
      checked_q <= 1'b1;
      a_held_q  <= a_valid_i && !a_ready_o;
      b_held_q  <= b_valid_i && !b_ready_o;
      if (a_fire) begin
        a_in_packet_q <= !a_last_i;
      end
      if (b_fire) begin
        b_in_packet_q <= !b_last_i;
      end
      if (restart_valid_i) begin
        sent_q[restart_tag_i] <= 1'b0;
      end
      if (a_fire && !a_in_packet_q) begin
        sent_q[a_tag_i] <= 1'b1;
      end
      if (b_fire && !b_in_packet_q) begin
        sent_q[b_tag_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_beat_q <= a_beat;
    b_beat_q <= b_beat;
    a_last_q <= a_last_i;
    b_last_q <= b_last_i;
    b_tags_q <= b_tags_i;
    if (a_fire && !a_in_packet_q) begin
      a_packet_q <= a_beat;
      sent_offset_q[a_tag_i] <= a_offset_i;
    end
    if (b_fire && !b_in_packet_q) begin
      b_packet_q <= b_beat;
      sent_offset_q[b_tag_i] <= b_offset_i;
    end
  end

  logic a_legal;
  logic b_legal;
  logic restart_legal;
  logic tags_legal;

  assign a_legal = (!a_held_q || (a_valid_i && a_beat_q == a_beat && a_last_q == a_last_i)) &&
      (!a_valid_i || (!b_tags_i[a_tag_i] && (a_in_packet_q ? a_packet_q == a_beat :
      (!sent_q[a_tag_i] || a_offset_i > sent_offset_q[a_tag_i]))));
  assign b_legal = (!b_held_q || (b_valid_i && b_beat_q == b_beat && b_last_q == b_last_i)) &&
      (!b_valid_i || (b_tags_i[b_tag_i] && (b_in_packet_q ? b_packet_q == b_beat :
      (!sent_q[b_tag_i] || b_offset_i > sent_offset_q[b_tag_i]))));
  assign restart_legal = !restart_valid_i || (!(a_in_packet_q && a_packet_q.tag == restart_tag_i) &&
      !(b_in_packet_q && b_packet_q.tag == restart_tag_i) &&
      !(a_held_q && a_beat_q.tag == restart_tag_i) && !(b_held_q && b_beat_q.tag == restart_tag_i));
  assign tags_legal = !checked_q || b_tags_i == b_tags_q;

  // checker of the merged stream, kept apart from the source state
  logic out_in_packet_q;
  beat_t out_packet_q;
  logic out_b_q;
  logic [Tags-1:0] seen_q;
  offset_t [Tags-1:0] seen_offset_q;
  logic a_waits_q;
  logic b_waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_in_packet_q <= 1'b0;
      out_b_q <= 1'b0;
      seen_q <= '0;
      a_waits_q <= 1'b0;
      b_waits_q <= 1'b0;
    end else begin
      if (restart_valid_i) begin
        seen_q[restart_tag_i] <= 1'b0;
      end
      if (out_valid) begin
        out_in_packet_q <= !(out_b ? b_last_i : a_last_i);
        out_b_q <= out_b;
        if (!out_in_packet_q) begin
          seen_q[out_data.tag] <= 1'b1;
          // a source passed over at a packet start
          a_waits_q <= out_b && a_valid_i;
          b_waits_q <= !out_b && b_valid_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid && !out_in_packet_q) begin
      out_packet_q <= out_data;
      seen_offset_q[out_data.tag] <= out_data.offset;
    end
  end

  // properties
  logic one_source;
  logic data_matches;
  logic first_matches;
  logic packet_whole;
  logic offset_order;
  logic turn_kept;
  logic no_bubble;

  assign one_source = !(a_fire && b_fire) && out_valid == (a_fire || b_fire) && out_b == b_fire &&
      (!out_valid || out_ready_i);
  assign data_matches = !out_valid || out_data == (b_fire ? b_beat : a_beat);
  assign first_matches = !out_valid || out_first == !out_in_packet_q;
  assign packet_whole = !(out_valid && out_in_packet_q) ||
      (out_data == out_packet_q && out_b == out_b_q);
  assign offset_order = !(out_valid && !out_in_packet_q && seen_q[out_data.tag]) ||
      out_data.offset > seen_offset_q[out_data.tag];
  assign turn_kept = !(out_valid && !out_in_packet_q) || ((!a_waits_q || !out_b) &&
      (!b_waits_q || out_b));
  assign no_bubble = !(out_ready_i && (out_in_packet_q ? (out_b_q ? b_valid_i : a_valid_i) :
      (a_valid_i || b_valid_i))) || out_valid;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (a_legal);
      assume (b_legal);
      assume (restart_legal);
      assume (tags_legal);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (one_source);
      assert (data_matches);
      assert (first_matches);
      assert (packet_whole);
      assert (offset_order);
      assert (turn_kept);
      assert (no_bubble);
    end
  end
`else
  a_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) a_legal);
  b_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) b_legal);
  restart_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) restart_legal);
  tags_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) tags_legal);

  one_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(a_fire && b_fire) && out_valid == (a_fire || b_fire) && out_b == b_fire);
  ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_ready_i);
  data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> out_data == (b_fire ? b_beat : a_beat));
  first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_first == !out_in_packet_q);
  packet_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && out_in_packet_q |-> out_data == out_packet_q && out_b == out_b_q);
  offset_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_in_packet_q && seen_q[out_data.tag] |->
      out_data.offset > seen_offset_q[out_data.tag]);
  turn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_in_packet_q |-> (!a_waits_q || !out_b) && (!b_waits_q || out_b));
  no_bubble_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_ready_i && (out_in_packet_q ? (out_b_q ? b_valid_i : a_valid_i) :
      (a_valid_i || b_valid_i)) |-> out_valid);
`endif

endmodule
