module hal_hmb
  import hal_pkg::*;
  import hal_hmb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // back-end access port
    input  logic           hmb_req_valid_i,
    output logic           hmb_req_ready_o,
    input  hal_hmb_req_t   hmb_req_i,
    input  logic           hmb_wdata_valid_i,
    output logic           hmb_wdata_ready_o,
    input  hal_hmb_wbeat_t hmb_wdata_i,
    output logic           hmb_rdata_valid_o,
    input  logic           hmb_rdata_ready_i,
    output hal_hmb_rbeat_t hmb_rdata_o,
    output logic           hmb_wrsp_valid_o,
    input  logic           hmb_wrsp_ready_i,
    output hal_hmb_wrsp_t  hmb_wrsp_o,

    // dma read client
    output logic             rd_req_valid_o,
    input  logic             rd_req_ready_i,
    output hal_dma_rd_req_t  rd_req_o,
    input  logic             rd_beat_valid_i,
    output logic             rd_beat_ready_o,
    input  hal_dma_rd_beat_t rd_beat_i,

    // dma write client
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,

    // set features from the admin unit
    input  logic          set_valid_i,
    output logic          set_ready_o,
    input  hal_hmb_set_t  set_i,
    output logic          done_valid_o,
    input  logic          done_ready_i,
    output hal_hmb_done_t done_o,
    output hal_hmb_attr_t attr_o,

    // firmware registers and events
    input  hal_regbus_req_t   reg_i,
    output hal_regbus_rdata_t reg_rdata_o,
    output logic              cfg_error_o,
    output logic              evt_valid_o,
    input  logic              evt_ready_i,
    output hal_event_t        evt_o,

    // function 0 state
    input  logic [3:0] cc_mps_i,
    input  logic       reset_i,
    output logic       busy_o,

    // non-operational closure
    input  logic close_i,
    output logic closed_o
);

  `include "hal_assert.svh"

  localparam int unsigned IndexWidth = $clog2(HMB_DESCS);
  localparam int unsigned CountWidth = $clog2(HMB_DESCS + 1);

  // ports open two cycles after reset
  logic [1:0] run_q;
  logic running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= {run_q[0], 1'b1};
    end
  end

  assign running = run_q[1];

  // firmware registers
  logic [31:0] hmmin;
  logic [HMB_MAXD_W-1:0] hmmaxd;
  logic hmnar;
  logic release_pulse;
  logic [7:0] set_state;
  logic [7:0] fw_state;
  logic closing;

  hal_hmb_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_i      (reg_i),
      .reg_rdata_o(reg_rdata_o),
      .cfg_error_o(cfg_error_o),
      .hmmin_o    (hmmin),
      .hmmaxd_o   (hmmaxd),
      .hmnar_o    (hmnar),
      .release_o  (release_pulse),
      .state_i    (fw_state),
      .attr_i     (attr_o)
  );

  always_comb begin
    fw_state = set_state;
    fw_state[HMB_STATE_CLOSED] = closing;
  end

  // set sequencer and table
  logic set_valid;
  logic set_ready;
  logic list_req_valid;
  logic list_req_ready;
  hal_dma_rd_req_t list_req;
  logic list_beat_valid;
  logic list_beat_ready;
  logic list_busy;
  logic table_start;
  logic table_load_valid;
  logic [IndexWidth-1:0] table_load_index;
  hmb_host_page_t table_load_page;
  logic [HMB_BSIZE_W-1:0] table_load_size;
  logic [HMB_MPS_W-1:0] table_mps;
  hmb_sum_t table_sum;
  logic table_commit;
  logic [IndexWidth-1:0] table_read_index;
  hmb_desc_t table_read_desc;
  hmb_granule_t [HMB_DESCS-1:0] table_start_offsets;
  hmb_host_page_t [HMB_DESCS-1:0] table_bias;
  hmb_sum_t [HMB_DESCS-1:0] table_size;
  logic reads_idle;
  logic host_idle;
  logic enabled;
  logic released;
  logic epoch;
  logic hmnare;
  hmb_sum_t hsize;
  logic [CountWidth-1:0] count;

  assign set_valid   = set_valid_i && running;
  assign set_ready_o = set_ready && running;

  hal_hmb_set u_set (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .set_valid_i       (set_valid),
      .set_ready_o       (set_ready),
      .set_i             (set_i),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .done_o            (done_o),
      .attr_o            (attr_o),
      .evt_valid_o       (evt_valid_o),
      .evt_ready_i       (evt_ready_i),
      .evt_o             (evt_o),
      .hmmin_i           (hmmin),
      .hmmaxd_i          (hmmaxd),
      .hmnar_i           (hmnar),
      .release_i         (release_pulse),
      .cc_mps_i          (cc_mps_i),
      .reset_i           (reset_i),
      .list_req_valid_o  (list_req_valid),
      .list_req_ready_i  (list_req_ready),
      .list_req_o        (list_req),
      .list_beat_valid_i (list_beat_valid),
      .list_beat_ready_o (list_beat_ready),
      .list_beat_i       (rd_beat_i),
      .list_busy_o       (list_busy),
      .table_start_o     (table_start),
      .table_load_valid_o(table_load_valid),
      .table_load_index_o(table_load_index),
      .table_load_page_o (table_load_page),
      .table_load_size_o (table_load_size),
      .table_mps_o       (table_mps),
      .table_sum_i       (table_sum),
      .table_commit_o    (table_commit),
      .table_read_index_o(table_read_index),
      .table_read_desc_i (table_read_desc),
      .reads_idle_i      (reads_idle),
      .host_idle_i       (host_idle),
      .enabled_o         (enabled),
      .released_o        (released),
      .epoch_o           (epoch),
      .hmnare_o          (hmnare),
      .hsize_o           (hsize),
      .count_o           (count),
      .state_o           (set_state)
  );

  hal_hmb_table u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (table_start),
      .load_valid_i(table_load_valid),
      .load_index_i(table_load_index),
      .load_page_i (table_load_page),
      .load_size_i (table_load_size),
      .mps_i       (table_mps),
      .sum_o       (table_sum),
      .commit_i    (table_commit),
      .read_index_i(table_read_index),
      .read_desc_o (table_read_desc),
      .start_o     (table_start_offsets),
      .bias_o      (table_bias),
      .size_o      (table_size)
  );

  // translation
  logic req_valid;
  logic req_ready;
  logic access_valid;
  logic access_ready;
  hmb_access_t access;
  logic xlate_busy;

  assign req_valid = hmb_req_valid_i && running;
  assign hmb_req_ready_o = req_ready && running;

  hal_hmb_xlate u_xlate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (hmb_req_i),
      .out_valid_o(access_valid),
      .out_ready_i(access_ready),
      .out_o      (access),
      .busy_o     (xlate_busy),
      .enabled_i  (enabled),
      .epoch_i    (epoch),
      .hsize_i    (hsize),
      .count_i    (count),
      .start_i    (table_start_offsets),
      .bias_i     (table_bias)
  );

  // issue
  logic wdata_valid;
  logic wdata_ready;
  logic access_rd_valid;
  logic access_rd_ready;
  hal_dma_rd_req_t access_rd;
  logic read_push_valid;
  logic read_push_ready;
  hmb_read_entry_t read_push;
  logic write_push_valid;
  logic write_push_ready;
  hmb_write_entry_t write_push;
  logic read_done;
  logic slot_release;
  hmb_write_idx_t slot_release_index;
  logic issue_busy;
  logic access_beat_valid;
  logic access_beat_ready;
  logic return_busy;

  assign wdata_valid = hmb_wdata_valid_i && running;
  assign hmb_wdata_ready_o = wdata_ready && running;

  hal_hmb_issue u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .in_valid_i          (access_valid),
      .in_ready_o          (access_ready),
      .in_i                (access),
      .wdata_valid_i       (wdata_valid),
      .wdata_ready_o       (wdata_ready),
      .wdata_i             (hmb_wdata_i),
      .reset_i             (reset_i),
      .enabled_i           (enabled),
      .released_i          (released),
      .epoch_i             (epoch),
      .hmnare_i            (hmnare),
      .list_busy_i         (list_busy),
      .close_i             (close_i),
      .closed_o            (closed_o),
      .closing_o           (closing),
      .rd_req_valid_o      (access_rd_valid),
      .rd_req_ready_i      (access_rd_ready),
      .rd_req_o            (access_rd),
      .wr_req_valid_o      (wr_req_valid_o),
      .wr_req_ready_i      (wr_req_ready_i),
      .wr_req_o            (wr_req_o),
      .wr_beat_valid_o     (wr_beat_valid_o),
      .wr_beat_ready_i     (wr_beat_ready_i),
      .wr_beat_o           (wr_beat_o),
      .wr_rsp_valid_i      (wr_rsp_valid_i),
      .wr_rsp_i            (wr_rsp_i),
      .read_push_valid_o   (read_push_valid),
      .read_push_ready_i   (read_push_ready),
      .read_push_o         (read_push),
      .write_push_valid_o  (write_push_valid),
      .write_push_ready_i  (write_push_ready),
      .write_push_o        (write_push),
      .read_done_i         (read_done),
      .slot_release_i      (slot_release),
      .slot_release_index_i(slot_release_index),
      .busy_o              (issue_busy),
      .reads_idle_o        (reads_idle),
      .host_idle_o         (host_idle)
  );

  // the list read owns the read client while it runs
  assign rd_req_valid_o = list_busy ? list_req_valid : access_rd_valid;
  assign rd_req_o = list_busy ? list_req : access_rd;
  assign list_req_ready = list_busy && rd_req_ready_i;
  assign access_rd_ready = !list_busy && rd_req_ready_i;
  assign list_beat_valid = list_busy && rd_beat_valid_i;
  assign access_beat_valid = !list_busy && rd_beat_valid_i;
  assign rd_beat_ready_o = list_busy ? list_beat_ready : access_beat_ready;

  hal_hmb_return u_return (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_push_valid_i   (read_push_valid),
      .read_push_ready_o   (read_push_ready),
      .read_push_i         (read_push),
      .write_push_valid_i  (write_push_valid),
      .write_push_ready_o  (write_push_ready),
      .write_push_i        (write_push),
      .rd_beat_valid_i     (access_beat_valid),
      .rd_beat_ready_o     (access_beat_ready),
      .rd_beat_i           (rd_beat_i),
      .wr_rsp_valid_i      (wr_rsp_valid_i),
      .wr_rsp_i            (wr_rsp_i),
      .reset_i             (reset_i),
      .read_done_o         (read_done),
      .slot_release_o      (slot_release),
      .slot_release_index_o(slot_release_index),
      .rdata_valid_o       (hmb_rdata_valid_o),
      .rdata_ready_i       (hmb_rdata_ready_i),
      .rdata_o             (hmb_rdata_o),
      .wrsp_valid_o        (hmb_wrsp_valid_o),
      .wrsp_ready_i        (hmb_wrsp_ready_i),
      .wrsp_o              (hmb_wrsp_o),
      .busy_o              (return_busy)
  );

  assign busy_o = !host_idle || list_busy;

  // the table size feeds the proof only
  logic unused_sizes;
  logic unused_busy;

  assign unused_sizes = ^table_size;
  assign unused_busy  = xlate_busy ^ issue_busy ^ return_busy;

  `HAL_ASSERT(req_ready_in_reset_a, !running |-> !hmb_req_ready_o && !hmb_wdata_ready_o)
  `HAL_ASSERT(rd_beat_stable_a,
              hmb_rdata_valid_o && !hmb_rdata_ready_i |=> hmb_rdata_valid_o && $stable(hmb_rdata_o))
  `HAL_ASSERT(list_alone_a, list_busy |-> reads_idle)
  `HAL_ASSERT_KNOWN(busy_known_a, busy_o)
  `HAL_ASSERT_KNOWN(closed_known_a, closed_o)
  `HAL_ASSERT_KNOWN(req_ready_known_a, hmb_req_ready_o)

endmodule
