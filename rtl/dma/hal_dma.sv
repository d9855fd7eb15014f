module hal_dma
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host master
    output logic                   m_host_awvalid_o,
    input  logic                   m_host_awready_i,
    output logic [  HOST_ID_W-1:0] m_host_awid_o,
    output logic [HOST_ADDR_W-1:0] m_host_awaddr_o,
    output logic [            7:0] m_host_awlen_o,
    output logic [            2:0] m_host_awsize_o,
    output logic [            1:0] m_host_awburst_o,
    output logic [            3:0] m_host_awcache_o,
    output logic [            2:0] m_host_awprot_o,
    output logic [HOST_USER_W-1:0] m_host_awuser_o,
    output logic                   m_host_wvalid_o,
    input  logic                   m_host_wready_i,
    output logic [HOST_DATA_W-1:0] m_host_wdata_o,
    output logic [HOST_STRB_W-1:0] m_host_wstrb_o,
    output logic                   m_host_wlast_o,
    input  logic                   m_host_bvalid_i,
    output logic                   m_host_bready_o,
    input  logic [  HOST_ID_W-1:0] m_host_bid_i,
    input  logic [            1:0] m_host_bresp_i,
    output logic                   m_host_arvalid_o,
    input  logic                   m_host_arready_i,
    output logic [  HOST_ID_W-1:0] m_host_arid_o,
    output logic [HOST_ADDR_W-1:0] m_host_araddr_o,
    output logic [            7:0] m_host_arlen_o,
    output logic [            2:0] m_host_arsize_o,
    output logic [            1:0] m_host_arburst_o,
    output logic [            3:0] m_host_arcache_o,
    output logic [            2:0] m_host_arprot_o,
    output logic [HOST_USER_W-1:0] m_host_aruser_o,
    input  logic                   m_host_rvalid_i,
    output logic                   m_host_rready_o,
    input  logic [  HOST_ID_W-1:0] m_host_rid_i,
    input  logic [HOST_DATA_W-1:0] m_host_rdata_i,
    input  logic [            1:0] m_host_rresp_i,
    input  logic                   m_host_rlast_i,

    // read clients
    input  logic             [DMA_RD_CLIENTS-1:0] rd_req_valid_i,
    output logic             [DMA_RD_CLIENTS-1:0] rd_req_ready_o,
    input  hal_dma_rd_req_t  [DMA_RD_CLIENTS-1:0] rd_req_i,
    output logic             [DMA_RD_CLIENTS-1:0] rd_beat_valid_o,
    input  logic             [DMA_RD_CLIENTS-1:0] rd_beat_ready_i,
    output hal_dma_rd_beat_t [DMA_RD_CLIENTS-1:0] rd_beat_o,

    // write clients
    input  logic             [DMA_WR_CLIENTS-1:0] wr_req_valid_i,
    output logic             [DMA_WR_CLIENTS-1:0] wr_req_ready_o,
    input  hal_dma_wr_req_t  [DMA_WR_CLIENTS-1:0] wr_req_i,
    input  logic             [DMA_WR_CLIENTS-1:0] wr_beat_valid_i,
    output logic             [DMA_WR_CLIENTS-1:0] wr_beat_ready_o,
    input  hal_dma_wr_beat_t [DMA_WR_CLIENTS-1:0] wr_beat_i,
    output logic             [DMA_WR_CLIENTS-1:0] wr_rsp_valid_o,
    output hal_dma_wr_rsp_t  [DMA_WR_CLIENTS-1:0] wr_rsp_o,

    // function state
    input  logic [NUM_FN-1:0] pcie_bme_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    output logic [NUM_FN-1:0] fn_dma_busy_o
);

  `include "hal_assert.svh"

  logic [NUM_FN-1:0] read_busy;
  logic [NUM_FN-1:0] write_busy;

  hal_dma_rd u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_host_arvalid_o(m_host_arvalid_o),
      .m_host_arready_i(m_host_arready_i),
      .m_host_arid_o   (m_host_arid_o),
      .m_host_araddr_o (m_host_araddr_o),
      .m_host_arlen_o  (m_host_arlen_o),
      .m_host_arsize_o (m_host_arsize_o),
      .m_host_arburst_o(m_host_arburst_o),
      .m_host_arcache_o(m_host_arcache_o),
      .m_host_arprot_o (m_host_arprot_o),
      .m_host_aruser_o (m_host_aruser_o),
      .m_host_rvalid_i (m_host_rvalid_i),
      .m_host_rready_o (m_host_rready_o),
      .m_host_rid_i    (m_host_rid_i),
      .m_host_rdata_i  (m_host_rdata_i),
      .m_host_rresp_i  (m_host_rresp_i),
      .m_host_rlast_i  (m_host_rlast_i),
      .rd_req_valid_i  (rd_req_valid_i),
      .rd_req_ready_o  (rd_req_ready_o),
      .rd_req_i        (rd_req_i),
      .rd_beat_valid_o (rd_beat_valid_o),
      .rd_beat_ready_i (rd_beat_ready_i),
      .rd_beat_o       (rd_beat_o),
      .pcie_bme_i      (pcie_bme_i),
      .fn_quiesce_i    (fn_quiesce_i),
      .fn_busy_o       (read_busy)
  );

  hal_dma_wr u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_host_awvalid_o(m_host_awvalid_o),
      .m_host_awready_i(m_host_awready_i),
      .m_host_awid_o   (m_host_awid_o),
      .m_host_awaddr_o (m_host_awaddr_o),
      .m_host_awlen_o  (m_host_awlen_o),
      .m_host_awsize_o (m_host_awsize_o),
      .m_host_awburst_o(m_host_awburst_o),
      .m_host_awcache_o(m_host_awcache_o),
      .m_host_awprot_o (m_host_awprot_o),
      .m_host_awuser_o (m_host_awuser_o),
      .m_host_wvalid_o (m_host_wvalid_o),
      .m_host_wready_i (m_host_wready_i),
      .m_host_wdata_o  (m_host_wdata_o),
      .m_host_wstrb_o  (m_host_wstrb_o),
      .m_host_wlast_o  (m_host_wlast_o),
      .m_host_bvalid_i (m_host_bvalid_i),
      .m_host_bready_o (m_host_bready_o),
      .m_host_bid_i    (m_host_bid_i),
      .m_host_bresp_i  (m_host_bresp_i),
      .wr_req_valid_i  (wr_req_valid_i),
      .wr_req_ready_o  (wr_req_ready_o),
      .wr_req_i        (wr_req_i),
      .wr_beat_valid_i (wr_beat_valid_i),
      .wr_beat_ready_o (wr_beat_ready_o),
      .wr_beat_i       (wr_beat_i),
      .wr_rsp_valid_o  (wr_rsp_valid_o),
      .wr_rsp_o        (wr_rsp_o),
      .pcie_bme_i      (pcie_bme_i),
      .fn_quiesce_i    (fn_quiesce_i),
      .fn_busy_o       (write_busy)
  );

  assign fn_dma_busy_o = read_busy | write_busy;

  // the host memory buffer belongs to function 0
  `HAL_ASSERT(hmb_read_fn_a, rd_req_valid_i[DMA_RD_HMB] |-> rd_req_i[DMA_RD_HMB].fn == '0)
  `HAL_ASSERT(hmb_write_fn_a, wr_req_valid_i[DMA_WR_HMB] |-> wr_req_i[DMA_WR_HMB].fn == '0)
  `HAL_ASSERT_INIT(hmb_read_client_a, DMA_RD_HMB < DMA_RD_CLIENTS)
  `HAL_ASSERT_INIT(hmb_write_client_a, DMA_WR_HMB < DMA_WR_CLIENTS)

endmodule
