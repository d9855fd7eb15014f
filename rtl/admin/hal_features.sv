module hal_features
  import hal_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       req_valid_i,
    output logic                                       req_ready_o,
    input  hal_feat_req_t                              req_i,
    output logic                                       rsp_valid_o,
    output hal_feat_rsp_t                              rsp_o,
    input  hal_regbus_req_t                            reg_i,
    output hal_regbus_rdata_t                          reg_rdata_o,
    input  logic                                       apst_wr_valid_i,
    input  logic              [             1:0]       apst_wr_row_i,
    input  logic              [ HOST_DATA_W-1:0]       apst_wr_data_i,
    input  logic              [             1:0]       apst_rd_row_i,
    output logic              [ HOST_DATA_W-1:0]       apst_rd_data_o,
    input  hal_grant_t        [      NUM_FN-1:0]       grant_i,
    input  logic              [      NUM_FN-1:0]       fn_has_ioq_i,
    input  logic                                       vwc_present_i,
    input  logic              [        PS_W-1:0]       npss_i,
    input  logic              [      NUM_FN-1:0]       fn_clear_i,
    input  logic                                       enable_valid_i,
    input  fn_t                                        enable_fn_i,
    output hal_arb_feat_t     [      NUM_FN-1:0]       arb_feat_o,
    output hal_coalesce_t     [      NUM_FN-1:0]       coalesce_o,
    output logic              [ NUM_VECTORS-1:0]       vector_cd_o,
    output hal_hctm_t                                  hctm_o,
    output logic                                       apst_enable_o,
    output logic              [APST_ENTRIES-1:0][63:0] apst_table_o,
    output logic                                       host_ps_valid_o,
    output logic              [        PS_W-1:0]       host_ps_o,
    input  logic              [        PS_W-1:0]       device_ps_i,
    input  hal_hmb_attr_t                              hmb_attr_i,
    output logic                                       evt_valid_o,
    input  logic                                       evt_ready_i,
    output hal_event_t                                 evt_o
);

  `include "hal_assert.svh"

  // the current volatile write cache enable, read only, in the spare word of each block
  localparam logic [5:0] FeatVwcCurrent = 6'h38;

  localparam logic [31:0] CapSaveable = 32'h1;
  localparam logic [31:0] CapChangeable = 32'h4;
  localparam int unsigned VectorWords = (NUM_VECTORS + 31) / 32;
  localparam int unsigned FnBlockSpan = NUM_FN * FW_FEAT_FN_STRIDE;
  localparam logic [11:0] IvcSavedOffset = 12'(FW_FEAT_IVC_SAVED_BASE - FW_FEAT_BASE);
  localparam logic [11:0] IvcValidOffset = 12'(FW_FEAT_IVC_SAVED_VALID_BASE - FW_FEAT_BASE);
  localparam logic [11:0] ApstDefaultOffset = 12'(FW_FEAT_APST_TABLE_DEFAULT - FW_FEAT_BASE);

  typedef enum logic [1:0] {
    StIdle,
    StLookup,
    StExecute
  } state_e;

  function automatic logic [31:0] arb_to_dword(hal_arb_feat_t value);
    return {value.hpw, value.mpw, value.lpw, 5'b0, value.ab};
  endfunction

  // one less than the smaller of request and grant, zero for an empty grant
  function automatic logic [15:0] queues_granted(logic [15:0] request,
                                                 logic [POOL_CNT_W-1:0] count);
    logic [16:0] wanted;
    wanted = {1'b0, request} + 17'd1;
    if (count == '0) begin
      return '0;
    end else if (wanted < 17'(count)) begin
      return request;
    end else begin
      return 16'(count) - 16'd1;
    end
  endfunction

  // per-function values
  hal_arb_feat_t [NUM_FN-1:0] arb_current;
  hal_arb_feat_t [NUM_FN-1:0] arb_default;
  hal_arb_feat_t [NUM_FN-1:0] arb_saved;
  hal_coalesce_t [NUM_FN-1:0] ic_current;
  hal_coalesce_t [NUM_FN-1:0] ic_default;
  hal_coalesce_t [NUM_FN-1:0] ic_saved;
  logic [NUM_FN-1:0] vwc_current;
  logic [NUM_FN-1:0] vwc_default;
  logic [NUM_FN-1:0] vwc_saved;
  logic [NUM_FN-1:0] ivc_default;
  logic [NUM_FN-1:0] queues_set;
  logic [NUM_FN-1:0][31:0] queues_value;
  logic [NUM_FN-1:0] arb_saved_valid;
  logic [NUM_FN-1:0] vwc_saved_valid;
  logic [NUM_FN-1:0] ic_saved_valid;

  // device-wide values, owned by function 0
  logic [31:0] device_current;
  logic [31:0] device_default;
  logic [31:0] device_saved;
  logic device_saved_valid;
  logic apst_saved_valid;
  logic [31:0] device_rdata;

  // loads of the current values at an enable, controller reset or flr
  logic [NUM_FN-1:0] fn_enable_q;
  logic [NUM_FN-1:0] fn_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_enable_q <= '0;
    end else begin
      fn_enable_q <= '0;
      fn_enable_q[enable_fn_i] <= enable_valid_i;
    end
  end

  assign fn_load = fn_clear_i | fn_enable_q;

  // request pipeline
  state_e state_q;
  hal_feat_req_t req_q;
  logic function0_q;
  logic iv_valid_q;
  vec_t vector_q;
  logic [31:0] queues_default_q;
  logic [31:0] queues_request_q;
  logic queues_request_invalid_q;

  logic evt_valid_q;
  hal_event_t evt_q;

  assign req_ready_o = state_q == StIdle && !evt_valid_q;

  // lookup stage
  logic [VEC_CNT_W-1:0] grant_vec_count;
  vec_t grant_vec_base;
  logic [POOL_CNT_W-1:0] grant_sq_count;
  logic [POOL_CNT_W-1:0] grant_cq_count;
  assign grant_vec_count = grant_i[req_q.fn].vec_count;
  assign grant_vec_base  = grant_i[req_q.fn].vec_base;
  assign grant_sq_count  = grant_i[req_q.fn].sq_count;
  assign grant_cq_count  = grant_i[req_q.fn].cq_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      req_q <= '0;
      function0_q <= 1'b0;
      iv_valid_q <= 1'b0;
      vector_q <= '0;
      queues_default_q <= '0;
      queues_request_q <= '0;
      queues_request_invalid_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (req_valid_i && req_ready_o) begin
            req_q   <= req_i;
            state_q <= StLookup;
          end
        end
        StLookup: begin
          function0_q <= req_q.fn == '0;
          iv_valid_q <= 32'(req_q.cdw11[15:0]) < 32'(grant_vec_count);
          vector_q <= grant_vec_base + vec_t'(req_q.cdw11[VEC_W-1:0]);
          queues_default_q <= {
            queues_granted(16'hFFFE, grant_cq_count), queues_granted(16'hFFFE, grant_sq_count)
          };
          queues_request_q <= {
            queues_granted(req_q.cdw11[31:16], grant_cq_count),
            queues_granted(req_q.cdw11[15:0], grant_sq_count)
          };
          queues_request_invalid_q <= req_q.cdw11[31:16] == 16'hFFFF ||
                                      req_q.cdw11[15:0] == 16'hFFFF;
          state_q <= StExecute;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // execute stage
  fn_t fn;
  logic ivc_current_cd;
  logic ivc_saved_cd;
  logic ivc_saved_valid;
  logic execute;
  logic is_set;
  logic apst_invalid;
  logic saved_any;
  hal_status_t status;
  logic [31:0] dw0;
  logic [31:0] value_current;
  logic [31:0] value_default;
  logic [31:0] value_saved;
  logic [31:0] capabilities;
  logic changeable;
  logic saveable;
  logic value_invalid;
  logic sequence_error;
  logic set_ok;

  assign fn = req_q.fn;
  assign execute = state_q == StExecute;
  assign is_set = req_q.set;

  // feature values as the host sees them
  always_comb begin
    value_current = '0;
    value_default = '0;
    value_saved = '0;
    saved_any = 1'b0;
    changeable = 1'b1;
    saveable = 1'b1;
    value_invalid = 1'b0;
    sequence_error = 1'b0;
    unique case (req_q.fid)
      FID_ARBITRATION: begin
        value_current = arb_to_dword(arb_current[fn]);
        value_default = arb_to_dword(arb_default[fn]);
        value_saved = arb_to_dword(arb_saved[fn]);
        saved_any = arb_saved_valid[fn];
      end
      FID_POWER_MGMT: begin
        value_current = device_current;
        value_default = device_default;
        value_saved = device_saved;
        saved_any = device_saved_valid;
        changeable = function0_q;
        value_invalid = req_q.cdw11[PS_W-1:0] > npss_i;
      end
      FID_VWC: begin
        value_current = 32'(vwc_current[fn]);
        value_default = 32'(vwc_default[fn]);
        value_saved = 32'(vwc_saved[fn]);
        saved_any = vwc_saved_valid[fn];
        changeable = vwc_present_i;
        value_invalid = !vwc_present_i;
      end
      FID_NUM_QUEUES: begin
        value_current = queues_set[fn] ? queues_value[fn] : queues_default_q;
        value_default = queues_default_q;
        value_saved = queues_default_q;
        saveable = 1'b0;
        value_invalid = queues_request_invalid_q;
        sequence_error = fn_has_ioq_i[fn];
      end
      FID_INT_COALESCING: begin
        value_current = 32'(ic_current[fn]);
        value_default = 32'(ic_default[fn]);
        value_saved = 32'(ic_saved[fn]);
        saved_any = ic_saved_valid[fn];
      end
      FID_INT_VECTOR_CFG: begin
        value_current = {15'b0, ivc_current_cd, req_q.cdw11[15:0]};
        value_default = {15'b0, ivc_default[fn], req_q.cdw11[15:0]};
        value_saved = {15'b0, ivc_saved_cd, req_q.cdw11[15:0]};
        saved_any = ivc_saved_valid;
        value_invalid = !iv_valid_q;
      end
      FID_APST: begin
        value_current = device_current;
        value_default = device_default;
        value_saved = device_saved;
        saved_any = device_saved_valid;
        changeable = function0_q;
        value_invalid = apst_invalid;
      end
      FID_HMB: begin
        value_current = {29'b0, hmb_attr_i.hmnare, hmb_attr_i.mr, hmb_attr_i.ehm};
        saveable = 1'b0;
        value_invalid = is_set || !function0_q;
      end
      FID_HCTM: begin
        value_current = device_current;
        value_default = device_default;
        value_saved = device_saved;
        saved_any = device_saved_valid;
        changeable = function0_q;
        value_invalid = req_q.cdw11[31:16] != '0 && req_q.cdw11[15:0] != '0 &&
                        req_q.cdw11[15:0] <= req_q.cdw11[31:16];
      end
      default: begin
        value_invalid = 1'b1;
      end
    endcase
  end

  assign capabilities = (changeable ? CapChangeable : '0) | (saveable ? CapSaveable : '0);

  // status and completion dword 0
  always_comb begin
    status = STATUS_SUCCESS;
    dw0 = '0;
    set_ok = 1'b0;
    if (is_set) begin
      if (!changeable && req_q.fid != FID_VWC) begin
        status = status_specific(SC_FEATURE_NOT_CHANGEABLE);
      end else if (req_q.sv && !saveable) begin
        status = status_specific(SC_FEATURE_NOT_SAVEABLE);
      end else if (value_invalid) begin
        status = status_generic(SC_INVALID_FIELD);
      end else if (sequence_error) begin
        status = status_generic(SC_COMMAND_SEQUENCE_ERROR);
      end else begin
        set_ok = 1'b1;
        if (req_q.fid == FID_NUM_QUEUES) begin
          dw0 = queues_request_q;
        end
      end
    end else begin
      if (req_q.fid != FID_ARBITRATION && req_q.fid != FID_POWER_MGMT && req_q.fid != FID_VWC &&
          req_q.fid != FID_NUM_QUEUES && req_q.fid != FID_INT_COALESCING &&
          req_q.fid != FID_INT_VECTOR_CFG && req_q.fid != FID_APST && req_q.fid != FID_HMB &&
          req_q.fid != FID_HCTM) begin
        status = status_generic(SC_INVALID_FIELD);
      end else if (req_q.fid == FID_HMB && value_invalid) begin
        status = status_generic(SC_INVALID_FIELD);
      end else if (req_q.sel == SEL_CAPABILITIES) begin
        dw0 = capabilities;
      end else if (req_q.sel > SEL_CAPABILITIES) begin
        status = status_generic(SC_INVALID_FIELD);
      end else if (req_q.fid == FID_INT_VECTOR_CFG && !iv_valid_q) begin
        status = status_generic(SC_INVALID_FIELD);
      end else if (req_q.sel == SEL_DEFAULT) begin
        dw0 = value_default;
      end else if (req_q.sel == SEL_SAVED) begin
        dw0 = saved_any ? value_saved : value_default;
      end else begin
        dw0 = value_current;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the size and list of the buffer reach the host through the admin unit's data move
  hal_hmb_attr_t unused_hmb_attr;
  assign unused_hmb_attr = hmb_attr_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // apst tables and staging buffer
  logic apst_load;
  logic apst_commit;
  logic apst_restore;
  logic reg_valid;
  logic reg_write;
  logic [11:0] reg_addr;
  logic [31:0] reg_wdata;
  logic apst_reg_valid;
  logic [31:0] apst_reg_rdata;

  assign reg_valid = reg_i.valid;
  assign reg_write = reg_i.write;
  assign reg_addr = reg_i.addr;
  assign reg_wdata = reg_i.wdata;

  assign apst_load = execute && !is_set && req_q.fid == FID_APST && status == STATUS_SUCCESS &&
                     req_q.sel != SEL_CAPABILITIES;
  assign apst_commit = execute && set_ok && req_q.fid == FID_APST;
  assign apst_restore = fn_load[0];
  assign apst_reg_valid = reg_valid && reg_addr >= ApstDefaultOffset;

  hal_features_apst u_apst (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_wr_valid_i  (apst_wr_valid_i),
      .stage_wr_row_i    (apst_wr_row_i),
      .stage_wr_data_i   (apst_wr_data_i),
      .stage_rd_row_i    (apst_rd_row_i),
      .stage_rd_data_o   (apst_rd_data_o),
      .npss_i            (npss_i),
      .stage_invalid_o   (apst_invalid),
      .load_valid_i      (apst_load),
      .load_sel_i        (req_q.sel),
      .load_saved_valid_i(apst_saved_valid),
      .commit_valid_i    (apst_commit),
      .commit_save_i     (req_q.sv),
      .restore_i         (apst_restore),
      .restore_saved_i   (apst_saved_valid),
      .reg_valid_i       (apst_reg_valid),
      .reg_write_i       (reg_write),
      .reg_table_i       (reg_addr[9:8]),
      .reg_dword_i       (reg_addr[7:2]),
      .reg_wdata_i       (reg_wdata),
      .reg_rdata_o       (apst_reg_rdata),
      .table_o           (apst_table_o)
  );

  // firmware register decode, addresses relative to FW_FEAT_BASE
  logic fn_block;
  fn_t reg_fn;
  logic [5:0] reg_offset;
  logic ivc_saved_block;
  logic ivc_valid_block;
  logic [3:0] ivc_word;
  logic fw_write_block;
  logic reg_device;

  assign fn_block = 32'(reg_addr) < FnBlockSpan;
  assign reg_fn = reg_addr[9:6];
  assign reg_offset = reg_addr[5:0];
  assign reg_device = reg_fn == '0;
  assign ivc_word = reg_addr[5:2];
  assign ivc_saved_block = reg_addr[11:6] == IvcSavedOffset[11:6] && 32'(ivc_word) < VectorWords;
  assign ivc_valid_block = reg_addr[11:6] == IvcValidOffset[11:6] && 32'(ivc_word) < VectorWords;
  assign fw_write_block = reg_valid && reg_write && fn_block;

  // set and save strobes
  logic set_now;
  logic save_now;
  assign set_now  = execute && set_ok;
  assign save_now = set_now && req_q.sv;

  // per-function value store
  hal_features_store u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fw_write_i       (fw_write_block),
      .fw_fn_i          (reg_fn),
      .fw_offset_i      (reg_offset),
      .fw_wdata_i       (reg_wdata),
      .set_i            (set_now),
      .save_i           (save_now),
      .fn_i             (fn),
      .fid_i            (req_q.fid),
      .cdw11_i          (req_q.cdw11),
      .queues_i         (queues_request_q),
      .fn_load_i        (fn_load),
      .fn_clear_i       (fn_clear_i),
      .arb_current_o    (arb_current),
      .arb_default_o    (arb_default),
      .arb_saved_o      (arb_saved),
      .ic_current_o     (ic_current),
      .ic_default_o     (ic_default),
      .ic_saved_o       (ic_saved),
      .vwc_current_o    (vwc_current),
      .vwc_default_o    (vwc_default),
      .vwc_saved_o      (vwc_saved),
      .ivc_default_o    (ivc_default),
      .queues_set_o     (queues_set),
      .queues_o         (queues_value),
      .arb_saved_valid_o(arb_saved_valid),
      .vwc_saved_valid_o(vwc_saved_valid),
      .ic_saved_valid_o (ic_saved_valid)
  );

  // power management, apst enable and hctm
  hal_features_device u_device (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fw_write_i        (fw_write_block && reg_device),
      .fw_offset_i       (reg_offset),
      .fw_wdata_i        (reg_wdata),
      .fw_rdata_o        (device_rdata),
      .fid_i             (req_q.fid),
      .set_i             (set_now),
      .save_i            (save_now),
      .cdw11_i           (req_q.cdw11),
      .current_o         (device_current),
      .default_o         (device_default),
      .saved_o           (device_saved),
      .saved_valid_o     (device_saved_valid),
      .apst_saved_valid_o(apst_saved_valid),
      .load_i            (fn_load[0]),
      .device_ps_i       (device_ps_i),
      .hctm_o            (hctm_o),
      .apst_enable_o     (apst_enable_o),
      .host_ps_valid_o   (host_ps_valid_o),
      .host_ps_o         (host_ps_o)
  );

  // interrupt vector configuration, per vector
  logic [31:0] ivc_saved_rdata;
  logic [31:0] ivc_valid_rdata;

  hal_features_ivc u_ivc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fn_load_i        (fn_load),
      .grant_i          (grant_i),
      .default_i        (ivc_default),
      .fw_saved_write_i (reg_valid && reg_write && ivc_saved_block),
      .fw_valid_write_i (reg_valid && reg_write && ivc_valid_block),
      .fw_word_i        (ivc_word),
      .fw_wdata_i       (reg_wdata),
      .fw_saved_rdata_o (ivc_saved_rdata),
      .fw_valid_rdata_o (ivc_valid_rdata),
      .set_valid_i      (set_now && req_q.fid == FID_INT_VECTOR_CFG),
      .set_save_i       (req_q.sv),
      .set_vector_i     (vector_q),
      .set_cd_i         (req_q.cdw11[16]),
      .get_vector_i     (vector_q),
      .get_current_o    (ivc_current_cd),
      .get_saved_o      (ivc_saved_cd),
      .get_saved_valid_o(ivc_saved_valid),
      .vector_cd_o      (vector_cd_o)
  );

  // response
  logic rsp_valid_q;
  hal_feat_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= execute;
      if (execute) begin
        rsp_q <= '{status: status, dw0: dw0};
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // save event to firmware
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else if (save_now) begin
      evt_valid_q <= 1'b1;
      evt_q <= '{
          kind: EVT_FEATURE_SAVE,
          reason: '0,
          fn: fn,
          reserved: '0,
          arg0: 16'(req_q.fid),
          arg1: req_q.fid == FID_INT_VECTOR_CFG ? 32'(vector_q) : '0
      };
    end else if (evt_ready_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // firmware reads
  hal_regbus_rdata_t block_rdata_q;
  logic apst_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_rdata_q <= '0;
      apst_read_q   <= 1'b0;
    end else if (reg_valid) begin
      block_rdata_q <= '0;
      apst_read_q   <= apst_reg_valid;
      if (fn_block) begin
        unique case (reg_offset)
          FW_FEAT_ARB_DEFAULT: block_rdata_q <= arb_to_dword(arb_default[reg_fn]);
          FW_FEAT_ARB_SAVED: block_rdata_q <= arb_to_dword(arb_saved[reg_fn]);
          FW_FEAT_PM_DEFAULT: block_rdata_q <= reg_device ? device_rdata : '0;
          FW_FEAT_PM_SAVED: block_rdata_q <= reg_device ? device_rdata : '0;
          FW_FEAT_VWC_DEFAULT: block_rdata_q <= 32'(vwc_default[reg_fn]);
          FW_FEAT_VWC_SAVED: block_rdata_q <= 32'(vwc_saved[reg_fn]);
          FW_FEAT_IC_DEFAULT: block_rdata_q <= 32'(ic_default[reg_fn]);
          FW_FEAT_IC_SAVED: block_rdata_q <= 32'(ic_saved[reg_fn]);
          FW_FEAT_IVC_DEFAULT: block_rdata_q <= {15'b0, ivc_default[reg_fn], 16'b0};
          FW_FEAT_APST_DEFAULT: block_rdata_q <= reg_device ? device_rdata : '0;
          FW_FEAT_APST_SAVED: block_rdata_q <= reg_device ? device_rdata : '0;
          FW_FEAT_HCTM_DEFAULT: block_rdata_q <= reg_device ? device_rdata : '0;
          FW_FEAT_HCTM_SAVED: block_rdata_q <= reg_device ? device_rdata : '0;
          FW_FEAT_SAVED_VALID: begin
            block_rdata_q <= reg_device ? device_rdata : '0;
            block_rdata_q[FID_ARBITRATION[4:0]] <= arb_saved_valid[reg_fn];
            block_rdata_q[FID_VWC[4:0]] <= vwc_saved_valid[reg_fn];
            block_rdata_q[FID_INT_COALESCING[4:0]] <= ic_saved_valid[reg_fn];
          end
          FeatVwcCurrent: block_rdata_q <= 32'(vwc_current[reg_fn]);
          default: block_rdata_q <= '0;
        endcase
      end else if (ivc_saved_block) begin
        block_rdata_q <= ivc_saved_rdata;
      end else if (ivc_valid_block) begin
        block_rdata_q <= ivc_valid_rdata;
      end
    end
  end

  assign reg_rdata_o = apst_read_q ? apst_reg_rdata : block_rdata_q;

  assign arb_feat_o  = arb_current;
  assign coalesce_o  = ic_current;

  `HAL_ASSERT(req_stable_a, state_q != StIdle |-> !req_ready_o)
  `HAL_ASSERT(enable_without_request_a, state_q != StIdle |-> !fn_enable_q[req_q.fn])
  `HAL_ASSERT(hmb_get_only_a, req_valid_i && req_ready_o && req_i.fid == FID_HMB |-> !req_i.set)
  `HAL_ASSERT(one_response_a, rsp_valid_o |=> !rsp_valid_o)
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(
      vector_in_grant_a,
      execute && req_q.fid == FID_INT_VECTOR_CFG && iv_valid_q |-> 32'(vector_q) < NUM_VECTORS)
  `HAL_ASSERT_KNOWN(req_ready_known_a, req_ready_o)
  `HAL_ASSERT_KNOWN(enable_valid_known_a, enable_valid_i)
  `HAL_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_COVER(save_event_c, save_now)

endmodule
