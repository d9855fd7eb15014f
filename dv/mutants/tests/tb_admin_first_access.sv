module tb_admin_first_access;

  import hal_pkg::*;

  localparam int ResetCycles = 8;
  localparam int HandshakeLimit = 16;
  localparam int ResponseLimit = 64;
  localparam int Rounds = 4;

  logic clk;
  logic rst_n;

  logic awvalid;
  logic awready;
  logic [FW_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic bvalid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [FW_ADDR_W-1:0] araddr;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic fw_irq;

  // outputs that stay idle here
  logic cmd_ready;
  logic cpl_valid;
  hal_cpl_req_t cpl;
  logic qop_valid;
  hal_qop_t qop;
  logic feat_req_valid;
  hal_feat_req_t feat_req;
  hal_regbus_req_t feat_reg;
  hal_regbus_req_t pwr_reg;
  hal_regbus_req_t fdp_reg;
  logic move_req_valid;
  hal_move_req_t move_req;
  logic [HOST_DATA_W-1:0] buf_rd_data;
  logic apst_wr_valid;
  logic [1:0] apst_wr_row;
  logic [HOST_DATA_W-1:0] apst_wr_data;
  logic [1:0] apst_rd_row;
  logic [EVT_SOURCES-1:0] evt_ready;
  hal_grant_t [NUM_FN-1:0] grant;
  hal_quota_t [NUM_FN-1:0] quota;
  logic [NUM_FN-1:0][7:0] fn_weight;
  hal_ns_t [NUM_NS-1:0] ns;
  logic [NUM_FN-1:0][NUM_NS-1:0] ns_attach;
  logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit;
  logic [PRESCALE_W-1:0] us_prescale;
  logic [7:0] rate1;
  logic [7:0] rate2;
  logic [PS_W-1:0] npss;
  logic [NUM_PS-1:0] ps_nonop;
  logic vwc_present;
  logic shn_ack_valid;
  fn_t shn_ack_fn;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] aer_held;
  hal_regbus_req_t hmb_reg;
  logic hmb_set_valid;
  hal_hmb_set_t hmb_set;
  logic hmb_done_ready;

  hal_admin u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_fw_awvalid_i   (awvalid),
      .s_fw_awready_o   (awready),
      .s_fw_awaddr_i    (awaddr),
      .s_fw_awprot_i    (3'b000),
      .s_fw_wvalid_i    (wvalid),
      .s_fw_wready_o    (wready),
      .s_fw_wdata_i     (wdata),
      .s_fw_wstrb_i     (4'hF),
      .s_fw_bvalid_o    (bvalid),
      .s_fw_bready_i    (1'b1),
      .s_fw_bresp_o     (bresp),
      .s_fw_arvalid_i   (arvalid),
      .s_fw_arready_o   (arready),
      .s_fw_araddr_i    (araddr),
      .s_fw_arprot_i    (3'b000),
      .s_fw_rvalid_o    (rvalid),
      .s_fw_rready_i    (1'b1),
      .s_fw_rdata_o     (rdata),
      .s_fw_rresp_o     (rresp),
      .fw_irq_o         (fw_irq),
      .cmd_valid_i      (1'b0),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            ('0),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (1'b1),
      .cpl_o            (cpl),
      .qop_valid_o      (qop_valid),
      .qop_ready_i      (1'b1),
      .qop_o            (qop),
      .sq_valid_i       ('0),
      .cq_valid_i       ('0),
      .cq_attached_i    ('0),
      .sq_busy_i        ('0),
      .feat_req_valid_o (feat_req_valid),
      .feat_req_ready_i (1'b1),
      .feat_req_o       (feat_req),
      .feat_rsp_valid_i (1'b0),
      .feat_rsp_i       ('0),
      .feat_reg_o       (feat_reg),
      .feat_reg_rdata_i ('0),
      .pwr_reg_o        (pwr_reg),
      .pwr_reg_rdata_i  ('0),
      .fdp_reg_o        (fdp_reg),
      .fdp_reg_rdata_i  ('0),
      .fdp_cfg_error_i  (1'b0),
      .hmb_reg_o        (hmb_reg),
      .hmb_reg_rdata_i  ('0),
      .hmb_cfg_error_i  (1'b0),
      .hmb_set_valid_o  (hmb_set_valid),
      .hmb_set_ready_i  (1'b1),
      .hmb_set_o        (hmb_set),
      .hmb_done_valid_i (1'b0),
      .hmb_done_ready_o (hmb_done_ready),
      .hmb_done_i       ('0),
      .hmb_attr_i       ('0),
      .move_req_valid_o (move_req_valid),
      .move_req_ready_i (1'b1),
      .move_req_o       (move_req),
      .move_done_valid_i(1'b0),
      .move_done_error_i(1'b0),
      .buf_rd_valid_i   (1'b0),
      .buf_rd_row_i     ('0),
      .buf_rd_data_o    (buf_rd_data),
      .buf_wr_valid_i   (1'b0),
      .buf_wr_row_i     ('0),
      .buf_wr_data_i    ('0),
      .apst_wr_valid_o  (apst_wr_valid),
      .apst_wr_row_o    (apst_wr_row),
      .apst_wr_data_o   (apst_wr_data),
      .apst_rd_row_o    (apst_rd_row),
      .apst_rd_data_i   ('0),
      .evt_valid_i      ('0),
      .evt_ready_o      (evt_ready),
      .evt_i            ('0),
      .grant_o          (grant),
      .quota_o          (quota),
      .fn_weight_o      (fn_weight),
      .ns_o             (ns),
      .ns_attach_o      (ns_attach),
      .rd_limit_o       (rd_limit),
      .us_prescale_o    (us_prescale),
      .throttle_rate1_o (rate1),
      .throttle_rate2_o (rate2),
      .npss_o           (npss),
      .ps_nonop_o       (ps_nonop),
      .vwc_present_o    (vwc_present),
      .shn_ack_valid_o  (shn_ack_valid),
      .shn_ack_fn_o     (shn_ack_fn),
      .fn_aer_held_o    (aer_held),
      .fn_quiesce_i     ('0),
      .fn_status_i      ('0),
      .tags_ready_i     (1'b1)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;

  // inputs change and outputs are sampled at the falling edge, so a ready or
  // valid seen there takes effect at the next rising edge
  task automatic read_access(input logic [FW_ADDR_W-1:0] addr, output int latency,
                             output logic [31:0] data);
    int waited;
    arvalid = 1'b1;
    araddr  = addr;
    waited  = 0;
    while (!arready) begin
      @(negedge clk);
      waited++;
      if (waited > HandshakeLimit) $fatal(1, "read %h: AR not accepted", addr);
    end
    @(negedge clk);
    arvalid = 1'b0;
    latency = 1;
    while (!rvalid) begin
      @(negedge clk);
      latency++;
      if (latency > ResponseLimit) $fatal(1, "read %h: no R within %0d cycles", addr, latency);
    end
    data = rdata;
    if (rresp != 2'b00) begin
      $error("read %h: RRESP %b", addr, rresp);
      errors++;
    end
    @(negedge clk);
  endtask

  // latency runs from the later of the AW and W handshakes to BVALID
  task automatic write_access(input logic [FW_ADDR_W-1:0] addr, input logic [31:0] value,
                              output int latency);
    int waited;
    logic aw_taken;
    logic w_taken;
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = value;
    waited  = 0;
    while (awvalid || wvalid) begin
      aw_taken = awready;
      w_taken  = wready;
      @(negedge clk);
      if (aw_taken) awvalid = 1'b0;
      if (w_taken) wvalid = 1'b0;
      waited++;
      if (waited > HandshakeLimit) $fatal(1, "write %h: AW or W not accepted", addr);
    end
    latency = 1;
    while (!bvalid) begin
      @(negedge clk);
      latency++;
      if (latency > ResponseLimit) $fatal(1, "write %h: no B within %0d cycles", addr, latency);
    end
    if (bresp != 2'b00) begin
      $error("write %h: BRESP %b", addr, bresp);
      errors++;
    end
    @(negedge clk);
  endtask

  task automatic reset_block();
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // first access right at the release of reset, then the same access later
  task automatic check_round(int round, ref int first_latency);
    logic [FW_ADDR_W-1:0] addr;
    int latency[2];
    logic [31:0] data[2];
    string name;
    bit read;

    read = round < 2;
    unique case (round)
      0: addr = FW_MBX_STATUS;
      1: addr = FW_MOVE_STATUS;
      2: addr = FW_MBX_CPL_TAG;
      default: addr = FW_MOVE_TAG;
    endcase
    name = $sformatf("%s of %h", read ? "read" : "write", addr);

    reset_block();
    for (int access = 0; access < 2; access++) begin
      if (read) begin
        read_access(addr, latency[access], data[access]);
      end else begin
        write_access(addr, 32'(round + access), latency[access]);
      end
      repeat ($urandom_range(30, 10)) @(negedge clk);
    end

    $display("%s: %0d cycles after reset, %0d cycles later", name, latency[0], latency[1]);
    if (latency[0] != latency[1]) begin
      $error("%s: first access after reset took %0d cycles, later %0d", name, latency[0],
             latency[1]);
      errors++;
    end
    if (read && data[0] != data[1]) begin
      $error("%s: read %h after reset and %h later with no change between", name, data[0],
             data[1]);
      errors++;
    end

    // every register access takes the same number of cycles
    if (first_latency < 0) begin
      first_latency = latency[0];
    end else if (latency[0] != first_latency) begin
      $error("%s: %0d cycles, the first round took %0d", name, latency[0], first_latency);
      errors++;
    end
  endtask

  initial begin
    int first_latency;
    errors = 0;
    first_latency = -1;
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    araddr = '0;
    @(negedge clk);
    for (int round = 0; round < Rounds; round++) begin
      check_round(round, first_latency);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
