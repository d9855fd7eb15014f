module hal_admin
  import hal_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   s_fw_awvalid_i,
    output logic                                                   s_fw_awready_o,
    input  logic              [  FW_ADDR_W-1:0]                    s_fw_awaddr_i,
    input  logic              [            2:0]                    s_fw_awprot_i,
    input  logic                                                   s_fw_wvalid_i,
    output logic                                                   s_fw_wready_o,
    input  logic              [LITE_DATA_W-1:0]                    s_fw_wdata_i,
    input  logic              [            3:0]                    s_fw_wstrb_i,
    output logic                                                   s_fw_bvalid_o,
    input  logic                                                   s_fw_bready_i,
    output logic              [            1:0]                    s_fw_bresp_o,
    input  logic                                                   s_fw_arvalid_i,
    output logic                                                   s_fw_arready_o,
    input  logic              [  FW_ADDR_W-1:0]                    s_fw_araddr_i,
    input  logic              [            2:0]                    s_fw_arprot_i,
    output logic                                                   s_fw_rvalid_o,
    input  logic                                                   s_fw_rready_i,
    output logic              [LITE_DATA_W-1:0]                    s_fw_rdata_o,
    output logic              [            1:0]                    s_fw_rresp_o,
    output logic                                                   fw_irq_o,
    input  logic                                                   cmd_valid_i,
    output logic                                                   cmd_ready_o,
    input  hal_admin_cmd_t                                         cmd_i,
    output logic                                                   cpl_valid_o,
    input  logic                                                   cpl_ready_i,
    output hal_cpl_req_t                                           cpl_o,
    output logic                                                   qop_valid_o,
    input  logic                                                   qop_ready_i,
    output hal_qop_t                                               qop_o,
    input  logic              [ NUM_QUEUES-1:0]                    sq_valid_i,
    input  logic              [ NUM_QUEUES-1:0]                    cq_valid_i,
    input  logic              [ NUM_QUEUES-1:0]                    cq_attached_i,
    input  logic              [ NUM_QUEUES-1:0]                    sq_busy_i,
    output logic                                                   feat_req_valid_o,
    input  logic                                                   feat_req_ready_i,
    output hal_feat_req_t                                          feat_req_o,
    input  logic                                                   feat_rsp_valid_i,
    input  hal_feat_rsp_t                                          feat_rsp_i,
    output hal_regbus_req_t                                        feat_reg_o,
    input  hal_regbus_rdata_t                                      feat_reg_rdata_i,
    output hal_regbus_req_t                                        pwr_reg_o,
    input  hal_regbus_rdata_t                                      pwr_reg_rdata_i,
    output hal_regbus_req_t                                        fdp_reg_o,
    input  hal_regbus_rdata_t                                      fdp_reg_rdata_i,
    input  logic                                                   fdp_cfg_error_i,
    output hal_regbus_req_t                                        hmb_reg_o,
    input  hal_regbus_rdata_t                                      hmb_reg_rdata_i,
    input  logic                                                   hmb_cfg_error_i,
    output logic                                                   hmb_set_valid_o,
    input  logic                                                   hmb_set_ready_i,
    output hal_hmb_set_t                                           hmb_set_o,
    input  logic                                                   hmb_done_valid_i,
    output logic                                                   hmb_done_ready_o,
    input  hal_hmb_done_t                                          hmb_done_i,
    input  hal_hmb_attr_t                                          hmb_attr_i,
    output logic                                                   move_req_valid_o,
    input  logic                                                   move_req_ready_i,
    output hal_move_req_t                                          move_req_o,
    input  logic                                                   move_done_valid_i,
    input  logic                                                   move_done_error_i,
    input  logic                                                   buf_rd_valid_i,
    input  logic              [            5:0]                    buf_rd_row_i,
    output logic              [HOST_DATA_W-1:0]                    buf_rd_data_o,
    input  logic                                                   buf_wr_valid_i,
    input  logic              [            5:0]                    buf_wr_row_i,
    input  logic              [HOST_DATA_W-1:0]                    buf_wr_data_i,
    output logic                                                   apst_wr_valid_o,
    output logic              [            1:0]                    apst_wr_row_o,
    output logic              [HOST_DATA_W-1:0]                    apst_wr_data_o,
    output logic              [            1:0]                    apst_rd_row_o,
    input  logic              [HOST_DATA_W-1:0]                    apst_rd_data_i,
    input  logic              [EVT_SOURCES-1:0]                    evt_valid_i,
    output logic              [EVT_SOURCES-1:0]                    evt_ready_o,
    input  hal_event_t        [EVT_SOURCES-1:0]                    evt_i,
    output hal_grant_t        [     NUM_FN-1:0]                    grant_o,
    output hal_quota_t        [     NUM_FN-1:0]                    quota_o,
    output logic              [     NUM_FN-1:0][              7:0] fn_weight_o,
    output hal_ns_t           [     NUM_NS-1:0]                    ns_o,
    output logic              [     NUM_FN-1:0][       NUM_NS-1:0] ns_attach_o,
    output logic              [     NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit_o,
    output logic              [ PRESCALE_W-1:0]                    us_prescale_o,
    output logic              [            7:0]                    throttle_rate1_o,
    output logic              [            7:0]                    throttle_rate2_o,
    output logic              [       PS_W-1:0]                    npss_o,
    output logic              [     NUM_PS-1:0]                    ps_nonop_o,
    output logic                                                   vwc_present_o,
    output logic                                                   shn_ack_valid_o,
    output fn_t                                                    shn_ack_fn_o,
    output logic              [     NUM_FN-1:0][    TAG_CNT_W-1:0] fn_aer_held_o,
    input  logic              [     NUM_FN-1:0]                    fn_quiesce_i,
    input  logic              [     NUM_FN-1:0][              3:0] cc_mps_i,
    input  hal_fn_status_t    [     NUM_FN-1:0]                    fn_status_i,
    input  logic                                                   tags_ready_i
);

  `include "hal_assert.svh"

  // firmware bus
  logic access_write;
  logic [FW_ADDR_W-1:0] access_addr;
  logic [31:0] access_wdata;
  logic cfg_valid;
  logic cfg_done;
  logic [31:0] cfg_rdata;
  logic mbx_valid;
  logic mbx_done;
  logic [31:0] mbx_rdata;
  logic move_valid;
  logic move_done;
  logic [31:0] move_rdata;
  logic evt_valid;
  logic evt_done;
  logic [31:0] evt_rdata;

  // between the submodules
  logic mbx_pending;
  logic evt_pending;
  logic cpl_tag_error;
  logic push_valid;
  logic push_ready;
  hal_admin_cmd_t push;
  logic push_aer;
  logic lookup_valid;
  tag_t lookup_tag;
  logic lookup_done;
  logic lookup_held;
  fn_t lookup_fn;
  logic exec_cpl_valid;
  logic exec_cpl_ready;
  hal_cpl_req_t exec_cpl;
  logic exec_move_valid;
  logic exec_move_ready;
  hal_move_req_t exec_move;
  fn_t exec_move_fn;
  logic exec_move_done;
  logic exec_move_error;
  logic [127:0] hmb_head;

  hal_admin_fw_if u_fw_if (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_fw_awvalid_i  (s_fw_awvalid_i),
      .s_fw_awready_o  (s_fw_awready_o),
      .s_fw_awaddr_i   (s_fw_awaddr_i),
      .s_fw_awprot_i   (s_fw_awprot_i),
      .s_fw_wvalid_i   (s_fw_wvalid_i),
      .s_fw_wready_o   (s_fw_wready_o),
      .s_fw_wdata_i    (s_fw_wdata_i),
      .s_fw_wstrb_i    (s_fw_wstrb_i),
      .s_fw_bvalid_o   (s_fw_bvalid_o),
      .s_fw_bready_i   (s_fw_bready_i),
      .s_fw_bresp_o    (s_fw_bresp_o),
      .s_fw_arvalid_i  (s_fw_arvalid_i),
      .s_fw_arready_o  (s_fw_arready_o),
      .s_fw_araddr_i   (s_fw_araddr_i),
      .s_fw_arprot_i   (s_fw_arprot_i),
      .s_fw_rvalid_o   (s_fw_rvalid_o),
      .s_fw_rready_i   (s_fw_rready_i),
      .s_fw_rdata_o    (s_fw_rdata_o),
      .s_fw_rresp_o    (s_fw_rresp_o),
      .access_write_o  (access_write),
      .access_addr_o   (access_addr),
      .access_wdata_o  (access_wdata),
      .cfg_valid_o     (cfg_valid),
      .cfg_done_i      (cfg_done),
      .cfg_rdata_i     (cfg_rdata),
      .mbx_valid_o     (mbx_valid),
      .mbx_done_i      (mbx_done),
      .mbx_rdata_i     (mbx_rdata),
      .move_valid_o    (move_valid),
      .move_done_i     (move_done),
      .move_rdata_i    (move_rdata),
      .evt_valid_o     (evt_valid),
      .evt_done_i      (evt_done),
      .evt_rdata_i     (evt_rdata),
      .feat_reg_o      (feat_reg_o),
      .feat_reg_rdata_i(feat_reg_rdata_i),
      .pwr_reg_o       (pwr_reg_o),
      .pwr_reg_rdata_i (pwr_reg_rdata_i),
      .fdp_reg_o       (fdp_reg_o),
      .fdp_reg_rdata_i (fdp_reg_rdata_i),
      .hmb_reg_o       (hmb_reg_o),
      .hmb_reg_rdata_i (hmb_reg_rdata_i)
  );

  hal_admin_cfg u_cfg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .access_valid_i  (cfg_valid),
      .access_write_i  (access_write),
      .access_addr_i   (access_addr),
      .access_wdata_i  (access_wdata),
      .access_done_o   (cfg_done),
      .access_rdata_o  (cfg_rdata),
      .fn_status_i     (fn_status_i),
      .tags_ready_i    (tags_ready_i),
      .mbx_pending_i   (mbx_pending),
      .evt_pending_i   (evt_pending),
      .cpl_tag_error_i (cpl_tag_error),
      .fdp_cfg_error_i (fdp_cfg_error_i),
      .hmb_cfg_error_i (hmb_cfg_error_i),
      .fw_irq_o        (fw_irq_o),
      .grant_o         (grant_o),
      .quota_o         (quota_o),
      .fn_weight_o     (fn_weight_o),
      .ns_o            (ns_o),
      .ns_attach_o     (ns_attach_o),
      .rd_limit_o      (rd_limit_o),
      .us_prescale_o   (us_prescale_o),
      .throttle_rate1_o(throttle_rate1_o),
      .throttle_rate2_o(throttle_rate2_o),
      .npss_o          (npss_o),
      .ps_nonop_o      (ps_nonop_o),
      .vwc_present_o   (vwc_present_o),
      .shn_ack_valid_o (shn_ack_valid_o),
      .shn_ack_fn_o    (shn_ack_fn_o)
  );

  hal_admin_evt u_evt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .evt_valid_i   (evt_valid_i),
      .evt_ready_o   (evt_ready_o),
      .evt_i         (evt_i),
      .access_valid_i(evt_valid),
      .access_write_i(access_write),
      .access_addr_i (access_addr),
      .access_wdata_i(access_wdata),
      .access_done_o (evt_done),
      .access_rdata_o(evt_rdata),
      .pending_o     (evt_pending)
  );

  hal_admin_mbx u_mbx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .access_valid_i  (mbx_valid),
      .access_write_i  (access_write),
      .access_addr_i   (access_addr),
      .access_wdata_i  (access_wdata),
      .access_done_o   (mbx_done),
      .access_rdata_o  (mbx_rdata),
      .push_valid_i    (push_valid),
      .push_ready_o    (push_ready),
      .push_i          (push),
      .push_aer_i      (push_aer),
      .lookup_valid_i  (lookup_valid),
      .lookup_tag_i    (lookup_tag),
      .lookup_done_o   (lookup_done),
      .lookup_held_o   (lookup_held),
      .lookup_fn_o     (lookup_fn),
      .exec_cpl_valid_i(exec_cpl_valid),
      .exec_cpl_ready_o(exec_cpl_ready),
      .exec_cpl_i      (exec_cpl),
      .hmb_done_valid_i(hmb_done_valid_i),
      .hmb_done_ready_o(hmb_done_ready_o),
      .hmb_done_i      (hmb_done_i),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl_o),
      .fn_aer_held_o   (fn_aer_held_o),
      .pending_o       (mbx_pending),
      .cpl_tag_error_o (cpl_tag_error)
  );

  hal_admin_move u_move (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .access_valid_i   (move_valid),
      .access_write_i   (access_write),
      .access_addr_i    (access_addr),
      .access_wdata_i   (access_wdata),
      .access_done_o    (move_done),
      .access_rdata_o   (move_rdata),
      .exec_valid_i     (exec_move_valid),
      .exec_ready_o     (exec_move_ready),
      .exec_req_i       (exec_move),
      .exec_fn_i        (exec_move_fn),
      .exec_done_o      (exec_move_done),
      .exec_error_o     (exec_move_error),
      .lookup_valid_o   (lookup_valid),
      .lookup_tag_o     (lookup_tag),
      .lookup_done_i    (lookup_done),
      .lookup_held_i    (lookup_held),
      .lookup_fn_i      (lookup_fn),
      .fn_quiesce_i     (fn_quiesce_i),
      .move_req_valid_o (move_req_valid_o),
      .move_req_ready_i (move_req_ready_i),
      .move_req_o       (move_req_o),
      .move_done_valid_i(move_done_valid_i),
      .move_done_error_i(move_done_error_i),
      .buf_rd_valid_i   (buf_rd_valid_i),
      .buf_rd_row_i     (buf_rd_row_i),
      .buf_rd_data_o    (buf_rd_data_o),
      .buf_wr_valid_i   (buf_wr_valid_i),
      .buf_wr_row_i     (buf_wr_row_i),
      .buf_wr_data_i    (buf_wr_data_i),
      .apst_wr_valid_o  (apst_wr_valid_o),
      .apst_wr_row_o    (apst_wr_row_o),
      .apst_wr_data_o   (apst_wr_data_o),
      .apst_rd_row_o    (apst_rd_row_o),
      .apst_rd_data_i   (apst_rd_data_i),
      .hmb_head_i       (hmb_head)
  );

  hal_admin_cmd u_cmd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .qop_valid_o     (qop_valid_o),
      .qop_ready_i     (qop_ready_i),
      .qop_o           (qop_o),
      .sq_valid_i      (sq_valid_i),
      .cq_valid_i      (cq_valid_i),
      .cq_attached_i   (cq_attached_i),
      .sq_busy_i       (sq_busy_i),
      .grant_i         (grant_o),
      .fn_quiesce_i    (fn_quiesce_i),
      .cc_mps_i        (cc_mps_i),
      .feat_req_valid_o(feat_req_valid_o),
      .feat_req_ready_i(feat_req_ready_i),
      .feat_req_o      (feat_req_o),
      .feat_rsp_valid_i(feat_rsp_valid_i),
      .feat_rsp_i      (feat_rsp_i),
      .move_valid_o    (exec_move_valid),
      .move_ready_i    (exec_move_ready),
      .move_o          (exec_move),
      .move_fn_o       (exec_move_fn),
      .move_done_i     (exec_move_done),
      .move_error_i    (exec_move_error),
      .mbx_valid_o     (push_valid),
      .mbx_ready_i     (push_ready),
      .mbx_o           (push),
      .mbx_aer_o       (push_aer),
      .cpl_valid_o     (exec_cpl_valid),
      .cpl_ready_i     (exec_cpl_ready),
      .cpl_o           (exec_cpl),
      .hmb_set_valid_o (hmb_set_valid_o),
      .hmb_set_ready_i (hmb_set_ready_i),
      .hmb_set_o       (hmb_set_o),
      .hmb_attr_i      (hmb_attr_i),
      .hmb_head_o      (hmb_head)
  );

  // sets handed to the buffer unit and not yet answered
  logic [TAG_CNT_W-1:0] hmb_open_q;
  logic hmb_set_fire;
  logic hmb_done_fire;

  assign hmb_set_fire  = hmb_set_valid_o && hmb_set_ready_i;
  assign hmb_done_fire = hmb_done_valid_i && hmb_done_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmb_open_q <= '0;
    end else begin
      hmb_open_q <= hmb_open_q + TAG_CNT_W'(hmb_set_fire) - TAG_CNT_W'(hmb_done_fire);
    end
  end

  `HAL_ASSERT(hmb_done_answers_set_a, hmb_done_fire |-> hmb_open_q != '0 || hmb_set_fire)
  `HAL_ASSERT(hmb_open_bound_a, 32'(hmb_open_q) <= NUM_TAGS)

  `HAL_ASSERT(cmd_stable_a, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))
  `HAL_ASSERT(move_done_expected_a, move_done_valid_i |-> !move_req_valid_o)
  `HAL_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `HAL_ASSERT_KNOWN(qop_ready_known_a, qop_ready_i)
  `HAL_ASSERT_KNOWN(cpl_ready_known_a, cpl_ready_i)
  `HAL_ASSERT_KNOWN(irq_known_a, fw_irq_o)
  `HAL_ASSERT_KNOWN(hmb_set_ready_known_a, hmb_set_ready_i)

endmodule
