module tb_hal_admin;
  import hal_pkg::*;
  import admin_tb_pkg::*;

  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned Other = 99;

  logic clk;
  logic rst_n;

  // firmware slave
  logic awvalid;
  logic awready;
  logic [FW_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [FW_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic fw_irq;

  // admin ports
  logic cmd_valid;
  logic cmd_ready;
  hal_admin_cmd_t cmd;
  logic cpl_valid;
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic qop_valid;
  logic qop_ready;
  hal_qop_t qop;
  logic [NUM_QUEUES-1:0] sq_valid;
  logic [NUM_QUEUES-1:0] cq_valid;
  logic [NUM_QUEUES-1:0] cq_attached;
  logic [NUM_QUEUES-1:0] sq_busy;
  logic feat_req_valid;
  logic feat_req_ready;
  hal_feat_req_t feat_req;
  logic feat_rsp_valid;
  hal_feat_rsp_t feat_rsp;
  hal_regbus_req_t feat_reg;
  hal_regbus_rdata_t feat_reg_rdata;
  hal_regbus_req_t pwr_reg;
  hal_regbus_rdata_t pwr_reg_rdata;
  hal_regbus_req_t fdp_reg;
  hal_regbus_rdata_t fdp_reg_rdata;
  logic fdp_cfg_error;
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
  logic apst_wr_valid;
  logic [1:0] apst_wr_row;
  logic [HOST_DATA_W-1:0] apst_wr_data;
  logic [1:0] apst_rd_row;
  logic [HOST_DATA_W-1:0] apst_rd_data;
  logic [EVT_SOURCES-1:0] evt_valid;
  logic [EVT_SOURCES-1:0] evt_ready;
  hal_event_t [EVT_SOURCES-1:0] evt;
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
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0][3:0] cc_mps;
  hal_fn_status_t [NUM_FN-1:0] fn_status;
  logic tags_ready;

  // host memory buffer unit stand-in
  hal_regbus_req_t hmb_reg;
  hal_regbus_rdata_t hmb_reg_rdata;
  logic hmb_cfg_error;
  logic hmb_set_valid;
  logic hmb_set_ready;
  hal_hmb_set_t hmb_set;
  logic hmb_done_valid;
  logic hmb_done_ready;
  hal_hmb_done_t hmb_done;
  hal_hmb_attr_t hmb_attr;
  logic hmb_source_valid;
  hal_event_t hmb_source_event;
  logic [31:0] hmb_regs[int];
  hal_regbus_req_t hmb_accesses[$];
  hal_hmb_set_t hmb_sets[$];
  int hmb_set_ready_percent;

  // features and power
  logic [NUM_FN-1:0] fn_has_ioq;
  logic [NUM_FN-1:0] fn_clear;
  hal_arb_feat_t [NUM_FN-1:0] arb_feat;
  hal_coalesce_t [NUM_FN-1:0] coalesce;
  logic [NUM_VECTORS-1:0] vector_cd;
  hal_hctm_t hctm;
  logic apst_enable;
  logic [APST_ENTRIES-1:0][63:0] apst_table;
  logic host_ps_valid;
  logic [PS_W-1:0] host_ps;
  logic [PS_W-1:0] device_ps;
  logic us_tick;
  logic pick_allow;
  logic pm_req;
  logic [PS_W-1:0] pm_ps;

  logic [2:0] source_valid;
  hal_event_t [2:0] source_event;
  logic fdp_source_valid;
  hal_event_t fdp_source_event;
  logic [31:0] fdp_regs[int];
  hal_regbus_req_t fdp_accesses[$];
  int feat_accesses;
  int pwr_accesses;
  bit shn_ack_seen;
  int shn_ack_last;
  int errors;
  int checks;
  hal_cpl_req_t completions[$];
  hal_qop_t qops[$];
  hal_move_req_t moves[$];
  logic [7:0] host_data[int][int];
  bit move_fail;
  int attach_count[NUM_QUEUES];
  int handshakes;
  hal_event_t accepted[$];
  bit hold_completions;
  bit fw_answered;
  hal_sqe_t late_entry;
  longint cycle;
  longint last_buffer_read;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (buf_rd_valid) last_buffer_read <= cycle;
  end

  // sources other than features and power are driven here
  assign evt_valid[EVT_SRC_CTRL] = source_valid[0];
  assign evt[EVT_SRC_CTRL] = source_event[0];
  assign evt_valid[EVT_SRC_QSTATE] = source_valid[1];
  assign evt[EVT_SRC_QSTATE] = source_event[1];
  assign evt_valid[EVT_SRC_MSIX] = source_valid[2];
  assign evt[EVT_SRC_MSIX] = source_event[2];
  assign evt_valid[EVT_SRC_FDP] = fdp_source_valid;
  assign evt[EVT_SRC_FDP] = fdp_source_event;
  assign evt_valid[EVT_SRC_HMB] = hmb_source_valid;
  assign evt[EVT_SRC_HMB] = hmb_source_event;

  hal_admin u_admin (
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
      .s_fw_bready_i    (bready),
      .s_fw_bresp_o     (bresp),
      .s_fw_arvalid_i   (arvalid),
      .s_fw_arready_o   (arready),
      .s_fw_araddr_i    (araddr),
      .s_fw_arprot_i    (3'b000),
      .s_fw_rvalid_o    (rvalid),
      .s_fw_rready_i    (rready),
      .s_fw_rdata_o     (rdata),
      .s_fw_rresp_o     (rresp),
      .fw_irq_o         (fw_irq),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl),
      .qop_valid_o      (qop_valid),
      .qop_ready_i      (qop_ready),
      .qop_o            (qop),
      .sq_valid_i       (sq_valid),
      .cq_valid_i       (cq_valid),
      .cq_attached_i    (cq_attached),
      .sq_busy_i        (sq_busy),
      .feat_req_valid_o (feat_req_valid),
      .feat_req_ready_i (feat_req_ready),
      .feat_req_o       (feat_req),
      .feat_rsp_valid_i (feat_rsp_valid),
      .feat_rsp_i       (feat_rsp),
      .feat_reg_o       (feat_reg),
      .feat_reg_rdata_i (feat_reg_rdata),
      .pwr_reg_o        (pwr_reg),
      .pwr_reg_rdata_i  (pwr_reg_rdata),
      .fdp_reg_o        (fdp_reg),
      .fdp_reg_rdata_i  (fdp_reg_rdata),
      .fdp_cfg_error_i  (fdp_cfg_error),
      .hmb_reg_o        (hmb_reg),
      .hmb_reg_rdata_i  (hmb_reg_rdata),
      .hmb_cfg_error_i  (hmb_cfg_error),
      .hmb_set_valid_o  (hmb_set_valid),
      .hmb_set_ready_i  (hmb_set_ready),
      .hmb_set_o        (hmb_set),
      .hmb_done_valid_i (hmb_done_valid),
      .hmb_done_ready_o (hmb_done_ready),
      .hmb_done_i       (hmb_done),
      .hmb_attr_i       (hmb_attr),
      .move_req_valid_o (move_req_valid),
      .move_req_ready_i (move_req_ready),
      .move_req_o       (move_req),
      .move_done_valid_i(move_done_valid),
      .move_done_error_i(move_done_error),
      .buf_rd_valid_i   (buf_rd_valid),
      .buf_rd_row_i     (buf_rd_row),
      .buf_rd_data_o    (buf_rd_data),
      .buf_wr_valid_i   (buf_wr_valid),
      .buf_wr_row_i     (buf_wr_row),
      .buf_wr_data_i    (buf_wr_data),
      .apst_wr_valid_o  (apst_wr_valid),
      .apst_wr_row_o    (apst_wr_row),
      .apst_wr_data_o   (apst_wr_data),
      .apst_rd_row_o    (apst_rd_row),
      .apst_rd_data_i   (apst_rd_data),
      .evt_valid_i      (evt_valid),
      .evt_ready_o      (evt_ready),
      .evt_i            (evt),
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
      .fn_quiesce_i     (fn_quiesce),
      .cc_mps_i         (cc_mps),
      .fn_status_i      (fn_status),
      .tags_ready_i     (tags_ready)
  );

  hal_features u_features (
      .clk_i          (clk),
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
      .enable_valid_i (1'b0),
      .enable_fn_i    ('0),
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
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .us_prescale_i   (us_prescale),
      .npss_i          (npss),
      .ps_nonop_i      (ps_nonop),
      .throttle_rate1_i(rate1),
      .throttle_rate2_i(rate2),
      .hctm_i          (hctm),
      .apst_enable_i   (apst_enable),
      .apst_table_i    (apst_table),
      .host_ps_valid_i (host_ps_valid),
      .host_ps_i       (host_ps),
      .device_ps_o     (device_ps),
      .fn_tags_held_i  (aer_held),
      .fn_aer_held_i   (aer_held),
      .fn_has_ready_i  ('0),
      .fn_running_i    ('0),
      .pick_commit_i   (1'b0),
      .pick_held_i     (1'b0),
      .pick_allow_o    (pick_allow),
      .us_tick_o       (us_tick),
      .pm_req_o        (pm_req),
      .pm_ps_o         (pm_ps),
      .pm_ack_i        (pm_req),
      .hmb_close_o     (),
      .hmb_closed_i    (1'b1),
      .temp_valid_i    (1'b0),
      .temp_kelvin_i   ('0),
      .reg_i           (pwr_reg),
      .reg_rdata_o     (pwr_reg_rdata),
      .evt_valid_o     (evt_valid[EVT_SRC_POWER]),
      .evt_ready_i     (evt_ready[EVT_SRC_POWER]),
      .evt_o           (evt[EVT_SRC_POWER])
  );

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

  // placement region model: stored words, read data valid only in the cycle
  // after the request
  always @(posedge clk) begin
    fdp_reg_rdata <= 32'hDEAD_BEEF;
    if (rst_n && fdp_reg.valid) begin
      fdp_accesses.push_back(fdp_reg);
      if (fdp_reg.write) begin
        fdp_regs[int'(fdp_reg.addr)] = fdp_reg.wdata;
      end else begin
        fdp_reg_rdata <= fdp_regs.exists(int'(fdp_reg.addr)) ? fdp_regs[int'(fdp_reg.addr)] :
            32'hF0D0_0000 | 32'(fdp_reg.addr);
      end
    end
    hmb_reg_rdata <= 32'hDEAD_BEEF;
    if (rst_n && hmb_reg.valid) begin
      hmb_accesses.push_back(hmb_reg);
      if (hmb_reg.write) begin
        hmb_regs[int'(hmb_reg.addr)] = hmb_reg.wdata;
      end else begin
        hmb_reg_rdata <= hmb_regs.exists(int'(hmb_reg.addr)) ? hmb_regs[int'(hmb_reg.addr)] :
            32'h4B0B_0000 | 32'(hmb_reg.addr);
      end
    end
    if (rst_n && feat_reg.valid) feat_accesses++;
    if (rst_n && pwr_reg.valid) pwr_accesses++;
  end

  // queue state model: pool queues created and deleted by queue operations
  int created_cq[NUM_QUEUES];

  always @(posedge clk) begin
    if (rst_n && qop_valid && qop_ready) begin
      qops.push_back(qop);
      unique case (qop.op)
        QOP_CREATE_CQ: cq_valid[qop.qidx] <= 1'b1;
        QOP_CREATE_SQ: begin
          sq_valid[qop.qidx] <= 1'b1;
          attach_count[qop.cqidx]++;
          created_cq[qop.qidx] = int'(qop.cqidx);
        end
        QOP_DELETE_SQ: begin
          sq_valid[qop.qidx] <= 1'b0;
          if (created_cq[qop.qidx] >= 0) attach_count[created_cq[qop.qidx]]--;
          created_cq[qop.qidx] = -1;
        end
        QOP_DELETE_CQ: cq_valid[qop.qidx] <= 1'b0;
        default: ;
      endcase
    end
  end

  always @(negedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) cq_attached[q] <= attach_count[q] != 0;
    for (int f = 0; f < NUM_FN; f++) begin
      fn_has_ioq[f] <= |(sq_valid & queue_mask(f)) || |(cq_valid & queue_mask(f));
    end
  end

  function automatic logic [NUM_QUEUES-1:0] queue_mask(int f);
    logic [NUM_QUEUES-1:0] mask = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q >= grant[f].sq_base && q < grant[f].sq_base + grant[f].sq_count) mask[q] = 1'b1;
    end
    return mask;
  endfunction

  // buffer unit: takes sets with some back-pressure and answers when told
  always @(posedge clk) begin
    if (rst_n && hmb_set_valid && hmb_set_ready) hmb_sets.push_back(hmb_set);
  end

  always @(negedge clk) begin
    hmb_set_ready <= rst_n && $urandom_range(99) < hmb_set_ready_percent;
  end

  task automatic hmb_answer(int tag, bit drop, logic [14:0] status);
    hmb_done_valid = 1'b1;
    hmb_done = '{tag: tag_t'(tag), drop: drop, status: status};
    #1;
    while (!hmb_done_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    hmb_done_valid = 1'b0;
  endtask

  // completion sink with some back-pressure
  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) completions.push_back(cpl);
  end

  always @(negedge clk) begin
    cpl_ready <= $urandom_range(3) != 0 && !hold_completions;
  end

  // first offer of every completion at the merge, firmware ahead of the buffer
  // unit ahead of the command unit within a cycle, so the record is the order
  // in which the completions must leave
  typedef struct packed {
    longint cycle;
    tag_t tag;
  } offer_t;

  offer_t offers[$];
  bit offer_open[3];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_admin.u_mbx.fw_cpl_valid && !offer_open[0]) begin
        offers.push_back('{cycle: cycle, tag: u_admin.u_mbx.cpl_tag_q});
      end
      if (hmb_done_valid && !offer_open[1]) begin
        offers.push_back('{cycle: cycle, tag: hmb_done.tag});
      end
      if (u_admin.exec_cpl_valid && !offer_open[2]) begin
        offers.push_back('{cycle: cycle, tag: u_admin.exec_cpl.tag});
      end
      offer_open[0] = u_admin.u_mbx.fw_cpl_valid;
      offer_open[1] = hmb_done_valid && !hmb_done_ready;
      offer_open[2] = u_admin.exec_cpl_valid && !u_admin.exec_cpl_ready;
    end
  end

  // accepted firmware events, in order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < EVT_SOURCES; s++) begin
        if (evt_valid[s] && evt_ready[s]) accepted.push_back(evt[s]);
      end
    end
  end

  // data mover model: host data of a tag at byte offsets, moved row by row
  initial begin
    move_req_ready = 1'b0;
    move_done_valid = 1'b0;
    move_done_error = 1'b0;
    buf_rd_valid = 1'b0;
    buf_wr_valid = 1'b0;
    buf_rd_row = '0;
    buf_wr_row = '0;
    buf_wr_data = '0;
    forever begin
      @(negedge clk);
      move_req_ready = rst_n;
      #1;
      if (move_req_valid && move_req_ready) begin
        hal_move_req_t m;
        int rows;
        m = move_req;
        moves.push_back(m);
        @(negedge clk);
        move_req_ready = 1'b0;
        rows = (int'(m.length) + 63) / 64;
        for (int r = 0; r < rows; r++) begin
          if (m.dir == MOVE_FROM_HOST) begin
            for (int b = 0; b < 64; b++) begin
              int offset;
              offset = int'(m.cmd_offset) + 64 * r + b;
              buf_wr_data[8*b+:8] = host_data.exists(int'(m.tag)) &&
                  host_data[m.tag].exists(offset) ? host_data[m.tag][offset] : 8'h00;
            end
            buf_wr_valid = 1'b1;
            buf_wr_row   = 6'(int'(m.buf_row) + r);
            @(negedge clk);
            buf_wr_valid = 1'b0;
          end else begin
            buf_rd_valid = 1'b1;
            buf_rd_row   = 6'(int'(m.buf_row) + r);
            @(negedge clk);
            buf_rd_valid = 1'b0;
            for (int b = 0; b < 64; b++) begin
              if (64 * r + b < int'(m.length)) begin
                host_data[m.tag][int'(m.cmd_offset)+64*r+b] = buf_rd_data[8*b+:8];
              end
            end
          end
        end
        repeat (3) @(negedge clk);
        move_done_valid = 1'b1;
        move_done_error = move_fail;
        @(negedge clk);
        move_done_valid = 1'b0;
        move_done_error = 1'b0;
      end
    end
  end

  task automatic check(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      $error("%s: seen %0h, expected %0h", what, seen, expected);
    end
  endtask

  // firmware bus
  task automatic fw_write(int addr, logic [31:0] data);
    bit aw_taken;
    bit w_taken;
    awvalid = 1'b1;
    awaddr  = FW_ADDR_W'(addr);
    wvalid  = 1'b1;
    wdata   = data;
    while (awvalid || wvalid) begin
      #1;
      aw_taken = awvalid && awready;
      w_taken  = wvalid && wready;
      @(negedge clk);
      if (aw_taken) awvalid = 1'b0;
      if (w_taken) wvalid = 1'b0;
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    check("bresp okay", bresp, 0);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic fw_read(int addr, output logic [31:0] data);
    arvalid = 1'b1;
    araddr  = FW_ADDR_W'(addr);
    #1;
    while (!arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    check("rresp okay", rresp, 0);
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic fw_expect(string what, int addr, logic [31:0] expected);
    logic [31:0] data;
    fw_read(addr, data);
    check(what, data, expected);
  endtask

  function automatic int fn_reg(int fn, logic [7:0] offset);
    return int'(FW_FN_BASE) + fn * int'(FW_FN_STRIDE) + int'(offset);
  endfunction

  // admin commands
  function automatic hal_sqe_t make_sqe(logic [7:0] opcode, logic [15:0] cid, logic [31:0] cdw10,
                                        logic [31:0] cdw11, logic [63:0] prp1);
    hal_sqe_t sqe = '0;
    sqe.cdw0.opc = opcode;
    sqe.cdw0.cid = cid;
    sqe.cdw10 = cdw10;
    sqe.cdw11 = cdw11;
    sqe.dptr1 = prp1;
    sqe.cdw12 = {cid, opcode, 8'h5A};
    return sqe;
  endfunction

  task automatic send(int tag, int fn, hal_sqe_t sqe);
    cmd_valid = 1'b1;
    cmd = '{tag: tag_t'(tag), fn: fn_t'(fn), sqe: sqe};
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic wait_completion(int tag, output hal_cpl_req_t found, input int limit = 5000);
    int waited = 0;
    found = '0;
    forever begin
      foreach (completions[i]) begin
        if (completions[i].tag == tag_t'(tag)) begin
          found = completions[i];
          completions.delete(i);
          return;
        end
      end
      if (waited++ > limit) begin
        errors++;
        $error("no completion for tag %0d", tag);
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic command(string what, int tag, int fn, hal_sqe_t sqe, logic [14:0] status,
                         logic [31:0] dw0 = 0);
    hal_cpl_req_t found;
    send(tag, fn, sqe);
    wait_completion(tag, found);
    check($sformatf("%s status", what), found.status, status);
    check($sformatf("%s dw0", what), found.dw0, dw0);
  endtask

  function automatic hal_sqe_t create_cq(int qid, int qsize, bit pc, bit ien, int iv,
                                         logic [63:0] base);
    return make_sqe(OPC_ADM_CREATE_CQ, 16'(qid), {16'(qsize), 16'(qid)}, {16'(iv), 14'b0, ien, pc},
                    base);
  endfunction

  function automatic hal_sqe_t create_sq(int qid, int qsize, bit pc, int prio, int cqid,
                                         logic [63:0] base);
    return make_sqe(OPC_ADM_CREATE_SQ, 16'(qid), {16'(qsize), 16'(qid)},
                    {16'(cqid), 13'b0, 2'(prio), pc}, base);
  endfunction

  function automatic hal_sqe_t delete_queue(logic [7:0] opcode, int qid);
    return make_sqe(opcode, 16'(qid), 32'(qid), 0, 0);
  endfunction

  task automatic expect_qop(string what, hal_qop_e op, int qidx, int vector = -1, int cqidx = -1);
    hal_qop_t seen;
    repeat (2) @(negedge clk);
    check($sformatf("%s queue operation", what), qops.size(), 1);
    if (qops.size() == 0) return;
    seen = qops.pop_front();
    check($sformatf("%s op", what), seen.op, op);
    check($sformatf("%s qidx", what), seen.qidx, qidx);
    if (vector >= 0) check($sformatf("%s vector", what), seen.vector, vector);
    if (cqidx >= 0) check($sformatf("%s cq", what), seen.cqidx, cqidx);
    qops.delete();
  endtask

  // namespace format: fields, readback and the rule that protection needs metadata
  task automatic test_ns_format();
    int row;
    row = int'(FW_NS_BASE) + 16 * 6 + int'(FW_NS_FORMAT);
    fw_write(row, 32'h8000_0319);
    check("format lbads", ns[6].lbads, 9);
    check("format meta", ns[6].meta, 1);
    check("format pi type", ns[6].pi_type, 3);
    check("format valid", ns[6].valid, 1);
    fw_expect("format readback", row, 32'h8000_0319);
    fw_expect("no error after a good format", int'(FW_CFG_ERROR), 0);
    fw_write(row, 32'h8000_001C);
    check("metadata without protection", {ns[6].pi_type, ns[6].meta, ns[6].lbads}, {2'd0, 1'b1, 4'd12});
    fw_expect("metadata readback", row, 32'h8000_001C);
    fw_write(row, 32'h8000_0209);
    fw_expect("protection without metadata rejected", int'(FW_CFG_ERROR), 32'h400);
    fw_expect("rejected row unchanged", row, 32'h8000_001C);
    check("rejected row port", {ns[6].valid, ns[6].pi_type, ns[6].meta, ns[6].lbads},
          {1'b1, 2'd0, 1'b1, 4'd12});
    fw_write(int'(FW_CFG_ERROR), 32'h400);
    fw_expect("format error cleared", int'(FW_CFG_ERROR), 0);
    fw_write(row, 32'h0000_010C);
    fw_expect("invalid row with type 1 rejected", int'(FW_CFG_ERROR), 32'h400);
    fw_write(int'(FW_CFG_ERROR), 32'h400);
    fw_write(row, 32'h0000_0000);
    fw_expect("row cleared", row, 0);
    check("cleared row port", {ns[6].valid, ns[6].pi_type, ns[6].meta}, 0);
    fw_write(int'(FW_NS_BASE) + 16 * 7 + int'(FW_NS_FORMAT), 32'h8000_0119);
    fw_expect("neighbour row", int'(FW_NS_BASE) + 16 * 7 + int'(FW_NS_FORMAT), 32'h8000_0119);
    fw_expect("row untouched by its neighbour", row, 0);
    fw_expect("no error after type 1 with metadata", int'(FW_CFG_ERROR), 0);
  endtask

  // register map after reset
  task automatic test_reset_values();
    logic [31:0] data;
    fw_expect("id", int'(FW_ID), 32'h4841_4C01);
    fw_expect("irq enable", int'(FW_IRQ_ENABLE), 0);
    fw_expect("irq status", int'(FW_IRQ_STATUS), 0);
    fw_expect("cfg error", int'(FW_CFG_ERROR), 0);
    fw_expect("prescale 359", int'(FW_US_PRESCALE), 359);
    fw_expect("vwc present", int'(FW_VWC_PRESENT), 0);
    fw_expect("throttle", int'(FW_THROTTLE), 0);
    fw_expect("npss", int'(FW_NPSS), 0);
    fw_expect("tags ready", int'(FW_TAGS_READY), 1);
    for (int f = 0; f < NUM_FN; f += 5) begin
      fw_expect("sq grant", fn_reg(f, FW_FN_SQ_GRANT), 0);
      fw_expect("cq grant", fn_reg(f, FW_FN_CQ_GRANT), 0);
      fw_expect("vec grant", fn_reg(f, FW_FN_VEC_GRANT), 0);
      fw_expect("tag quota", fn_reg(f, FW_FN_TAG_QUOTA), 32'h0400_0000);
      fw_expect("seg quota", fn_reg(f, FW_FN_SEG_QUOTA), 32'h0040_0000);
      fw_expect("weight", fn_reg(f, FW_FN_WEIGHT), 1);
      fw_expect("attach", fn_reg(f, FW_FN_NS_ATTACH), 0);
      fw_expect("read limit", fn_reg(f, FW_FN_RD_LIMIT), 0);
      fw_expect("status", fn_reg(f, FW_FN_STATUS), 32'(fn_status[f]));
    end
    fw_expect("ns format", int'(FW_NS_BASE) + int'(FW_NS_FORMAT), 0);
    fw_expect("ps 3", int'(FW_PS_BASE) + 12, 0);
    fw_expect("mailbox status", int'(FW_MBX_STATUS), 0);
    fw_expect("event status", int'(FW_EVT_STATUS), 0);
    fw_expect("move status", int'(FW_MOVE_STATUS), 0);
    fw_expect("unmapped", 16'h5000, 0);
    check("prescale port", us_prescale, 359);
    check("tag max port", quota[7].tag_max, 1024);
    check("seg max port", quota[7].seg_max, 64);
    check("weight port", fn_weight[9], 1);
    check("ns port", ns[3].valid, 0);
    fw_read(int'(FW_PWR_BASE) + int'(FW_PWR_STATE), data);
    check("power state through the bus", data[4:0], 0);
  endtask

  // configuration writes and their checks
  task automatic test_configuration();
    logic [31:0] data;
    fw_write(fn_reg(0, FW_FN_SQ_GRANT), {7'b0, 9'd8, 8'b0, 8'd0});
    fw_write(fn_reg(0, FW_FN_CQ_GRANT), {7'b0, 9'd4, 8'b0, 8'd0});
    fw_write(fn_reg(0, FW_FN_VEC_GRANT), {7'b0, 9'd8, 7'b0, 9'd0});
    fw_expect("sq grant readback", fn_reg(0, FW_FN_SQ_GRANT), 32'h0008_0000);
    check("sq grant port", grant[0].sq_count, 8);
    fw_write(fn_reg(1, FW_FN_SQ_GRANT), {7'b0, 9'd4, 8'b0, 8'd6});
    fw_expect("overlap rejected", int'(FW_CFG_ERROR), 32'h1);
    check("overlap not applied", grant[1].sq_count, 0);
    fw_write(int'(FW_CFG_ERROR), 32'h1);
    fw_expect("error cleared", int'(FW_CFG_ERROR), 0);
    fw_write(fn_reg(1, FW_FN_SQ_GRANT), {7'b0, 9'd4, 8'b0, 8'd8});
    fw_expect("adjacent grant", fn_reg(1, FW_FN_SQ_GRANT), 32'h0004_0008);
    fw_write(fn_reg(1, FW_FN_CQ_GRANT), {7'b0, 9'd8, 8'b0, 8'd250});
    fw_expect("beyond pool", int'(FW_CFG_ERROR), 32'h2);
    fw_write(fn_reg(1, FW_FN_VEC_GRANT), {7'b0, 9'd10, 7'b0, 9'd263});
    fw_expect("vectors beyond pool", int'(FW_CFG_ERROR), 32'h2);
    fw_write(fn_reg(1, FW_FN_VEC_GRANT), {7'b0, 9'd4, 7'b0, 9'd7});
    fw_expect("vector overlap", int'(FW_CFG_ERROR), 32'h3);
    fw_write(int'(FW_CFG_ERROR), 32'hFF);
    fn_status[2].en = 1'b1;
    fw_write(fn_reg(2, FW_FN_SQ_GRANT), {7'b0, 9'd1, 8'b0, 8'd100});
    fw_expect("grant of an enabled function", int'(FW_CFG_ERROR), 32'h4);
    fn_status[2].en  = 1'b0;
    fn_status[2].rdy = 1'b1;
    fw_write(fn_reg(2, FW_FN_CQ_GRANT), {7'b0, 9'd1, 8'b0, 8'd100});
    fw_expect("grant of a ready function", int'(FW_CFG_ERROR), 32'h4);
    fn_status[2].rdy = 1'b0;
    fw_write(int'(FW_CFG_ERROR), 32'hFF);
    fw_write(fn_reg(0, FW_FN_TAG_QUOTA), {5'b0, 11'd1024, 5'b0, 11'd600});
    fw_write(fn_reg(1, FW_FN_TAG_QUOTA), {5'b0, 11'd1024, 5'b0, 11'd500});
    fw_expect("tag minimum sum", int'(FW_CFG_ERROR), 32'h8);
    fw_write(fn_reg(1, FW_FN_TAG_QUOTA), {5'b0, 11'd300, 5'b0, 11'd400});
    fw_expect("tag minimum above maximum", int'(FW_CFG_ERROR), 32'h18);
    fw_write(fn_reg(1, FW_FN_TAG_QUOTA), {5'b0, 11'd1025, 5'b0, 11'd10});
    fw_expect("tag maximum beyond pool", int'(FW_CFG_ERROR), 32'h1A);
    fw_write(fn_reg(1, FW_FN_TAG_QUOTA), {5'b0, 11'd1024, 5'b0, 11'd424});
    fw_expect("tag minimum sum at 1024", fn_reg(1, FW_FN_TAG_QUOTA), 32'h0400_01A8);
    fw_write(int'(FW_CFG_ERROR), 32'hFF);
    fw_write(fn_reg(0, FW_FN_SEG_QUOTA), {9'b0, 7'd64, 9'b0, 7'd40});
    fw_write(fn_reg(3, FW_FN_SEG_QUOTA), {9'b0, 7'd64, 9'b0, 7'd30});
    fw_expect("segment minimum sum", int'(FW_CFG_ERROR), 32'h20);
    fw_write(fn_reg(3, FW_FN_SEG_QUOTA), {9'b0, 7'd5, 9'b0, 7'd10});
    fw_expect("segment minimum above maximum", int'(FW_CFG_ERROR), 32'h60);
    fw_write(int'(FW_CFG_ERROR), 32'hFF);
    fw_write(fn_reg(0, FW_FN_TAG_QUOTA), {5'b0, 11'd1024, 5'b0, 11'd0});
    fw_write(fn_reg(1, FW_FN_TAG_QUOTA), {5'b0, 11'd1024, 5'b0, 11'd0});
    fw_write(fn_reg(0, FW_FN_SEG_QUOTA), {9'b0, 7'd64, 9'b0, 7'd0});
    fw_expect("no error after valid quotas", int'(FW_CFG_ERROR), 0);

    // other registers and their ports
    fw_write(fn_reg(4, FW_FN_WEIGHT), 32'h0000_0022);
    check("weight port", fn_weight[4], 8'h22);
    fw_write(fn_reg(4, FW_FN_NS_ATTACH), 32'h0000_8001);
    check("attach port", ns_attach[4], 16'h8001);
    fw_write(fn_reg(4, FW_FN_RD_LIMIT), 32'h0000_0123);
    check("read limit port", rd_limit[4], 12'h123);
    fw_write(int'(FW_NS_BASE) + 16 * 2 + int'(FW_NS_NSZE_LO), 32'h1234_5678);
    fw_write(int'(FW_NS_BASE) + 16 * 2 + int'(FW_NS_NSZE_HI), 32'h0000_0009);
    fw_write(int'(FW_NS_BASE) + 16 * 2 + int'(FW_NS_FORMAT), 32'h8000_000C);
    check("ns size port", ns[2].nsze, 64'h9_1234_5678);
    check("ns format port", ns[2].lbads, 12);
    check("ns valid port", ns[2].valid, 1);
    fw_expect("ns format readback", int'(FW_NS_BASE) + 16 * 2 + int'(FW_NS_FORMAT), 32'h8000_000C);
    fw_write(int'(FW_THROTTLE), 32'h0000_0402);
    check("throttle ports", {rate2, rate1}, 16'h0402);
    fw_write(int'(FW_NPSS), 32'h3);
    fw_write(int'(FW_PS_BASE) + 8, 32'h1);
    fw_write(int'(FW_PS_BASE) + 12, 32'h1);
    check("nonop port", ps_nonop, 32'hC);
    fw_write(int'(FW_VWC_PRESENT), 32'h1);
    check("vwc port", vwc_present, 1);
    fw_write(fn_reg(3, FW_FN_SHN_ACK), 32'h0);
    check("shutdown acknowledge seen", shn_ack_seen, 1);
    check("shutdown acknowledge function", shn_ack_last, 3);
  endtask

  always @(negedge clk) begin
    if (shn_ack_valid) begin
      shn_ack_seen = 1'b1;
      shn_ack_last = int'(shn_ack_fn);
    end
  end

  // queue creation and deletion, every status
  task automatic test_queues();
    hal_cpl_req_t found;
    command("create cq qid 0", 10, 0, create_cq(0, 15, 1, 1, 0, 'h1000), InvalidQueueId);
    command("create cq qid 5 beyond grant", 11, 0, create_cq(5, 15, 1, 1, 0, 'h1000),
            InvalidQueueId);
    command("create cq qsize 0", 12, 0, create_cq(1, 0, 1, 1, 0, 'h1000), InvalidQueueSize);
    command("create cq qsize 4096", 13, 0, create_cq(1, 4096, 1, 1, 0, 'h1000), InvalidQueueSize);
    command("create cq pc 0", 14, 0, create_cq(1, 15, 0, 1, 0, 'h1000), InvalidField);
    command("create cq iv 8", 15, 0, create_cq(1, 15, 1, 1, 8, 'h1000), InvalidVector);
    command("create cq unaligned", 16, 0, create_cq(1, 15, 1, 1, 0, 'h1200), PrpOffsetInvalid);
    check("no queue operation for failures", qops.size(), 0);
    command("create cq 1", 17, 0, create_cq(1, 4095, 1, 1, 7, 'h1000), Success);
    expect_qop("create cq 1", QOP_CREATE_CQ, 0, 7);
    command("create cq 1 again", 18, 0, create_cq(1, 15, 1, 1, 0, 'h2000), InvalidQueueId);
    for (int q = 2; q <= 4; q++) begin
      command($sformatf("create cq %0d", q), 18 + q, 0, create_cq(q, 31, 1, 1, q, 'h10000 * q),
              Success);
      expect_qop("create cq", QOP_CREATE_CQ, q - 1, q);
    end
    command("create sq cqid 0", 30, 0, create_sq(1, 15, 1, 1, 0, 'h8000), CqInvalid);
    command("create sq cqid 5", 31, 0, create_sq(1, 15, 1, 1, 5, 'h8000), CqInvalid);
    command("create sq 9", 32, 0, create_sq(9, 15, 1, 1, 1, 'h8000), InvalidQueueId);
    command("create sq qsize 0", 33, 0, create_sq(1, 0, 1, 1, 1, 'h8000), InvalidQueueSize);
    command("create sq pc 0", 34, 0, create_sq(1, 15, 0, 1, 1, 'h8000), InvalidField);
    command("create sq unaligned", 35, 0, create_sq(1, 15, 1, 1, 1, 'h8008), PrpOffsetInvalid);
    for (int q = 1; q <= 8; q++) begin
      command($sformatf("create sq %0d", q), 40 + q, 0, create_sq(
              q, 63, 1, q % 4, 1 + (q - 1) % 4, 'h100000 * q), Success);
      expect_qop("create sq", QOP_CREATE_SQ, q - 1, -1, (q - 1) % 4);
    end
    command("create sq 1 again", 50, 0, create_sq(1, 15, 1, 1, 1, 'h8000), InvalidQueueId);
    command("delete cq 0", 51, 0, delete_queue(OPC_ADM_DELETE_CQ, 0), InvalidQueueId);
    command("delete cq attached", 52, 0, delete_queue(OPC_ADM_DELETE_CQ, 1), InvalidDeletion);
    command("delete sq 0", 53, 0, delete_queue(OPC_ADM_DELETE_SQ, 0), InvalidQueueId);

    // delete of a busy sq completes only when it drains, other commands go on
    sq_busy[0] = 1'b1;
    send(54, 0, delete_queue(OPC_ADM_DELETE_SQ, 1));
    repeat (30) @(negedge clk);
    check("stop issued", qops.size(), 1);
    if (qops.size() > 0) begin
      check("stop op", qops[0].op, QOP_STOP_SQ);
      check("stop qidx", qops[0].qidx, 0);
    end
    qops.delete();
    check("delete waits", completions.size(), 0);
    command("delete sq 1 while pending", 55, 0, delete_queue(OPC_ADM_DELETE_SQ, 1), InvalidQueueId);
    command("get arbitration meanwhile", 56, 0, make_sqe(
            OPC_ADM_GET_FEATURES, 0, 32'h0000_0301, 0, 0), Success, 5);
    send(57, 0, delete_queue(OPC_ADM_DELETE_SQ, 2));
    repeat (40) @(negedge clk);
    wait_completion(57, found);
    check("idle sq deletes at once", found.status, Success);
    check("delete of busy sq still waits", completions.size(), 0);
    qops.delete();
    sq_busy[0] = 1'b0;
    wait_completion(54, found);
    check("busy sq deleted after drain", found.status, Success);
    check("delete op", qops.size(), 1);
    if (qops.size() > 0) check("delete op kind", qops[0].op, QOP_DELETE_SQ);
    qops.delete();
    command("delete sq 1 again", 58, 0, delete_queue(OPC_ADM_DELETE_SQ, 1), InvalidQueueId);
    command("delete sq 5", 59, 0, delete_queue(OPC_ADM_DELETE_SQ, 5), Success);
    repeat (4) @(negedge clk);
    qops.delete();
    command("delete cq 2 still used", 60, 0, delete_queue(OPC_ADM_DELETE_CQ, 2), InvalidDeletion);
    command("delete cq 1 now free", 64, 0, delete_queue(OPC_ADM_DELETE_CQ, 1), Success);
    expect_qop("delete cq 1", QOP_DELETE_CQ, 0);

    // a function being reset gets no service
    fn_quiesce[0] = 1'b1;
    command("quiesced function", 61, 0, create_cq(2, 15, 1, 1, 0, 'h1000), AbortRequested);
    fn_quiesce[0] = 1'b0;

    // the second function's queues start at its own base
    fw_write(fn_reg(1, FW_FN_CQ_GRANT), {7'b0, 9'd2, 8'b0, 8'd20});
    fw_write(fn_reg(1, FW_FN_VEC_GRANT), {7'b0, 9'd4, 7'b0, 9'd8});
    command("vf create cq 2", 62, 1, create_cq(2, 15, 1, 1, 3, 'h3000), Success);
    expect_qop("vf create cq 2", QOP_CREATE_CQ, 21, 11);
    command("vf create sq 4", 63, 1, create_sq(4, 15, 1, 0, 2, 'h4000), Success);
    expect_qop("vf create sq 4", QOP_CREATE_SQ, 11, -1, 21);
  endtask

  // queue base against the memory page size of the function's cc.mps
  task automatic test_queue_alignment();
    cc_mps[0] = 4'd4;
    cc_mps[1] = 4'd1;
    command("mps 1 create cq at 4 KiB", 100, 1, create_cq(1, 15, 1, 1, 0, 'h3000),
            PrpOffsetInvalid);
    command("mps 1 create cq at 2 KiB", 101, 1, create_cq(1, 15, 1, 1, 0, 'h2800),
            PrpOffsetInvalid);
    command("mps 1 create cq pc 0 first", 102, 1, create_cq(1, 15, 0, 1, 0, 'h3000), InvalidField);
    check("no queue operation for misaligned bases", qops.size(), 0);
    command("mps 1 create cq at 8 KiB", 103, 1, create_cq(1, 15, 1, 1, 1, 'h6000), Success);
    expect_qop("mps 1 create cq", QOP_CREATE_CQ, 20, 9);
    command("mps 1 create sq at 4 KiB", 104, 1, create_sq(1, 15, 1, 0, 1, 'h5000),
            PrpOffsetInvalid);
    command("mps 1 create sq cqid first", 105, 1, create_sq(1, 15, 1, 0, 3, 'h5000), CqInvalid);
    command("mps 1 create sq at 8 KiB", 106, 1, create_sq(1, 15, 1, 0, 1, 'hA000), Success);
    expect_qop("mps 1 create sq", QOP_CREATE_SQ, 8, -1, 20);
    cc_mps[1] = 4'd0;
    command("mps 0 create sq at 4 KiB", 107, 1, create_sq(2, 15, 1, 0, 1, 'h5000), Success);
    expect_qop("mps 0 create sq", QOP_CREATE_SQ, 9, -1, 20);
    command("mps 0 create sq at 64 bytes", 108, 1, create_sq(3, 15, 1, 0, 1, 'h7040),
            PrpOffsetInvalid);
    check("no queue operation for a misaligned base", qops.size(), 0);
    cc_mps = '0;
  endtask

  // features through the admin path
  task automatic test_features();
    logic [2047:0] table_bits;
    logic [  31:0] data;
    command("get arbitration capabilities", 70, 0, make_sqe(
            OPC_ADM_GET_FEATURES, 0, 32'h0000_0301, 0, 0), Success, 5);
    command("set number of queues after creation", 71, 0, make_sqe(
            OPC_ADM_SET_FEATURES, 0, 32'h07, 32'h000F_000F, 0), SequenceError);
    command("set number of queues", 72, 2, make_sqe(
            OPC_ADM_SET_FEATURES, 0, 32'h07, 32'h000F_000F, 0), Success, 32'h0000_0000);
    command("set coalescing", 73, 0, make_sqe(OPC_ADM_SET_FEATURES, 0, 32'h08, 32'h0507, 0),
            Success);
    check("coalescing port", coalesce[0], 16'h0507);

    // apst table from the host, then read back to the host
    table_bits = '0;
    table_bits[0*64+:64] = 64'h0000_6410;
    table_bits[2*64+:64] = 64'h0001_F418;
    for (int b = 0; b < 256; b++) host_data[80][b] = table_bits[8*b+:8];
    moves.delete();
    command("set apst", 80, 0, make_sqe(OPC_ADM_SET_FEATURES, 0, 32'h8000_000C, 32'h1, 0), Success);
    check("apst move", moves.size(), 1);
    if (moves.size() > 0) begin
      check("apst move from host", moves[0].dir, MOVE_FROM_HOST);
      check("apst move buffer", moves[0].buffer, MOVE_BUF_APST);
      check("apst move length", moves[0].length, 256);
      check("apst move total", moves[0].total, 256);
    end
    check("apst enabled", apst_enable, 1);
    check("apst ps0 entry", apst_table[0], 64'h6410);
    check("apst ps2 entry", apst_table[2], 64'h1F418);
    fw_read(int'(FW_FEAT_APST_TABLE_SAVED) + 16, data);
    check("apst saved by sv", data, 32'h1F418);
    moves.delete();
    command("get apst", 81, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h0C, 0, 0), Success, 1);
    check("apst get move", moves.size(), 1);
    for (int b = 0; b < 256; b++) begin
      if (host_data[81][b] !== table_bits[8*b+:8]) begin
        check($sformatf("apst get byte %0d", b), host_data[81][b], table_bits[8*b+:8]);
      end
    end
    moves.delete();
    command("get apst capabilities", 82, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h30C, 0, 0),
            Success, 5);
    check("no move for capabilities", moves.size(), 0);
    move_fail = 1'b1;
    command("set apst with a failed move", 83, 0, make_sqe(OPC_ADM_SET_FEATURES, 0, 32'h0C, 32'h0, 0
            ), DataTransferError);
    move_fail = 1'b0;
    check("apst still enabled", apst_enable, 1);
    command("vf set apst", 84, 3, make_sqe(OPC_ADM_SET_FEATURES, 0, 32'h0C, 32'h0, 0),
            NotChangeable);

    // save event through the event fifo
    accepted.delete();
    command("set arbitration and save", 85, 0, make_sqe(
            OPC_ADM_SET_FEATURES, 0, 32'h8000_0001, 32'h0703_0302, 0), Success);
    repeat (4) @(negedge clk);
    fw_expect("apst save event head", int'(FW_EVT_DW0), {12'b0, 4'd0, 8'd0, 8'(EVT_FEATURE_SAVE)});
    fw_expect("apst save event fid", 16'h2110, 32'h0C);
    fw_write(int'(FW_EVT_POP), 0);
    fw_expect("arbitration save event head", int'(FW_EVT_DW0), {
              12'b0, 4'd0, 8'd0, 8'(EVT_FEATURE_SAVE)});
    fw_expect("arbitration save event fid", 16'h2110, 32'h01);
    fw_write(int'(FW_EVT_POP), 0);
    fw_expect("no more events", int'(FW_EVT_STATUS), 0);
    check("arbitration port", arb_feat[0], {3'd2, 8'h03, 8'h03, 8'h07});
  endtask

  // mailbox round trip, data moves and asynchronous event requests
  task automatic test_mailbox();
    hal_sqe_t identify;
    hal_cpl_req_t found;
    logic [31:0] data;
    identify = make_sqe(OPC_ADM_IDENTIFY, 16'h1234, 32'h1, 0, 64'hABC000);
    identify.nsid = 32'h7;
    send(200, 2, identify);
    send(201, 1, make_sqe(OPC_ADM_ASYNC_EVENT, 16'h55, 0, 0, 0));
    send(202, 1, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h05, 0, 0));
    repeat (10) @(negedge clk);
    fw_expect("mailbox count", int'(FW_MBX_STATUS), 3);
    check("aer held", aer_held[1], 1);
    check("no irq while disabled", fw_irq, 0);
    fw_write(int'(FW_IRQ_ENABLE), 32'h1);
    repeat (2) @(negedge clk);
    check("irq while mailbox not empty", fw_irq, 1);
    fw_expect("irq status", int'(FW_IRQ_STATUS), 32'h1);
    fw_expect("head tag", int'(FW_MBX_CMD_TAG), {12'b0, 4'd2, 6'b0, 10'd200});
    for (int k = 0; k < 16; k++) begin
      fw_expect($sformatf("entry dword %0d", k), int'(FW_MBX_CMD_ENTRY) + 4 * k,
                identify[32*k+:32]);
    end
    fw_write(int'(FW_MBX_CMD_POP), 0);
    fw_expect("aer next", int'(FW_MBX_CMD_TAG), {12'b0, 4'd1, 6'b0, 10'd201});
    fw_write(int'(FW_MBX_CMD_POP), 0);
    fw_expect("get features 05h to firmware", int'(FW_MBX_CMD_TAG), {12'b0, 4'd1, 6'b0, 10'd202});
    fw_write(int'(FW_MBX_CMD_POP), 0);
    fw_expect("mailbox empty", int'(FW_MBX_STATUS), 0);
    repeat (2) @(negedge clk);
    check("irq falls", fw_irq, 0);

    // firmware fills rows 2 and 3 and moves 100 bytes to offset 8 of the command data
    for (int k = 0; k < 32; k++) begin
      fw_write(int'(FW_MBX_BUFFER) + 128 + 4 * k, 32'hC0DE_0000 + k);
    end
    fw_expect("buffer readback", int'(FW_MBX_BUFFER) + 128 + 4 * 5, 32'hC0DE_0005);
    fw_write(int'(FW_MOVE_TAG), 200);
    fw_write(int'(FW_MOVE_CMD_OFFSET), 8);
    fw_write(int'(FW_MOVE_TOTAL), 4096);
    moves.delete();
    fw_write(int'(FW_MOVE_CONTROL), {1'b0, 9'b0, 6'd2, 3'b0, 13'd100});
    do fw_read(int'(FW_MOVE_STATUS), data); while (data[0]);
    check("move done", data, 32'h2);
    check("one move", moves.size(), 1);
    if (moves.size() > 0) begin
      check("move tag", moves[0].tag, 200);
      check("move offset", moves[0].cmd_offset, 8);
      check("move row", moves[0].buf_row, 2);
      check("move direction", moves[0].dir, MOVE_TO_HOST);
      check("move buffer", moves[0].buffer, MOVE_BUF_MAILBOX);
    end
    for (int b = 0; b < 100; b++) begin
      logic [31:0] word = 32'hC0DE_0000 + b / 4;
      if (host_data[200][8+b] !== word[8*(b%4)+:8]) begin
        check($sformatf("moved byte %0d", b), host_data[200][8+b], word[8*(b%4)+:8]);
      end
    end

    // data from the host into the buffer
    for (int b = 0; b < 64; b++) host_data[200][b] = 8'(b * 3);
    fw_write(int'(FW_MOVE_CMD_OFFSET), 0);
    fw_write(int'(FW_MOVE_CONTROL), {1'b1, 9'b0, 6'd10, 3'b0, 13'd64});
    do fw_read(int'(FW_MOVE_STATUS), data); while (data[0]);
    check("move from host done", data, 32'h2);
    fw_expect("buffer from host", int'(FW_MBX_BUFFER) + 640 + 4, {8'd21, 8'd18, 8'd15, 8'd12});

    // refused moves
    fw_write(int'(FW_MOVE_CONTROL), {1'b0, 9'b0, 6'd63, 3'b0, 13'd128});
    do fw_read(int'(FW_MOVE_STATUS), data); while (data[0]);
    check("move past the buffer refused", data, 32'h6);
    fw_write(int'(FW_MOVE_TAG), 300);
    fw_write(int'(FW_MOVE_CONTROL), {1'b0, 9'b0, 6'd0, 3'b0, 13'd64});
    do fw_read(int'(FW_MOVE_STATUS), data); while (data[0]);
    check("move of a tag firmware does not hold refused", data, 32'h6);
    fw_write(int'(FW_MOVE_TAG), 200);
    fn_quiesce[2] = 1'b1;
    moves.delete();
    fw_write(int'(FW_MOVE_CONTROL), {1'b0, 9'b0, 6'd0, 3'b0, 13'd64});
    do fw_read(int'(FW_MOVE_STATUS), data); while (data[0]);
    check("move of a quiesced function refused", data, 32'h6);
    check("no move issued", moves.size(), 0);
    fn_quiesce[2] = 1'b0;

    // completions
    fw_write(int'(FW_MBX_CPL_TAG), 200);
    fw_write(int'(FW_MBX_CPL_DW0), 32'hFEED_0001);
    fw_write(int'(FW_MBX_CPL_STATUS), 32'h0);
    wait_completion(200, found);
    check("identify status", found.status, Success);
    check("identify dw0", found.dw0, 32'hFEED_0001);
    fw_write(int'(FW_MBX_CPL_TAG), 201);
    fw_write(int'(FW_MBX_CPL_DW0), 32'h0001_0002);
    fw_write(int'(FW_MBX_CPL_STATUS), 32'h0);
    wait_completion(201, found);
    check("aer dw0", found.dw0, 32'h0001_0002);
    check("aer released", aer_held[1], 0);
    fw_write(int'(FW_MBX_CPL_TAG), 202);
    fw_write(int'(FW_MBX_CPL_STATUS), 32'(InvalidField));
    wait_completion(202, found);
    check("firmware error status", found.status, InvalidField);
    fw_write(int'(FW_MBX_CPL_TAG), 200);
    fw_write(int'(FW_MBX_CPL_STATUS), 32'h0);
    repeat (20) @(negedge clk);
    check("second completion of a tag dropped", completions.size(), 0);
    fw_expect("completion tag error", int'(FW_CFG_ERROR), 32'h80);
    fw_write(int'(FW_CFG_ERROR), 32'h80);
  endtask

  // event fifo order and overflow
  task automatic test_events();
    logic [31:0] data;
    hal_event_t expected[$];
    int sent[3];
    int sources[3] = '{EVT_SRC_CTRL, EVT_SRC_QSTATE, EVT_SRC_MSIX};
    fw_write(int'(FW_IRQ_ENABLE), 32'h2);
    accepted.delete();
    @(negedge clk);
    for (int cycle = 0; cycle < 50; cycle++) begin
      bit taken[3];
      #1;
      for (int i = 0; i < 3; i++) taken[i] = source_valid[i] && evt_ready[sources[i]];
      @(negedge clk);
      for (int i = 0; i < 3; i++) begin
        if (!source_valid[i] || taken[i]) begin
          if (taken[i]) sent[i]++;
          source_valid[i] = 1'b1;
          source_event[i] = '{
              kind: EVT_BAD_DOORBELL,
              reason: 8'(i),
              fn: 4'(i),
              reserved: '0,
              arg0: 16'(sent[i]),
              arg1: 32'(1000 * i + sent[i])
          };
        end
      end
    end
    while (source_valid != '0) begin
      bit taken[3];
      #1;
      for (int i = 0; i < 3; i++) taken[i] = source_valid[i] && evt_ready[sources[i]];
      @(negedge clk);
      for (int i = 0; i < 3; i++) if (taken[i]) source_valid[i] = 1'b0;
    end
    repeat (4) @(negedge clk);
    check("events taken", accepted.size() > 32, 1);
    for (int i = 0; i < 32 && i < accepted.size(); i++) expected.push_back(accepted[i]);
    fw_expect("event status", int'(FW_EVT_STATUS), 32'h8000_0020);
    check("irq with events", fw_irq, 1);
    foreach (expected[i]) begin
      fw_expect($sformatf("event %0d dw0", i), int'(FW_EVT_DW0), {
                12'b0, expected[i].fn, expected[i].reason, expected[i].kind});
      fw_expect($sformatf("event %0d dw1", i), int'(FW_EVT_DW1), expected[i].arg1);
      fw_expect($sformatf("event %0d arg0", i), 16'h2110, 32'(expected[i].arg0));
      fw_write(int'(FW_EVT_POP), 0);
    end
    fw_expect("event fifo empty", int'(FW_EVT_STATUS), 32'h8000_0000);
    fw_write(int'(FW_EVT_STATUS), 32'h8000_0000);
    fw_expect("overflow cleared", int'(FW_EVT_STATUS), 0);
    repeat (2) @(negedge clk);
    check("irq falls", fw_irq, 0);
    for (int i = 0; i < 3; i++) begin
      int next = 0;
      foreach (expected[k]) begin
        if (expected[k].fn == 4'(i)) begin
          check($sformatf("source %0d order", i), expected[k].arg0, next);
          next++;
        end
      end
      check($sformatf("source %0d served", i), next > 8, 1);
    end
  endtask

  // eight deletes parked at once, then a ninth that waits for a slot
  task automatic test_delete_slots();
    hal_cpl_req_t found;
    fw_write(fn_reg(0, FW_FN_SQ_GRANT), {7'b0, 9'd9, 8'b0, 8'd0});
    fw_write(fn_reg(0, FW_FN_CQ_GRANT), {7'b0, 9'd1, 8'b0, 8'd0});
    fw_write(fn_reg(0, FW_FN_VEC_GRANT), {7'b0, 9'd1, 7'b0, 9'd0});
    command("create cq 1", 1, 0, create_cq(1, 63, 1, 1, 0, 'h1000), Success);
    for (int q = 1; q <= 9; q++) begin
      command($sformatf("create sq %0d", q), 1 + q, 0, create_sq(q, 63, 1, 0, 1, 'h10000 * q),
              Success);
    end
    repeat (4) @(negedge clk);
    qops.delete();

    sq_busy[8:0] = '1;
    for (int q = 1; q <= 8; q++) send(20 + q, 0, delete_queue(OPC_ADM_DELETE_SQ, q));
    repeat (30) @(negedge clk);
    check("stops of eight deletes", qops.size(), 8);
    foreach (qops[i]) begin
      check($sformatf("stop %0d op", i), qops[i].op, QOP_STOP_SQ);
      check($sformatf("stop %0d qidx", i), qops[i].qidx, i);
    end
    qops.delete();
    check("parked deletes complete only after a drain", completions.size(), 0);
    command("second delete of a parked sq", 30, 0, delete_queue(OPC_ADM_DELETE_SQ, 2),
            InvalidQueueId);

    send(29, 0, delete_queue(OPC_ADM_DELETE_SQ, 9));
    repeat (30) @(negedge clk);
    check("ninth delete waits for a slot", qops.size(), 0);
    sq_busy[3] = 1'b0;
    wait_completion(24, found);
    check("drained sq 4 deleted", found.status, Success);
    repeat (30) @(negedge clk);
    check("operations after the drain", qops.size(), 2);
    if (qops.size() == 2) begin
      check("drained sq delete op", qops[0].op, QOP_DELETE_SQ);
      check("drained sq delete qidx", qops[0].qidx, 3);
      check("ninth stop op", qops[1].op, QOP_STOP_SQ);
      check("ninth stop qidx", qops[1].qidx, 8);
    end
    qops.delete();
    check("ninth delete parked", completions.size(), 0);

    for (int q = 9; q >= 1; q--) begin
      if (q == 4) continue;
      sq_busy[q-1] = 1'b0;
      wait_completion(20 + q, found);
      check($sformatf("sq %0d deleted", q), found.status, Success);
      repeat (8) @(negedge clk);
      check($sformatf("sq %0d operations", q), qops.size(), 1);
      if (qops.size() == 1) begin
        check($sformatf("sq %0d delete op", q), qops[0].op, QOP_DELETE_SQ);
        check($sformatf("sq %0d delete qidx", q), qops[0].qidx, q - 1);
      end
      qops.delete();
    end
    check("every sq deleted", sq_valid[8:0], 0);
    check("no further completion", completions.size(), 0);
  endtask

  // sixteen mailbox commands fill the fifo and a seventeenth waits
  task automatic test_mailbox_full();
    hal_sqe_t entries[17];
    for (int i = 0; i < 17; i++) begin
      entries[i] = make_sqe(OPC_ADM_IDENTIFY, 16'(i), 32'(i), 32'h100 + i, 64'h1000 * i);
      entries[i].nsid = 32'(i + 1);
    end
    for (int i = 0; i < 16; i++) send(300 + i, i, entries[i]);
    repeat (10) @(negedge clk);
    fw_expect("mailbox full", int'(FW_MBX_STATUS), 16);
    late_entry = entries[16];
    fork
      send(316, 5, late_entry);
    join_none
    repeat (30) @(negedge clk);
    fw_expect("seventeenth waits", int'(FW_MBX_STATUS), 16);
    for (int i = 0; i < 17; i++) begin
      fw_expect($sformatf("command %0d tag", i), int'(FW_MBX_CMD_TAG), {
                12'b0, 4'(i == 16 ? 5 : i), 6'b0, 10'(300 + i)});
      for (int k = 0; k < 16; k++) begin
        fw_expect($sformatf("command %0d dword %0d", i, k), int'(FW_MBX_CMD_ENTRY) + 4 * k,
                  entries[i][32*k+:32]);
      end
      fw_write(int'(FW_MBX_CMD_POP), 0);
      if (i == 0) begin
        repeat (10) @(negedge clk);
        fw_expect("seventeenth enters after a pop", int'(FW_MBX_STATUS), 16);
      end
    end
    fw_expect("mailbox empty", int'(FW_MBX_STATUS), 0);
  endtask

  // a firmware completion and a sequencer completion wait for the same room
  task automatic test_completion_meet();
    int tags[$];
    hal_sqe_t identify;
    identify = make_sqe(OPC_ADM_IDENTIFY, 16'h400, 32'h1, 0, 64'h2000);
    send(400, 3, identify);
    repeat (10) @(negedge clk);
    fw_write(int'(FW_MBX_CMD_POP), 0);
    hold_completions = 1'b1;
    repeat (2) @(negedge clk);
    send(401, 0, delete_queue(OPC_ADM_DELETE_SQ, 0));
    send(402, 0, delete_queue(OPC_ADM_DELETE_CQ, 0));
    repeat (10) @(negedge clk);
    fw_write(int'(FW_MBX_CPL_TAG), 400);
    fw_write(int'(FW_MBX_CPL_DW0), 32'hCAFE_0400);
    fw_answered = 1'b0;
    fork
      begin
        fw_write(int'(FW_MBX_CPL_STATUS), 32'h0);
        fw_answered = 1'b1;
      end
    join_none
    repeat (10) @(negedge clk);
    send(403, 0, delete_queue(OPC_ADM_DELETE_SQ, 0));
    repeat (10) @(negedge clk);
    check("completion write waits for room", fw_answered, 0);
    check("nothing sent while the sink is held", completions.size(), 0);
    hold_completions = 1'b0;
    for (int waited = 0; waited < 200 && (completions.size() < 4 || !fw_answered); waited++) begin
      @(negedge clk);
    end
    check("completion write answered", fw_answered, 1);
    check("four completions", completions.size(), 4);
    repeat (20) @(negedge clk);
    check("no extra completion", completions.size(), 4);
    foreach (completions[i]) tags.push_back(int'(completions[i].tag));
    if (tags.size() == 4) begin
      check("first queued completion first", tags[0], 401);
      check("second queued completion second", tags[1], 402);
      // either order of the two that met passes, cpl_order checks first offers
      check("meeting completions",
            (tags[2] == 400 && tags[3] == 403) || (tags[2] == 403 && tags[3] == 400), 1);
    end
    foreach (completions[i]) begin
      if (completions[i].tag == tag_t'(400)) begin
        check("firmware status", completions[i].status, Success);
        check("firmware dw0", completions[i].dw0, 32'hCAFE_0400);
      end else begin
        check($sformatf("tag %0d status", completions[i].tag), completions[i].status,
              InvalidQueueId);
        check($sformatf("tag %0d dw0", completions[i].tag), completions[i].dw0, 0);
      end
    end
    completions.delete();
  endtask

  // a read and a write reach the slave in one cycle, both ways round
  task automatic test_read_write_race();
    logic [31:0] data;
    int weight;
    weight = fn_reg(5, FW_FN_WEIGHT);
    fw_expect("weight after reset", weight, 1);
    fork
      fw_write(weight, 32'h33);
      fw_read(weight, data);
    join
    check("write after a read goes first", data, 32'h33);
    fw_write(weight, 32'h44);
    fork
      fw_write(weight, 32'h55);
      fw_read(weight, data);
    join
    check("read after a write goes first", data, 32'h44);
    fw_expect("last write kept", weight, 32'h55);
    check("weight port", fn_weight[5], 8'h55);
  endtask

  // firmware reads the buffer while a move reads it out to the host
  task automatic test_read_during_move();
    logic [31:0] data;
    longint read_start;
    longint read_end;
    send(500, 2, make_sqe(OPC_ADM_IDENTIFY, 16'h500, 32'h1, 0, 64'hABC000));
    repeat (10) @(negedge clk);
    for (int k = 0; k < 64; k++) fw_write(int'(FW_MBX_BUFFER) + 4 * k, 32'hB0FF_0000 + k);
    fw_write(int'(FW_MOVE_TAG), 500);
    fw_write(int'(FW_MOVE_CMD_OFFSET), 0);
    fw_write(int'(FW_MOVE_TOTAL), 4096);
    moves.delete();
    fw_write(int'(FW_MOVE_CONTROL), {1'b0, 9'b0, 6'd0, 3'b0, 13'd4096});
    read_start = cycle;
    fw_read(int'(FW_MBX_BUFFER) + 4 * 37, data);
    read_end = cycle;
    check("buffer read during the move", data, 32'hB0FF_0025);
    do fw_read(int'(FW_MOVE_STATUS), data); while (data[0]);
    check("move done", data, 32'h2);
    check("one move", moves.size(), 1);
    if (moves.size() > 0) check("whole buffer", moves[0].length, 4096);
    check("read issued before the last row read", read_start < last_buffer_read, 1);
    check("read answered after the last row read", read_end > last_buffer_read, 1);
    for (int b = 0; b < 256; b++) begin
      logic [31:0] word = 32'hB0FF_0000 + b / 4;
      if (host_data[500][b] !== word[8*(b%4)+:8]) begin
        check($sformatf("moved byte %0d", b), host_data[500][b], word[8*(b%4)+:8]);
      end
    end
  endtask

  task automatic expect_fdp_access(string what, bit write, int offset, logic [31:0] wdata = 0);
    check($sformatf("%s forwarded once", what), fdp_accesses.size(), 1);
    if (fdp_accesses.size() == 1) begin
      check($sformatf("%s write", what), fdp_accesses[0].write, write);
      check($sformatf("%s offset", what), fdp_accesses[0].addr, offset);
      if (write) check($sformatf("%s data", what), fdp_accesses[0].wdata, wdata);
    end
    fdp_accesses.delete();
  endtask

  // placement region forwarding, its error bit and its event source
  task automatic test_fdp_region();
    int offsets[] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h80, 'h84, 'hF8, 'hFC};
    logic [31:0] data;
    fdp_accesses.delete();
    feat_accesses = 0;
    pwr_accesses  = 0;
    foreach (offsets[i]) begin
      data = 32'hA500_0000 | 32'(offsets[i] << 8) | 32'(i);
      fw_write('h1100 + offsets[i], data);
      expect_fdp_access($sformatf("write of %0h", offsets[i]), 1, offsets[i], data);
    end
    foreach (offsets[i]) begin
      fw_expect($sformatf("read of %0h", offsets[i]), 'h1100 + offsets[i],
                32'hA500_0000 | 32'(offsets[i] << 8) | 32'(i));
      expect_fdp_access($sformatf("read of %0h", offsets[i]), 0, offsets[i]);
    end
    fw_expect("read of an unwritten word", 'h1140, 32'hF0D0_0040);
    expect_fdp_access("read of an unwritten word", 0, 'h40);
    check("no features access", feat_accesses, 0);
    check("no power access", pwr_accesses, 0);

    // neighbours of the region
    fw_read('h10FC, data);
    fw_write('h1300, 32'h1234_5678);
    fw_expect("above the region", 'h1300, 0);
    check("neighbours not forwarded", fdp_accesses.size(), 0);
    check("power access below the region", pwr_accesses, 1);

    // FW_CFG_ERROR bit 8, write one to clear
    fw_expect("no error", int'(FW_CFG_ERROR), 0);
    pulse_fdp_error();
    fw_expect("placement error", int'(FW_CFG_ERROR), 32'h100);
    fw_write(int'(FW_CFG_ERROR), 32'hFF);
    fw_expect("other bits leave it set", int'(FW_CFG_ERROR), 32'h100);
    pulse_fdp_error();
    fw_write(fn_reg(1, FW_FN_SQ_GRANT), {7'b0, 9'd8, 8'b0, 8'd250});
    fw_expect("placement and pool errors", int'(FW_CFG_ERROR), 32'h102);
    fw_write(int'(FW_CFG_ERROR), 32'h100);
    fw_expect("placement error cleared", int'(FW_CFG_ERROR), 32'h2);
    fw_write(int'(FW_CFG_ERROR), 32'h2);
    fw_expect("all cleared", int'(FW_CFG_ERROR), 0);
    check("error accesses not forwarded", fdp_accesses.size(), 0);

    test_fdp_event();
  endtask

  task automatic pulse_fdp_error();
    @(negedge clk);
    fdp_cfg_error = 1'b1;
    @(negedge clk);
    fdp_cfg_error = 1'b0;
  endtask

  // an invalid identifier event beside a controller event
  task automatic test_fdp_event();
    hal_event_t placement;
    logic [31:0] dw0;
    bit seen[2];
    placement = '{
        kind: EVT_FDP_INVALID_PID,
        reason: 8'h00,
        fn: 4'd6,
        reserved: '0,
        arg0: 16'h2003,
        arg1: 32'd5
    };
    @(negedge clk);
    fdp_source_valid = 1'b1;
    fdp_source_event = placement;
    source_valid[0] = 1'b1;
    source_event[0] = '{
        kind: EVT_CTRL_RESET,
        reason: 8'h00,
        fn: 4'd2,
        reserved: '0,
        arg0: 16'h0,
        arg1: 32'h0
    };
    while (fdp_source_valid || source_valid[0]) begin
      bit fdp_taken;
      bit ctrl_taken;
      #1;
      fdp_taken  = fdp_source_valid && evt_ready[EVT_SRC_FDP];
      ctrl_taken = source_valid[0] && evt_ready[EVT_SRC_CTRL];
      @(negedge clk);
      if (fdp_taken) fdp_source_valid = 1'b0;
      if (ctrl_taken) source_valid[0] = 1'b0;
    end
    fw_expect("two events waiting", int'(FW_EVT_STATUS), 2);
    for (int i = 0; i < 2; i++) begin
      fw_read(int'(FW_EVT_DW0), dw0);
      if (dw0[7:0] == 8'(EVT_FDP_INVALID_PID)) begin
        seen[0] = 1'b1;
        check("placement event dw0", dw0, {12'b0, 4'd6, 8'h00, 8'(EVT_FDP_INVALID_PID)});
        fw_expect("placement event nsid", int'(FW_EVT_DW1), 5);
        fw_expect("placement event pid", int'(FW_EVT_ARG0), 32'h2003);
      end else begin
        seen[1] = 1'b1;
        check("controller event dw0", dw0, {12'b0, 4'd2, 8'h00, 8'(EVT_CTRL_RESET)});
      end
      fw_write(int'(FW_EVT_POP), 0);
    end
    check("placement event taken", seen[0], 1);
    check("controller event taken", seen[1], 1);
    fw_expect("events popped", int'(FW_EVT_STATUS), 0);
  endtask

  // Set Features 0Dh: the checks of the admin unit, the handover to the
  // buffer unit, and its answers posted later while other commands go on
  function automatic hal_sqe_t hmb_set_sqe(bit sv, logic [31:0] cdw11, logic [31:0] hsize,
                                           logic [63:0] list, logic [31:0] count);
    hal_sqe_t sqe;
    sqe = make_sqe(OPC_ADM_SET_FEATURES, 16'h0D0D, {sv, 23'b0, 8'h0D}, cdw11, 64'hA000);
    sqe.cdw12 = hsize;
    sqe.cdw13 = list[31:0];
    sqe.cdw14 = list[63:32];
    sqe.cdw15 = count;
    return sqe;
  endfunction

  task automatic expect_handover(string what, int tag, hal_sqe_t sqe);
    for (int waited = 0; waited < 50 && hmb_sets.size() == 0; waited++) @(negedge clk);
    check($sformatf("%s handed over once", what), hmb_sets.size(), 1);
    if (hmb_sets.size() == 0) return;
    check($sformatf("%s tag", what), hmb_sets[0].tag, tag);
    check($sformatf("%s ehm", what), hmb_sets[0].ehm, sqe.cdw11[0]);
    check($sformatf("%s mr", what), hmb_sets[0].mr, sqe.cdw11[1]);
    check($sformatf("%s hmnare", what), hmb_sets[0].hmnare, sqe.cdw11[2]);
    check($sformatf("%s hsize", what), hmb_sets[0].hsize, sqe.cdw12);
    check($sformatf("%s list address", what), hmb_sets[0].list_addr, {
          sqe.cdw14, sqe.cdw13 & 32'hFFFF_FFF0});
    check($sformatf("%s list count", what), hmb_sets[0].list_count, sqe.cdw15);
    hmb_sets.delete();
  endtask

  task automatic test_hmb_set();
    hal_sqe_t sqe;
    hal_cpl_req_t found;
    logic [31:0] data;
    hmb_set_ready_percent = 60;
    hmb_sets.delete();
    sqe = hmb_set_sqe(0, 32'h7, 32'h100, 64'h0000_0012_3456_789F, 32'd4);
    command("set 0dh on a virtual function", 600, 3, sqe, InvalidField);
    command("set 0dh with sv", 601, 0, hmb_set_sqe(1, 32'h1, 32'h100, 64'h1000, 32'd1),
            NotSaveable);
    command("set 0dh with sv on a virtual function", 602, 5, hmb_set_sqe(
            1, 32'h1, 32'h100, 64'h1000, 32'd1), InvalidField);
    fn_quiesce[0] = 1'b1;
    command("set 0dh of a quiesced function", 603, 0, sqe, AbortRequested);
    fn_quiesce[0] = 1'b0;
    repeat (10) @(negedge clk);
    check("refused sets not handed over", hmb_sets.size(), 0);

    // an enable is handed over and the admin path goes on without it
    send(610, 0, sqe);
    expect_handover("enable", 610, sqe);
    command("get arbitration while the enable runs", 611, 0, make_sqe(
            OPC_ADM_GET_FEATURES, 0, 32'h0000_0301, 0, 0), Success, 5);
    send(612, 4, make_sqe(OPC_ADM_IDENTIFY, 16'h612, 32'h1, 0, 64'h4000));
    repeat (10) @(negedge clk);
    fw_expect("identify reached firmware", int'(FW_MBX_STATUS), 1);
    fw_write(int'(FW_MBX_CMD_POP), 0);
    sqe = hmb_set_sqe(0, 32'h0, 32'hFFFF_FFFF, '1, '1);
    send(613, 0, sqe);
    expect_handover("disable during the enable", 613, sqe);
    check("no completion of a handed-over set", completions.size(), 0);

    // answers in any order, each posted once with DW0 0
    hmb_answer(613, 0, SequenceError);
    wait_completion(613, found);
    check("second set status", found.status, SequenceError);
    check("second set dw0", found.dw0, 0);
    hmb_answer(610, 0, Success);
    wait_completion(610, found);
    check("enable status", found.status, Success);
    check("enable dw0", found.dw0, 0);

    // a set dropped by a reset of function 0 frees its tag through the
    // completion path with Command Abort Requested, which the CQ discards
    sqe = hmb_set_sqe(0, 32'h3, 32'h8, 64'h0000_0000_8000_0000, 32'd2);
    send(620, 0, sqe);
    expect_handover("enable before a reset", 620, sqe);
    fn_quiesce[0] = 1'b1;
    hmb_answer(620, 1, Success);
    wait_completion(620, found);
    fn_quiesce[0] = 1'b0;
    check("dropped set status", found.status, AbortRequested);
    check("dropped set dw0", found.dw0, 0);
    send(621, 0, sqe);
    expect_handover("enable with a list read error", 621, sqe);
    hmb_answer(621, 0, DataTransferError);
    wait_completion(621, found);
    check("list read error status", found.status, DataTransferError);

    // a buffer answer, a firmware completion and a queue command complete in one cycle
    send(630, 2, make_sqe(OPC_ADM_IDENTIFY, 16'h630, 32'h1, 0, 64'h4000));
    send(631, 0, sqe);
    expect_handover("enable beside other completions", 631, sqe);
    repeat (10) @(negedge clk);
    fw_write(int'(FW_MBX_CMD_POP), 0);
    hold_completions = 1'b1;
    send(632, 0, delete_queue(OPC_ADM_DELETE_SQ, 0));
    send(633, 0, delete_queue(OPC_ADM_DELETE_CQ, 0));
    fw_write(int'(FW_MBX_CPL_TAG), 630);
    fw_write(int'(FW_MBX_CPL_DW0), 32'h0630_0630);
    fork
      fw_write(int'(FW_MBX_CPL_STATUS), 32'h0);
      hmb_answer(631, 0, InvalidField);
      send(634, 0, delete_queue(OPC_ADM_DELETE_SQ, 0));
    join_none
    repeat (20) @(negedge clk);
    hold_completions = 1'b0;
    for (int waited = 0; waited < 300 && completions.size() < 5; waited++) @(negedge clk);
    repeat (20) @(negedge clk);
    check("five completions", completions.size(), 5);
    foreach (completions[i]) begin
      if (completions[i].tag == tag_t'(631)) begin
        check("buffer answer status", completions[i].status, InvalidField);
        check("buffer answer dw0", completions[i].dw0, 0);
      end else if (completions[i].tag == tag_t'(630)) begin
        check("firmware answer dw0", completions[i].dw0, 32'h0630_0630);
      end else begin
        check($sformatf("tag %0d status", completions[i].tag), completions[i].status,
              InvalidQueueId);
      end
    end
    begin
      bit seen_tag[int];
      foreach (completions[i]) seen_tag[int'(completions[i].tag)] = 1'b1;
      check("each tag once", seen_tag.num(), 5);
    end
    completions.delete();
    check("no set left", hmb_sets.size(), 0);
    hmb_set_ready_percent = 100;
  endtask

  // Get Features 0Dh: DW0 from the features unit and the 4 KiB attributes
  // data moved to the host, for every SEL
  task automatic expect_hmb_data(string what, int tag, bit zero);
    logic [7:0] expected[16];
    int wrong;
    for (int b = 0; b < 4; b++) begin
      expected[b] = hmb_attr.hsize[8*b+:8];
      expected[4+b] = hmb_attr.list_addr[8*b+:8];
      expected[8+b] = hmb_attr.list_addr[32+8*b+:8];
      expected[12+b] = hmb_attr.list_count[8*b+:8];
    end
    expected[4] = expected[4] & 8'hF0;
    wrong = 0;
    for (int b = 0; b < 4096; b++) begin
      logic [7:0] want;
      want = b < 16 && !zero ? expected[b] : 8'h00;
      if (!host_data.exists(tag) || !host_data[tag].exists(b)) begin
        wrong++;
      end else if (host_data[tag][b] !== want) begin
        if (wrong < 4) check($sformatf("%s byte %0d", what, b), host_data[tag][b], want);
        wrong++;
      end
    end
    check($sformatf("%s bytes wrong", what), wrong, 0);
  endtask

  task automatic test_hmb_get();
    logic [31:0] expected_dw0;
    hmb_attr = '{
        ehm: 1'b1,
        mr: 1'b1,
        hmnare: 1'b0,
        hsize: 32'h0001_2345,
        list_addr: 64'hFEDC_BA98_7654_321F,
        list_count: 32'd17
    };
    expected_dw0 = 32'h3;
    for (int sel = 0; sel < 4; sel++) begin
      int tag = 700 + sel;
      moves.delete();
      command($sformatf("get 0dh sel %0d", sel), tag, 0, make_sqe(
              OPC_ADM_GET_FEATURES, 0, {21'b0, 3'(sel), 8'h0D}, 0, 64'h8000), Success,
              sel == 0 ? expected_dw0 : (sel == 3 ? 32'h4 : 32'h0));
      check($sformatf("sel %0d one move", sel), moves.size(), 1);
      if (moves.size() > 0) begin
        check($sformatf("sel %0d move buffer", sel), moves[0].buffer, MOVE_BUF_HMB);
        check($sformatf("sel %0d move direction", sel), moves[0].dir, MOVE_TO_HOST);
        check($sformatf("sel %0d move length", sel), moves[0].length, 4096);
        check($sformatf("sel %0d move total", sel), moves[0].total, 4096);
        check($sformatf("sel %0d move offset", sel), moves[0].cmd_offset, 0);
      end
      expect_hmb_data($sformatf("sel %0d data", sel), tag, sel == 1 || sel == 2);
    end

    // other flags, and a disabled buffer
    hmb_attr.mr = 1'b0;
    hmb_attr.hmnare = 1'b1;
    command("get 0dh with hmnare", 710, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h0D, 0, 0), Success,
            32'h5);
    expect_hmb_data("hmnare data", 710, 0);
    hmb_attr = '0;
    command("get 0dh disabled", 711, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h0D, 0, 0), Success,
            0);
    expect_hmb_data("disabled data", 711, 1);

    // refusals move nothing
    hmb_attr.ehm = 1'b1;
    moves.delete();
    command("get 0dh on a virtual function", 720, 6, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h0D, 0, 0
            ), InvalidField);
    command("get 0dh sel 3 on a virtual function", 721, 6, make_sqe(
            OPC_ADM_GET_FEATURES, 0, 32'h30D, 0, 0), InvalidField);
    command("get 0dh sel 4", 722, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h40D, 0, 0),
            InvalidField);
    check("no move for a refused get", moves.size(), 0);
    move_fail = 1'b1;
    command("get 0dh with a failed move", 723, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h0D, 0, 0),
            DataTransferError);
    move_fail = 1'b0;
    hmb_attr  = '0;
  endtask

  // buffer register region, its error bit and its event source
  task automatic test_hmb_region();
    int offsets[] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C, 'h20, 'hFC};
    logic [31:0] data;
    hal_event_t enabled;
    hmb_accesses.delete();
    fdp_accesses.delete();
    feat_accesses = 0;
    pwr_accesses  = 0;
    foreach (offsets[i]) begin
      data = 32'h5A00_0000 | 32'(offsets[i] << 8) | 32'(i);
      fw_write('h1200 + offsets[i], data);
      check($sformatf("write of %0h forwarded once", offsets[i]), hmb_accesses.size(), 1);
      if (hmb_accesses.size() == 1) begin
        check($sformatf("write of %0h", offsets[i]), hmb_accesses[0].write, 1);
        check($sformatf("write of %0h offset", offsets[i]), hmb_accesses[0].addr, offsets[i]);
        check($sformatf("write of %0h data", offsets[i]), hmb_accesses[0].wdata, data);
      end
      hmb_accesses.delete();
      fw_expect($sformatf("read of %0h", offsets[i]), 'h1200 + offsets[i], data);
      check($sformatf("read of %0h forwarded once", offsets[i]), hmb_accesses.size(), 1);
      if (hmb_accesses.size() == 1) begin
        check($sformatf("read of %0h", offsets[i]), hmb_accesses[0].write, 0);
      end
      hmb_accesses.delete();
    end
    fw_expect("read of an unwritten word", 'h1240, 32'h4B0B_0040);
    hmb_accesses.delete();
    fw_read('h11FC, data);
    fw_read('h1300, data);
    check("neighbours not forwarded", hmb_accesses.size(), 0);
    check("placement below the region", fdp_accesses.size(), 1);
    check("no features or power access", feat_accesses + pwr_accesses, 0);

    // FW_CFG_ERROR bit 9
    fw_expect("no error", int'(FW_CFG_ERROR), 0);
    @(negedge clk);
    hmb_cfg_error = 1'b1;
    @(negedge clk);
    hmb_cfg_error = 1'b0;
    fw_expect("buffer error", int'(FW_CFG_ERROR), 32'h200);
    fw_write(int'(FW_CFG_ERROR), 32'h1FF);
    fw_expect("other bits leave it set", int'(FW_CFG_ERROR), 32'h200);
    fw_write(int'(FW_CFG_ERROR), 32'h200);
    fw_expect("buffer error cleared", int'(FW_CFG_ERROR), 0);

    // a buffer event waits for room in a full FIFO instead of being dropped
    enabled = '{
        kind: EVT_HMB_ENABLED,
        reason: 8'h01,
        fn: 4'd0,
        reserved: '0,
        arg0: 16'd17,
        arg1: 32'h0001_2345
    };
    for (int i = 0; i < 32; i++) begin
      source_valid[1] = 1'b1;
      source_event[1] = '{
          kind: EVT_BAD_DOORBELL,
          reason: 8'h1,
          fn: 4'd3,
          reserved: '0,
          arg0: 16'(i),
          arg1: 32'(i)
      };
      #1;
      while (!evt_ready[EVT_SRC_QSTATE]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      source_valid[1] = 1'b0;
    end
    fw_expect("fifo full", int'(FW_EVT_STATUS), 32);
    accepted.delete();
    hmb_source_valid = 1'b1;
    hmb_source_event = enabled;
    repeat (40) @(negedge clk);
    check("buffer event waits", accepted.size(), 0);
    fw_expect("no overflow", int'(FW_EVT_STATUS), 32);
    // the fifo is full again once the event is in, so no second copy enters
    fw_write(int'(FW_EVT_POP), 0);
    for (int waited = 0; waited < 20 && accepted.size() == 0; waited++) @(negedge clk);
    hmb_source_valid = 1'b0;
    check("buffer event taken after a pop", accepted.size(), 1);
    for (int i = 1; i < 32; i++) fw_write(int'(FW_EVT_POP), 0);
    fw_expect("buffer event last", int'(FW_EVT_DW0), {12'b0, 4'd0, 8'h01, 8'(EVT_HMB_ENABLED)});
    fw_expect("buffer event hsize", int'(FW_EVT_DW1), 32'h0001_2345);
    fw_expect("buffer event count", int'(FW_EVT_ARG0), 17);
    fw_write(int'(FW_EVT_POP), 0);
    fw_expect("events popped", int'(FW_EVT_STATUS), 0);
  endtask

  // completions leave in the order of their first offer while the sink is held
  task automatic hold_behind_full_fifo(int tag);
    hold_completions = 1'b1;
    repeat (2) @(negedge clk);
    completions.delete();
    offers.delete();
    send(tag, 0, delete_queue(OPC_ADM_DELETE_SQ, 0));
    send(tag + 1, 0, delete_queue(OPC_ADM_DELETE_CQ, 0));
    send(tag + 2, 0, make_sqe(OPC_ADM_GET_FEATURES, 0, 32'h0000_0301, 0, 0));
    for (int waited = 0; waited < 200 && offers.size() < 3; waited++) @(negedge clk);
    check("command unit offers three", offers.size(), 3);
    repeat (50) @(negedge clk);
    check("third command unit completion waits", offers.size() == 3 && completions.size() == 0,
          1);
  endtask

  task automatic fw_complete(int tag, logic [31:0] dw0);
    fw_write(int'(FW_MBX_CPL_TAG), tag);
    fw_write(int'(FW_MBX_CPL_DW0), dw0);
    fw_answered = 1'b0;
    fork
      begin
        fw_write(int'(FW_MBX_CPL_STATUS), 32'h0);
        fw_answered = 1'b1;
      end
    join_none
  endtask

  task automatic expect_offer_order(string what, int count);
    repeat (20) @(negedge clk);
    hold_completions = 1'b0;
    for (int waited = 0; waited < 300 && completions.size() < count; waited++) @(negedge clk);
    repeat (10) @(negedge clk);
    check($sformatf("%s offers", what), offers.size(), count);
    check($sformatf("%s completions", what), completions.size(), count);
    for (int i = 0; i < count && i < offers.size() && i < completions.size(); i++) begin
      check($sformatf("%s completion %0d tag", what, i), completions[i].tag, offers[i].tag);
    end
    for (int i = 3; i < offers.size(); i++) begin
      check($sformatf("%s offer %0d late", what, i), offers[i].cycle - offers[i-1].cycle > 40, 1);
    end
  endtask

  task automatic test_cpl_order();
    hal_sqe_t sqe;
    send(800, 2, make_sqe(OPC_ADM_IDENTIFY, 16'h800, 32'h1, 0, 64'h4000));
    repeat (10) @(negedge clk);
    fw_write(int'(FW_MBX_CMD_POP), 0);
    hold_behind_full_fifo(801);
    fw_complete(800, 32'hCAFE_0800);
    expect_offer_order("firmware after the command unit", 4);
    check("firmware completion answered", fw_answered, 1);
    foreach (completions[i]) begin
      if (completions[i].tag == tag_t'(800)) begin
        check("firmware dw0", completions[i].dw0, 32'hCAFE_0800);
      end
    end

    // the buffer unit, then firmware, each behind the command unit
    sqe = hmb_set_sqe(0, 32'h1, 32'h100, 64'h1000, 32'd1);
    hmb_sets.delete();
    send(810, 0, sqe);
    expect_handover("enable", 810, sqe);
    send(814, 2, make_sqe(OPC_ADM_IDENTIFY, 16'h814, 32'h1, 0, 64'h4000));
    repeat (10) @(negedge clk);
    fw_write(int'(FW_MBX_CMD_POP), 0);
    hold_behind_full_fifo(811);
    fork
      hmb_answer(810, 0, InvalidField);
    join_none
    repeat (50) @(negedge clk);
    fw_complete(814, 32'hCAFE_0814);
    expect_offer_order("buffer unit and firmware after the command unit", 5);
    check("second firmware completion answered", fw_answered, 1);
    foreach (completions[i]) begin
      if (completions[i].tag == tag_t'(810)) begin
        check("buffer status", completions[i].status, InvalidField);
      end
    end
  endtask

  // a FUSE or PSDT other than 0 fails ahead of the command's own checks and issues nothing
  task automatic test_field_checks();
    logic [1:0] codes[3] = '{2'b01, 2'b10, 2'b11};
    hal_sqe_t sqes[6];
    string names[6] = '{"create cq", "create sq", "identify", "aer", "get arbitration",
                        "buffer set"};
    int tag = 900;
    sqes[0] = create_cq(1, 15, 1, 1, 0, 'h1000);
    sqes[1] = create_sq(0, 0, 0, 0, 0, 'h8008);
    sqes[2] = make_sqe(OPC_ADM_IDENTIFY, 16'h900, 32'h1, 0, 64'h4000);
    sqes[3] = make_sqe(OPC_ADM_ASYNC_EVENT, 16'h901, 0, 0, 0);
    sqes[4] = make_sqe(OPC_ADM_GET_FEATURES, 16'h902, 32'h0000_0301, 0, 0);
    sqes[5] = hmb_set_sqe(0, 32'h1, 32'h100, 64'h1000, 32'd1);
    foreach (codes[c]) begin
      foreach (sqes[k]) begin
        hal_sqe_t sqe;
        sqe = sqes[k];
        sqe.cdw0.fuse = codes[c];
        command($sformatf("%s fuse %b", names[k], codes[c]), tag++, 0, sqe, InvalidField);
        sqe = sqes[k];
        sqe.cdw0.psdt = codes[c];
        command($sformatf("%s psdt %b", names[k], codes[c]), tag++, 0, sqe, InvalidField);
      end
    end
    check("no queue operation", qops.size(), 0);
    check("no buffer set handed over", hmb_sets.size(), 0);
    check("no aer held", aer_held[0], 0);
    fw_expect("nothing in the mailbox", int'(FW_MBX_STATUS), 0);

    // a function in reset still gets Command Abort Requested
    fn_quiesce[0] = 1'b1;
    sqes[2].cdw0.psdt = 2'b01;
    command("identify psdt while quiesced", tag++, 0, sqes[2], AbortRequested);
    fn_quiesce[0] = 1'b0;
    command("get arbitration after the failures", tag++, 0, sqes[4], Success, 5);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    hold_completions = 1'b0;
    cycle = 0;
    last_buffer_read = 0;
    rst_n = 1'b0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    qop_ready = 1'b1;
    sq_valid = '0;
    cq_valid = '0;
    sq_busy = '0;
    fn_quiesce = '0;
    cc_mps = '0;
    fn_status = '0;
    fn_clear = '0;
    tags_ready = 1'b1;
    move_fail = 1'b0;
    shn_ack_seen = 1'b0;
    source_valid = '0;
    source_event = '0;
    fdp_source_valid = 1'b0;
    fdp_source_event = '0;
    fdp_cfg_error = 1'b0;
    hmb_cfg_error = 1'b0;
    hmb_done_valid = 1'b0;
    hmb_done = '0;
    hmb_attr = '0;
    hmb_source_valid = 1'b0;
    hmb_source_event = '0;
    hmb_set_ready_percent = 100;
    foreach (attach_count[q]) attach_count[q] = 0;
    foreach (created_cq[q]) created_cq[q] = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (test_name == "all") test_reset_values();
    repeat (1100) @(negedge clk);
    case (test_name)
      "all": begin
        test_configuration();
        test_queues();
        test_queue_alignment();
        test_features();
        test_mailbox();
        test_events();
      end
      "delete_slots": test_delete_slots();
      "mailbox_full": test_mailbox_full();
      "completion_meet": test_completion_meet();
      "read_write_race": test_read_write_race();
      "read_during_move": test_read_during_move();
      "fdp_region": test_fdp_region();
      "hmb_set": test_hmb_set();
      "hmb_get": test_hmb_get();
      "hmb_region": test_hmb_region();
      "ns_format": test_ns_format();
      "cpl_order": test_cpl_order();
      "field_checks": test_field_checks();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
