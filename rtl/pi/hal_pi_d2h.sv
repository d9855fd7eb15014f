module hal_pi_d2h
  import hal_pkg::*;
  import hal_pi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // beats from the back-end port
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  hal_be_beat_t in_i,

    // beats to the chunker
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output hal_be_beat_t out_o,

    // gathered metadata writes
    output logic            meta_wr_valid_o,
    input  logic            meta_wr_ready_i,
    output hal_pi_meta_wr_t meta_wr_o,

    output logic rd_err_valid_o,
    output tag_t rd_err_tag_o,

    // first failing check of a command
    output logic        err_valid_o,
    output hal_pi_err_t err_o,

    // command fields; their write also clears the tag's errored bit
    output logic        table_read_o,
    output tag_t        table_tag_o,
    input  pi_d2h_row_t table_row_i,
    input  logic        clear_valid_i,
    input  tag_t        clear_tag_i
);

  `include "hal_assert.svh"

  localparam int unsigned Beats512 = 1 << (LBADS_512 - 6);
  localparam int unsigned Beats4k = 1 << (LBADS_4K - 6);

  localparam int unsigned GatherBytes = 2 * HOST_STRB_W;
  localparam int unsigned PositionWidth = $clog2(GatherBytes);

  typedef logic [GatherBytes-1:0][7:0] gather_t;
  typedef logic [META_LEN_W-1:0] meta_length_t;

  logic advance;
  logic accept;
  logic meta_stall;

  // stage 0: position of the beat in its packet

  pi_beat_t position_q;
  pi_beat_t beat_index;

  assign accept = in_valid_i && advance;
  assign in_ready_o = advance;
  assign beat_index = pi_beat_t'(in_i.offset >> 6) + position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (accept) begin
      position_q <= in_i.last ? '0 : position_q + pi_beat_t'(1);
    end
  end

  assign table_read_o = accept;
  assign table_tag_o  = in_i.tag;

  // running guard of every tag between its packets
  logic saved_write;
  tag_t saved_tag;
  guard_t saved_read;
  guard_t net_guard_in;
  guard_t net_guard_out;

  hal_ram_1r1w #(
      .WIDTH(GUARD_W),
      .DEPTH(NUM_TAGS)
  ) u_saved (
      .clk_i          (clk_i),
      .read_enable_i  (accept),
      .read_address_i (in_i.tag),
      .read_data_o    (saved_read),
      .write_enable_i (saved_write),
      .write_address_i(saved_tag),
      .write_data_i   (net_guard_out)
  );

  // lanes gated by the valid alone, which keeps the downstream ready out of the
  // lane count. the guard loads only on advance, where accept equals the valid
  hal_pi_guard u_guard (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance),
      .data_i   (in_i.data),
      .keep_i   (in_valid_i ? in_i.keep : '0),
      .guard_i  (net_guard_in),
      .guard_o  (net_guard_out)
  );

  // stage 1: command fields and block position

  logic s1_valid_q;
  hal_be_beat_t s1_beat_q;
  pi_beat_t s1_index_q;
  logic s1_packet_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_beat_q <= in_i;
      s1_index_q <= beat_index;
      s1_packet_first_q <= position_q == '0;
    end
  end

  pi_beat_t s1_within;
  pi_beat_t s1_block_mask;
  pi_block_t s1_block;

  always_comb begin
    s1_block_mask = table_row_i.block_4k ? pi_beat_t'(Beats4k - 1) :
        pi_beat_t'(Beats512 - 1);
    s1_within = s1_index_q & s1_block_mask;
    s1_block = table_row_i.block_4k ? pi_block_t'(s1_index_q >> (LBADS_4K - 6)) :
        pi_block_t'(s1_index_q >> (LBADS_512 - 6));
  end

  // stage 2: running guard, restored at a packet's start

  logic s2_valid_q;
  hal_be_beat_t s2_beat_q;
  pi_d2h_row_t s2_row_q;
  pi_block_t s2_block_q;
  logic s2_block_first_q;
  logic s2_block_last_q;
  logic s2_packet_first_q;
  guard_t s2_saved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      s2_beat_q <= s1_beat_q;
      s2_row_q <= table_row_i;
      s2_block_q <= s1_block;
      s2_block_first_q <= s1_within == '0;
      s2_block_last_q <= s1_within == s1_block_mask;
      s2_packet_first_q <= s1_packet_first_q;
      s2_saved_q <= saved_read;
    end
  end

  // the last two packet ends, which the saved read of stage 2 can miss
  logic [1:0] bypass_valid_q;
  tag_t [1:0] bypass_tag_q;
  guard_t [1:0] bypass_guard_q;
  guard_t running_q;
  guard_t s2_saved;
  logic s2_update;
  logic [31:0] s2_ref_tag;
  haddr_t s2_meta_addr;

  always_comb begin
    s2_update = advance && s2_valid_q;
    s2_saved = s2_saved_q;
    if (bypass_valid_q[1] && bypass_tag_q[1] == s2_beat_q.tag) begin
      s2_saved = bypass_guard_q[1];
    end
    if (bypass_valid_q[0] && bypass_tag_q[0] == s2_beat_q.tag) begin
      s2_saved = bypass_guard_q[0];
    end
    // a packet that starts a block needs no saved guard
    if (s2_block_first_q) begin
      net_guard_in = '0;
    end else if (s2_packet_first_q) begin
      net_guard_in = s2_saved;
    end else begin
      net_guard_in = running_q;
    end
    saved_write = s2_update && s2_beat_q.last;
    saved_tag = s2_beat_q.tag;
    s2_ref_tag = s2_row_q.ilbrt + ((s2_row_q.pi_type == PI_TYPE3) ? 32'd0 : 32'(s2_block_q));
    s2_meta_addr = s2_row_q.meta_addr + haddr_t'({s2_block_q, 3'b000});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_valid_q <= '0;
      bypass_tag_q   <= '0;
      bypass_guard_q <= '0;
    end else if (saved_write) begin
      bypass_valid_q <= {bypass_valid_q[0], 1'b1};
      bypass_tag_q   <= {bypass_tag_q[0], s2_beat_q.tag};
      bypass_guard_q <= {bypass_guard_q[0], net_guard_out};
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_update) begin
      running_q <= net_guard_out;
    end
  end

  // stage 3: checks, gather and errored tags

  logic s3_valid_q;
  hal_be_beat_t s3_beat_q;
  logic s3_meta_q;
  logic s3_meta_host_q;
  pi_rule_t s3_rule_q;
  logic s3_block_last_q;
  guard_t s3_guard_q;
  logic [31:0] s3_ref_tag_q;
  haddr_t s3_meta_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_update) begin
      s3_beat_q <= s2_beat_q;
      s3_meta_q <= s2_row_q.meta;
      s3_meta_host_q <= s2_row_q.meta_host;
      s3_rule_q <= '{
          pi_type: s2_row_q.pi_type,
          check_guard: s2_row_q.prinfo.check_guard,
          check_app: s2_row_q.prinfo.check_app,
          check_ref: s2_row_q.prinfo.check_ref,
          lbat: s2_row_q.lbat,
          lbatm: s2_row_q.lbatm
      };
      s3_block_last_q <= s2_block_last_q;
      s3_guard_q <= net_guard_out;
      s3_ref_tag_q <= s2_ref_tag;
      s3_meta_addr_q <= s2_meta_addr;
    end
  end

  logic [NUM_TAGS-1:0] errored_q;

  logic s3_update;
  logic s3_errored;
  logic s3_check;
  logic [7:0] s3_status;
  logic s3_fail;
  logic s3_may_close;
  hal_be_beat_t s3_out;

  always_comb begin
    s3_update = advance && s3_valid_q;
    s3_errored = errored_q[s3_beat_q.tag];
    s3_check = s3_block_last_q && s3_rule_q.pi_type != PI_NONE && !s3_errored;
    s3_status = pi_check(s3_rule_q, s3_beat_q.meta, s3_guard_q, s3_ref_tag_q);
    s3_fail = s3_check && s3_status != 8'h00;
    s3_may_close = s3_valid_q && s3_meta_host_q && (s3_block_last_q || s3_beat_q.last);

    s3_out = s3_beat_q;
    s3_out.no_write = s3_beat_q.no_write || s3_errored || s3_fail;
    s3_out.meta_valid = 1'b0;
    s3_out.meta = '0;
    s3_out.meta_chunk = 1'b0;
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= '0;
    end else begin
      if (clear_valid_i) begin
        errored_q[clear_tag_i] <= 1'b0;
      end
      if (s3_update && s3_fail) begin
        errored_q[s3_beat_q.tag] <= 1'b1;
      end
    end
  end

  // metadata gather, host aligned: byte i of the write sits at byte
  // (addr % 64) + i of the two host beats
  logic gather_valid_q;
  haddr_t gather_addr_q;
  meta_length_t gather_length_q;
  gather_t gather_data_q;

  logic append;
  logic straddle;
  logic close;
  logic rest_close;
  haddr_t start_addr;
  haddr_t rest_addr;
  logic [3:0] head;
  logic [3:0] tail;
  meta_length_t length_before;
  meta_length_t length_after;
  logic [PositionWidth-1:0] position;
  logic [PositionWidth-1:0] rest_position;
  logic [8:0] end_offset;
  gather_t merged;
  gather_t rest;

  function automatic gather_t place(gather_t base, logic [PositionWidth-1:0] at,
                                    logic [PI_W-1:0] meta);
    gather_t result;
    result = base;
    for (int unsigned lane = 0; lane < GatherBytes; lane++) begin
      logic [PositionWidth-1:0] distance;
      distance = PositionWidth'(lane) - at;
      if (distance < PositionWidth'(PI_BYTES)) begin
        result[lane] = meta[8*distance[2:0]+:8];
      end
    end
    return result;
  endfunction

  always_comb begin
    append = s3_block_last_q && s3_meta_host_q && !s3_errored && !s3_fail;
    // a block whose 8 bytes cross a 512-byte boundary is split there, and its
    // rest starts the next write at the boundary
    straddle = append && s3_meta_addr_q[8:0] > 9'(512 - PI_BYTES);
    head = straddle ? 4'(7'd64 - 7'(s3_meta_addr_q[5:0])) : 4'(PI_BYTES);
    tail = 4'(PI_BYTES) - head;
    start_addr = gather_valid_q ? gather_addr_q : s3_meta_addr_q;
    length_before = gather_valid_q ? gather_length_q : '0;
    length_after = length_before + (append ? meta_length_t'(head) : '0);
    position = PositionWidth'(start_addr[5:0]) + PositionWidth'(length_before);
    end_offset = start_addr[8:0] + 9'(length_after);
    close = (gather_valid_q || append) &&
        (s3_beat_q.last || s3_fail ||
         (append && (end_offset == '0 || length_after > meta_length_t'(META_GROUP_BYTES - PI_BYTES))));
    rest_close = straddle && s3_beat_q.last;
    rest_addr = {s3_meta_addr_q[HOST_ADDR_W-1:9] + 1'b1, 9'h000};
    rest_position = {1'b1, s3_meta_addr_q[5:0]};
    merged = place(gather_valid_q ? gather_data_q : '0, position, s3_beat_q.meta);
    rest = place('0, rest_position, s3_beat_q.meta);
  end

  // two writes can close at once, so a second register queues behind the output
  logic meta_wr_valid_q;
  hal_pi_meta_wr_t meta_wr_q;
  logic meta_next_valid_q;
  hal_pi_meta_wr_t meta_next_q;
  logic meta_room;
  hal_pi_meta_wr_t head_write;
  hal_pi_meta_wr_t rest_write;

  assign meta_room = !meta_next_valid_q && (!meta_wr_valid_q || meta_wr_ready_i);
  assign meta_stall = s3_may_close && !meta_room;
  assign head_write = '{
          tag: s3_beat_q.tag,
          addr: start_addr,
          length: META_LEN_W'(length_after),
          data: merged
      };
  assign rest_write = '{
          tag: s3_beat_q.tag,
          addr: rest_addr,
          length: META_LEN_W'(tail),
          data: rest
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
      gather_addr_q <= '0;
      gather_length_q <= '0;
      meta_wr_valid_q <= 1'b0;
      meta_next_valid_q <= 1'b0;
    end else begin
      if (meta_wr_ready_i) begin
        meta_wr_valid_q   <= meta_next_valid_q;
        meta_next_valid_q <= 1'b0;
      end
      if (s3_update && close) begin
        meta_wr_valid_q <= 1'b1;
        meta_next_valid_q <= rest_close;
        gather_valid_q <= straddle && !rest_close;
        gather_addr_q <= rest_addr;
        gather_length_q <= meta_length_t'(tail);
      end else if (s3_update && append) begin
        gather_valid_q  <= 1'b1;
        gather_addr_q   <= start_addr;
        gather_length_q <= length_after;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_update && close) begin
      gather_data_q <= rest;
      meta_wr_q <= head_write;
      meta_next_q <= rest_write;
    end else if (s3_update && append) begin
      gather_data_q <= merged;
    end
    if (meta_wr_ready_i && meta_next_valid_q) begin
      meta_wr_q <= meta_next_q;
    end
  end

  assign meta_wr_valid_o = meta_wr_valid_q;
  assign meta_wr_o = meta_wr_q;

  // output

  logic out_valid_q;
  hal_be_beat_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_update) begin
      out_q <= s3_out;
    end
  end

  // the packet's last beat waits for its second metadata write to be presented
  assign out_valid_o = out_valid_q && !meta_next_valid_q;

  // hold the stream while stage 3 may close a write that has no room
  assign advance = (!out_valid_q || (out_valid_o && out_ready_i)) && !meta_stall;
  assign out_o = out_q;

  logic fail_valid_q;
  hal_pi_err_t fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
      fail_q <= '0;
    end else begin
      fail_valid_q <= s3_update && s3_fail;
      if (s3_update && s3_fail) begin
        fail_q <= '{tag: s3_beat_q.tag, sc: s3_status};
      end
    end
  end

  assign rd_err_valid_o = fail_valid_q;
  assign rd_err_tag_o = fail_q.tag;
  assign err_valid_o = fail_valid_q;
  assign err_o = fail_q;

  // checks
  `HAL_ASSERT(block_range_a,
              s2_valid_q && s2_row_q.block_4k |-> s2_block_q < pi_block_t'(1 << (XFER_OFF_W - LBADS_4K)))
  `HAL_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `HAL_ASSERT(meta_wr_hold_a,
              meta_wr_valid_o && !meta_wr_ready_i |=> meta_wr_valid_o && $stable(meta_wr_o))
  `HAL_ASSERT(meta_wr_room_a, s3_update && close |-> meta_room)
  `HAL_ASSERT(meta_wr_length_a,
              meta_wr_valid_o |-> meta_wr_o.length != '0 &&
              meta_wr_o.length <= META_LEN_W'(META_GROUP_BYTES))
  `HAL_ASSERT(meta_wr_boundary_a,
              meta_wr_valid_o |->
              10'(meta_wr_o.addr[8:0]) + 10'(meta_wr_o.length) <= 10'd512)
  `HAL_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `HAL_ASSERT(in_full_a, s2_valid_q && s2_row_q.meta |-> s2_beat_q.keep == '1)
  `HAL_ASSERT(in_packet_start_a, accept && position_q == '0 |-> in_i.offset[8:0] == '0)
  `HAL_ASSERT(in_clean_a, accept |-> !in_i.meta_chunk && !in_i.no_write)
  `HAL_ASSERT(in_meta_place_a,
              s3_valid_q && s3_beat_q.meta_valid |-> s3_meta_q && s3_block_last_q)
  `HAL_ASSERT(in_meta_present_a,
              s3_valid_q && s3_meta_q && s3_block_last_q |-> s3_beat_q.meta_valid)
  `HAL_ASSERT(gather_tag_a, s3_valid_q && gather_valid_q |-> !$isunknown(s3_beat_q.tag))
  `HAL_ASSERT(out_clean_a, out_valid_o |-> !out_o.meta_valid && out_o.meta == '0)

endmodule
