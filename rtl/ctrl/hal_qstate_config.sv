module hal_qstate_config
  import hal_pkg::*;
  import hal_qstate_pkg::*;
(
    input  logic       clk_i,
    input  logic       sq_wr_valid_i,
    input  qidx_t      sq_wr_idx_i,
    input  sq_config_t sq_wr_config_i,
    input  logic       sq_rd_valid_i,
    input  qidx_t      sq_rd_idx_i,
    output sq_config_t sq_rd_config_o,
    input  logic       cq_wr_valid_i,
    input  qidx_t      cq_wr_idx_i,
    input  cq_config_t cq_wr_config_i,
    input  logic       cq_rd_valid_i,
    input  qidx_t      cq_rd_idx_i,
    output cq_config_t cq_rd_config_o
);

  `include "hal_assert.svh"

hal_ram_1r1w #(
      .WIDTH($bits(sq_config_t)),
      .DEPTH(NUM_QUEUES)
  ) u_sq_config (
      .clk_i          (clk_i),
      .read_enable_i  (sq_rd_valid_i),
      .read_address_i (sq_rd_idx_i),
      .read_data_o    (sq_rd_config_o),
      .write_enable_i (sq_wr_valid_i),
      .write_address_i(sq_wr_idx_i),
      .write_data_i   (sq_wr_config_i)
  );

  hal_ram_1r1w #(
      .WIDTH($bits(cq_config_t)),
      .DEPTH(NUM_QUEUES)
  ) u_cq_config (
      .clk_i          (clk_i),
      .read_enable_i  (cq_rd_valid_i),
      .read_address_i (cq_rd_idx_i),
      .read_data_o    (cq_rd_config_o),
      .write_enable_i (cq_wr_valid_i),
      .write_address_i(cq_wr_idx_i),
      .write_data_i   (cq_wr_config_i)
  );

  // the memories take the queue index as their address
  `HAL_ASSERT_INIT(address_width_a, $clog2(NUM_QUEUES) == QIDX_W)

endmodule
