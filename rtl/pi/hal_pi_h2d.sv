module hal_pi_h2d
  import hal_pkg::*;
  import hal_pi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // beats from the mover
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  hal_be_beat_t in_i,
    input  logic         done_valid_i,
    input  tag_t         done_tag_i,

    // beats to the back-end port
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output hal_be_beat_t      out_o,
    output logic              done_valid_o,
    output tag_t              done_tag_o,
    output logic [NUM_FN-1:0] fn_busy_o,

    // command fields
    output logic        table_read_o,
    output tag_t        table_tag_o,
    input  pi_h2d_row_t table_row_i,

    // first failing check of a command
    output logic        err_valid_o,
    output hal_pi_err_t err_o,

    input logic [NUM_FN-1:0] fn_clear_i
);

  `include "hal_assert.svh"

  localparam int unsigned Beats512 = 1 << (LBADS_512 - 6);
  localparam int unsigned Beats4k = 1 << (LBADS_4K - 6);

  localparam int unsigned DoneDepth = 2 * NUM_FN;
  // beats inside the engine stay well below half of this range
  localparam int unsigned CountWidth = 5;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [META_GROUP_BYTES*8-1:0] group_t;

  typedef struct packed {
    tag_t tag;
    count_t count;
  } done_entry_t;

  logic advance;
  logic accept;

  // stage 0: position of the beat in its packet

  pi_beat_t position_q;
  pi_beat_t beat_index;

  assign advance = !out_valid_o || out_ready_i;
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

  guard_t net_guard_in;
  guard_t net_guard_out;

  // lanes gated by the valid alone, as in the device-to-host engine
  hal_pi_guard u_guard (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance),
      .data_i   (in_i.data),
      .keep_i   ((in_valid_i && !in_i.meta_chunk) ? in_i.keep : '0),
      .guard_i  (net_guard_in),
      .guard_o  (net_guard_out)
  );

  // stage 1: command fields and block position

  logic s1_valid_q;
  hal_be_beat_t s1_beat_q;
  pi_beat_t s1_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_beat_q  <= in_i;
      s1_index_q <= beat_index;
    end
  end

  pi_beat_t s1_within;
  pi_beat_t s1_block_mask;
  pi_block_t s1_block;
  logic s1_block_first;
  logic s1_block_last;

  always_comb begin
    s1_block_mask = table_row_i.block_4k ? pi_beat_t'(Beats4k - 1) :
        pi_beat_t'(Beats512 - 1);
    s1_within = s1_index_q & s1_block_mask;
    s1_block = table_row_i.block_4k ? pi_block_t'(s1_index_q >> (LBADS_4K - 6)) :
        pi_block_t'(s1_index_q >> (LBADS_512 - 6));
    s1_block_first = s1_within == '0 && s1_beat_q.keep[0];
    s1_block_last = s1_within == s1_block_mask && s1_beat_q.keep[HOST_STRB_W-1];
  end

  // stage 2: running guard and metadata groups of each function

  logic s2_valid_q;
  hal_be_beat_t s2_beat_q;
  pi_h2d_row_t s2_row_q;
  pi_block_t s2_block_q;
  logic s2_block_first_q;
  logic s2_block_last_q;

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
      s2_block_first_q <= s1_block_first;
      s2_block_last_q <= s1_block_last;
    end
  end

  logic [NUM_FN-1:0] context_valid_q;
  tag_t [NUM_FN-1:0] context_tag_q;
  guard_t [NUM_FN-1:0] guard_q;
  group_t [NUM_FN-1:0][1:0] group_q;

  fn_t s2_fn;
  logic s2_fresh;
  logic s2_update;
  logic s2_group;
  logic [PI_W-1:0] s2_host_meta;
  logic [31:0] s2_ref_tag;
  logic done_pop;
  done_entry_t done_head;

  always_comb begin
    s2_fn = s2_row_q.fn;
    s2_fresh = !context_valid_q[s2_fn] || context_tag_q[s2_fn] != s2_beat_q.tag;
    s2_update = advance && s2_valid_q;
    net_guard_in = (s2_fresh || s2_block_first_q) ? '0 : guard_q[s2_fn];
    // a metadata beat carries group offset / 64, a data beat group block / 8
    s2_group = s2_beat_q.meta_chunk ? s2_beat_q.offset[6] : s2_block_q[3];
    s2_host_meta = group_q[s2_fn][s2_group][PI_W*s2_block_q[2:0]+:PI_W];
    s2_ref_tag = s2_row_q.ilbrt + ((s2_row_q.pi_type == PI_TYPE3) ? 32'd0 : 32'(s2_block_q));
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_context
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        context_valid_q[f] <= 1'b0;
        context_tag_q[f]   <= '0;
      end else begin
        // a write ends when its done leaves, so a reused tag starts afresh
        if (done_pop && context_tag_q[f] == done_head.tag) begin
          context_valid_q[f] <= 1'b0;
        end
        if (s2_update && s2_fn == fn_t'(f)) begin
          context_valid_q[f] <= 1'b1;
          context_tag_q[f]   <= s2_beat_q.tag;
        end
        if (fn_clear_i[f]) begin
          context_valid_q[f] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (s2_update && s2_fn == fn_t'(f)) begin
        if (s2_beat_q.meta_chunk) begin
          for (int unsigned lane = 0; lane < META_GROUP_BYTES; lane++) begin
            if (s2_beat_q.keep[lane]) begin
              group_q[f][s2_group][8*lane+:8] <= s2_beat_q.data[8*lane+:8];
            end
          end
        end else begin
          guard_q[f] <= net_guard_out;
        end
      end
    end
  end

  // stage 3: checks, generation and poison

  logic s3_valid_q;
  hal_be_beat_t s3_beat_q;
  fn_t s3_fn_q;
  logic s3_meta_q;
  logic s3_meta_host_q;
  logic s3_pract_q;
  pi_rule_t s3_rule_q;
  logic s3_block_last_q;
  logic s3_fresh_q;
  guard_t s3_guard_q;
  logic [PI_W-1:0] s3_host_meta_q;
  logic [31:0] s3_ref_tag_q;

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
      s3_fn_q <= s2_fn;
      s3_meta_q <= s2_row_q.meta;
      s3_meta_host_q <= s2_row_q.meta_host;
      s3_pract_q <= s2_row_q.prinfo.pract;
      s3_rule_q <= '{
          pi_type: s2_row_q.pi_type,
          check_guard: s2_row_q.prinfo.check_guard,
          check_app: s2_row_q.prinfo.check_app,
          check_ref: s2_row_q.prinfo.check_ref,
          lbat: s2_row_q.lbat,
          lbatm: s2_row_q.lbatm
      };
      s3_block_last_q <= s2_block_last_q;
      s3_fresh_q <= s2_fresh;
      s3_guard_q <= net_guard_out;
      s3_host_meta_q <= s2_host_meta;
      s3_ref_tag_q <= s2_ref_tag;
    end
  end

  logic [NUM_FN-1:0] poisoned_q;
  logic [NUM_FN-1:0] failed_q;
  logic [NUM_FN-1:0] tainted_q;

  fn_t s3_fn;
  logic s3_update;
  logic s3_poisoned;
  logic s3_failed;
  logic s3_tainted;
  logic s3_data_block;
  logic s3_check;
  logic s3_generate;
  logic [7:0] s3_status;
  logic s3_fail;
  hal_be_beat_t s3_out;

  always_comb begin
    s3_fn = s3_fn_q;
    s3_update = advance && s3_valid_q;
    s3_poisoned = !s3_fresh_q && poisoned_q[s3_fn];
    s3_failed = !s3_fresh_q && failed_q[s3_fn];
    s3_tainted = !s3_fresh_q && tainted_q[s3_fn];
    s3_data_block = !s3_beat_q.meta_chunk && s3_block_last_q;
    // data after a host read error is not checked, its command ends with
    // data transfer error anyway
    s3_check = s3_data_block && s3_meta_host_q && s3_rule_q.pi_type != PI_NONE && !s3_pract_q &&
        !s3_failed && !s3_tainted && !s3_beat_q.poison;
    s3_generate = s3_rule_q.pi_type != PI_NONE && s3_pract_q;
    s3_status = pi_check(s3_rule_q, s3_host_meta_q, s3_guard_q, s3_ref_tag_q);
    s3_fail = s3_check && s3_status != 8'h00;

    s3_out = s3_beat_q;
    s3_out.poison = s3_beat_q.poison || s3_poisoned || s3_fail;
    s3_out.meta_valid = s3_meta_q && s3_data_block;
    s3_out.meta = '0;
    if (s3_meta_q && s3_data_block) begin
      s3_out.meta = s3_generate ? pi_generate(s3_guard_q, s3_rule_q.lbat, s3_ref_tag_q) :
          s3_host_meta_q;
    end
    s3_out.meta_chunk = 1'b0;
    s3_out.no_write = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= '0;
      failed_q   <= '0;
      tainted_q  <= '0;
    end else if (s3_update) begin
      poisoned_q[s3_fn] <= s3_poisoned || s3_fail || (s3_beat_q.meta_chunk && s3_beat_q.poison);
      failed_q[s3_fn]   <= s3_failed || s3_fail;
      tainted_q[s3_fn]  <= s3_tainted || s3_beat_q.poison;
    end
  end

  // output

  logic out_valid_q;
  hal_be_beat_t out_q;
  fn_t out_fn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= s3_valid_q && !s3_beat_q.meta_chunk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_update) begin
      out_q <= s3_out;
      out_fn_q <= s3_fn;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  logic err_valid_q;
  hal_pi_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= s3_update && s3_fail;
      if (s3_update && s3_fail) begin
        err_q <= '{tag: s3_beat_q.tag, sc: s3_status};
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // busy: every beat inside the engine, metadata beats until consumed

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_busy_o[f] = (s1_valid_q && table_row_i.fn == fn_t'(f)) ||
          (s2_valid_q && s2_fn == fn_t'(f)) || (s3_valid_q && s3_fn == fn_t'(f)) ||
          (out_valid_q && out_fn_q == fn_t'(f));
    end
  end

  // done: leaves once every beat that entered before it has left

  count_t entered_q;
  count_t retired_q;
  logic retire_out;
  logic retire_meta;
  logic done_ready;
  logic done_head_valid;
  logic [$clog2(DoneDepth+1)-1:0] done_count;
  count_t done_wait;

  assign retire_out  = out_valid_q && out_ready_i;
  assign retire_meta = s3_update && s3_beat_q.meta_chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
      retired_q <= '0;
    end else begin
      entered_q <= entered_q + count_t'(accept);
      retired_q <= retired_q + count_t'(retire_out) + count_t'(retire_meta);
    end
  end

  hal_fifo #(
      .data_t(done_entry_t),
      .DEPTH (DoneDepth)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_valid_i),
      .in_ready_o (done_ready),
      .in_data_i  ('{tag: done_tag_i, count: entered_q + count_t'(accept)}),
      .out_valid_o(done_head_valid),
      .out_ready_i(done_pop),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  assign done_wait = done_head.count - retired_q;
  assign done_pop  = done_head_valid && (done_wait == '0 || done_wait[CountWidth-1]);

  logic done_valid_q;
  tag_t done_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_tag_q   <= '0;
    end else begin
      done_valid_q <= done_pop;
      if (done_pop) begin
        done_tag_q <= done_head.tag;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_tag_o   = done_tag_q;

  // checks
  `HAL_ASSERT(block_range_a,
              s2_valid_q && s2_row_q.block_4k |-> s2_block_q < pi_block_t'(1 << (XFER_OFF_W - LBADS_4K)))
  `HAL_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `HAL_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `HAL_ASSERT_KNOWN(done_valid_known_a, done_valid_i)
  `HAL_ASSERT(in_keep_run_a,
              accept |-> ((in_i.keep + (in_i.keep & (~in_i.keep + 1'b1))) & in_i.keep) == '0)
  `HAL_ASSERT(in_keep_any_a, accept |-> in_i.keep != '0)
  `HAL_ASSERT(meta_beat_last_a, accept && in_i.meta_chunk |-> in_i.last)
  `HAL_ASSERT(meta_beat_clean_a, accept |-> !in_i.no_write && !in_i.meta_valid)
  `HAL_ASSERT(done_room_a, done_valid_i |-> done_ready)
  `HAL_ASSERT(done_count_a, 32'(done_count) <= DoneDepth)
  `HAL_ASSERT(done_wait_a, done_head_valid |-> done_wait[CountWidth-1] || done_wait <= count_t'(5))
  `HAL_ASSERT(out_clean_a, out_valid_o |-> !out_o.meta_chunk && !out_o.no_write)
  `HAL_ASSERT(out_meta_a, out_valid_o && !out_o.meta_valid |-> out_o.meta == '0)
  `HAL_ASSERT(stage1_fn_known_a, s1_valid_q |-> !$isunknown(table_row_i.fn))
  `HAL_ASSERT(err_known_a, !$isunknown(err_valid_o))

endmodule
