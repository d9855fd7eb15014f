module hal_be_port
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // dispatch from decode and from the walker
    input  logic         dec_disp_valid_i,
    output logic         dec_disp_ready_o,
    input  hal_tag_msg_t dec_disp_i,
    input  logic         walk_disp_valid_i,
    output logic         walk_disp_ready_o,
    input  hal_disp_t    walk_disp_i,

    // context read
    output logic        ctx_rd_valid_o,
    output tag_t        ctx_rd_tag_o,
    input  hal_ctx_be_t ctx_i,

    // back-end command and completion
    output logic        be_cmd_valid_o,
    input  logic        be_cmd_ready_i,
    output hal_be_cmd_t be_cmd_o,
    input  logic        be_cpl_valid_i,
    output logic        be_cpl_ready_o,
    input  hal_be_cpl_t be_cpl_i,

    // back-end write-data stream
    output logic                              be_wr_tvalid_o,
    input  logic                              be_wr_tready_i,
    output logic            [HOST_DATA_W-1:0] be_wr_tdata_o,
    output logic            [HOST_STRB_W-1:0] be_wr_tkeep_o,
    output logic            [      TAG_W-1:0] be_wr_tid_o,
    output hal_be_wr_user_t                   be_wr_tuser_o,
    output logic                              be_wr_tlast_o,

    // back-end read-data stream
    input  logic                              be_rd_tvalid_i,
    output logic                              be_rd_tready_o,
    input  logic            [HOST_DATA_W-1:0] be_rd_tdata_i,
    input  logic            [HOST_STRB_W-1:0] be_rd_tkeep_i,
    input  logic            [      TAG_W-1:0] be_rd_tid_i,
    input  hal_be_rd_user_t                   be_rd_tuser_i,
    input  logic                              be_rd_tlast_i,

    // placement unit: status jobs, their packets and completions
    output logic         fdp_job_valid_o,
    input  logic         fdp_job_ready_i,
    output hal_fdp_job_t fdp_job_o,
    input  logic         fdp_rd_valid_i,
    output logic         fdp_rd_ready_o,
    input  hal_be_beat_t fdp_rd_i,
    input  logic         fdp_cpl_valid_i,
    output logic         fdp_cpl_ready_o,
    input  hal_be_cpl_t  fdp_cpl_i,

    // join events
    output logic        cpl_valid_o,
    output hal_be_cpl_t cpl_o,
    output logic        data_inc_valid_o,
    output tag_t        data_inc_tag_o,
    output logic        data_err_valid_o,
    output tag_t        data_err_tag_o,

    // host-to-device mover
    output logic           h2d_start_valid_o,
    output hal_h2d_start_t h2d_start_o,
    output logic         h2d_abort_valid_o,
    output tag_t         h2d_abort_tag_o,
    input  logic         h2d_done_valid_i,
    input  tag_t         h2d_done_tag_i,
    input  logic         wr_beat_valid_i,
    output logic         wr_beat_ready_o,
    input  hal_be_beat_t wr_beat_i,

    // device-to-host chunker
    output logic         rd_beat_valid_o,
    input  logic         rd_beat_ready_i,
    output hal_be_beat_t rd_beat_o,

    // protection checks: command fields and failed reads
    output logic        pi_cmd_valid_o,
    output hal_pi_cmd_t pi_cmd_o,
    input  logic        rd_err_valid_i,
    input  tag_t        rd_err_tag_i,

    // function state
    input  logic                                 abort_valid_i,
    output logic                                 abort_ready_o,
    input  fn_t                                  abort_fn_i,
    input  logic [NUM_FN-1:0]                    fn_h2d_busy_i,
    input  logic [NUM_FN-1:0]                    fn_quiesce_i,
    input  logic [NUM_FN-1:0]                    pcie_bme_i,
    input  logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit_i
);

  `include "hal_assert.svh"

  localparam int unsigned UnitWidth = XFER_LEN_W - $clog2(CHUNK_BYTES) + 1;
  localparam int unsigned ReadDepth = 4;
  localparam int unsigned ReadCountWidth = $clog2(ReadDepth + 1);
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);

  typedef logic [UnitWidth-1:0] units_t;
  typedef logic [ReadCountWidth-1:0] read_count_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;

  typedef struct packed {
    fn_t    fn;
    logic   h2d;
    units_t read_units;
  } record_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // dispatch
  logic record_valid;
  tag_t record_tag;
  fn_t record_fn;
  logic record_h2d;
  logic record_job;
  units_t record_units;
  logic drop_pick;
  logic drop_valid;
  tag_t drop_tag;
  logic release_valid;
  fn_t release_fn;
  units_t release_units;
  logic [1:0] stream_count;
  logic stream_pop;
  logic row_valid;
  logic row_ready;
  hal_fdp_xlate_row_t row;

  hal_be_dispatch u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dec_disp_valid_i (dec_disp_valid_i),
      .dec_disp_ready_o (dec_disp_ready_o),
      .dec_disp_i       (dec_disp_i),
      .walk_disp_valid_i(walk_disp_valid_i),
      .walk_disp_ready_o(walk_disp_ready_o),
      .walk_disp_i      (walk_disp_i),
      .ctx_rd_valid_o   (ctx_rd_valid_o),
      .ctx_rd_tag_o     (ctx_rd_tag_o),
      .ctx_i            (ctx_i),
      .be_cmd_valid_o   (be_cmd_valid_o),
      .be_cmd_ready_i   (be_cmd_ready_i),
      .be_cmd_o         (be_cmd_o),
      .h2d_start_valid_o(h2d_start_valid_o),
      .h2d_start_o      (h2d_start_o),
      .pi_cmd_valid_o   (pi_cmd_valid_o),
      .pi_cmd_o         (pi_cmd_o),
      .fdp_job_valid_o  (fdp_job_valid_o),
      .fdp_job_ready_i  (fdp_job_ready_i),
      .fdp_job_o        (fdp_job_o),
      .row_valid_o      (row_valid),
      .row_ready_i      (row_ready),
      .row_o            (row),
      .abort_valid_i    (abort_valid_i),
      .abort_ready_o    (abort_ready_o),
      .abort_fn_i       (abort_fn_i),
      .fn_h2d_busy_i    (fn_h2d_busy_i),
      .fn_quiesce_i     (fn_quiesce_i),
      .rd_limit_i       (rd_limit_i),
      .record_valid_o   (record_valid),
      .record_tag_o     (record_tag),
      .record_fn_o      (record_fn),
      .record_h2d_o     (record_h2d),
      .record_job_o     (record_job),
      .record_units_o   (record_units),
      .drop_pick_o      (drop_pick),
      .drop_valid_o     (drop_valid),
      .drop_tag_o       (drop_tag),
      .release_valid_i  (release_valid),
      .release_fn_i     (release_fn),
      .release_units_i  (release_units),
      .stream_count_i   (stream_count),
      .stream_pop_i     (stream_pop)
  );

  // per-tag records
  record_t record_write;
  record_t record_read;
  fn_t stream_fn;
  logic [NUM_TAGS-1:0] errored_q;
  logic [NUM_TAGS-1:0] check_failed_q;

  assign record_write = '{fn: record_fn, h2d: record_h2d, read_units: record_units};

  // completions of the back end and the placement unit, merged round robin;
  // a dropped command takes the completion slot of the cycle after drop_pick
  logic cpl_accept;
  logic cpl_first;
  logic cpl_from_fdp;
  hal_be_cpl_t cpl_in;
  logic c1_valid_q;
  logic c1_from_fdp_q;
  hal_be_cpl_t c1_cpl_q;
  logic c1_error;

  hal_be_merge #(
      .data_t(hal_be_cpl_t)
  ) u_cpl_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (be_cpl_valid_i),
      .a_ready_o  (be_cpl_ready_o),
      .a_data_i   (be_cpl_i),
      .a_last_i   (1'b1),
      .b_valid_i  (fdp_cpl_valid_i),
      .b_ready_o  (fdp_cpl_ready_o),
      .b_data_i   (fdp_cpl_i),
      .b_last_i   (1'b1),
      .out_ready_i(running_q && !drop_pick),
      .out_valid_o(cpl_accept),
      .out_data_o (cpl_in),
      .out_first_o(cpl_first),
      .out_b_o    (cpl_from_fdp)
  );

  hal_ram_1r1w #(
      .WIDTH($bits(record_t)),
      .DEPTH(NUM_TAGS)
  ) u_record (
      .clk_i          (clk_i),
      .read_enable_i  (cpl_accept),
      .read_address_i (cpl_in.tag),
      .read_data_o    (record_read),
      .write_enable_i (record_valid),
      .write_address_i(record_tag),
      .write_data_i   (record_write)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_from_fdp_q <= 1'b0;
    end else begin
      c1_valid_q <= cpl_accept;
      if (cpl_accept) begin
        c1_from_fdp_q <= cpl_from_fdp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_accept) begin
      c1_cpl_q <= cpl_in;
    end
  end

  assign c1_error = {c1_cpl_q.status.sct, c1_cpl_q.status.sc} != '0;

  assign release_valid = c1_valid_q;
  assign release_fn = record_read.fn;
  assign release_units = record_read.read_units;

  always_comb begin
    cpl_valid_o = c1_valid_q || drop_valid;
    cpl_o = c1_cpl_q;
    if (!c1_valid_q) begin
      cpl_o = '{tag: drop_tag, status: status_generic(SC_ABORT_REQUESTED), dw0: '0};
    end
  end

  assign h2d_abort_valid_o = c1_valid_q && c1_error && record_read.h2d;
  assign h2d_abort_tag_o   = c1_cpl_q.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= '0;
    end else begin
      if (record_valid) begin
        errored_q[record_tag] <= 1'b0;
      end
      if (c1_valid_q && c1_error) begin
        errored_q[c1_cpl_q.tag] <= 1'b1;
      end
      // a tag that lost a packet loses the rest of its data too, because the
      // chunker's cursor only follows packets that reach it
      if (data_err_valid_o) begin
        errored_q[data_err_tag_o] <= 1'b1;
      end
    end
  end

  // A tag that failed a protection check drops its later packets like an
  // errored tag, but without a data error, so that it completes with the
  // check's status rather than Data Transfer Error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_failed_q <= '0;
    end else begin
      if (record_valid) begin
        check_failed_q[record_tag] <= 1'b0;
      end
      if (rd_err_valid_i) begin
        check_failed_q[rd_err_tag_i] <= 1'b1;
      end
    end
  end

  // read stream: back-end and status packets merged whole, round robin
  logic rd_accept;
  logic rd_first;
  logic rd_from_fdp;
  hal_be_beat_t rd_merged;
  hal_be_beat_t be_rd_beat;
  logic rd_valid_q;
  logic rd_first_q;
  logic rd_drop_q;
  logic rd_drop;
  logic rd_lost_q;
  logic rd_lost;
  hal_be_beat_t rd_beat_q;
  read_count_t rd_count;
  logic rd_push_ready;

  assign be_rd_beat = '{
          data: be_rd_tdata_i,
          keep: be_rd_tkeep_i,
          tag: be_rd_tid_i,
          offset: be_rd_tuser_i.offset,
          poison: 1'b0,
          last: be_rd_tlast_i,
          meta_valid: be_rd_tuser_i.meta_valid,
          meta: be_rd_tuser_i.meta,
          meta_chunk: 1'b0,
          no_write: 1'b0
      };

  hal_be_merge #(
      .data_t(hal_be_beat_t)
  ) u_rd_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (be_rd_tvalid_i),
      .a_ready_o  (be_rd_tready_o),
      .a_data_i   (be_rd_beat),
      .a_last_i   (be_rd_tlast_i),
      .b_valid_i  (fdp_rd_valid_i),
      .b_ready_o  (fdp_rd_ready_o),
      .b_data_i   (fdp_rd_i),
      .b_last_i   (fdp_rd_i.last),
      .out_ready_i(running_q && 32'(rd_count) + 32'(rd_valid_q) < ReadDepth),
      .out_valid_o(rd_accept),
      .out_data_o (rd_merged),
      .out_first_o(rd_first),
      .out_b_o    (rd_from_fdp)
  );

  hal_ram_1r1w #(
      .WIDTH(FN_W),
      .DEPTH(NUM_TAGS)
  ) u_stream_fn (
      .clk_i          (clk_i),
      .read_enable_i  (rd_accept && rd_first),
      .read_address_i (rd_merged.tag),
      .read_data_o    (stream_fn),
      .write_enable_i (record_valid),
      .write_address_i(record_tag),
      .write_data_i   (record_fn)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_first_q <= 1'b0;
      rd_drop_q  <= 1'b0;
      rd_lost_q  <= 1'b0;
    end else begin
      if (rd_accept) begin
        rd_first_q <= rd_first;
      end
      rd_valid_q <= rd_accept;
      if (rd_valid_q) begin
        rd_drop_q <= rd_drop;
        rd_lost_q <= rd_lost;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_accept) begin
      rd_beat_q <= rd_merged;
    end
  end

  // the drop decision is taken at the first beat and holds for the packet
  assign rd_lost = rd_first_q ?
      (errored_q[rd_beat_q.tag] || !pcie_bme_i[stream_fn] || fn_quiesce_i[stream_fn]) : rd_lost_q;
  assign rd_drop = rd_lost || (rd_first_q ? check_failed_q[rd_beat_q.tag] : rd_drop_q);

  hal_fifo #(
      .data_t(hal_be_beat_t),
      .DEPTH (ReadDepth)
  ) u_read (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_valid_q && !rd_drop),
      .in_ready_o (rd_push_ready),
      .in_data_i  (rd_beat_q),
      .out_valid_o(rd_beat_valid_o),
      .out_ready_i(rd_beat_ready_i),
      .out_data_o (rd_beat_o),
      .count_o    (rd_count)
  );

  assign data_inc_valid_o = rd_valid_q && rd_first_q && !rd_drop;
  assign data_inc_tag_o   = rd_beat_q.tag;
  assign data_err_valid_o = rd_valid_q && rd_first_q && rd_lost;
  assign data_err_tag_o   = rd_beat_q.tag;

  // write stream: translation stage, then the buffer to the back end
  logic xlate_ready;
  logic xlate_valid;
  hal_be_beat_t xlate_beat;
  logic wr_push_ready;
  write_count_t wr_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // hal_pi passes only packet beats, so the metadata-chunk and no-write flags are clear
  hal_be_beat_t wr_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_beat_ready_o = running_q && xlate_ready;

  hal_fdp_xlate u_xlate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_valid_i (row_valid),
      .row_ready_o (row_ready),
      .row_i       (row),
      .free_valid_i(c1_valid_q && !c1_from_fdp_q),
      .free_tag_i  (c1_cpl_q.tag),
      .done_valid_i(h2d_done_valid_i),
      .done_tag_i  (h2d_done_tag_i),
      .beat_valid_i(wr_beat_valid_i && running_q),
      .beat_ready_o(xlate_ready),
      .beat_i      (wr_beat_i),
      .beat_valid_o(xlate_valid),
      .beat_ready_i(wr_push_ready),
      .beat_o      (xlate_beat)
  );

  hal_fifo #(
      .data_t(hal_be_beat_t),
      .DEPTH (WriteDepth)
  ) u_write (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (xlate_valid),
      .in_ready_o (wr_push_ready),
      .in_data_i  (xlate_beat),
      .out_valid_o(be_wr_tvalid_o),
      .out_ready_i(be_wr_tready_i),
      .out_data_o (wr_beat),
      .count_o    (wr_count)
  );

  assign be_wr_tdata_o = wr_beat.data;
  assign be_wr_tkeep_o = wr_beat.keep;
  assign be_wr_tid_o = wr_beat.tag;
  assign be_wr_tuser_o = '{
          meta_valid: wr_beat.meta_valid,
          meta: wr_beat.meta,
          poison: wr_beat.poison,
          offset: wr_beat.offset
      };
  assign be_wr_tlast_o = wr_beat.last;
  assign stream_pop = be_wr_tvalid_o && be_wr_tready_i;
  assign stream_count = 2'(32'(wr_count) + 32'(xlate_valid));

  // the abort counts the write stream in two bits
  `HAL_ASSERT(stream_count_fits_a, 32'(wr_count) + 32'(xlate_valid) <= 3)

  // assertion state: tags at the back end or the placement unit
  logic [NUM_TAGS-1:0] at_back_end_q;
  logic [NUM_TAGS-1:0] job_q;
  logic [NUM_TAGS-1:0] handed_out_q;
  tag_t rd_packet_tag_q;
  logic rd_packet_fdp_q;
  logic [XFER_OFF_W-1:0] rd_packet_offset_q;
  logic job_handoff;

  assign job_handoff = fdp_job_valid_o && fdp_job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_back_end_q <= '0;
      job_q <= '0;
      handed_out_q <= '0;
      rd_packet_tag_q <= '0;
      rd_packet_fdp_q <= 1'b0;
      rd_packet_offset_q <= '0;
    end else begin
      if (record_valid) begin
        at_back_end_q[record_tag] <= 1'b1;
        job_q[record_tag] <= record_job;
      end
      if (job_handoff) begin
        handed_out_q[fdp_job_o.tag] <= 1'b1;
      end
      if (cpl_accept) begin
        at_back_end_q[cpl_in.tag] <= 1'b0;
        handed_out_q[cpl_in.tag]  <= 1'b0;
      end
      if (rd_accept) begin
        rd_packet_tag_q <= rd_merged.tag;
        rd_packet_fdp_q <= rd_from_fdp;
        rd_packet_offset_q <= rd_merged.offset;
      end
    end
  end

`ifndef SYNTHESIS
  // offset of each tag's last packet in the merged stream, for the checks only
  logic [XFER_OFF_W-1:0] rd_offset_seen_q[NUM_TAGS];
  logic [  NUM_TAGS-1:0] rd_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q <= '0;
    end else begin
      if (record_valid) begin
        rd_seen_q[record_tag] <= 1'b0;
      end
      if (rd_accept && rd_first) begin
        rd_seen_q[rd_merged.tag] <= 1'b1;
        rd_offset_seen_q[rd_merged.tag] <= rd_merged.offset;
      end
    end
  end

  `HAL_ASSERT(
      rd_offset_order_a,
      rd_accept && rd_first && rd_seen_q[rd_merged.tag] |-> rd_merged.offset > rd_offset_seen_q[rd_merged.tag])
`endif

  `HAL_ASSERT(cpl_whole_a, cpl_accept |-> cpl_first)
  `HAL_ASSERT(cpl_known_tag_a, cpl_accept |-> at_back_end_q[cpl_in.tag])
  `HAL_ASSERT(cpl_source_a, cpl_accept |-> cpl_from_fdp == job_q[cpl_in.tag])
  `HAL_ASSERT(fdp_cpl_handed_out_a, cpl_accept && cpl_from_fdp |-> handed_out_q[cpl_in.tag])
  `HAL_ASSERT(
      job_handoff_a,
      job_handoff |-> at_back_end_q[fdp_job_o.tag] && job_q[fdp_job_o.tag] && !handed_out_q[fdp_job_o.tag])
  `HAL_ASSERT(record_free_tag_a, record_valid |-> !at_back_end_q[record_tag])
  `HAL_ASSERT(
      rd_known_tag_a,
      rd_accept && rd_first && !rd_from_fdp |-> (at_back_end_q[rd_merged.tag] && !job_q[rd_merged.tag]) || errored_q[rd_merged.tag] || check_failed_q[rd_merged.tag])
  `HAL_ASSERT(rd_fdp_tag_a, rd_accept && rd_first && rd_from_fdp |-> handed_out_q[rd_merged.tag])
  `HAL_ASSERT(
      rd_packet_whole_a,
      rd_accept && !rd_first |-> rd_merged.tag == rd_packet_tag_q && rd_from_fdp == rd_packet_fdp_q && rd_merged.offset == rd_packet_offset_q)
  `HAL_ASSERT(fdp_rd_poison_a, fdp_rd_valid_i |-> !fdp_rd_i.poison)
  `HAL_ASSERT(one_completion_a, !(c1_valid_q && drop_valid))
  `HAL_ASSERT(rd_no_overflow_a, rd_valid_q && !rd_drop |-> rd_push_ready)
  `HAL_ASSERT(cpl_stable_a, be_cpl_valid_i && !be_cpl_ready_o |=> be_cpl_valid_i && $stable
                            (be_cpl_i))
  `HAL_ASSERT(fdp_cpl_stable_a, fdp_cpl_valid_i && !fdp_cpl_ready_o |=> fdp_cpl_valid_i && $stable
                                (fdp_cpl_i))
  `HAL_ASSERT(fdp_rd_stable_a, fdp_rd_valid_i && !fdp_rd_ready_o |=> fdp_rd_valid_i && $stable
                               (fdp_rd_i))
  `HAL_ASSERT(rd_in_stable_a,
              be_rd_tvalid_i && !be_rd_tready_o |=> be_rd_tvalid_i && $stable
              ({be_rd_tdata_i, be_rd_tkeep_i, be_rd_tid_i, be_rd_tuser_i, be_rd_tlast_i}))
  `HAL_ASSERT(rd_out_stable_a, rd_beat_valid_o && !rd_beat_ready_i |=> rd_beat_valid_o && $stable
                               (rd_beat_o))
  `HAL_ASSERT(wr_out_stable_a,
              be_wr_tvalid_o && !be_wr_tready_i |=> be_wr_tvalid_o && $stable
              ({be_wr_tdata_o, be_wr_tkeep_o, be_wr_tid_o, be_wr_tuser_o, be_wr_tlast_o}))
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(rd_valid_known_a, rd_beat_valid_o)
  `HAL_ASSERT_KNOWN(wr_valid_known_a, be_wr_tvalid_o)
  `HAL_ASSERT_KNOWN(events_known_a, {data_inc_valid_o, data_err_valid_o, h2d_abort_valid_o,
                                     h2d_start_valid_o})
  `HAL_ASSERT_KNOWN(readies_known_a, {be_cpl_ready_o, be_rd_tready_o, wr_beat_ready_o,
                                      dec_disp_ready_o, walk_disp_ready_o, abort_ready_o,
                                      fdp_rd_ready_o, fdp_cpl_ready_o})
  `HAL_ASSERT_KNOWN(job_valid_known_a, fdp_job_valid_o)
  `HAL_COVER(rd_drop_c, data_err_valid_o)
  `HAL_COVER(rd_check_drop_c, rd_valid_q && rd_first_q && rd_drop && !rd_lost)
  `HAL_ASSERT_KNOWN(rd_err_known_a, rd_err_valid_i)
  `HAL_COVER(h2d_abort_c, h2d_abort_valid_o)
  `HAL_COVER(fdp_rd_drop_c, data_err_valid_o && rd_packet_fdp_q)

endmodule
