module hal_tb;
  import hal_pkg::*;
  import hal_tb_pkg::*;

  logic clk;
  logic rst_n;

  // bar slave
  logic s_bar_awvalid;
  logic s_bar_awready;
  logic [BAR_ADDR_W-1:0] s_bar_awaddr;
  logic [2:0] s_bar_awprot;
  logic s_bar_wvalid;
  logic s_bar_wready;
  logic [LITE_DATA_W-1:0] s_bar_wdata;
  logic [3:0] s_bar_wstrb;
  logic s_bar_bvalid;
  logic s_bar_bready;
  logic [1:0] s_bar_bresp;
  logic s_bar_arvalid;
  logic s_bar_arready;
  logic [BAR_ADDR_W-1:0] s_bar_araddr;
  logic [2:0] s_bar_arprot;
  logic s_bar_rvalid;
  logic s_bar_rready;
  logic [LITE_DATA_W-1:0] s_bar_rdata;
  logic [1:0] s_bar_rresp;

  // firmware slave
  logic s_fw_awvalid;
  logic s_fw_awready;
  logic [FW_ADDR_W-1:0] s_fw_awaddr;
  logic [2:0] s_fw_awprot;
  logic s_fw_wvalid;
  logic s_fw_wready;
  logic [LITE_DATA_W-1:0] s_fw_wdata;
  logic [3:0] s_fw_wstrb;
  logic s_fw_bvalid;
  logic s_fw_bready;
  logic [1:0] s_fw_bresp;
  logic s_fw_arvalid;
  logic s_fw_arready;
  logic [FW_ADDR_W-1:0] s_fw_araddr;
  logic [2:0] s_fw_arprot;
  logic s_fw_rvalid;
  logic s_fw_rready;
  logic [LITE_DATA_W-1:0] s_fw_rdata;
  logic [1:0] s_fw_rresp;
  logic fw_irq;

  // host master
  logic m_host_awvalid;
  logic m_host_awready;
  logic [HOST_ID_W-1:0] m_host_awid;
  logic [HOST_ADDR_W-1:0] m_host_awaddr;
  logic [7:0] m_host_awlen;
  logic [2:0] m_host_awsize;
  logic [1:0] m_host_awburst;
  logic [3:0] m_host_awcache;
  logic [2:0] m_host_awprot;
  logic [HOST_USER_W-1:0] m_host_awuser;
  logic m_host_wvalid;
  logic m_host_wready;
  logic [HOST_DATA_W-1:0] m_host_wdata;
  logic [HOST_STRB_W-1:0] m_host_wstrb;
  logic m_host_wlast;
  logic m_host_bvalid;
  logic m_host_bready;
  logic [HOST_ID_W-1:0] m_host_bid;
  logic [1:0] m_host_bresp;
  logic m_host_arvalid;
  logic m_host_arready;
  logic [HOST_ID_W-1:0] m_host_arid;
  logic [HOST_ADDR_W-1:0] m_host_araddr;
  logic [7:0] m_host_arlen;
  logic [2:0] m_host_arsize;
  logic [1:0] m_host_arburst;
  logic [3:0] m_host_arcache;
  logic [2:0] m_host_arprot;
  logic [HOST_USER_W-1:0] m_host_aruser;
  logic m_host_rvalid;
  logic m_host_rready;
  logic [HOST_ID_W-1:0] m_host_rid;
  logic [HOST_DATA_W-1:0] m_host_rdata;
  logic [1:0] m_host_rresp;
  logic m_host_rlast;

  // pcie function state
  logic [NUM_FN-1:0] pcie_bme;
  logic [NUM_FN-1:0] pcie_msix_en;
  logic [NUM_FN-1:0] pcie_msix_fmask;
  logic [NUM_FN-1:0] pcie_flr;
  logic [NUM_FN-1:0] pcie_flr_done;

  // back end
  logic be_cmd_valid;
  logic be_cmd_ready;
  hal_be_cmd_t be_cmd;
  logic be_cpl_valid;
  logic be_cpl_ready;
  hal_be_cpl_t be_cpl;
  logic be_wr_tvalid;
  logic be_wr_tready;
  logic [HOST_DATA_W-1:0] be_wr_tdata;
  logic [HOST_STRB_W-1:0] be_wr_tkeep;
  logic [TAG_W-1:0] be_wr_tid;
  hal_be_wr_user_t be_wr_tuser;
  logic be_wr_tlast;
  logic be_rd_tvalid;
  logic be_rd_tready;
  logic [HOST_DATA_W-1:0] be_rd_tdata;
  logic [HOST_STRB_W-1:0] be_rd_tkeep;
  logic [TAG_W-1:0] be_rd_tid;
  hal_be_rd_user_t be_rd_tuser;
  logic be_rd_tlast;
  logic be_credit_valid;
  logic [BE_CREDIT_W-1:0] be_credit_count;
  logic be_ruh_valid;
  logic be_ruh_ready;
  hal_ruh_update_t be_ruh;
  logic hmb_req_valid;
  logic hmb_req_ready;
  hal_hmb_req_t hmb_req;
  logic hmb_wdata_valid;
  logic hmb_wdata_ready;
  hal_hmb_wbeat_t hmb_wdata;
  logic hmb_rdata_valid;
  logic hmb_rdata_ready;
  hal_hmb_rbeat_t hmb_rdata;
  logic hmb_wrsp_valid;
  logic hmb_wrsp_ready;
  hal_hmb_wrsp_t hmb_wrsp;

  // power and thermal
  logic pm_req;
  logic [PS_W-1:0] pm_ps;
  logic pm_ack;
  logic temp_valid;
  logic [TEMP_W-1:0] temp_kelvin;

  hal_top dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_bar_awvalid_i  (s_bar_awvalid),
    .s_bar_awready_o  (s_bar_awready),
    .s_bar_awaddr_i   (s_bar_awaddr),
    .s_bar_awprot_i   (s_bar_awprot),
    .s_bar_wvalid_i   (s_bar_wvalid),
    .s_bar_wready_o   (s_bar_wready),
    .s_bar_wdata_i    (s_bar_wdata),
    .s_bar_wstrb_i    (s_bar_wstrb),
    .s_bar_bvalid_o   (s_bar_bvalid),
    .s_bar_bready_i   (s_bar_bready),
    .s_bar_bresp_o    (s_bar_bresp),
    .s_bar_arvalid_i  (s_bar_arvalid),
    .s_bar_arready_o  (s_bar_arready),
    .s_bar_araddr_i   (s_bar_araddr),
    .s_bar_arprot_i   (s_bar_arprot),
    .s_bar_rvalid_o   (s_bar_rvalid),
    .s_bar_rready_i   (s_bar_rready),
    .s_bar_rdata_o    (s_bar_rdata),
    .s_bar_rresp_o    (s_bar_rresp),
    .s_fw_awvalid_i   (s_fw_awvalid),
    .s_fw_awready_o   (s_fw_awready),
    .s_fw_awaddr_i    (s_fw_awaddr),
    .s_fw_awprot_i    (s_fw_awprot),
    .s_fw_wvalid_i    (s_fw_wvalid),
    .s_fw_wready_o    (s_fw_wready),
    .s_fw_wdata_i     (s_fw_wdata),
    .s_fw_wstrb_i     (s_fw_wstrb),
    .s_fw_bvalid_o    (s_fw_bvalid),
    .s_fw_bready_i    (s_fw_bready),
    .s_fw_bresp_o     (s_fw_bresp),
    .s_fw_arvalid_i   (s_fw_arvalid),
    .s_fw_arready_o   (s_fw_arready),
    .s_fw_araddr_i    (s_fw_araddr),
    .s_fw_arprot_i    (s_fw_arprot),
    .s_fw_rvalid_o    (s_fw_rvalid),
    .s_fw_rready_i    (s_fw_rready),
    .s_fw_rdata_o     (s_fw_rdata),
    .s_fw_rresp_o     (s_fw_rresp),
    .fw_irq_o         (fw_irq),
    .m_host_awvalid_o (m_host_awvalid),
    .m_host_awready_i (m_host_awready),
    .m_host_awid_o    (m_host_awid),
    .m_host_awaddr_o  (m_host_awaddr),
    .m_host_awlen_o   (m_host_awlen),
    .m_host_awsize_o  (m_host_awsize),
    .m_host_awburst_o (m_host_awburst),
    .m_host_awcache_o (m_host_awcache),
    .m_host_awprot_o  (m_host_awprot),
    .m_host_awuser_o  (m_host_awuser),
    .m_host_wvalid_o  (m_host_wvalid),
    .m_host_wready_i  (m_host_wready),
    .m_host_wdata_o   (m_host_wdata),
    .m_host_wstrb_o   (m_host_wstrb),
    .m_host_wlast_o   (m_host_wlast),
    .m_host_bvalid_i  (m_host_bvalid),
    .m_host_bready_o  (m_host_bready),
    .m_host_bid_i     (m_host_bid),
    .m_host_bresp_i   (m_host_bresp),
    .m_host_arvalid_o (m_host_arvalid),
    .m_host_arready_i (m_host_arready),
    .m_host_arid_o    (m_host_arid),
    .m_host_araddr_o  (m_host_araddr),
    .m_host_arlen_o   (m_host_arlen),
    .m_host_arsize_o  (m_host_arsize),
    .m_host_arburst_o (m_host_arburst),
    .m_host_arcache_o (m_host_arcache),
    .m_host_arprot_o  (m_host_arprot),
    .m_host_aruser_o  (m_host_aruser),
    .m_host_rvalid_i  (m_host_rvalid),
    .m_host_rready_o  (m_host_rready),
    .m_host_rid_i     (m_host_rid),
    .m_host_rdata_i   (m_host_rdata),
    .m_host_rresp_i   (m_host_rresp),
    .m_host_rlast_i   (m_host_rlast),
    .pcie_bme_i       (pcie_bme),
    .pcie_msix_en_i   (pcie_msix_en),
    .pcie_msix_fmask_i(pcie_msix_fmask),
    .flr_i            (pcie_flr),
    .flr_done_o       (pcie_flr_done),
    .be_cmd_valid_o   (be_cmd_valid),
    .be_cmd_ready_i   (be_cmd_ready),
    .be_cmd_o         (be_cmd),
    .be_cpl_valid_i   (be_cpl_valid),
    .be_cpl_ready_o   (be_cpl_ready),
    .be_cpl_i         (be_cpl),
    .be_wr_tvalid_o   (be_wr_tvalid),
    .be_wr_tready_i   (be_wr_tready),
    .be_wr_tdata_o    (be_wr_tdata),
    .be_wr_tkeep_o    (be_wr_tkeep),
    .be_wr_tid_o      (be_wr_tid),
    .be_wr_tuser_o    (be_wr_tuser),
    .be_wr_tlast_o    (be_wr_tlast),
    .be_rd_tvalid_i   (be_rd_tvalid),
    .be_rd_tready_o   (be_rd_tready),
    .be_rd_tdata_i    (be_rd_tdata),
    .be_rd_tkeep_i    (be_rd_tkeep),
    .be_rd_tid_i      (be_rd_tid),
    .be_rd_tuser_i    (be_rd_tuser),
    .be_rd_tlast_i    (be_rd_tlast),
    .be_credit_valid_i(be_credit_valid),
    .be_credit_count_i(be_credit_count),
    .be_ruh_valid_i   (be_ruh_valid),
    .be_ruh_ready_o   (be_ruh_ready),
    .be_ruh_i         (be_ruh),
    .hmb_req_valid_i  (hmb_req_valid),
    .hmb_req_ready_o  (hmb_req_ready),
    .hmb_req_i        (hmb_req),
    .hmb_wdata_valid_i(hmb_wdata_valid),
    .hmb_wdata_ready_o(hmb_wdata_ready),
    .hmb_wdata_i      (hmb_wdata),
    .hmb_rdata_valid_o(hmb_rdata_valid),
    .hmb_rdata_ready_i(hmb_rdata_ready),
    .hmb_rdata_o      (hmb_rdata),
    .hmb_wrsp_valid_o (hmb_wrsp_valid),
    .hmb_wrsp_ready_i (hmb_wrsp_ready),
    .hmb_wrsp_o       (hmb_wrsp),
    .pm_req_o         (pm_req),
    .pm_ps_o          (pm_ps),
    .pm_ack_i         (pm_ack),
    .temp_valid_i     (temp_valid),
    .temp_kelvin_i    (temp_kelvin)
  );

  hal_tb_lite #(
    .ADDR_W(BAR_ADDR_W),
    .NAME  ("bar slave")
  ) host_bar (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awvalid_o(s_bar_awvalid),
    .awready_i(s_bar_awready),
    .awaddr_o (s_bar_awaddr),
    .awprot_o (s_bar_awprot),
    .wvalid_o (s_bar_wvalid),
    .wready_i (s_bar_wready),
    .wdata_o  (s_bar_wdata),
    .wstrb_o  (s_bar_wstrb),
    .bvalid_i (s_bar_bvalid),
    .bready_o (s_bar_bready),
    .bresp_i  (s_bar_bresp),
    .arvalid_o(s_bar_arvalid),
    .arready_i(s_bar_arready),
    .araddr_o (s_bar_araddr),
    .arprot_o (s_bar_arprot),
    .rvalid_i (s_bar_rvalid),
    .rready_o (s_bar_rready),
    .rdata_i  (s_bar_rdata),
    .rresp_i  (s_bar_rresp)
  );

  hal_tb_lite #(
    .ADDR_W(FW_ADDR_W),
    .NAME  ("firmware slave")
  ) fw_bus (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awvalid_o(s_fw_awvalid),
    .awready_i(s_fw_awready),
    .awaddr_o (s_fw_awaddr),
    .awprot_o (s_fw_awprot),
    .wvalid_o (s_fw_wvalid),
    .wready_i (s_fw_wready),
    .wdata_o  (s_fw_wdata),
    .wstrb_o  (s_fw_wstrb),
    .bvalid_i (s_fw_bvalid),
    .bready_o (s_fw_bready),
    .bresp_i  (s_fw_bresp),
    .arvalid_o(s_fw_arvalid),
    .arready_i(s_fw_arready),
    .araddr_o (s_fw_araddr),
    .arprot_o (s_fw_arprot),
    .rvalid_i (s_fw_rvalid),
    .rready_o (s_fw_rready),
    .rdata_i  (s_fw_rdata),
    .rresp_i  (s_fw_rresp)
  );

  hal_tb_host_mem mem (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awvalid_i(m_host_awvalid),
    .awready_o(m_host_awready),
    .awid_i   (m_host_awid),
    .awaddr_i (m_host_awaddr),
    .awlen_i  (m_host_awlen),
    .awsize_i (m_host_awsize),
    .awburst_i(m_host_awburst),
    .awcache_i(m_host_awcache),
    .awprot_i (m_host_awprot),
    .awuser_i (m_host_awuser),
    .wvalid_i (m_host_wvalid),
    .wready_o (m_host_wready),
    .wdata_i  (m_host_wdata),
    .wstrb_i  (m_host_wstrb),
    .wlast_i  (m_host_wlast),
    .bvalid_o (m_host_bvalid),
    .bready_i (m_host_bready),
    .bid_o    (m_host_bid),
    .bresp_o  (m_host_bresp),
    .arvalid_i(m_host_arvalid),
    .arready_o(m_host_arready),
    .arid_i   (m_host_arid),
    .araddr_i (m_host_araddr),
    .arlen_i  (m_host_arlen),
    .arsize_i (m_host_arsize),
    .arburst_i(m_host_arburst),
    .arcache_i(m_host_arcache),
    .arprot_i (m_host_arprot),
    .aruser_i (m_host_aruser),
    .rvalid_o (m_host_rvalid),
    .rready_i (m_host_rready),
    .rid_o    (m_host_rid),
    .rdata_o  (m_host_rdata),
    .rresp_o  (m_host_rresp),
    .rlast_o  (m_host_rlast),
    .bme_i    (pcie_bme)
  );

  hal_tb_backend be (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cmd_valid_i   (be_cmd_valid),
    .cmd_ready_o   (be_cmd_ready),
    .cmd_i         (be_cmd),
    .cpl_valid_o   (be_cpl_valid),
    .cpl_ready_i   (be_cpl_ready),
    .cpl_o         (be_cpl),
    .wr_tvalid_i   (be_wr_tvalid),
    .wr_tready_o   (be_wr_tready),
    .wr_tdata_i    (be_wr_tdata),
    .wr_tkeep_i    (be_wr_tkeep),
    .wr_tid_i      (be_wr_tid),
    .wr_tuser_i    (be_wr_tuser),
    .wr_tlast_i    (be_wr_tlast),
    .rd_tvalid_o   (be_rd_tvalid),
    .rd_tready_i   (be_rd_tready),
    .rd_tdata_o    (be_rd_tdata),
    .rd_tkeep_o    (be_rd_tkeep),
    .rd_tid_o      (be_rd_tid),
    .rd_tuser_o    (be_rd_tuser),
    .rd_tlast_o    (be_rd_tlast),
    .credit_valid_o(be_credit_valid),
    .credit_count_o(be_credit_count),
    .ruh_valid_o   (be_ruh_valid),
    .ruh_ready_i   (be_ruh_ready),
    .ruh_o         (be_ruh),
    .flr_done_i    (pcie_flr_done)
  );

  hal_tb_hmb_port hmb_port (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_valid_o  (hmb_req_valid),
    .req_ready_i  (hmb_req_ready),
    .req_o        (hmb_req),
    .wdata_valid_o(hmb_wdata_valid),
    .wdata_ready_i(hmb_wdata_ready),
    .wdata_o      (hmb_wdata),
    .rdata_valid_i(hmb_rdata_valid),
    .rdata_ready_o(hmb_rdata_ready),
    .rdata_i      (hmb_rdata),
    .wrsp_valid_i (hmb_wrsp_valid),
    .wrsp_ready_o (hmb_wrsp_ready),
    .wrsp_i       (hmb_wrsp)
  );

  hal_tb_cover port_cover (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .bar_awvalid_i (s_bar_awvalid),
    .bar_awready_i (s_bar_awready),
    .bar_awaddr_i  (s_bar_awaddr),
    .bar_wvalid_i  (s_bar_wvalid),
    .bar_wready_i  (s_bar_wready),
    .bar_wdata_i   (s_bar_wdata),
    .host_arvalid_i(m_host_arvalid),
    .host_arready_i(m_host_arready),
    .host_arid_i   (m_host_arid),
    .host_araddr_i (m_host_araddr),
    .host_rvalid_i (m_host_rvalid),
    .host_rready_i (m_host_rready),
    .host_rid_i    (m_host_rid),
    .host_rdata_i  (m_host_rdata),
    .host_rresp_i  (m_host_rresp),
    .host_rlast_i  (m_host_rlast),
    .host_awvalid_i(m_host_awvalid),
    .host_awready_i(m_host_awready),
    .host_awaddr_i (m_host_awaddr),
    .host_awlen_i  (m_host_awlen),
    .host_wvalid_i (m_host_wvalid),
    .host_wready_i (m_host_wready),
    .host_wdata_i  (m_host_wdata),
    .host_wstrb_i  (m_host_wstrb),
    .flr_i         (pcie_flr),
    .pm_req_i      (pm_req),
    .pm_ps_i       (pm_ps),
    .pm_ack_i      (pm_ack),
    .temp_valid_i  (temp_valid),
    .temp_kelvin_i (temp_kelvin),
    .be_cmd_valid_i(be_cmd_valid),
    .be_cmd_ready_i(be_cmd_ready),
    .be_cmd_i      (be_cmd)
  );

  // clock, reset and cycle count

  longint unsigned max_cycles;
  int reset_cycles;
  bit rst_driven;

  initial begin
    model = new();
    host_memory = new();
    mem.mem = host_memory;
    clk = 1'b0;
    // reset falls after time 0 so that the asynchronous reset sees an edge
    // in a simulator that starts every variable at a known value
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    forever #1 clk = !clk;
  end

  // host and firmware models, as classes so that their tasks compile once
  // instead of into every test that calls them

  typedef class hal_tb_pi_check;
  hal_tb_pi_check pi_check;

  `include "hal_tb_host.svh"
  `include "hal_tb_fw.svh"

  hal_tb_host host;
  hal_tb_fw fw;

  `include "hal_tb_pi.svh"

  initial begin
    pcie_bme = '0;
    pcie_msix_en = '0;
    pcie_msix_fmask = '0;
    pcie_flr = '0;
    wait (model != null);
    host = new();
    fw = new();
    host.start();
    fw.start();
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_cycles <= 0;
    else if (reset_cycles < 1000) reset_cycles <= reset_cycles + 1;
  end

  task automatic apply_reset(int cycles = 10);
    @(posedge clk);
    rst_n <= 1'b0;
    model.hmb.power_on();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // power manager: acknowledges each request after a random delay
  int unsigned pm_delay_min = 5;
  int unsigned pm_delay_max = 200;
  int pm_countdown;
  int pm_holdoff;
  bit pm_busy;
  int pm_state;
  int pm_changes[$];
  longint unsigned pm_change_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      pm_ack <= 1'b0;
      pm_busy = 0;
      pm_holdoff = 0;
      pm_state = 0;
    end else begin
      pm_ack <= 1'b0;
      if (pm_holdoff > 0) pm_holdoff--;
      else if (pm_busy) begin
        if (!pm_req) pm_busy = 0;
        else if (pm_countdown == 0) begin
          pm_ack <= 1'b1;
          pm_busy = 0;
          pm_holdoff = 2;
          pm_state = pm_ps;
          pm_changes.push_back(pm_ps);
          pm_change_cycle.push_back(cycle);
          tb_debug($sformatf("power manager: ps %0d acknowledged", pm_ps));
        end else pm_countdown--;
      end else if (pm_req) begin
        pm_busy = 1;
        pm_countdown = $urandom_range(pm_delay_max, pm_delay_min);
      end
    end
  end

  task automatic sample_temperature(int kelvin);
    @(posedge clk);
    temp_valid <= 1'b1;
    temp_kelvin <= TEMP_W'(kelvin);
    @(posedge clk);
    temp_valid <= 1'b0;
  endtask

  initial begin
    temp_valid = 1'b0;
    temp_kelvin = TEMP_W'(300);
  end

  // ports are quiet while the block is in reset and two cycles after. The
  // first clock edge is left out under Verilator, because every flop starts
  // at a random value there and a reset that the block derives from rst_ni
  // may see no falling edge at time 0, so its flops are reset only at that
  // clock edge.
  bit first_edge_seen = 1'b0;
  // reset_cycles at the first edge with be_ruh_ready high after reset;
  // the port is ready from the fifth edge after rst_ni rises
  int be_ruh_ready_rise = -1;
  logic [22:0] quiet_outputs;

  assign quiet_outputs = {s_bar_awready, s_bar_wready, s_bar_arready, s_bar_bvalid, s_bar_rvalid,
                          s_fw_awready, s_fw_wready, s_fw_arready, s_fw_bvalid, s_fw_rvalid,
                          m_host_awvalid, m_host_wvalid, m_host_arvalid, be_cmd_valid,
                          be_cpl_ready, be_wr_tvalid, be_rd_tready, pm_req, be_ruh_ready,
                          hmb_req_ready, hmb_wdata_ready, hmb_rdata_valid, hmb_wrsp_valid};

  always @(posedge clk) begin
`ifdef VERILATOR
    if (first_edge_seen && (!rst_n || reset_cycles < 2)) begin
`else
    if (!rst_n || reset_cycles < 2) begin
`endif
      if (quiet_outputs != '0)
        tb_error($sformatf({"a ready or valid output is high during reset or in the two cycles ",
                            "after it: %b (s_bar_awready first, hmb_wrsp_valid last)"}, quiet_outputs));
    end
    if (rst_n && be_ruh_ready && be_ruh_ready_rise < 0) be_ruh_ready_rise = reset_cycles;
    if (!rst_n) be_ruh_ready_rise = -1;
    else if (be_ruh_ready != (reset_cycles >= 4))
      tb_error($sformatf("be_ruh_ready %0d in cycle %0d after reset", be_ruh_ready, reset_cycles));
    first_edge_seen = 1'b1;
  end

  // handshakes hold their payload until accepted
  property hold_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  assert property (hold_until_ready(m_host_arvalid, m_host_arready,
                                    {m_host_araddr, m_host_arid, m_host_arlen, m_host_aruser}))
  else tb_error("AR changed before accepted");
  assert property (hold_until_ready(m_host_awvalid, m_host_awready,
                                    {m_host_awaddr, m_host_awid, m_host_awlen, m_host_awuser}))
  else tb_error("AW changed before accepted");
  assert property (hold_until_ready(m_host_wvalid, m_host_wready,
                                    {m_host_wdata, m_host_wstrb, m_host_wlast}))
  else tb_error("W changed before accepted");
  assert property (hold_until_ready(be_ruh_valid, be_ruh_ready, be_ruh))
  else tb_error("be_ruh update changed before accepted");
  assert property (hold_until_ready(be_cmd_valid, be_cmd_ready, be_cmd))
  else tb_error("back-end command changed before accepted");
  assert property (hold_until_ready(be_wr_tvalid, be_wr_tready,
                                    {be_wr_tdata, be_wr_tkeep, be_wr_tid, be_wr_tuser, be_wr_tlast}))
  else tb_error("write stream beat changed before accepted");
  assert property (hold_until_ready(s_bar_rvalid, s_bar_rready, s_bar_rdata))
  else tb_error("BAR read data changed before accepted");
  assert property (hold_until_ready(s_fw_rvalid, s_fw_rready, s_fw_rdata))
  else tb_error("firmware read data changed before accepted");
  assert property (@(posedge clk) disable iff (!rst_n) s_bar_bvalid && !s_bar_bready |=> s_bar_bvalid)
  else tb_error("BAR write response dropped");
  assert property (@(posedge clk) disable iff (!rst_n) pm_req && !pm_ack |=> pm_req && $stable(pm_ps))
  else tb_error("power request changed before acknowledged");
  assert property (hold_until_ready(hmb_rdata_valid, hmb_rdata_ready, hmb_rdata))
  else tb_error("buffer read beat changed before accepted");
  assert property (hold_until_ready(hmb_wrsp_valid, hmb_wrsp_ready, hmb_wrsp))
  else tb_error("buffer write response changed before accepted");

  // a non-operational stay with HMNARE in effect runs from the request of
  // the state to the acknowledge of the operational state that ends it; no
  // plain buffer access may be on the host when it is requested
  int hmb_stay_requests;

  always @(posedge clk) begin
    if (!rst_n) mem.hmb_stay = 0;
    else begin
      if (pm_req && model.ps_nonop[pm_ps] && !mem.hmb_stay && model.hmb.hmnare) begin
        mem.hmb_stay = 1;
        hmb_stay_requests++;
        tb_check(mem.hmb_plain_outstanding() == 0,
                 $sformatf("PS%0d requested with %0d plain buffer accesses on the host", pm_ps,
                           mem.hmb_plain_outstanding()));
      end
      if (pm_ack && !model.ps_nonop[pm_ps]) mem.hmb_stay = 0;
    end
  end

  // common steps of the tests

  `include "hal_tb_steps.svh"
  `include "hal_tests_main.svh"
  `include "hal_tests_checks.svh"
  `include "hal_tests_errors.svh"
  `include "hal_tests_power.svh"
  `include "hal_tests_reset.svh"
  `include "hal_tests_perf.svh"
  `include "hal_tests_model.svh"
  `include "hal_tests_sgl.svh"
  `include "hal_tests_corners.svh"
  `include "hal_tests_cover.svh"
  `include "hal_tests_stress.svh"
  `include "hal_tests_fdp.svh"
  `include "hal_tests_fdp_stress.svh"
  `include "hmb_tests.svh"
  `include "hmb_tests_system.svh"
  `include "hal_tests_flood.svh"
  `include "hal_tests_pi.svh"
  `include "hal_tests_pi_perf.svh"
  `include "hal_tests_walk_rules.svh"
  `include "hal_tests_order.svh"
  `include "hal_tests_cpl_order.svh"
  `include "hal_tests_admin_order.svh"

  function automatic hal_test create_test(string name);
    hal_test test;
    test = select_main_test(name);
    if (test == null) test = select_checks_test(name);
    if (test == null) test = select_errors_test(name);
    if (test == null) test = select_power_test(name);
    if (test == null) test = select_reset_test(name);
    if (test == null) test = select_perf_test(name);
    if (test == null) test = select_model_test(name);
    if (test == null) test = select_sgl_test(name);
    if (test == null) test = select_corners_test(name);
    if (test == null) test = select_cover_test(name);
    if (test == null) test = select_stress_test(name);
    if (test == null) test = select_fdp_test(name);
    if (test == null) test = select_fdp_stress_test(name);
    if (test == null) test = select_hmb_test(name);
    if (test == null) test = select_hmb_system_test(name);
    if (test == null) test = select_flood_test(name);
    if (test == null) test = select_pi_test(name);
    if (test == null) test = select_pi_perf_test(name);
    if (test == null) test = select_walk_rules_test(name);
    if (test == null) test = select_order_test(name);
    if (test == null) test = select_cpl_order_test(name);
    if (test == null) test = select_admin_order_test(name);
    return test;
  endfunction

  string test_name;
  int unsigned seed;
  hal_test test;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "enable_identify";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    void'($urandom(seed));
    if ($value$plusargs("be_credits=%d", be.initial_credits)) ;
    $display("test %s seed %0d", test_name, seed);
    wait (host != null && fw != null);
    apply_reset();
    test = create_test(test_name);
    if (test == null) tb_error($sformatf("unknown test %s", test_name));
    else test.run();
    steps.finish_test();
  end

  initial begin
    do @(posedge clk); while (cycle < max_cycles);
    tb_error($sformatf("watchdog: test %s ran %0d cycles", test_name, max_cycles));
    steps.report_outstanding();
    $error("TEST FAILED");
    $finish;
  end

endmodule
