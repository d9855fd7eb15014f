module hal_hmb
  import hal_pkg::*;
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

endmodule
