module hal_gate_reset_tb;
  import hal_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic clk;
  logic rst_n;

  // controls
  logic s_bar_awready;
  logic s_bar_wready;
  logic s_bar_bvalid;
  logic s_bar_arready;
  logic s_bar_rvalid;
  logic s_fw_awready;
  logic s_fw_wready;
  logic s_fw_bvalid;
  logic s_fw_arready;
  logic s_fw_rvalid;
  logic fw_irq;
  logic m_host_awvalid;
  logic m_host_wvalid;
  logic m_host_bready;
  logic m_host_arvalid;
  logic m_host_rready;
  logic [NUM_FN-1:0] flr_done;
  logic be_cmd_valid;
  logic be_cpl_ready;
  logic be_wr_tvalid;
  logic be_rd_tready;
  logic pm_req;

  // data, left unchecked
  logic [1:0] s_bar_bresp;
  logic [LITE_DATA_W-1:0] s_bar_rdata;
  logic [1:0] s_bar_rresp;
  logic [1:0] s_fw_bresp;
  logic [LITE_DATA_W-1:0] s_fw_rdata;
  logic [1:0] s_fw_rresp;
  logic [HOST_ID_W-1:0] m_host_awid;
  logic [HOST_ADDR_W-1:0] m_host_awaddr;
  logic [7:0] m_host_awlen;
  logic [2:0] m_host_awsize;
  logic [1:0] m_host_awburst;
  logic [3:0] m_host_awcache;
  logic [2:0] m_host_awprot;
  logic [HOST_USER_W-1:0] m_host_awuser;
  logic [HOST_DATA_W-1:0] m_host_wdata;
  logic [HOST_STRB_W-1:0] m_host_wstrb;
  logic m_host_wlast;
  logic [HOST_ID_W-1:0] m_host_arid;
  logic [HOST_ADDR_W-1:0] m_host_araddr;
  logic [7:0] m_host_arlen;
  logic [2:0] m_host_arsize;
  logic [1:0] m_host_arburst;
  logic [3:0] m_host_arcache;
  logic [2:0] m_host_arprot;
  logic [HOST_USER_W-1:0] m_host_aruser;
  hal_be_cmd_t be_cmd;
  logic [HOST_DATA_W-1:0] be_wr_tdata;
  logic [HOST_STRB_W-1:0] be_wr_tkeep;
  logic [TAG_W-1:0] be_wr_tid;
  hal_be_wr_user_t be_wr_tuser;
  logic be_wr_tlast;
  logic [PS_W-1:0] pm_ps;

  logic [31:0] controls;
  assign controls = {
    s_bar_awready,
    s_bar_wready,
    s_bar_bvalid,
    s_bar_arready,
    s_bar_rvalid,
    s_fw_awready,
    s_fw_wready,
    s_fw_bvalid,
    s_fw_arready,
    s_fw_rvalid,
    fw_irq,
    m_host_awvalid,
    m_host_wvalid,
    m_host_bready,
    m_host_arvalid,
    m_host_rready,
    be_cmd_valid,
    be_cpl_ready,
    be_wr_tvalid,
    be_rd_tready,
    pm_req,
    11'd0
  };

  hal_top dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_bar_awvalid_i  (1'b0),
      .s_bar_awready_o  (s_bar_awready),
      .s_bar_awaddr_i   ('0),
      .s_bar_awprot_i   ('0),
      .s_bar_wvalid_i   (1'b0),
      .s_bar_wready_o   (s_bar_wready),
      .s_bar_wdata_i    ('0),
      .s_bar_wstrb_i    ('0),
      .s_bar_bvalid_o   (s_bar_bvalid),
      .s_bar_bready_i   (1'b1),
      .s_bar_bresp_o    (s_bar_bresp),
      .s_bar_arvalid_i  (1'b0),
      .s_bar_arready_o  (s_bar_arready),
      .s_bar_araddr_i   ('0),
      .s_bar_arprot_i   ('0),
      .s_bar_rvalid_o   (s_bar_rvalid),
      .s_bar_rready_i   (1'b1),
      .s_bar_rdata_o    (s_bar_rdata),
      .s_bar_rresp_o    (s_bar_rresp),
      .s_fw_awvalid_i   (1'b0),
      .s_fw_awready_o   (s_fw_awready),
      .s_fw_awaddr_i    ('0),
      .s_fw_awprot_i    ('0),
      .s_fw_wvalid_i    (1'b0),
      .s_fw_wready_o    (s_fw_wready),
      .s_fw_wdata_i     ('0),
      .s_fw_wstrb_i     ('0),
      .s_fw_bvalid_o    (s_fw_bvalid),
      .s_fw_bready_i    (1'b1),
      .s_fw_bresp_o     (s_fw_bresp),
      .s_fw_arvalid_i   (1'b0),
      .s_fw_arready_o   (s_fw_arready),
      .s_fw_araddr_i    ('0),
      .s_fw_arprot_i    ('0),
      .s_fw_rvalid_o    (s_fw_rvalid),
      .s_fw_rready_i    (1'b1),
      .s_fw_rdata_o     (s_fw_rdata),
      .s_fw_rresp_o     (s_fw_rresp),
      .fw_irq_o         (fw_irq),
      .m_host_awvalid_o (m_host_awvalid),
      .m_host_awready_i (1'b0),
      .m_host_awid_o    (m_host_awid),
      .m_host_awaddr_o  (m_host_awaddr),
      .m_host_awlen_o   (m_host_awlen),
      .m_host_awsize_o  (m_host_awsize),
      .m_host_awburst_o (m_host_awburst),
      .m_host_awcache_o (m_host_awcache),
      .m_host_awprot_o  (m_host_awprot),
      .m_host_awuser_o  (m_host_awuser),
      .m_host_wvalid_o  (m_host_wvalid),
      .m_host_wready_i  (1'b0),
      .m_host_wdata_o   (m_host_wdata),
      .m_host_wstrb_o   (m_host_wstrb),
      .m_host_wlast_o   (m_host_wlast),
      .m_host_bvalid_i  (1'b0),
      .m_host_bready_o  (m_host_bready),
      .m_host_bid_i     ('0),
      .m_host_bresp_i   ('0),
      .m_host_arvalid_o (m_host_arvalid),
      .m_host_arready_i (1'b0),
      .m_host_arid_o    (m_host_arid),
      .m_host_araddr_o  (m_host_araddr),
      .m_host_arlen_o   (m_host_arlen),
      .m_host_arsize_o  (m_host_arsize),
      .m_host_arburst_o (m_host_arburst),
      .m_host_arcache_o (m_host_arcache),
      .m_host_arprot_o  (m_host_arprot),
      .m_host_aruser_o  (m_host_aruser),
      .m_host_rvalid_i  (1'b0),
      .m_host_rready_o  (m_host_rready),
      .m_host_rid_i     ('0),
      .m_host_rdata_i   ('0),
      .m_host_rresp_i   ('0),
      .m_host_rlast_i   (1'b0),
      .pcie_bme_i       ('0),
      .pcie_msix_en_i   ('0),
      .pcie_msix_fmask_i('0),
      .flr_i            ('0),
      .flr_done_o       (flr_done),
      .be_cmd_valid_o   (be_cmd_valid),
      .be_cmd_ready_i   (1'b0),
      .be_cmd_o         (be_cmd),
      .be_cpl_valid_i   (1'b0),
      .be_cpl_ready_o   (be_cpl_ready),
      .be_cpl_i         ('0),
      .be_wr_tvalid_o   (be_wr_tvalid),
      .be_wr_tready_i   (1'b0),
      .be_wr_tdata_o    (be_wr_tdata),
      .be_wr_tkeep_o    (be_wr_tkeep),
      .be_wr_tid_o      (be_wr_tid),
      .be_wr_tuser_o    (be_wr_tuser),
      .be_wr_tlast_o    (be_wr_tlast),
      .be_rd_tvalid_i   (1'b0),
      .be_rd_tready_o   (be_rd_tready),
      .be_rd_tdata_i    ('0),
      .be_rd_tkeep_i    ('0),
      .be_rd_tid_i      ('0),
      .be_rd_tuser_i    ('0),
      .be_rd_tlast_i    (1'b0),
      .be_credit_valid_i(1'b0),
      .be_credit_count_i('0),
      .pm_req_o         (pm_req),
      .pm_ps_o          (pm_ps),
      .pm_ack_i         (1'b0),
      .temp_valid_i     (1'b0),
      .temp_kelvin_i    ('0)
  );

  initial begin
    clk = 1'b0;
    forever #1389 clk = ~clk;
  end

  // reset from unknown state, then every control output must be known
  initial begin
    int unsigned errors;
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #100 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls) || $isunknown(flr_done)) begin
        errors++;
        if (errors <= 4) begin
          $error("cycle %0d after reset: unknown control output %b flr_done %b", cycle, controls,
                 flr_done);
        end
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED, %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end
endmodule
