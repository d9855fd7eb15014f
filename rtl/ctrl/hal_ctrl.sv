module hal_ctrl
  import hal_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               s_bar_awvalid_i,
    output logic                                               s_bar_awready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // registers are dwords and protection bits change nothing, so the low address bits and prot
    // are not used
    input  logic              [ BAR_ADDR_W-1:0]                s_bar_awaddr_i,
    input  logic              [            2:0]                s_bar_awprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               s_bar_wvalid_i,
    output logic                                               s_bar_wready_o,
    input  logic              [LITE_DATA_W-1:0]                s_bar_wdata_i,
    input  logic              [            3:0]                s_bar_wstrb_i,
    output logic                                               s_bar_bvalid_o,
    input  logic                                               s_bar_bready_i,
    output logic              [            1:0]                s_bar_bresp_o,
    input  logic                                               s_bar_arvalid_i,
    output logic                                               s_bar_arready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // as on the write side
    input  logic              [ BAR_ADDR_W-1:0]                s_bar_araddr_i,
    input  logic              [            2:0]                s_bar_arprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                               s_bar_rvalid_o,
    input  logic                                               s_bar_rready_i,
    output logic              [LITE_DATA_W-1:0]                s_bar_rdata_o,
    output logic              [            1:0]                s_bar_rresp_o,
    input  logic              [     NUM_FN-1:0]                pcie_bme_i,
    input  logic              [     NUM_FN-1:0]                flr_i,
    output logic              [     NUM_FN-1:0]                flr_done_o,
    output logic                                               db_valid_o,
    input  logic                                               db_ready_i,
    output hal_doorbell_t                                      db_o,
    output logic                                               msix_req_valid_o,
    input  logic                                               msix_req_ready_i,
    output hal_msix_bar_req_t                                  msix_req_o,
    input  logic                                               msix_rsp_valid_i,
    input  logic              [           31:0]                msix_rsp_rdata_i,
    output logic                                               aq_cfg_valid_o,
    output hal_aq_cfg_t                                        aq_cfg_o,
    output logic              [     NUM_FN-1:0]                fn_running_o,
    output logic              [     NUM_FN-1:0]                fn_quiesce_o,
    output logic              [     NUM_FN-1:0]                fn_clear_o,
    output logic              [     NUM_FN-1:0]                fn_flr_o,
    output logic              [     NUM_FN-1:0][          3:0] cc_mps_o,
    output logic              [     NUM_FN-1:0][          2:0] cc_ams_o,
    output hal_fn_status_t    [     NUM_FN-1:0]                fn_status_o,
    input  logic              [     NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held_i,
    input  logic              [     NUM_FN-1:0][TAG_CNT_W-1:0] fn_aer_held_i,
    input  logic              [     NUM_FN-1:0]                fn_fetch_busy_i,
    input  logic              [     NUM_FN-1:0]                fn_dma_busy_i,
    input  logic              [     NUM_FN-1:0]                fn_msix_busy_i,
    input  logic                                               hmb_busy_i,
    output logic                                               be_abort_valid_o,
    input  logic                                               be_abort_ready_i,
    output fn_t                                                be_abort_fn_o,
    input  logic                                               shn_ack_valid_i,
    input  fn_t                                                shn_ack_fn_i,
    input  logic                                               fetch_fatal_valid_i,
    input  fn_t                                                fetch_fatal_fn_i,
    input  logic                                               cq_fatal_valid_i,
    input  fn_t                                                cq_fatal_fn_i,
    output logic                                               evt_valid_o,
    input  logic                                               evt_ready_i,
    output hal_event_t                                         evt_o
);

  `include "hal_assert.svh"

  localparam int unsigned EventDepth = 4;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef enum logic [1:0] {
    MsixIdle,
    MsixRequest,
    MsixWait
  } msix_state_e;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // per-function views
  hal_cc_t [NUM_FN-1:0] fn_cc;
  hal_csts_t [NUM_FN-1:0] fn_csts;
  logic [NUM_FN-1:0][QPTR_W-1:0] fn_asqs;
  logic [NUM_FN-1:0][QPTR_W-1:0] fn_acqs;
  page_addr_t [NUM_FN-1:0] fn_asq;
  page_addr_t [NUM_FN-1:0] fn_acq;
  logic [NUM_FN-1:0] fn_in_flr;
  logic [NUM_FN-1:0] fn_doorbell_open;
  logic [NUM_FN-1:0] fn_doorbell_held;
  logic [NUM_FN-1:0] fn_reg_write;
  logic [NUM_FN-1:0] fn_enable_request;
  logic [NUM_FN-1:0] fn_enable_grant;
  logic [NUM_FN-1:0] fn_aq_cfg_valid;
  logic [NUM_FN-1:0] fn_abort_request;
  logic [NUM_FN-1:0] fn_abort_accept;
  logic [NUM_FN-1:0] fn_event_request;
  logic [NUM_FN-1:0] fn_event_grant;
  hal_event_e [NUM_FN-1:0] fn_event_kind;
  logic [NUM_FN-1:0][15:0] fn_event_arg0;
  logic [NUM_FN-1:0] fn_host_busy;

  // bar holding registers
  logic aw_valid_q;
  logic [BAR_ADDR_W-1:2] aw_addr_q;
  logic w_valid_q;
  logic [LITE_DATA_W-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_valid_q;
  logic [BAR_ADDR_W-1:2] ar_addr_q;
  logic b_valid_q;
  logic r_valid_q;
  logic [LITE_DATA_W-1:0] r_data_q;
  logic prefer_read_q;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;

  assign s_bar_awready_o = active_q && !aw_valid_q;
  assign s_bar_wready_o = active_q && !w_valid_q;
  assign s_bar_arready_o = active_q && !ar_valid_q;
  assign aw_fire = s_bar_awvalid_i && s_bar_awready_o;
  assign w_fire = s_bar_wvalid_i && s_bar_wready_o;
  assign ar_fire = s_bar_arvalid_i && s_bar_arready_o;

  // write decode
  fn_t write_fn;
  logic [BAR_OFF_W-1:0] write_offset;
  logic write_in_flr;
  logic write_is_register;
  logic write_is_doorbell;
  logic write_is_msix;
  logic write_to_doorbell;
  logic write_to_msix;
  logic [31:0] write_mask;

  assign write_fn = fn_t'(aw_addr_q[BAR_ADDR_W-1:BAR_OFF_W]);
  assign write_offset = {aw_addr_q[BAR_OFF_W-1:2], 2'b00};
  assign write_in_flr = fn_in_flr[write_fn];
  assign write_is_register = write_offset < REG_DOORBELL_BASE;
  assign write_is_doorbell = write_offset >= REG_DOORBELL_BASE && write_offset <= REG_DOORBELL_END;
  assign write_is_msix = write_offset >= REG_MSIX_TABLE_BASE;
  assign write_to_doorbell = write_is_doorbell && !write_in_flr && fn_doorbell_open[write_fn];
  assign write_to_msix = write_is_msix && !write_in_flr;
  assign write_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  // read decode
  fn_t read_fn;
  logic [BAR_OFF_W-1:0] read_offset;
  logic read_in_flr;
  logic read_to_msix;

  assign read_fn = fn_t'(ar_addr_q[BAR_ADDR_W-1:BAR_OFF_W]);
  assign read_offset = {ar_addr_q[BAR_OFF_W-1:2], 2'b00};
  assign read_in_flr = fn_in_flr[read_fn];
  assign read_to_msix = read_offset >= REG_MSIX_TABLE_BASE && !read_in_flr;

  // one access at a time, reads and writes alternate when both wait
  msix_state_e msix_state_q;
  logic msix_write_q;
  logic db_valid_q;
  hal_doorbell_t db_q;
  logic engine_free;
  logic write_can;
  logic read_can;
  logic write_exec;
  logic read_exec;

  assign engine_free = msix_state_q == MsixIdle;
  assign write_can = aw_valid_q && w_valid_q && engine_free && (!b_valid_q || s_bar_bready_i) &&
      (!write_to_doorbell || !db_valid_q || db_ready_i);
  assign read_can = ar_valid_q && engine_free && (!r_valid_q || s_bar_rready_i);
  assign write_exec = write_can && (!read_can || !prefer_read_q);
  assign read_exec = read_can && (!write_can || prefer_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      ar_valid_q <= 1'b0;
      prefer_read_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_valid_q <= 1'b1;
      end else if (write_exec) begin
        aw_valid_q <= 1'b0;
      end
      if (w_fire) begin
        w_valid_q <= 1'b1;
      end else if (write_exec) begin
        w_valid_q <= 1'b0;
      end
      if (ar_fire) begin
        ar_valid_q <= 1'b1;
      end else if (read_exec) begin
        ar_valid_q <= 1'b0;
      end
      if (write_exec) begin
        prefer_read_q <= 1'b1;
      end else if (read_exec) begin
        prefer_read_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_addr_q <= s_bar_awaddr_i[BAR_ADDR_W-1:2];
    end
    if (w_fire) begin
      w_data_q <= s_bar_wdata_i;
      w_strb_q <= s_bar_wstrb_i;
    end
    if (ar_fire) begin
      ar_addr_q <= s_bar_araddr_i[BAR_ADDR_W-1:2];
    end
  end

  // register writes go to the addressed function
  always_comb begin
    fn_reg_write = '0;
    fn_reg_write[write_fn] = write_exec && write_is_register && !write_in_flr;
  end

  // register reads
  hal_cc_t read_cc;
  hal_csts_t read_csts;
  logic [QPTR_W-1:0] read_asqs;
  logic [QPTR_W-1:0] read_acqs;
  logic [63:0] read_asq;
  logic [63:0] read_acq;
  logic [31:0] read_value;

  assign read_cc   = fn_cc[read_fn];
  assign read_csts = fn_csts[read_fn];
  assign read_asqs = fn_asqs[read_fn];
  assign read_acqs = fn_acqs[read_fn];
  assign read_asq  = {fn_asq[read_fn], 12'h000};
  assign read_acq  = {fn_acq[read_fn], 12'h000};

  always_comb begin
    read_value = '0;
    unique case (read_offset)
      REG_CAP_LO: read_value = CAP_VALUE[31:0];
      REG_CAP_HI: read_value = CAP_VALUE[63:32];
      REG_VS: read_value = VS_VALUE;
      REG_CC: read_value = read_cc;
      REG_CSTS: read_value = read_csts;
      REG_AQA: read_value = {4'h0, read_acqs, 4'h0, read_asqs};
      REG_ASQ_LO: read_value = read_asq[31:0];
      REG_ASQ_HI: read_value = read_asq[63:32];
      REG_ACQ_LO: read_value = read_acq[31:0];
      REG_ACQ_HI: read_value = read_acq[63:32];
      default: read_value = '0;
    endcase
    if (read_in_flr) begin
      read_value = '0;
    end
  end

  // msix table and pba accesses
  hal_msix_bar_req_t msix_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msix_state_q <= MsixIdle;
      msix_write_q <= 1'b0;
    end else begin
      unique case (msix_state_q)
        MsixIdle: begin
          if (write_exec && write_to_msix) begin
            msix_state_q <= MsixRequest;
            msix_write_q <= 1'b1;
          end else if (read_exec && read_to_msix) begin
            msix_state_q <= MsixRequest;
            msix_write_q <= 1'b0;
          end
        end
        MsixRequest: begin
          if (msix_req_ready_i) begin
            msix_state_q <= MsixWait;
          end
        end
        MsixWait: begin
          if (msix_rsp_valid_i) begin
            msix_state_q <= MsixIdle;
          end
        end
        default: begin
          msix_state_q <= MsixIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_exec && write_to_msix) begin
      msix_req_q.write <= 1'b1;
      msix_req_q.fn <= write_fn;
      msix_req_q.offset <= write_offset;
      msix_req_q.wdata <= w_data_q;
      msix_req_q.wstrb <= w_strb_q;
    end else if (read_exec && read_to_msix) begin
      msix_req_q.write <= 1'b0;
      msix_req_q.fn <= read_fn;
      msix_req_q.offset <= read_offset;
      msix_req_q.wdata <= '0;
      msix_req_q.wstrb <= '0;
    end
  end

  assign msix_req_valid_o = msix_state_q == MsixRequest;
  assign msix_req_o = msix_req_q;

  // write and read responses
  logic msix_done;

  assign msix_done = msix_state_q == MsixWait && msix_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if ((write_exec && !write_to_msix) || (msix_done && msix_write_q)) begin
        b_valid_q <= 1'b1;
      end else if (s_bar_bready_i) begin
        b_valid_q <= 1'b0;
      end
      if ((read_exec && !read_to_msix) || (msix_done && !msix_write_q)) begin
        r_valid_q <= 1'b1;
      end else if (s_bar_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_exec && !read_to_msix) begin
      r_data_q <= read_value;
    end else if (msix_done && !msix_write_q) begin
      r_data_q <= msix_rsp_rdata_i;
    end
  end

  assign s_bar_bvalid_o = b_valid_q;
  assign s_bar_bresp_o  = RespOkay;
  assign s_bar_rvalid_o = r_valid_q;
  assign s_bar_rdata_o  = r_data_q;
  assign s_bar_rresp_o  = RespOkay;

  // doorbells, posted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_valid_q <= 1'b0;
    end else if (write_exec && write_to_doorbell) begin
      db_valid_q <= 1'b1;
    end else if (db_ready_i) begin
      db_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_exec && write_to_doorbell) begin
      db_q.fn <= write_fn;
      db_q.index <= write_offset[11:2];
      db_q.value <= w_data_q[15:0];
    end
  end

  assign db_valid_o = db_valid_q;
  assign db_o = db_q;

  always_comb begin
    fn_doorbell_held = '0;
    fn_doorbell_held[db_q.fn] = db_valid_q;
  end

  // enables are checked one function at a time
  always_comb begin
    fn_enable_grant = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (fn_enable_request[f] && fn_enable_grant == '0) begin
        fn_enable_grant[f] = 1'b1;
      end
    end
  end

  always_comb begin
    aq_cfg_valid_o = |fn_aq_cfg_valid;
    aq_cfg_o = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (fn_aq_cfg_valid[f]) begin
        aq_cfg_o.fn = fn_t'(f);
        aq_cfg_o.asq_base = fn_asq[f];
        aq_cfg_o.acq_base = fn_acq[f];
        aq_cfg_o.asqs = fn_asqs[f];
        aq_cfg_o.acqs = fn_acqs[f];
      end
    end
  end

  // back-end aborts
  logic abort_valid_q;
  fn_t abort_fn_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the index names the function, the one-hot grant is not needed
  logic [NUM_FN-1:0] abort_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  fn_t abort_grant_index;
  logic abort_grant_valid;
  logic abort_load;

  assign abort_load = !abort_valid_q && abort_grant_valid;

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_abort_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (fn_abort_request),
      .advance_i    (abort_load),
      .grant_o      (abort_grant),
      .grant_index_o(abort_grant_index),
      .grant_valid_o(abort_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_fn_q <= '0;
    end else if (abort_load) begin
      abort_valid_q <= 1'b1;
      abort_fn_q <= abort_grant_index;
    end else if (be_abort_ready_i) begin
      abort_valid_q <= 1'b0;
    end
  end

  always_comb begin
    fn_abort_accept = '0;
    fn_abort_accept[abort_fn_q] = abort_valid_q && be_abort_ready_i;
  end

  assign be_abort_valid_o = abort_valid_q;
  assign be_abort_fn_o = abort_fn_q;

  // firmware events
  logic [NUM_FN-1:0] event_grant;
  fn_t event_grant_index;
  logic event_grant_valid;
  logic event_push;
  logic event_ready;
  hal_event_t event_data;

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_event_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (fn_event_request),
      .advance_i    (event_push),
      .grant_o      (event_grant),
      .grant_index_o(event_grant_index),
      .grant_valid_o(event_grant_valid)
  );

  assign event_push = event_grant_valid && event_ready;
  assign fn_event_grant = event_grant & {NUM_FN{event_push}};

  always_comb begin
    event_data = '0;
    event_data.kind = fn_event_kind[event_grant_index];
    event_data.fn = event_grant_index;
    event_data.arg0 = fn_event_arg0[event_grant_index];
  end

  hal_fifo #(
      .data_t(hal_event_t),
      .DEPTH (EventDepth)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (event_push),
      .in_ready_o (event_ready),
      .in_data_i  (event_data),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // sources wait on in_ready, the occupancy is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // host accesses still open, the buffer's on function 0
  assign fn_host_busy = fn_dma_busy_i | NUM_FN'(hmb_busy_i);

  // function controllers
  for (genvar f = 0; f < NUM_FN; f++) begin : g_fn
    hal_ctrl_fn u_fn (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .reg_write_i     (fn_reg_write[f]),
        .reg_offset_i    (write_offset),
        .reg_wdata_i     (w_data_q),
        .reg_wmask_i     (write_mask),
        .bme_i           (pcie_bme_i[f]),
        .flr_i           (flr_i[f]),
        .tags_held_i     (fn_tags_held_i[f]),
        .aer_held_i      (fn_aer_held_i[f]),
        .fetch_busy_i    (fn_fetch_busy_i[f]),
        .dma_busy_i      (fn_host_busy[f]),
        .msix_busy_i     (fn_msix_busy_i[f]),
        .doorbell_held_i (fn_doorbell_held[f]),
        .shn_ack_i       (shn_ack_valid_i && shn_ack_fn_i == fn_t'(f)),
        .fetch_fatal_i   (fetch_fatal_valid_i && fetch_fatal_fn_i == fn_t'(f)),
        .cq_fatal_i      (cq_fatal_valid_i && cq_fatal_fn_i == fn_t'(f)),
        .enable_grant_i  (fn_enable_grant[f]),
        .enable_request_o(fn_enable_request[f]),
        .aq_cfg_valid_o  (fn_aq_cfg_valid[f]),
        .abort_request_o (fn_abort_request[f]),
        .abort_accept_i  (fn_abort_accept[f]),
        .event_request_o (fn_event_request[f]),
        .event_kind_o    (fn_event_kind[f]),
        .event_arg0_o    (fn_event_arg0[f]),
        .event_grant_i   (fn_event_grant[f]),
        .cc_o            (fn_cc[f]),
        .csts_o          (fn_csts[f]),
        .asqs_o          (fn_asqs[f]),
        .acqs_o          (fn_acqs[f]),
        .asq_o           (fn_asq[f]),
        .acq_o           (fn_acq[f]),
        .running_o       (fn_running_o[f]),
        .quiesce_o       (fn_quiesce_o[f]),
        .clear_o         (fn_clear_o[f]),
        .flr_o           (fn_flr_o[f]),
        .flr_done_o      (flr_done_o[f]),
        .in_flr_o        (fn_in_flr[f]),
        .doorbell_open_o (fn_doorbell_open[f]),
        .status_o        (fn_status_o[f])
    );

    assign cc_mps_o[f] = fn_cc[f].mps;
    assign cc_ams_o[f] = fn_cc[f].ams;
  end

  // assertions
  `HAL_ASSERT_KNOWN(awready_known_a, s_bar_awready_o)
  `HAL_ASSERT_KNOWN(wready_known_a, s_bar_wready_o)
  `HAL_ASSERT_KNOWN(arready_known_a, s_bar_arready_o)
  `HAL_ASSERT_KNOWN(bvalid_known_a, s_bar_bvalid_o)
  `HAL_ASSERT_KNOWN(rvalid_known_a, s_bar_rvalid_o)
  `HAL_ASSERT_KNOWN(db_valid_known_a, db_valid_o)
  `HAL_ASSERT_KNOWN(msix_req_valid_known_a, msix_req_valid_o)
  `HAL_ASSERT_KNOWN(abort_valid_known_a, be_abort_valid_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(aq_cfg_valid_known_a, aq_cfg_valid_o)
  `HAL_ASSERT(bvalid_stable_a, s_bar_bvalid_o && !s_bar_bready_i |=> s_bar_bvalid_o)
  `HAL_ASSERT(rvalid_stable_a, s_bar_rvalid_o && !s_bar_rready_i |=> s_bar_rvalid_o && $stable
                               (s_bar_rdata_o))
  `HAL_ASSERT(db_stable_a, db_valid_o && !db_ready_i |=> db_valid_o && $stable(db_o))
  `HAL_ASSERT(msix_req_stable_a,
              msix_req_valid_o && !msix_req_ready_i |=> msix_req_valid_o && $stable(msix_req_o))
  `HAL_ASSERT(abort_stable_a, be_abort_valid_o && !be_abort_ready_i |=> be_abort_valid_o && $stable
                              (be_abort_fn_o))
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(event_no_overflow_a, event_push |-> event_ready)
  `HAL_ASSERT(msix_rsp_expected_a, msix_rsp_valid_i |-> msix_state_q == MsixWait)
  `HAL_ASSERT(one_enable_a, $onehot0(fn_aq_cfg_valid))
  `HAL_ASSERT(abort_requested_a, abort_valid_q |-> fn_abort_request[abort_fn_q])
  `HAL_ASSERT(clear_in_quiesce_a, (fn_clear_o & ~fn_quiesce_o) == '0)
  `HAL_ASSERT(running_not_quiesced_a, (fn_running_o & fn_quiesce_o) == '0)
  `HAL_ASSERT(hmb_idle_before_clear_a, fn_clear_o[0] |-> !$past(hmb_busy_i))
  `HAL_COVER(write_every_second_cycle_c, write_exec ##2 write_exec)
  `HAL_COVER(read_write_meet_c, read_can && write_can)

endmodule
