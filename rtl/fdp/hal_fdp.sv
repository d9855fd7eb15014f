module hal_fdp
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // firmware registers of the placement region
    input  hal_regbus_req_t   reg_i,
    output hal_regbus_rdata_t reg_rdata_o,
    output logic              cfg_error_o,

    // configuration to the decoder
    output hal_fdp_cfg_t              cfg_o,
    output hal_fdp_row_t [NUM_NS-1:0] rows_o,

    // invalid placement identifiers from the decoder
    input logic           pid_evt_valid_i,
    input hal_fdp_event_t pid_evt_i,

    // firmware events
    output logic       evt_valid_o,
    input  logic       evt_ready_i,
    output hal_event_t evt_o,

    // reclaim unit handle status from the back end
    input  logic            ruh_valid_i,
    output logic            ruh_ready_o,
    input  hal_ruh_update_t ruh_i,

    // ruh status commands from dispatch
    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  hal_fdp_job_t job_i,

    // status data and completions
    output logic         rd_valid_o,
    input  logic         rd_ready_i,
    output hal_be_beat_t rd_o,
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hal_be_cpl_t  cpl_o
);

  `include "hal_assert.svh"

  // ready inputs stay low in reset and the two cycles after it
  logic [1:0] live_q;
  logic live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[0], 1'b1};
    end
  end

  assign live = live_q[1];

  logic lost_event;

  hal_fdp_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_i       (reg_i),
      .reg_rdata_o (reg_rdata_o),
      .cfg_error_o (cfg_error_o),
      .cfg_o       (cfg_o),
      .rows_o      (rows_o),
      .lost_event_i(lost_event)
  );

  hal_fdp_events u_events (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pid_evt_valid_i(pid_evt_valid_i),
      .pid_evt_i      (pid_evt_i),
      .evt_valid_o    (evt_valid_o),
      .evt_ready_i    (evt_ready_i),
      .evt_o          (evt_o),
      .lost_o         (lost_event)
  );

  // status memory and the status source
  logic [1:0][FDP_GROUP_W-1:0] read_group;
  logic [1:0][RUHID_W-1:0] read_ruhid;
  logic [1:0][EARUTR_W-1:0] read_earutr;
  logic [1:0][RUAMW_W-1:0] read_ruamw;

  hal_fdp_status #(
      .READ_PORTS(2)
  ) u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live),
      .ruh_valid_i  (ruh_valid_i),
      .ruh_ready_o  (ruh_ready_o),
      .ruh_i        (ruh_i),
      .read_group_i (read_group),
      .read_ruhid_i (read_ruhid),
      .read_earutr_o(read_earutr),
      .read_ruamw_o (read_ruamw)
  );

  hal_fdp_source u_source (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .job_i        (job_i),
      .read_group_o (read_group),
      .read_ruhid_o (read_ruhid),
      .read_earutr_i(read_earutr),
      .read_ruamw_i (read_ruamw),
      .rd_valid_o   (rd_valid_o),
      .rd_ready_i   (rd_ready_i),
      .rd_o         (rd_o),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_ready_i  (cpl_ready_i),
      .cpl_o        (cpl_o)
  );

  `HAL_ASSERT(quiet_until_live_a, !live |-> !ruh_ready_o && !job_ready_o)
  `HAL_ASSERT(live_stays_a, live |=> live)
  `HAL_ASSERT_KNOWN(ruh_ready_known_a, ruh_ready_o)
  `HAL_ASSERT_KNOWN(job_ready_known_a, job_ready_o)
  `HAL_ASSERT_KNOWN(rd_valid_known_a, rd_valid_o)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(cfg_error_known_a, cfg_error_o)

endmodule
