module hal_gate_reset_tb;
  import hal_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  // The top is connected by .* so that a port without a signal here fails to
  // compile. Inputs hold their idle values, with valids low, response readies
  // high and request readies low.
  logic clk_i;
  logic rst_ni;

  // bar slave
  logic s_bar_awvalid_i = 1'b0;
  logic s_bar_awready_o;
  logic [BAR_ADDR_W-1:0] s_bar_awaddr_i = '0;
  logic [2:0] s_bar_awprot_i = '0;
  logic s_bar_wvalid_i = 1'b0;
  logic s_bar_wready_o;
  logic [LITE_DATA_W-1:0] s_bar_wdata_i = '0;
  logic [3:0] s_bar_wstrb_i = '0;
  logic s_bar_bvalid_o;
  logic s_bar_bready_i = 1'b1;
  logic [1:0] s_bar_bresp_o;
  logic s_bar_arvalid_i = 1'b0;
  logic s_bar_arready_o;
  logic [BAR_ADDR_W-1:0] s_bar_araddr_i = '0;
  logic [2:0] s_bar_arprot_i = '0;
  logic s_bar_rvalid_o;
  logic s_bar_rready_i = 1'b1;
  logic [LITE_DATA_W-1:0] s_bar_rdata_o;
  logic [1:0] s_bar_rresp_o;

  // firmware slave
  logic s_fw_awvalid_i = 1'b0;
  logic s_fw_awready_o;
  logic [FW_ADDR_W-1:0] s_fw_awaddr_i = '0;
  logic [2:0] s_fw_awprot_i = '0;
  logic s_fw_wvalid_i = 1'b0;
  logic s_fw_wready_o;
  logic [LITE_DATA_W-1:0] s_fw_wdata_i = '0;
  logic [3:0] s_fw_wstrb_i = '0;
  logic s_fw_bvalid_o;
  logic s_fw_bready_i = 1'b1;
  logic [1:0] s_fw_bresp_o;
  logic s_fw_arvalid_i = 1'b0;
  logic s_fw_arready_o;
  logic [FW_ADDR_W-1:0] s_fw_araddr_i = '0;
  logic [2:0] s_fw_arprot_i = '0;
  logic s_fw_rvalid_o;
  logic s_fw_rready_i = 1'b1;
  logic [LITE_DATA_W-1:0] s_fw_rdata_o;
  logic [1:0] s_fw_rresp_o;
  logic fw_irq_o;

  // host master
  logic m_host_awvalid_o;
  logic m_host_awready_i = 1'b0;
  logic [HOST_ID_W-1:0] m_host_awid_o;
  logic [HOST_ADDR_W-1:0] m_host_awaddr_o;
  logic [7:0] m_host_awlen_o;
  logic [2:0] m_host_awsize_o;
  logic [1:0] m_host_awburst_o;
  logic [3:0] m_host_awcache_o;
  logic [2:0] m_host_awprot_o;
  logic [HOST_USER_W-1:0] m_host_awuser_o;
  logic m_host_wvalid_o;
  logic m_host_wready_i = 1'b0;
  logic [HOST_DATA_W-1:0] m_host_wdata_o;
  logic [HOST_STRB_W-1:0] m_host_wstrb_o;
  logic m_host_wlast_o;
  logic m_host_bvalid_i = 1'b0;
  logic m_host_bready_o;
  logic [HOST_ID_W-1:0] m_host_bid_i = '0;
  logic [1:0] m_host_bresp_i = '0;
  logic m_host_arvalid_o;
  logic m_host_arready_i = 1'b0;
  logic [HOST_ID_W-1:0] m_host_arid_o;
  logic [HOST_ADDR_W-1:0] m_host_araddr_o;
  logic [7:0] m_host_arlen_o;
  logic [2:0] m_host_arsize_o;
  logic [1:0] m_host_arburst_o;
  logic [3:0] m_host_arcache_o;
  logic [2:0] m_host_arprot_o;
  logic [HOST_USER_W-1:0] m_host_aruser_o;
  logic m_host_rvalid_i = 1'b0;
  logic m_host_rready_o;
  logic [HOST_ID_W-1:0] m_host_rid_i = '0;
  logic [HOST_DATA_W-1:0] m_host_rdata_i = '0;
  logic [1:0] m_host_rresp_i = '0;
  logic m_host_rlast_i = 1'b0;

  // pcie function state
  logic [NUM_FN-1:0] pcie_bme_i = '0;
  logic [NUM_FN-1:0] pcie_msix_en_i = '0;
  logic [NUM_FN-1:0] pcie_msix_fmask_i = '0;
  logic [NUM_FN-1:0] flr_i = '0;
  logic [NUM_FN-1:0] flr_done_o;

  // back-end command and completion
  logic be_cmd_valid_o;
  logic be_cmd_ready_i = 1'b0;
  hal_be_cmd_t be_cmd_o;
  logic be_cpl_valid_i = 1'b0;
  logic be_cpl_ready_o;
  hal_be_cpl_t be_cpl_i = '0;

  // back-end write-data stream
  logic be_wr_tvalid_o;
  logic be_wr_tready_i = 1'b0;
  logic [HOST_DATA_W-1:0] be_wr_tdata_o;
  logic [HOST_STRB_W-1:0] be_wr_tkeep_o;
  logic [TAG_W-1:0] be_wr_tid_o;
  hal_be_wr_user_t be_wr_tuser_o;
  logic be_wr_tlast_o;

  // back-end read-data stream
  logic be_rd_tvalid_i = 1'b0;
  logic be_rd_tready_o;
  logic [HOST_DATA_W-1:0] be_rd_tdata_i = '0;
  logic [HOST_STRB_W-1:0] be_rd_tkeep_i = '0;
  logic [TAG_W-1:0] be_rd_tid_i = '0;
  hal_be_rd_user_t be_rd_tuser_i = '0;
  logic be_rd_tlast_i = 1'b0;

  // write-buffer credits
  logic be_credit_valid_i = 1'b0;
  logic [BE_CREDIT_W-1:0] be_credit_count_i = '0;

  // reclaim unit handle status
  logic be_ruh_valid_i = 1'b0;
  logic be_ruh_ready_o;
  hal_ruh_update_t be_ruh_i = '0;

  // host memory buffer access
  logic hmb_req_valid_i = 1'b0;
  logic hmb_req_ready_o;
  hal_hmb_req_t hmb_req_i = '0;
  logic hmb_wdata_valid_i = 1'b0;
  logic hmb_wdata_ready_o;
  hal_hmb_wbeat_t hmb_wdata_i = '0;
  logic hmb_rdata_valid_o;
  logic hmb_rdata_ready_i = 1'b1;
  hal_hmb_rbeat_t hmb_rdata_o;
  logic hmb_wrsp_valid_o;
  logic hmb_wrsp_ready_i = 1'b1;
  hal_hmb_wrsp_t hmb_wrsp_o;

  // power manager
  logic pm_req_o;
  logic [PS_W-1:0] pm_ps_o;
  logic pm_ack_i = 1'b0;

  // thermal sensor
  logic temp_valid_i = 1'b0;
  logic [TEMP_W-1:0] temp_kelvin_i = '0;

  hal_top dut (.*);

  initial begin
    clk_i = 1'b0;
    forever #1389 clk_i = ~clk_i;
  end

  int unsigned checked;
  int unsigned unknown;

  `define CHECK_KNOWN(port) \
    checked++; \
    if ($isunknown(port)) begin \
      unknown++; \
      if (unknown <= 8) $error(`"port is %b in cycle %0d after reset`", port, cycle); \
    end

  // reset from an unknown state, then every control output must be known
  initial begin
    checked = 0;
    unknown = 0;
    rst_ni  = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    #100 rst_ni = 1'b1;

    // control outputs only, since addresses, data and responses are qualified by a valid
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk_i);
      `CHECK_KNOWN(s_bar_awready_o)
      `CHECK_KNOWN(s_bar_wready_o)
      `CHECK_KNOWN(s_bar_bvalid_o)
      `CHECK_KNOWN(s_bar_arready_o)
      `CHECK_KNOWN(s_bar_rvalid_o)
      `CHECK_KNOWN(s_fw_awready_o)
      `CHECK_KNOWN(s_fw_wready_o)
      `CHECK_KNOWN(s_fw_bvalid_o)
      `CHECK_KNOWN(s_fw_arready_o)
      `CHECK_KNOWN(s_fw_rvalid_o)
      `CHECK_KNOWN(fw_irq_o)
      `CHECK_KNOWN(m_host_awvalid_o)
      `CHECK_KNOWN(m_host_wvalid_o)
      `CHECK_KNOWN(m_host_bready_o)
      `CHECK_KNOWN(m_host_arvalid_o)
      `CHECK_KNOWN(m_host_rready_o)
      `CHECK_KNOWN(flr_done_o)
      `CHECK_KNOWN(be_cmd_valid_o)
      `CHECK_KNOWN(be_cpl_ready_o)
      `CHECK_KNOWN(be_wr_tvalid_o)
      `CHECK_KNOWN(be_rd_tready_o)
      `CHECK_KNOWN(be_ruh_ready_o)
      `CHECK_KNOWN(hmb_req_ready_o)
      `CHECK_KNOWN(hmb_wdata_ready_o)
      `CHECK_KNOWN(hmb_rdata_valid_o)
      `CHECK_KNOWN(hmb_wrsp_valid_o)
      `CHECK_KNOWN(pm_req_o)
      `CHECK_KNOWN(pm_ps_o)
    end

    if (unknown == 0) begin
      $display("TEST PASSED, %0d control outputs known for %0d cycles", checked / CheckCycles,
               CheckCycles);
    end else begin
      $display("TEST FAILED, %0d unknown control output samples", unknown);
    end
    $finish;
  end

  `undef CHECK_KNOWN
endmodule
