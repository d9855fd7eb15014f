module hal_tag_join
  import hal_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         ctx_wr_valid_i,
    input  tag_t         ctx_wr_tag_i,
    input  logic         ctx_wr_h2d_i,
    input  logic         be_cpl_valid_i,
    input  hal_be_cpl_t  be_cpl_i,
    input  logic         data_inc_valid_i,
    input  tag_t         data_inc_tag_i,
    input  logic         data_dec_valid_i,
    input  tag_t         data_dec_tag_i,
    input  logic         be_data_err_valid_i,
    input  tag_t         be_data_err_tag_i,
    input  logic         dma_data_err_valid_i,
    input  tag_t         dma_data_err_tag_i,
    input  logic         wr_issue_valid_i,
    input  tag_t         wr_issue_tag_i,
    input  logic         wr_done_valid_i,
    input  tag_t         wr_done_tag_i,
    input  logic         h2d_done_valid_i,
    input  tag_t         h2d_done_tag_i,
    input  logic         pi_err_valid_i,
    input  hal_pi_err_t  pi_err_i,
    output logic [TAG_W:0] queued_o,
    output logic [    2:0] queue_writes_o,
    output logic           queue_quiet_o,
    output logic         join_valid_o,
    input  logic         join_ready_i,
    output hal_cpl_req_t join_o
);

  // the join holds no tag and quota state, so it offers nothing here
  assign queued_o = '0;
  assign queue_writes_o = '0;
  assign queue_quiet_o = 1'b1;
  assign join_valid_o = 1'b0;
  assign join_o = '0;

endmodule
