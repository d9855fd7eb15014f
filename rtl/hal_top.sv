module hal_top
  import hal_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // bar slave
  input  logic                    s_bar_awvalid_i,
  output logic                    s_bar_awready_o,
  input  logic [  BAR_ADDR_W-1:0] s_bar_awaddr_i,
  input  logic [             2:0] s_bar_awprot_i,
  input  logic                    s_bar_wvalid_i,
  output logic                    s_bar_wready_o,
  input  logic [ LITE_DATA_W-1:0] s_bar_wdata_i,
  input  logic [             3:0] s_bar_wstrb_i,
  output logic                    s_bar_bvalid_o,
  input  logic                    s_bar_bready_i,
  output logic [             1:0] s_bar_bresp_o,
  input  logic                    s_bar_arvalid_i,
  output logic                    s_bar_arready_o,
  input  logic [  BAR_ADDR_W-1:0] s_bar_araddr_i,
  input  logic [             2:0] s_bar_arprot_i,
  output logic                    s_bar_rvalid_o,
  input  logic                    s_bar_rready_i,
  output logic [ LITE_DATA_W-1:0] s_bar_rdata_o,
  output logic [             1:0] s_bar_rresp_o,

  // firmware slave
  input  logic                   s_fw_awvalid_i,
  output logic                   s_fw_awready_o,
  input  logic [  FW_ADDR_W-1:0] s_fw_awaddr_i,
  input  logic [            2:0] s_fw_awprot_i,
  input  logic                   s_fw_wvalid_i,
  output logic                   s_fw_wready_o,
  input  logic [LITE_DATA_W-1:0] s_fw_wdata_i,
  input  logic [            3:0] s_fw_wstrb_i,
  output logic                   s_fw_bvalid_o,
  input  logic                   s_fw_bready_i,
  output logic [            1:0] s_fw_bresp_o,
  input  logic                   s_fw_arvalid_i,
  output logic                   s_fw_arready_o,
  input  logic [  FW_ADDR_W-1:0] s_fw_araddr_i,
  input  logic [            2:0] s_fw_arprot_i,
  output logic                   s_fw_rvalid_o,
  input  logic                   s_fw_rready_i,
  output logic [LITE_DATA_W-1:0] s_fw_rdata_o,
  output logic [            1:0] s_fw_rresp_o,
  output logic                   fw_irq_o,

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

  // pcie function state
  input  logic [NUM_FN-1:0] pcie_bme_i,
  input  logic [NUM_FN-1:0] pcie_msix_en_i,
  input  logic [NUM_FN-1:0] pcie_msix_fmask_i,
  input  logic [NUM_FN-1:0] flr_i,
  output logic [NUM_FN-1:0] flr_done_o,

  // back-end command and completion
  output logic        be_cmd_valid_o,
  input  logic        be_cmd_ready_i,
  output hal_be_cmd_t be_cmd_o,
  input  logic        be_cpl_valid_i,
  output logic        be_cpl_ready_o,
  input  hal_be_cpl_t be_cpl_i,

  // back-end write-data stream
  output logic                   be_wr_tvalid_o,
  input  logic                   be_wr_tready_i,
  output logic [HOST_DATA_W-1:0] be_wr_tdata_o,
  output logic [HOST_STRB_W-1:0] be_wr_tkeep_o,
  output logic [      TAG_W-1:0] be_wr_tid_o,
  output hal_be_wr_user_t        be_wr_tuser_o,
  output logic                   be_wr_tlast_o,

  // back-end read-data stream
  input  logic                   be_rd_tvalid_i,
  output logic                   be_rd_tready_o,
  input  logic [HOST_DATA_W-1:0] be_rd_tdata_i,
  input  logic [HOST_STRB_W-1:0] be_rd_tkeep_i,
  input  logic [      TAG_W-1:0] be_rd_tid_i,
  input  hal_be_rd_user_t        be_rd_tuser_i,
  input  logic                   be_rd_tlast_i,

  // write-buffer credits
  input logic                   be_credit_valid_i,
  input logic [BE_CREDIT_W-1:0] be_credit_count_i,

  // reclaim unit handle status
  input  logic            be_ruh_valid_i,
  output logic            be_ruh_ready_o,
  input  hal_ruh_update_t be_ruh_i,

  // host memory buffer access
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

  // power manager
  output logic            pm_req_o,
  output logic [PS_W-1:0] pm_ps_o,
  input  logic            pm_ack_i,

  // thermal sensor
  input logic              temp_valid_i,
  input logic [TEMP_W-1:0] temp_kelvin_i
);

  logic rst_n;

  // function state
  logic [NUM_FN-1:0] fn_running;
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0] fn_clear;
  logic [NUM_FN-1:0] fn_flr;
  logic [NUM_FN-1:0][3:0] cc_mps;
  logic [NUM_FN-1:0][2:0] cc_ams;
  hal_fn_status_t [NUM_FN-1:0] fn_status;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] fn_aer_held;
  logic [NUM_FN-1:0] fn_fetch_busy;
  logic [NUM_FN-1:0] fn_prefetch_full;
  logic [NUM_FN-1:0] fn_dma_busy;
  logic [NUM_FN-1:0] fn_msix_busy;
  logic [NUM_FN-1:0] fn_h2d_busy;
  logic [NUM_FN-1:0] fn_mover_busy;
  logic [NUM_FN-1:0] fn_pi_busy;
  logic [NUM_FN-1:0] fn_has_ready;
  logic [NUM_FN-1:0] fn_has_ioq;

  // firmware configuration
  hal_grant_t [NUM_FN-1:0] grant;
  hal_quota_t [NUM_FN-1:0] quota;
  logic [NUM_FN-1:0][7:0] fn_weight;
  hal_ns_t [NUM_NS-1:0] ns;
  logic [NUM_FN-1:0][NUM_NS-1:0] ns_attach;
  logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit;
  logic [PRESCALE_W-1:0] us_prescale;
  logic [7:0] throttle_rate1;
  logic [7:0] throttle_rate2;
  logic [PS_W-1:0] npss;
  logic [NUM_PS-1:0] ps_nonop;
  logic vwc_present;
  logic shn_ack_valid;
  fn_t shn_ack_fn;
  logic tags_ready;

  // feature values
  hal_arb_feat_t [NUM_FN-1:0] arb_feat;
  hal_coalesce_t [NUM_FN-1:0] coalesce;
  logic [NUM_VECTORS-1:0] vector_cd;
  hal_hctm_t hctm;
  logic apst_enable;
  logic [APST_ENTRIES-1:0][63:0] apst_table;
  logic host_ps_valid;
  logic [PS_W-1:0] host_ps;
  logic [PS_W-1:0] device_ps;

  // power
  logic us_tick;
  logic pick_allow;

  // firmware events
  logic [EVT_SOURCES-1:0] evt_valid;
  logic [EVT_SOURCES-1:0] evt_ready;
  hal_event_t [EVT_SOURCES-1:0] evt;

  // sub-block register buses
  hal_regbus_req_t feat_reg;
  hal_regbus_rdata_t feat_reg_rdata;
  hal_regbus_req_t pwr_reg;
  hal_regbus_rdata_t pwr_reg_rdata;
  hal_regbus_req_t fdp_reg;
  hal_regbus_rdata_t fdp_reg_rdata;
  logic fdp_cfg_error;
  hal_regbus_req_t hmb_reg;
  hal_regbus_rdata_t hmb_reg_rdata;
  logic hmb_cfg_error;

  // host memory buffer
  logic hmb_set_valid;
  logic hmb_set_ready;
  hal_hmb_set_t hmb_set;
  logic hmb_done_valid;
  logic hmb_done_ready;
  hal_hmb_done_t hmb_done;
  hal_hmb_attr_t hmb_attr;
  logic hmb_busy;
  logic hmb_close;
  logic hmb_closed;

  // flexible data placement
  hal_fdp_cfg_t fdp_cfg;
  hal_fdp_row_t [NUM_NS-1:0] fdp_rows;
  logic fdp_pid_evt_valid;
  hal_fdp_event_t fdp_pid_evt;
  logic fdp_job_valid;
  logic fdp_job_ready;
  hal_fdp_job_t fdp_job;
  logic fdp_rd_valid;
  logic fdp_rd_ready;
  hal_be_beat_t fdp_rd;
  logic fdp_cpl_valid;
  logic fdp_cpl_ready;
  hal_be_cpl_t fdp_cpl;

  // bar paths
  logic db_valid;
  logic db_ready;
  hal_doorbell_t db;
  logic msix_bar_req_valid;
  logic msix_bar_req_ready;
  hal_msix_bar_req_t msix_bar_req;
  logic msix_bar_rsp_valid;
  logic [31:0] msix_bar_rsp_rdata;
  logic aq_cfg_valid;
  hal_aq_cfg_t aq_cfg;

  // queue state
  logic qop_valid;
  logic qop_ready;
  hal_qop_t qop;
  logic [NUM_QUEUES-1:0] sq_valid;
  logic [NUM_QUEUES-1:0] cq_valid;
  logic [NUM_QUEUES-1:0] cq_attached;
  logic [NUM_QUEUES-1:0] sq_ready;
  logic [NUM_QUEUES-1:0] sq_stopped;
  hal_prio_e [NUM_QUEUES-1:0] sq_prio;
  logic [NUM_QUEUES-1:0] cq_space;
  logic arb_sq_rd_valid;
  qidx_t arb_sq_rd_sq;
  hal_sq_state_t arb_sq_rd_state;
  logic land_valid;
  qidx_t land_sq;
  logic [PICK_CNT_W-1:0] land_count;
  logic cq_rd_valid;
  qidx_t cq_rd_idx;
  hal_cq_state_t cq_rd_state;
  qidx_t sqhd_rd_sq;
  qptr_t sqhd_rd_head;
  logic cq_wr_valid;
  qidx_t cq_wr_idx;
  qptr_t cq_wr_tail;
  logic cq_wr_phase;
  logic cq_head_db_valid;
  qidx_t cq_head_db_idx;

  // arbitration and fetch
  logic pick_valid;
  logic pick_ready;
  hal_pick_t pick;
  logic commit_valid;
  hal_reserve_t commit;
  logic unreserve_valid;
  hal_reserve_t unreserve;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] slot_headroom;
  logic fetch_fatal_valid;
  fn_t fetch_fatal_fn;
  logic sqe_valid;
  logic sqe_ready;
  hal_sqe_msg_t sqe;

  // decode and tags
  logic tag_valid;
  logic tag_ready;
  tag_t tag;
  logic ctx_wr_valid;
  tag_t ctx_wr_tag;
  hal_ctx_t ctx_wr;
  logic dec_cpl_valid;
  logic dec_cpl_ready;
  hal_cpl_req_t dec_cpl;
  logic dec_disp_valid;
  logic dec_disp_ready;
  hal_tag_msg_t dec_disp;
  logic dec_walk_valid;
  logic dec_walk_ready;
  hal_tag_msg_t dec_walk;
  logic adm_cmd_valid;
  logic adm_cmd_ready;
  hal_admin_cmd_t adm_cmd;
  logic [NUM_QUEUES-1:0] sq_busy;

  // context reads
  logic cpl_ctx_rd_valid;
  tag_t cpl_ctx_rd_tag;
  hal_ctx_cpl_t cpl_ctx;
  logic be_ctx_rd_valid;
  tag_t be_ctx_rd_tag;
  hal_ctx_be_t be_ctx;
  logic walk_ctx_rd_valid;
  tag_t walk_ctx_rd_tag;
  hal_ctx_walk_t walk_ctx;
  logic h2d_ctx_rd_valid;
  tag_t h2d_ctx_rd_tag;
  hal_ctx_data_t h2d_ctx;
  logic d2h_ctx_rd_valid;
  tag_t d2h_ctx_rd_tag;
  hal_ctx_data_t d2h_ctx;

  // completion sources and join events
  logic adm_cpl_valid;
  logic adm_cpl_ready;
  hal_cpl_req_t adm_cpl;
  logic walk_cpl_valid;
  logic walk_cpl_ready;
  hal_cpl_req_t walk_cpl;
  logic be_join_cpl_valid;
  hal_be_cpl_t be_join_cpl;
  logic data_inc_valid;
  tag_t data_inc_tag;
  logic data_dec_valid;
  tag_t data_dec_tag;
  logic be_data_err_valid;
  tag_t be_data_err_tag;
  logic dma_data_err_valid;
  tag_t dma_data_err_tag;
  logic wr_issue_valid;
  tag_t wr_issue_tag;
  logic wr_done_valid;
  tag_t wr_done_tag;
  logic h2d_done_valid;
  tag_t h2d_done_tag;
  logic mover_done_valid;
  tag_t mover_done_tag;
  logic cpl_valid;
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic free_valid;
  tag_t free_tag;

  // completion and interrupts
  logic irq_valid;
  logic irq_ready;
  hal_irq_event_t irq;
  logic cq_fatal_valid;
  fn_t cq_fatal_fn;

  // walker and back-end port
  logic walk_disp_valid;
  logic walk_disp_ready;
  hal_disp_t walk_disp;
  logic h2d_start_valid;
  hal_h2d_start_t h2d_start;
  logic h2d_abort_valid;
  tag_t h2d_abort_tag;
  logic be_wr_beat_valid;
  logic be_wr_beat_ready;
  hal_be_beat_t be_wr_beat;
  logic be_rd_beat_valid;
  logic be_rd_beat_ready;
  hal_be_beat_t be_rd_beat;

  // protection information
  logic mover_beat_valid;
  logic mover_beat_ready;
  hal_be_beat_t mover_beat;
  logic chunker_beat_valid;
  logic chunker_beat_ready;
  hal_be_beat_t chunker_beat;
  logic meta_wr_valid;
  logic meta_wr_ready;
  hal_pi_meta_wr_t meta_wr;
  logic pi_cmd_valid;
  hal_pi_cmd_t pi_cmd;
  logic rd_err_valid;
  tag_t rd_err_tag;
  logic pi_err_valid;
  hal_pi_err_t pi_err;

  // back-end abort
  logic be_abort_valid;
  logic be_abort_ready;
  fn_t be_abort_fn;

  // admin data moves
  logic move_req_valid;
  logic move_req_ready;
  hal_move_req_t move_req;
  logic move_done_valid;
  logic move_done_error;
  logic buf_rd_valid;
  logic [5:0] buf_rd_row;
  logic [HOST_DATA_W-1:0] buf_rd_data;
  logic buf_wr_valid;
  logic [5:0] buf_wr_row;
  logic [HOST_DATA_W-1:0] buf_wr_data;
  logic feat_req_valid;
  logic feat_req_ready;
  hal_feat_req_t feat_req;
  logic feat_rsp_valid;
  hal_feat_rsp_t feat_rsp;
  logic apst_wr_valid;
  logic [1:0] apst_wr_row;
  logic [HOST_DATA_W-1:0] apst_wr_data;
  logic [1:0] apst_rd_row;
  logic [HOST_DATA_W-1:0] apst_rd_data;

  // host dma clients
  logic [DMA_RD_CLIENTS-1:0] dma_rd_req_valid;
  logic [DMA_RD_CLIENTS-1:0] dma_rd_req_ready;
  hal_dma_rd_req_t [DMA_RD_CLIENTS-1:0] dma_rd_req;
  logic [DMA_RD_CLIENTS-1:0] dma_rd_beat_valid;
  logic [DMA_RD_CLIENTS-1:0] dma_rd_beat_ready;
  hal_dma_rd_beat_t [DMA_RD_CLIENTS-1:0] dma_rd_beat;
  logic [DMA_WR_CLIENTS-1:0] dma_wr_req_valid;
  logic [DMA_WR_CLIENTS-1:0] dma_wr_req_ready;
  hal_dma_wr_req_t [DMA_WR_CLIENTS-1:0] dma_wr_req;
  logic [DMA_WR_CLIENTS-1:0] dma_wr_beat_valid;
  logic [DMA_WR_CLIENTS-1:0] dma_wr_beat_ready;
  hal_dma_wr_beat_t [DMA_WR_CLIENTS-1:0] dma_wr_beat;
  logic [DMA_WR_CLIENTS-1:0] dma_wr_rsp_valid;
  hal_dma_wr_rsp_t [DMA_WR_CLIENTS-1:0] dma_wr_rsp;

  hal_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  hal_ctrl u_ctrl (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .s_bar_awvalid_i      (s_bar_awvalid_i),
    .s_bar_awready_o      (s_bar_awready_o),
    .s_bar_awaddr_i       (s_bar_awaddr_i),
    .s_bar_awprot_i       (s_bar_awprot_i),
    .s_bar_wvalid_i       (s_bar_wvalid_i),
    .s_bar_wready_o       (s_bar_wready_o),
    .s_bar_wdata_i        (s_bar_wdata_i),
    .s_bar_wstrb_i        (s_bar_wstrb_i),
    .s_bar_bvalid_o       (s_bar_bvalid_o),
    .s_bar_bready_i       (s_bar_bready_i),
    .s_bar_bresp_o        (s_bar_bresp_o),
    .s_bar_arvalid_i      (s_bar_arvalid_i),
    .s_bar_arready_o      (s_bar_arready_o),
    .s_bar_araddr_i       (s_bar_araddr_i),
    .s_bar_arprot_i       (s_bar_arprot_i),
    .s_bar_rvalid_o       (s_bar_rvalid_o),
    .s_bar_rready_i       (s_bar_rready_i),
    .s_bar_rdata_o        (s_bar_rdata_o),
    .s_bar_rresp_o        (s_bar_rresp_o),
    .pcie_bme_i           (pcie_bme_i),
    .flr_i                (flr_i),
    .flr_done_o           (flr_done_o),
    .db_valid_o           (db_valid),
    .db_ready_i           (db_ready),
    .db_o                 (db),
    .msix_req_valid_o     (msix_bar_req_valid),
    .msix_req_ready_i     (msix_bar_req_ready),
    .msix_req_o           (msix_bar_req),
    .msix_rsp_valid_i     (msix_bar_rsp_valid),
    .msix_rsp_rdata_i     (msix_bar_rsp_rdata),
    .aq_cfg_valid_o       (aq_cfg_valid),
    .aq_cfg_o             (aq_cfg),
    .fn_running_o         (fn_running),
    .fn_quiesce_o         (fn_quiesce),
    .fn_clear_o           (fn_clear),
    .fn_flr_o             (fn_flr),
    .cc_mps_o             (cc_mps),
    .cc_ams_o             (cc_ams),
    .fn_status_o          (fn_status),
    .fn_tags_held_i       (fn_tags_held),
    .fn_aer_held_i        (fn_aer_held),
    .fn_fetch_busy_i      (fn_fetch_busy),
    .fn_dma_busy_i        (fn_dma_busy),
    .fn_msix_busy_i       (fn_msix_busy),
    .hmb_busy_i           (hmb_busy),
    .be_abort_valid_o     (be_abort_valid),
    .be_abort_ready_i     (be_abort_ready),
    .be_abort_fn_o        (be_abort_fn),
    .shn_ack_valid_i      (shn_ack_valid),
    .shn_ack_fn_i         (shn_ack_fn),
    .fetch_fatal_valid_i  (fetch_fatal_valid),
    .fetch_fatal_fn_i     (fetch_fatal_fn),
    .cq_fatal_valid_i     (cq_fatal_valid),
    .cq_fatal_fn_i        (cq_fatal_fn),
    .evt_valid_o          (evt_valid[EVT_SRC_CTRL]),
    .evt_ready_i          (evt_ready[EVT_SRC_CTRL]),
    .evt_o                (evt[EVT_SRC_CTRL])
  );

  hal_qstate u_qstate (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .db_valid_i         (db_valid),
    .db_ready_o         (db_ready),
    .db_i               (db),
    .aq_cfg_valid_i     (aq_cfg_valid),
    .aq_cfg_i           (aq_cfg),
    .fn_clear_i         (fn_clear),
    .grant_i            (grant),
    .qop_valid_i        (qop_valid),
    .qop_ready_o        (qop_ready),
    .qop_i              (qop),
    .sq_valid_o         (sq_valid),
    .cq_valid_o         (cq_valid),
    .cq_attached_o      (cq_attached),
    .fn_has_ioq_o       (fn_has_ioq),
    .sq_ready_o         (sq_ready),
    .sq_stopped_o       (sq_stopped),
    .sq_prio_o          (sq_prio),
    .arb_rd_valid_i     (arb_sq_rd_valid),
    .arb_rd_sq_i        (arb_sq_rd_sq),
    .arb_rd_state_o     (arb_sq_rd_state),
    .commit_valid_i     (commit_valid),
    .commit_i           (commit),
    .land_valid_i       (land_valid),
    .land_sq_i          (land_sq),
    .land_count_i       (land_count),
    .cq_rd_valid_i      (cq_rd_valid),
    .cq_rd_idx_i        (cq_rd_idx),
    .cq_rd_state_o      (cq_rd_state),
    .sqhd_rd_sq_i       (sqhd_rd_sq),
    .sqhd_rd_head_o     (sqhd_rd_head),
    .cq_wr_valid_i      (cq_wr_valid),
    .cq_wr_idx_i        (cq_wr_idx),
    .cq_wr_tail_i       (cq_wr_tail),
    .cq_wr_phase_i      (cq_wr_phase),
    .cq_head_db_valid_o (cq_head_db_valid),
    .cq_head_db_idx_o   (cq_head_db_idx),
    .cq_space_o         (cq_space),
    .evt_valid_o        (evt_valid[EVT_SRC_QSTATE]),
    .evt_ready_i        (evt_ready[EVT_SRC_QSTATE]),
    .evt_o              (evt[EVT_SRC_QSTATE])
  );

  hal_arb u_arb (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .sq_ready_i         (sq_ready),
    .sq_prio_i          (sq_prio),
    .grant_i            (grant),
    .fn_running_i       (fn_running),
    .cc_ams_i           (cc_ams),
    .arb_feat_i         (arb_feat),
    .fn_weight_i        (fn_weight),
    .slot_headroom_i    (slot_headroom),
    .fn_prefetch_full_i (fn_prefetch_full),
    .pick_allow_i       (pick_allow),
    .sq_rd_valid_o      (arb_sq_rd_valid),
    .sq_rd_sq_o         (arb_sq_rd_sq),
    .sq_rd_state_i      (arb_sq_rd_state),
    .pick_valid_o       (pick_valid),
    .pick_ready_i       (pick_ready),
    .pick_o             (pick),
    .commit_valid_o     (commit_valid),
    .commit_o           (commit),
    .fn_has_ready_o     (fn_has_ready)
  );

  hal_sq_fetch u_sq_fetch (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .pick_valid_i       (pick_valid),
    .pick_ready_o       (pick_ready),
    .pick_i             (pick),
    .rd_req_valid_o     (dma_rd_req_valid[DMA_RD_FETCH]),
    .rd_req_ready_i     (dma_rd_req_ready[DMA_RD_FETCH]),
    .rd_req_o           (dma_rd_req[DMA_RD_FETCH]),
    .rd_beat_valid_i    (dma_rd_beat_valid[DMA_RD_FETCH]),
    .rd_beat_ready_o    (dma_rd_beat_ready[DMA_RD_FETCH]),
    .rd_beat_i          (dma_rd_beat[DMA_RD_FETCH]),
    .land_valid_o       (land_valid),
    .land_sq_o          (land_sq),
    .land_count_o       (land_count),
    .sqe_valid_o        (sqe_valid),
    .sqe_ready_i        (sqe_ready),
    .sqe_o              (sqe),
    .unreserve_valid_o  (unreserve_valid),
    .unreserve_o        (unreserve),
    .sq_stopped_i       (sq_stopped),
    .fn_quiesce_i       (fn_quiesce),
    .pcie_bme_i         (pcie_bme_i),
    .fatal_valid_o      (fetch_fatal_valid),
    .fatal_fn_o         (fetch_fatal_fn),
    .fn_fetch_busy_o    (fn_fetch_busy),
    .fn_prefetch_full_o (fn_prefetch_full)
  );

  hal_decode u_decode (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .sqe_valid_i    (sqe_valid),
    .sqe_ready_o    (sqe_ready),
    .sqe_i          (sqe),
    .ns_i           (ns),
    .ns_attach_i    (ns_attach),
    .cc_mps_i       (cc_mps),
    .tag_valid_i    (tag_valid),
    .tag_ready_o    (tag_ready),
    .tag_i          (tag),
    .ctx_wr_valid_o (ctx_wr_valid),
    .ctx_wr_tag_o   (ctx_wr_tag),
    .ctx_wr_o       (ctx_wr),
    .cpl_valid_o    (dec_cpl_valid),
    .cpl_ready_i    (dec_cpl_ready),
    .cpl_o          (dec_cpl),
    .disp_valid_o   (dec_disp_valid),
    .disp_ready_i   (dec_disp_ready),
    .disp_o         (dec_disp),
    .walk_valid_o   (dec_walk_valid),
    .walk_ready_i   (dec_walk_ready),
    .walk_o         (dec_walk),
    .admin_valid_o  (adm_cmd_valid),
    .admin_ready_i  (adm_cmd_ready),
    .admin_o        (adm_cmd),
    .fdp_cfg_i      (fdp_cfg),
    .fdp_rows_i     (fdp_rows),
    .fdp_evt_valid_o(fdp_pid_evt_valid),
    .fdp_evt_o      (fdp_pid_evt)
  );

  hal_tag_ctx u_tag_ctx (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .quota_i             (quota),
    .reserve_valid_i     (commit_valid),
    .reserve_i           (commit),
    .unreserve_valid_i   (unreserve_valid),
    .unreserve_i         (unreserve),
    .slot_headroom_o     (slot_headroom),
    .fn_tags_held_o      (fn_tags_held),
    .sq_busy_o           (sq_busy),
    .tags_ready_o        (tags_ready),
    .tag_valid_o         (tag_valid),
    .tag_ready_i         (tag_ready),
    .tag_o               (tag),
    .ctx_wr_valid_i      (ctx_wr_valid),
    .ctx_wr_tag_i        (ctx_wr_tag),
    .ctx_wr_i            (ctx_wr),
    .cpl_ctx_rd_valid_i  (cpl_ctx_rd_valid),
    .cpl_ctx_rd_tag_i    (cpl_ctx_rd_tag),
    .cpl_ctx_o           (cpl_ctx),
    .be_ctx_rd_valid_i   (be_ctx_rd_valid),
    .be_ctx_rd_tag_i     (be_ctx_rd_tag),
    .be_ctx_o            (be_ctx),
    .walk_ctx_rd_valid_i (walk_ctx_rd_valid),
    .walk_ctx_rd_tag_i   (walk_ctx_rd_tag),
    .walk_ctx_o          (walk_ctx),
    .h2d_ctx_rd_valid_i  (h2d_ctx_rd_valid),
    .h2d_ctx_rd_tag_i    (h2d_ctx_rd_tag),
    .h2d_ctx_o           (h2d_ctx),
    .d2h_ctx_rd_valid_i  (d2h_ctx_rd_valid),
    .d2h_ctx_rd_tag_i    (d2h_ctx_rd_tag),
    .d2h_ctx_o           (d2h_ctx),
    .dec_cpl_valid_i     (dec_cpl_valid),
    .dec_cpl_ready_o     (dec_cpl_ready),
    .dec_cpl_i           (dec_cpl),
    .adm_cpl_valid_i     (adm_cpl_valid),
    .adm_cpl_ready_o     (adm_cpl_ready),
    .adm_cpl_i           (adm_cpl),
    .walk_cpl_valid_i    (walk_cpl_valid),
    .walk_cpl_ready_o    (walk_cpl_ready),
    .walk_cpl_i          (walk_cpl),
    .be_cpl_valid_i      (be_join_cpl_valid),
    .be_cpl_i            (be_join_cpl),
    .data_inc_valid_i    (data_inc_valid),
    .data_inc_tag_i      (data_inc_tag),
    .data_dec_valid_i    (data_dec_valid),
    .data_dec_tag_i      (data_dec_tag),
    .be_data_err_valid_i (be_data_err_valid),
    .be_data_err_tag_i   (be_data_err_tag),
    .dma_data_err_valid_i(dma_data_err_valid),
    .dma_data_err_tag_i  (dma_data_err_tag),
    .wr_issue_valid_i    (wr_issue_valid),
    .wr_issue_tag_i      (wr_issue_tag),
    .wr_done_valid_i     (wr_done_valid),
    .wr_done_tag_i       (wr_done_tag),
    .h2d_done_valid_i    (h2d_done_valid),
    .h2d_done_tag_i      (h2d_done_tag),
    .pi_err_valid_i      (pi_err_valid),
    .pi_err_i            (pi_err),
    .cpl_valid_o         (cpl_valid),
    .cpl_ready_i         (cpl_ready),
    .cpl_o               (cpl),
    .free_valid_i        (free_valid),
    .free_tag_i          (free_tag)
  );

  hal_cq u_cq (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cpl_valid_i        (cpl_valid),
    .cpl_ready_o        (cpl_ready),
    .cpl_i              (cpl),
    .ctx_rd_valid_o     (cpl_ctx_rd_valid),
    .ctx_rd_tag_o       (cpl_ctx_rd_tag),
    .ctx_i              (cpl_ctx),
    .cq_rd_valid_o      (cq_rd_valid),
    .cq_rd_idx_o        (cq_rd_idx),
    .cq_rd_state_i      (cq_rd_state),
    .sqhd_rd_sq_o       (sqhd_rd_sq),
    .sqhd_rd_head_i     (sqhd_rd_head),
    .cq_wr_valid_o      (cq_wr_valid),
    .cq_wr_idx_o        (cq_wr_idx),
    .cq_wr_tail_o       (cq_wr_tail),
    .cq_wr_phase_o      (cq_wr_phase),
    .cq_head_db_valid_i (cq_head_db_valid),
    .cq_head_db_idx_i   (cq_head_db_idx),
    .cq_space_i         (cq_space),
    .wr_req_valid_o     (dma_wr_req_valid[DMA_WR_CQ]),
    .wr_req_ready_i     (dma_wr_req_ready[DMA_WR_CQ]),
    .wr_req_o           (dma_wr_req[DMA_WR_CQ]),
    .wr_beat_valid_o    (dma_wr_beat_valid[DMA_WR_CQ]),
    .wr_beat_ready_i    (dma_wr_beat_ready[DMA_WR_CQ]),
    .wr_beat_o          (dma_wr_beat[DMA_WR_CQ]),
    .wr_rsp_valid_i     (dma_wr_rsp_valid[DMA_WR_CQ]),
    .wr_rsp_i           (dma_wr_rsp[DMA_WR_CQ]),
    .free_valid_o       (free_valid),
    .free_tag_o         (free_tag),
    .irq_valid_o        (irq_valid),
    .irq_ready_i        (irq_ready),
    .irq_o              (irq),
    .pcie_bme_i         (pcie_bme_i),
    .fn_quiesce_i       (fn_quiesce),
    .fn_clear_i         (fn_clear),
    .fatal_valid_o      (cq_fatal_valid),
    .fatal_fn_o         (cq_fatal_fn)
  );

  hal_msix u_msix (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .bar_req_valid_i   (msix_bar_req_valid),
    .bar_req_ready_o   (msix_bar_req_ready),
    .bar_req_i         (msix_bar_req),
    .bar_rsp_valid_o   (msix_bar_rsp_valid),
    .bar_rsp_rdata_o   (msix_bar_rsp_rdata),
    .irq_valid_i       (irq_valid),
    .irq_ready_o       (irq_ready),
    .irq_i             (irq),
    .grant_i           (grant),
    .coalesce_i        (coalesce),
    .vector_cd_i       (vector_cd),
    .us_tick_i         (us_tick),
    .pcie_msix_en_i    (pcie_msix_en_i),
    .pcie_msix_fmask_i (pcie_msix_fmask_i),
    .pcie_bme_i        (pcie_bme_i),
    .fn_clear_i        (fn_clear),
    .fn_flr_i          (fn_flr),
    .fn_quiesce_i      (fn_quiesce),
    .fn_busy_o         (fn_msix_busy),
    .wr_req_valid_o    (dma_wr_req_valid[DMA_WR_MSIX]),
    .wr_req_ready_i    (dma_wr_req_ready[DMA_WR_MSIX]),
    .wr_req_o          (dma_wr_req[DMA_WR_MSIX]),
    .wr_beat_valid_o   (dma_wr_beat_valid[DMA_WR_MSIX]),
    .wr_beat_ready_i   (dma_wr_beat_ready[DMA_WR_MSIX]),
    .wr_beat_o         (dma_wr_beat[DMA_WR_MSIX]),
    .wr_rsp_valid_i    (dma_wr_rsp_valid[DMA_WR_MSIX]),
    .wr_rsp_i          (dma_wr_rsp[DMA_WR_MSIX]),
    .evt_valid_o       (evt_valid[EVT_SRC_MSIX]),
    .evt_ready_i       (evt_ready[EVT_SRC_MSIX]),
    .evt_o             (evt[EVT_SRC_MSIX])
  );

  hal_admin u_admin (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .s_fw_awvalid_i    (s_fw_awvalid_i),
    .s_fw_awready_o    (s_fw_awready_o),
    .s_fw_awaddr_i     (s_fw_awaddr_i),
    .s_fw_awprot_i     (s_fw_awprot_i),
    .s_fw_wvalid_i     (s_fw_wvalid_i),
    .s_fw_wready_o     (s_fw_wready_o),
    .s_fw_wdata_i      (s_fw_wdata_i),
    .s_fw_wstrb_i      (s_fw_wstrb_i),
    .s_fw_bvalid_o     (s_fw_bvalid_o),
    .s_fw_bready_i     (s_fw_bready_i),
    .s_fw_bresp_o      (s_fw_bresp_o),
    .s_fw_arvalid_i    (s_fw_arvalid_i),
    .s_fw_arready_o    (s_fw_arready_o),
    .s_fw_araddr_i     (s_fw_araddr_i),
    .s_fw_arprot_i     (s_fw_arprot_i),
    .s_fw_rvalid_o     (s_fw_rvalid_o),
    .s_fw_rready_i     (s_fw_rready_i),
    .s_fw_rdata_o      (s_fw_rdata_o),
    .s_fw_rresp_o      (s_fw_rresp_o),
    .fw_irq_o          (fw_irq_o),
    .cmd_valid_i       (adm_cmd_valid),
    .cmd_ready_o       (adm_cmd_ready),
    .cmd_i             (adm_cmd),
    .cpl_valid_o       (adm_cpl_valid),
    .cpl_ready_i       (adm_cpl_ready),
    .cpl_o             (adm_cpl),
    .qop_valid_o       (qop_valid),
    .qop_ready_i       (qop_ready),
    .qop_o             (qop),
    .sq_valid_i        (sq_valid),
    .cq_valid_i        (cq_valid),
    .cq_attached_i     (cq_attached),
    .sq_busy_i         (sq_busy),
    .feat_req_valid_o  (feat_req_valid),
    .feat_req_ready_i  (feat_req_ready),
    .feat_req_o        (feat_req),
    .feat_rsp_valid_i  (feat_rsp_valid),
    .feat_rsp_i        (feat_rsp),
    .feat_reg_o        (feat_reg),
    .feat_reg_rdata_i  (feat_reg_rdata),
    .pwr_reg_o         (pwr_reg),
    .pwr_reg_rdata_i   (pwr_reg_rdata),
    .fdp_reg_o         (fdp_reg),
    .fdp_reg_rdata_i   (fdp_reg_rdata),
    .fdp_cfg_error_i   (fdp_cfg_error),
    .hmb_reg_o         (hmb_reg),
    .hmb_reg_rdata_i   (hmb_reg_rdata),
    .hmb_cfg_error_i   (hmb_cfg_error),
    .hmb_set_valid_o   (hmb_set_valid),
    .hmb_set_ready_i   (hmb_set_ready),
    .hmb_set_o         (hmb_set),
    .hmb_done_valid_i  (hmb_done_valid),
    .hmb_done_ready_o  (hmb_done_ready),
    .hmb_done_i        (hmb_done),
    .hmb_attr_i        (hmb_attr),
    .move_req_valid_o  (move_req_valid),
    .move_req_ready_i  (move_req_ready),
    .move_req_o        (move_req),
    .move_done_valid_i (move_done_valid),
    .move_done_error_i (move_done_error),
    .buf_rd_valid_i    (buf_rd_valid),
    .buf_rd_row_i      (buf_rd_row),
    .buf_rd_data_o     (buf_rd_data),
    .buf_wr_valid_i    (buf_wr_valid),
    .buf_wr_row_i      (buf_wr_row),
    .buf_wr_data_i     (buf_wr_data),
    .apst_wr_valid_o   (apst_wr_valid),
    .apst_wr_row_o     (apst_wr_row),
    .apst_wr_data_o    (apst_wr_data),
    .apst_rd_row_o     (apst_rd_row),
    .apst_rd_data_i    (apst_rd_data),
    .evt_valid_i       (evt_valid),
    .evt_ready_o       (evt_ready),
    .evt_i             (evt),
    .grant_o           (grant),
    .quota_o           (quota),
    .fn_weight_o       (fn_weight),
    .ns_o              (ns),
    .ns_attach_o       (ns_attach),
    .rd_limit_o        (rd_limit),
    .us_prescale_o     (us_prescale),
    .throttle_rate1_o  (throttle_rate1),
    .throttle_rate2_o  (throttle_rate2),
    .npss_o            (npss),
    .ps_nonop_o        (ps_nonop),
    .vwc_present_o     (vwc_present),
    .shn_ack_valid_o   (shn_ack_valid),
    .shn_ack_fn_o      (shn_ack_fn),
    .fn_aer_held_o     (fn_aer_held),
    .fn_quiesce_i      (fn_quiesce),
    .cc_mps_i          (cc_mps),
    .fn_status_i       (fn_status),
    .tags_ready_i      (tags_ready)
  );

  hal_features u_features (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .req_valid_i    (feat_req_valid),
    .req_ready_o    (feat_req_ready),
    .req_i          (feat_req),
    .rsp_valid_o    (feat_rsp_valid),
    .rsp_o          (feat_rsp),
    .reg_i          (feat_reg),
    .reg_rdata_o    (feat_reg_rdata),
    .apst_wr_valid_i(apst_wr_valid),
    .apst_wr_row_i  (apst_wr_row),
    .apst_wr_data_i (apst_wr_data),
    .apst_rd_row_i  (apst_rd_row),
    .apst_rd_data_o (apst_rd_data),
    .grant_i        (grant),
    .fn_has_ioq_i   (fn_has_ioq),
    .vwc_present_i  (vwc_present),
    .npss_i         (npss),
    .fn_clear_i     (fn_clear),
    .enable_valid_i (aq_cfg_valid),
    .enable_fn_i    (aq_cfg.fn),
    .arb_feat_o     (arb_feat),
    .coalesce_o     (coalesce),
    .vector_cd_o    (vector_cd),
    .hctm_o         (hctm),
    .apst_enable_o  (apst_enable),
    .apst_table_o   (apst_table),
    .host_ps_valid_o(host_ps_valid),
    .host_ps_o      (host_ps),
    .device_ps_i    (device_ps),
    .hmb_attr_i     (hmb_attr),
    .evt_valid_o    (evt_valid[EVT_SRC_FEATURES]),
    .evt_ready_i    (evt_ready[EVT_SRC_FEATURES]),
    .evt_o          (evt[EVT_SRC_FEATURES])
  );

  hal_power u_power (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .us_prescale_i   (us_prescale),
    .npss_i          (npss),
    .ps_nonop_i      (ps_nonop),
    .throttle_rate1_i(throttle_rate1),
    .throttle_rate2_i(throttle_rate2),
    .hctm_i          (hctm),
    .apst_enable_i   (apst_enable),
    .apst_table_i    (apst_table),
    .host_ps_valid_i (host_ps_valid),
    .host_ps_i       (host_ps),
    .device_ps_o     (device_ps),
    .fn_tags_held_i  (fn_tags_held),
    .fn_aer_held_i   (fn_aer_held),
    .fn_has_ready_i  (fn_has_ready),
    .fn_running_i    (fn_running),
    .pick_commit_i   (commit_valid),
    .pick_held_i     (pick_valid),
    .pick_allow_o    (pick_allow),
    .us_tick_o       (us_tick),
    .pm_req_o        (pm_req_o),
    .pm_ps_o         (pm_ps_o),
    .pm_ack_i        (pm_ack_i),
    .hmb_close_o     (hmb_close),
    .hmb_closed_i    (hmb_closed),
    .temp_valid_i    (temp_valid_i),
    .temp_kelvin_i   (temp_kelvin_i),
    .reg_i           (pwr_reg),
    .reg_rdata_o     (pwr_reg_rdata),
    .evt_valid_o     (evt_valid[EVT_SRC_POWER]),
    .evt_ready_i     (evt_ready[EVT_SRC_POWER]),
    .evt_o           (evt[EVT_SRC_POWER])
  );

  hal_fdp u_fdp (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .reg_i          (fdp_reg),
    .reg_rdata_o    (fdp_reg_rdata),
    .cfg_error_o    (fdp_cfg_error),
    .cfg_o          (fdp_cfg),
    .rows_o         (fdp_rows),
    .pid_evt_valid_i(fdp_pid_evt_valid),
    .pid_evt_i      (fdp_pid_evt),
    .evt_valid_o    (evt_valid[EVT_SRC_FDP]),
    .evt_ready_i    (evt_ready[EVT_SRC_FDP]),
    .evt_o          (evt[EVT_SRC_FDP]),
    .ruh_valid_i    (be_ruh_valid_i),
    .ruh_ready_o    (be_ruh_ready_o),
    .ruh_i          (be_ruh_i),
    .job_valid_i    (fdp_job_valid),
    .job_ready_o    (fdp_job_ready),
    .job_i          (fdp_job),
    .rd_valid_o     (fdp_rd_valid),
    .rd_ready_i     (fdp_rd_ready),
    .rd_o           (fdp_rd),
    .cpl_valid_o    (fdp_cpl_valid),
    .cpl_ready_i    (fdp_cpl_ready),
    .cpl_o          (fdp_cpl)
  );

  hal_hmb u_hmb (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .hmb_req_valid_i  (hmb_req_valid_i),
    .hmb_req_ready_o  (hmb_req_ready_o),
    .hmb_req_i        (hmb_req_i),
    .hmb_wdata_valid_i(hmb_wdata_valid_i),
    .hmb_wdata_ready_o(hmb_wdata_ready_o),
    .hmb_wdata_i      (hmb_wdata_i),
    .hmb_rdata_valid_o(hmb_rdata_valid_o),
    .hmb_rdata_ready_i(hmb_rdata_ready_i),
    .hmb_rdata_o      (hmb_rdata_o),
    .hmb_wrsp_valid_o (hmb_wrsp_valid_o),
    .hmb_wrsp_ready_i (hmb_wrsp_ready_i),
    .hmb_wrsp_o       (hmb_wrsp_o),
    .rd_req_valid_o   (dma_rd_req_valid[DMA_RD_HMB]),
    .rd_req_ready_i   (dma_rd_req_ready[DMA_RD_HMB]),
    .rd_req_o         (dma_rd_req[DMA_RD_HMB]),
    .rd_beat_valid_i  (dma_rd_beat_valid[DMA_RD_HMB]),
    .rd_beat_ready_o  (dma_rd_beat_ready[DMA_RD_HMB]),
    .rd_beat_i        (dma_rd_beat[DMA_RD_HMB]),
    .wr_req_valid_o   (dma_wr_req_valid[DMA_WR_HMB]),
    .wr_req_ready_i   (dma_wr_req_ready[DMA_WR_HMB]),
    .wr_req_o         (dma_wr_req[DMA_WR_HMB]),
    .wr_beat_valid_o  (dma_wr_beat_valid[DMA_WR_HMB]),
    .wr_beat_ready_i  (dma_wr_beat_ready[DMA_WR_HMB]),
    .wr_beat_o        (dma_wr_beat[DMA_WR_HMB]),
    .wr_rsp_valid_i   (dma_wr_rsp_valid[DMA_WR_HMB]),
    .wr_rsp_i         (dma_wr_rsp[DMA_WR_HMB]),
    .set_valid_i      (hmb_set_valid),
    .set_ready_o      (hmb_set_ready),
    .set_i            (hmb_set),
    .done_valid_o     (hmb_done_valid),
    .done_ready_i     (hmb_done_ready),
    .done_o           (hmb_done),
    .attr_o           (hmb_attr),
    .reg_i            (hmb_reg),
    .reg_rdata_o      (hmb_reg_rdata),
    .cfg_error_o      (hmb_cfg_error),
    .evt_valid_o      (evt_valid[EVT_SRC_HMB]),
    .evt_ready_i      (evt_ready[EVT_SRC_HMB]),
    .evt_o            (evt[EVT_SRC_HMB]),
    .cc_mps_i         (cc_mps[0]),
    .reset_i          (fn_quiesce[0]),
    .busy_o           (hmb_busy),
    .close_i          (hmb_close),
    .closed_o         (hmb_closed)
  );

  hal_prp_sgl u_prp_sgl (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .walk_valid_i        (dec_walk_valid),
    .walk_ready_o        (dec_walk_ready),
    .walk_i              (dec_walk),
    .walk_ctx_rd_valid_o (walk_ctx_rd_valid),
    .walk_ctx_rd_tag_o   (walk_ctx_rd_tag),
    .walk_ctx_i          (walk_ctx),
    .h2d_ctx_rd_valid_o  (h2d_ctx_rd_valid),
    .h2d_ctx_rd_tag_o    (h2d_ctx_rd_tag),
    .h2d_ctx_i           (h2d_ctx),
    .d2h_ctx_rd_valid_o  (d2h_ctx_rd_valid),
    .d2h_ctx_rd_tag_o    (d2h_ctx_rd_tag),
    .d2h_ctx_i           (d2h_ctx),
    .quota_i             (quota),
    .disp_valid_o        (walk_disp_valid),
    .disp_ready_i        (walk_disp_ready),
    .disp_o              (walk_disp),
    .walk_cpl_valid_o    (walk_cpl_valid),
    .walk_cpl_ready_i    (walk_cpl_ready),
    .walk_cpl_o          (walk_cpl),
    .walk_rd_req_valid_o (dma_rd_req_valid[DMA_RD_WALK]),
    .walk_rd_req_ready_i (dma_rd_req_ready[DMA_RD_WALK]),
    .walk_rd_req_o       (dma_rd_req[DMA_RD_WALK]),
    .walk_rd_beat_valid_i(dma_rd_beat_valid[DMA_RD_WALK]),
    .walk_rd_beat_ready_o(dma_rd_beat_ready[DMA_RD_WALK]),
    .walk_rd_beat_i      (dma_rd_beat[DMA_RD_WALK]),
    .h2d_rd_req_valid_o  (dma_rd_req_valid[DMA_RD_H2D]),
    .h2d_rd_req_ready_i  (dma_rd_req_ready[DMA_RD_H2D]),
    .h2d_rd_req_o        (dma_rd_req[DMA_RD_H2D]),
    .h2d_rd_beat_valid_i (dma_rd_beat_valid[DMA_RD_H2D]),
    .h2d_rd_beat_ready_o (dma_rd_beat_ready[DMA_RD_H2D]),
    .h2d_rd_beat_i       (dma_rd_beat[DMA_RD_H2D]),
    .adm_rd_req_valid_o  (dma_rd_req_valid[DMA_RD_ADMIN]),
    .adm_rd_req_ready_i  (dma_rd_req_ready[DMA_RD_ADMIN]),
    .adm_rd_req_o        (dma_rd_req[DMA_RD_ADMIN]),
    .adm_rd_beat_valid_i (dma_rd_beat_valid[DMA_RD_ADMIN]),
    .adm_rd_beat_ready_o (dma_rd_beat_ready[DMA_RD_ADMIN]),
    .adm_rd_beat_i       (dma_rd_beat[DMA_RD_ADMIN]),
    .d2h_wr_req_valid_o  (dma_wr_req_valid[DMA_WR_D2H]),
    .d2h_wr_req_ready_i  (dma_wr_req_ready[DMA_WR_D2H]),
    .d2h_wr_req_o        (dma_wr_req[DMA_WR_D2H]),
    .d2h_wr_beat_valid_o (dma_wr_beat_valid[DMA_WR_D2H]),
    .d2h_wr_beat_ready_i (dma_wr_beat_ready[DMA_WR_D2H]),
    .d2h_wr_beat_o       (dma_wr_beat[DMA_WR_D2H]),
    .d2h_wr_rsp_valid_i  (dma_wr_rsp_valid[DMA_WR_D2H]),
    .d2h_wr_rsp_i        (dma_wr_rsp[DMA_WR_D2H]),
    .adm_wr_req_valid_o  (dma_wr_req_valid[DMA_WR_ADMIN]),
    .adm_wr_req_ready_i  (dma_wr_req_ready[DMA_WR_ADMIN]),
    .adm_wr_req_o        (dma_wr_req[DMA_WR_ADMIN]),
    .adm_wr_beat_valid_o (dma_wr_beat_valid[DMA_WR_ADMIN]),
    .adm_wr_beat_ready_i (dma_wr_beat_ready[DMA_WR_ADMIN]),
    .adm_wr_beat_o       (dma_wr_beat[DMA_WR_ADMIN]),
    .adm_wr_rsp_valid_i  (dma_wr_rsp_valid[DMA_WR_ADMIN]),
    .adm_wr_rsp_i        (dma_wr_rsp[DMA_WR_ADMIN]),
    .h2d_start_valid_i   (h2d_start_valid),
    .h2d_start_i         (h2d_start),
    .h2d_abort_valid_i   (h2d_abort_valid),
    .h2d_abort_tag_i     (h2d_abort_tag),
    .credit_valid_i      (be_credit_valid_i),
    .credit_count_i      (be_credit_count_i),
    .wr_beat_valid_o     (mover_beat_valid),
    .wr_beat_ready_i     (mover_beat_ready),
    .wr_beat_o           (mover_beat),
    .rd_beat_valid_i     (chunker_beat_valid),
    .rd_beat_ready_o     (chunker_beat_ready),
    .rd_beat_i           (chunker_beat),
    .meta_wr_valid_i     (meta_wr_valid),
    .meta_wr_ready_o     (meta_wr_ready),
    .meta_wr_i           (meta_wr),
    .fn_h2d_busy_o       (fn_mover_busy),
    .data_dec_valid_o    (data_dec_valid),
    .data_dec_tag_o      (data_dec_tag),
    .data_err_valid_o    (dma_data_err_valid),
    .data_err_tag_o      (dma_data_err_tag),
    .wr_issue_valid_o    (wr_issue_valid),
    .wr_issue_tag_o      (wr_issue_tag),
    .wr_done_valid_o     (wr_done_valid),
    .wr_done_tag_o       (wr_done_tag),
    .h2d_done_valid_o    (mover_done_valid),
    .h2d_done_tag_o      (mover_done_tag),
    .move_req_valid_i    (move_req_valid),
    .move_req_ready_o    (move_req_ready),
    .move_req_i          (move_req),
    .move_done_valid_o   (move_done_valid),
    .move_done_error_o   (move_done_error),
    .buf_rd_valid_o      (buf_rd_valid),
    .buf_rd_row_o        (buf_rd_row),
    .buf_rd_data_i       (buf_rd_data),
    .buf_wr_valid_o      (buf_wr_valid),
    .buf_wr_row_o        (buf_wr_row),
    .buf_wr_data_o       (buf_wr_data),
    .fn_quiesce_i        (fn_quiesce),
    .pcie_bme_i          (pcie_bme_i),
    .free_valid_i        (free_valid),
    .free_tag_i          (free_tag)
  );

  hal_pi u_pi (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cmd_valid_i     (pi_cmd_valid),
    .cmd_i           (pi_cmd),
    .h2d_valid_i     (mover_beat_valid),
    .h2d_ready_o     (mover_beat_ready),
    .h2d_i           (mover_beat),
    .h2d_done_valid_i(mover_done_valid),
    .h2d_done_tag_i  (mover_done_tag),
    .h2d_valid_o     (be_wr_beat_valid),
    .h2d_ready_i     (be_wr_beat_ready),
    .h2d_o           (be_wr_beat),
    .h2d_done_valid_o(h2d_done_valid),
    .h2d_done_tag_o  (h2d_done_tag),
    .fn_h2d_busy_o   (fn_pi_busy),
    .d2h_valid_i     (be_rd_beat_valid),
    .d2h_ready_o     (be_rd_beat_ready),
    .d2h_i           (be_rd_beat),
    .d2h_valid_o     (chunker_beat_valid),
    .d2h_ready_i     (chunker_beat_ready),
    .d2h_o           (chunker_beat),
    .meta_wr_valid_o (meta_wr_valid),
    .meta_wr_ready_i (meta_wr_ready),
    .meta_wr_o       (meta_wr),
    .rd_err_valid_o  (rd_err_valid),
    .rd_err_tag_o    (rd_err_tag),
    .err_valid_o     (pi_err_valid),
    .err_o           (pi_err),
    .fn_clear_i      (fn_clear)
  );

  // a function's writes are busy from the mover until they leave hal_pi
  assign fn_h2d_busy = fn_mover_busy | fn_pi_busy;

  hal_be_port u_be_port (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .dec_disp_valid_i  (dec_disp_valid),
    .dec_disp_ready_o  (dec_disp_ready),
    .dec_disp_i        (dec_disp),
    .walk_disp_valid_i (walk_disp_valid),
    .walk_disp_ready_o (walk_disp_ready),
    .walk_disp_i       (walk_disp),
    .ctx_rd_valid_o    (be_ctx_rd_valid),
    .ctx_rd_tag_o      (be_ctx_rd_tag),
    .ctx_i             (be_ctx),
    .be_cmd_valid_o    (be_cmd_valid_o),
    .be_cmd_ready_i    (be_cmd_ready_i),
    .be_cmd_o          (be_cmd_o),
    .be_cpl_valid_i    (be_cpl_valid_i),
    .be_cpl_ready_o    (be_cpl_ready_o),
    .be_cpl_i          (be_cpl_i),
    .be_wr_tvalid_o    (be_wr_tvalid_o),
    .be_wr_tready_i    (be_wr_tready_i),
    .be_wr_tdata_o     (be_wr_tdata_o),
    .be_wr_tkeep_o     (be_wr_tkeep_o),
    .be_wr_tid_o       (be_wr_tid_o),
    .be_wr_tuser_o     (be_wr_tuser_o),
    .be_wr_tlast_o     (be_wr_tlast_o),
    .be_rd_tvalid_i    (be_rd_tvalid_i),
    .be_rd_tready_o    (be_rd_tready_o),
    .be_rd_tdata_i     (be_rd_tdata_i),
    .be_rd_tkeep_i     (be_rd_tkeep_i),
    .be_rd_tid_i       (be_rd_tid_i),
    .be_rd_tuser_i     (be_rd_tuser_i),
    .be_rd_tlast_i     (be_rd_tlast_i),
    .cpl_valid_o       (be_join_cpl_valid),
    .cpl_o             (be_join_cpl),
    .data_inc_valid_o  (data_inc_valid),
    .data_inc_tag_o    (data_inc_tag),
    .data_err_valid_o  (be_data_err_valid),
    .data_err_tag_o    (be_data_err_tag),
    .h2d_start_valid_o (h2d_start_valid),
    .h2d_start_o       (h2d_start),
    .h2d_abort_valid_o (h2d_abort_valid),
    .h2d_abort_tag_o   (h2d_abort_tag),
    .h2d_done_valid_i  (h2d_done_valid),
    .h2d_done_tag_i    (h2d_done_tag),
    .wr_beat_valid_i   (be_wr_beat_valid),
    .wr_beat_ready_o   (be_wr_beat_ready),
    .wr_beat_i         (be_wr_beat),
    .rd_beat_valid_o   (be_rd_beat_valid),
    .rd_beat_ready_i   (be_rd_beat_ready),
    .rd_beat_o         (be_rd_beat),
    .pi_cmd_valid_o    (pi_cmd_valid),
    .pi_cmd_o          (pi_cmd),
    .rd_err_valid_i    (rd_err_valid),
    .rd_err_tag_i      (rd_err_tag),
    .abort_valid_i     (be_abort_valid),
    .abort_ready_o     (be_abort_ready),
    .abort_fn_i        (be_abort_fn),
    .fn_h2d_busy_i     (fn_h2d_busy),
    .fn_quiesce_i      (fn_quiesce),
    .pcie_bme_i        (pcie_bme_i),
    .rd_limit_i        (rd_limit),
    .fdp_job_valid_o   (fdp_job_valid),
    .fdp_job_ready_i   (fdp_job_ready),
    .fdp_job_o         (fdp_job),
    .fdp_rd_valid_i    (fdp_rd_valid),
    .fdp_rd_ready_o    (fdp_rd_ready),
    .fdp_rd_i          (fdp_rd),
    .fdp_cpl_valid_i   (fdp_cpl_valid),
    .fdp_cpl_ready_o   (fdp_cpl_ready),
    .fdp_cpl_i         (fdp_cpl)
  );

  hal_dma u_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .m_host_awvalid_o (m_host_awvalid_o),
    .m_host_awready_i (m_host_awready_i),
    .m_host_awid_o    (m_host_awid_o),
    .m_host_awaddr_o  (m_host_awaddr_o),
    .m_host_awlen_o   (m_host_awlen_o),
    .m_host_awsize_o  (m_host_awsize_o),
    .m_host_awburst_o (m_host_awburst_o),
    .m_host_awcache_o (m_host_awcache_o),
    .m_host_awprot_o  (m_host_awprot_o),
    .m_host_awuser_o  (m_host_awuser_o),
    .m_host_wvalid_o  (m_host_wvalid_o),
    .m_host_wready_i  (m_host_wready_i),
    .m_host_wdata_o   (m_host_wdata_o),
    .m_host_wstrb_o   (m_host_wstrb_o),
    .m_host_wlast_o   (m_host_wlast_o),
    .m_host_bvalid_i  (m_host_bvalid_i),
    .m_host_bready_o  (m_host_bready_o),
    .m_host_bid_i     (m_host_bid_i),
    .m_host_bresp_i   (m_host_bresp_i),
    .m_host_arvalid_o (m_host_arvalid_o),
    .m_host_arready_i (m_host_arready_i),
    .m_host_arid_o    (m_host_arid_o),
    .m_host_araddr_o  (m_host_araddr_o),
    .m_host_arlen_o   (m_host_arlen_o),
    .m_host_arsize_o  (m_host_arsize_o),
    .m_host_arburst_o (m_host_arburst_o),
    .m_host_arcache_o (m_host_arcache_o),
    .m_host_arprot_o  (m_host_arprot_o),
    .m_host_aruser_o  (m_host_aruser_o),
    .m_host_rvalid_i  (m_host_rvalid_i),
    .m_host_rready_o  (m_host_rready_o),
    .m_host_rid_i     (m_host_rid_i),
    .m_host_rdata_i   (m_host_rdata_i),
    .m_host_rresp_i   (m_host_rresp_i),
    .m_host_rlast_i   (m_host_rlast_i),
    .rd_req_valid_i   (dma_rd_req_valid),
    .rd_req_ready_o   (dma_rd_req_ready),
    .rd_req_i         (dma_rd_req),
    .rd_beat_valid_o  (dma_rd_beat_valid),
    .rd_beat_ready_i  (dma_rd_beat_ready),
    .rd_beat_o        (dma_rd_beat),
    .wr_req_valid_i   (dma_wr_req_valid),
    .wr_req_ready_o   (dma_wr_req_ready),
    .wr_req_i         (dma_wr_req),
    .wr_beat_valid_i  (dma_wr_beat_valid),
    .wr_beat_ready_o  (dma_wr_beat_ready),
    .wr_beat_i        (dma_wr_beat),
    .wr_rsp_valid_o   (dma_wr_rsp_valid),
    .wr_rsp_o         (dma_wr_rsp),
    .pcie_bme_i       (pcie_bme_i),
    .fn_quiesce_i     (fn_quiesce),
    .fn_dma_busy_o    (fn_dma_busy)
  );

endmodule
