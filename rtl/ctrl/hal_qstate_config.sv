module hal_qstate_config
  import hal_pkg::*;
  import hal_qstate_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input  logic                            clk_i,
    input  logic                            sq_wr_valid_i,
    input  logic       [$clog2(QUEUES)-1:0] sq_wr_idx_i,
    input  sq_config_t                      sq_wr_config_i,
    input  logic                            sq_rd_valid_i,
    input  logic       [$clog2(QUEUES)-1:0] sq_rd_idx_i,
    output sq_config_t                      sq_rd_config_o,
    input  logic                            cq_wr_valid_i,
    input  logic       [$clog2(QUEUES)-1:0] cq_wr_idx_i,
    input  cq_config_t                      cq_wr_config_i,
    input  logic                            cq_rd_valid_i,
    input  logic       [$clog2(QUEUES)-1:0] cq_rd_idx_i,
    output cq_config_t                      cq_rd_config_o
);

  `include "hal_assert.svh"

hal_ram_1r1w #(
      .WIDTH($bits(sq_config_t)),
      .DEPTH(QUEUES)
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
      .DEPTH(QUEUES)
  ) u_cq_config (
      .clk_i          (clk_i),
      .read_enable_i  (cq_rd_valid_i),
      .read_address_i (cq_rd_idx_i),
      .read_data_o    (cq_rd_config_o),
      .write_enable_i (cq_wr_valid_i),
      .write_address_i(cq_wr_idx_i),
      .write_data_i   (cq_wr_config_i)
  );

  // an address needs at least one bit
  `HAL_ASSERT_INIT(queue_count_a, QUEUES >= 2)

endmodule
