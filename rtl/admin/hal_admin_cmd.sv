module hal_admin_cmd
  import hal_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 cmd_valid_i,
    output logic                                 cmd_ready_o,
    input  hal_admin_cmd_t                       cmd_i,
    output logic                                 qop_valid_o,
    input  logic                                 qop_ready_i,
    output hal_qop_t                             qop_o,
    input  logic           [NUM_QUEUES-1:0]      sq_valid_i,
    input  logic           [NUM_QUEUES-1:0]      cq_valid_i,
    input  logic           [NUM_QUEUES-1:0]      cq_attached_i,
    input  logic           [NUM_QUEUES-1:0]      sq_busy_i,
    input  hal_grant_t     [    NUM_FN-1:0]      grant_i,
    input  logic           [    NUM_FN-1:0]      fn_quiesce_i,
    input  logic           [    NUM_FN-1:0][3:0] cc_mps_i,
    output logic                                 feat_req_valid_o,
    input  logic                                 feat_req_ready_i,
    output hal_feat_req_t                        feat_req_o,
    input  logic                                 feat_rsp_valid_i,
    input  hal_feat_rsp_t                        feat_rsp_i,
    output logic                                 move_valid_o,
    input  logic                                 move_ready_i,
    output hal_move_req_t                        move_o,
    output fn_t                                  move_fn_o,
    input  logic                                 move_done_i,
    input  logic                                 move_error_i,
    output logic                                 mbx_valid_o,
    input  logic                                 mbx_ready_i,
    output hal_admin_cmd_t                       mbx_o,
    output logic                                 mbx_aer_o,
    output logic                                 cpl_valid_o,
    input  logic                                 cpl_ready_i,
    output hal_cpl_req_t                         cpl_o,
    output logic                                 hmb_set_valid_o,
    input  logic                                 hmb_set_ready_i,
    output hal_hmb_set_t                         hmb_set_o,
    input  hal_hmb_attr_t                        hmb_attr_i,
    output logic           [         127:0]      hmb_head_o
);

  `include "hal_assert.svh"

  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned ApstBytes = APST_ENTRIES * 8;
  localparam int unsigned HmbAttrBytes = 4096;
  localparam int unsigned SvBit = 31;
  localparam int unsigned PageOffsetWidth = MIN_PAGE_SHIFT + MPSMAX;

  // queue state must show an accepted operation within this many cycles
  localparam logic [1:0] QopSettle = 2'd3;

  // a pick of a stopped sq that was already in the arbiter commits within this many cycles
  localparam logic [3:0] StopSettle = 4'd15;

  typedef enum logic [3:0] {
    StIdle,
    StDecode,
    StCheck,
    StQop,
    StSettle,
    StMove,
    StMoveWait,
    StFeat,
    StFeatWait,
    StMailbox,
    StCpl,
    StDeleteQop,
    StDeleteSettle,
    StHmbSet
  } state_e;

  typedef enum logic [2:0] {
    KindCreateCq,
    KindCreateSq,
    KindDeleteSq,
    KindDeleteCq,
    KindFeature,
    KindMailbox,
    KindHmbSet
  } kind_e;

  function automatic logic queue_bit(logic [NUM_QUEUES-1:0] bits, qidx_t index);
    return 32'(index) < NUM_QUEUES && bits[index];
  endfunction

  state_e state_q;
  hal_admin_cmd_t cmd_q;
  logic resume_q;
  logic [1:0] settle_q;
  hal_cpl_req_t cpl_q;
  hal_qop_t qop_q;

  // delete slots waiting for their sq to drain
  logic [NumSlots-1:0] slot_valid_q;
  qidx_t [NumSlots-1:0] slot_qidx_q;
  tag_t [NumSlots-1:0] slot_tag_q;
  fn_t [NumSlots-1:0] slot_fn_q;
  logic [NumSlots-1:0][3:0] slot_settle_q;
  logic [NumSlots-1:0] slot_drained_q;
  logic [NumSlots-1:0] slot_ready;
  logic [SlotWidth-1:0] ready_slot;
  logic [SlotWidth-1:0] free_slot;
  logic slot_free;
  logic [SlotWidth-1:0] delete_slot_q;

  always_comb begin
    ready_slot = '0;
    free_slot  = '0;
    slot_free  = 1'b0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      slot_ready[i] = slot_valid_q[i] && slot_settle_q[i] == '0 && slot_drained_q[i];
      if (slot_ready[i]) begin
        ready_slot = SlotWidth'(i);
      end
      if (!slot_valid_q[i]) begin
        free_slot = SlotWidth'(i);
        slot_free = 1'b1;
      end
    end
  end

  // decode of the held command
  logic [7:0] opcode;
  fn_t fn;
  hal_grant_t grant;
  logic [31:0] cdw10;
  logic [31:0] cdw11;
  logic [15:0] qid;
  logic [15:0] qsize;
  logic [15:0] cqid;
  logic [15:0] iv;
  logic [7:0] fid;
  logic hardware_fid;
  kind_e kind;
  logic [PageOffsetWidth-1:0] page_offset_mask;

  assign opcode = cmd_q.sqe.cdw0.opc;
  assign fn = cmd_q.fn;
  assign grant = grant_i[fn];
  assign cdw10 = cmd_q.sqe.cdw10;
  assign cdw11 = cmd_q.sqe.cdw11;
  assign qid = cdw10[15:0];
  assign qsize = cdw10[31:16];
  assign cqid = cdw11[31:16];
  assign iv = cdw11[31:16];
  assign fid = cdw10[7:0];
  assign hardware_fid = fid == FID_ARBITRATION || fid == FID_POWER_MGMT || fid == FID_VWC ||
                        fid == FID_NUM_QUEUES || fid == FID_INT_COALESCING ||
                        fid == FID_INT_VECTOR_CFG || fid == FID_APST || fid == FID_HMB ||
                        fid == FID_HCTM;

  // queue base offset bits of the function's memory page size
  assign page_offset_mask = ~({PageOffsetWidth{1'b1}} << (MIN_PAGE_SHIFT + 32'(cc_mps_i[fn])));

  always_comb begin
    unique case (opcode)
      OPC_ADM_CREATE_CQ: kind = KindCreateCq;
      OPC_ADM_CREATE_SQ: kind = KindCreateSq;
      OPC_ADM_DELETE_SQ: kind = KindDeleteSq;
      OPC_ADM_DELETE_CQ: kind = KindDeleteCq;
      OPC_ADM_GET_FEATURES: kind = hardware_fid ? KindFeature : KindMailbox;
      OPC_ADM_SET_FEATURES: begin
        if (fid == FID_HMB) begin
          kind = KindHmbSet;
        end else begin
          kind = hardware_fid ? KindFeature : KindMailbox;
        end
      end
      default: kind = KindMailbox;
    endcase
  end

  // registered checks
  kind_e kind_q;
  logic  field_bad_q;
  logic  sq_id_bad_q;
  logic  cq_id_bad_q;
  logic  cqid_bad_q;
  logic  size_bad_q;
  logic  pc_bad_q;
  logic  iv_bad_q;
  logic  base_bad_q;
  qidx_t sq_index_q;
  qidx_t cq_index_q;
  qidx_t cqid_index_q;
  vec_t  vector_q;
  logic  is_set_q;
  logic  apst_q;
  logic  hmb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= KindMailbox;
      field_bad_q <= 1'b0;
      sq_id_bad_q <= 1'b0;
      cq_id_bad_q <= 1'b0;
      cqid_bad_q <= 1'b0;
      size_bad_q <= 1'b0;
      pc_bad_q <= 1'b0;
      iv_bad_q <= 1'b0;
      base_bad_q <= 1'b0;
      sq_index_q <= '0;
      cq_index_q <= '0;
      cqid_index_q <= '0;
      vector_q <= '0;
      is_set_q <= 1'b0;
      apst_q <= 1'b0;
      hmb_q <= 1'b0;
    end else if (state_q == StDecode) begin
      kind_q <= kind;
      field_bad_q <= cmd_q.sqe.cdw0.fuse != 2'b00 || cmd_q.sqe.cdw0.psdt != 2'b00;
      sq_id_bad_q <= qid == '0 || 32'(qid) > 32'(grant.sq_count);
      cq_id_bad_q <= qid == '0 || 32'(qid) > 32'(grant.cq_count);
      cqid_bad_q <= cqid == '0 || 32'(cqid) > 32'(grant.cq_count);
      size_bad_q <= qsize == '0 || qsize > CAP_MQES;
      pc_bad_q <= !cdw11[0];
      iv_bad_q <= 32'(iv) >= 32'(grant.vec_count);
      base_bad_q <= (cmd_q.sqe.dptr1[PageOffsetWidth-1:0] & page_offset_mask) != '0;
      sq_index_q <= qidx_t'(grant.sq_base) + qidx_t'(qid[QIDX_W-1:0]) - qidx_t'(1);
      cq_index_q <= qidx_t'(grant.cq_base) + qidx_t'(qid[QIDX_W-1:0]) - qidx_t'(1);
      cqid_index_q <= qidx_t'(grant.cq_base) + qidx_t'(cqid[QIDX_W-1:0]) - qidx_t'(1);
      vector_q <= grant.vec_base + vec_t'(iv[VEC_W-1:0]);
      is_set_q <= opcode == OPC_ADM_SET_FEATURES;
      apst_q <= fid == FID_APST;
      hmb_q <= fid == FID_HMB;
    end
  end

  // checks against the queue state
  logic pending_delete;
  hal_status_t check_status;
  logic check_fail;

  always_comb begin
    pending_delete = 1'b0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      pending_delete |= slot_valid_q[i] && slot_qidx_q[i] == sq_index_q;
    end
  end

  always_comb begin
    check_status = STATUS_SUCCESS;
    unique case (kind_q)
      KindCreateCq: begin
        if (cq_id_bad_q || queue_bit(cq_valid_i, cq_index_q)) begin
          check_status = status_specific(SC_INVALID_QUEUE_ID);
        end else if (size_bad_q) begin
          check_status = status_specific(SC_INVALID_QUEUE_SIZE);
        end else if (pc_bad_q) begin
          check_status = status_generic(SC_INVALID_FIELD);
        end else if (iv_bad_q) begin
          check_status = status_specific(SC_INVALID_INT_VECTOR);
        end else if (base_bad_q) begin
          check_status = status_generic(SC_PRP_OFFSET_INVALID);
        end
      end
      KindCreateSq: begin
        if (sq_id_bad_q || queue_bit(sq_valid_i, sq_index_q)) begin
          check_status = status_specific(SC_INVALID_QUEUE_ID);
        end else if (size_bad_q) begin
          check_status = status_specific(SC_INVALID_QUEUE_SIZE);
        end else if (pc_bad_q) begin
          check_status = status_generic(SC_INVALID_FIELD);
        end else if (cqid_bad_q || !queue_bit(cq_valid_i, cqid_index_q)) begin
          check_status = status_specific(SC_CQ_INVALID);
        end else if (base_bad_q) begin
          check_status = status_generic(SC_PRP_OFFSET_INVALID);
        end
      end
      KindDeleteSq: begin
        if (sq_id_bad_q || !queue_bit(sq_valid_i, sq_index_q) || pending_delete) begin
          check_status = status_specific(SC_INVALID_QUEUE_ID);
        end
      end
      KindDeleteCq: begin
        if (cq_id_bad_q || !queue_bit(cq_valid_i, cq_index_q)) begin
          check_status = status_specific(SC_INVALID_QUEUE_ID);
        end else if (queue_bit(cq_attached_i, cq_index_q)) begin
          check_status = status_specific(SC_INVALID_QUEUE_DELETION);
        end
      end
      KindHmbSet: begin
        if (fn != '0) begin
          check_status = status_generic(SC_INVALID_FIELD);
        end else if (cdw10[SvBit]) begin
          check_status = status_specific(SC_FEATURE_NOT_SAVEABLE);
        end
      end
      default: ;
    endcase
    if (field_bad_q) begin
      check_status = status_generic(SC_INVALID_FIELD);
    end
    if (fn_quiesce_i[fn]) begin
      check_status = status_generic(SC_ABORT_REQUESTED);
    end
  end

  assign check_fail = check_status != STATUS_SUCCESS;

  // queue operation of the held command
  hal_qop_t command_qop;

  always_comb begin
    command_qop = '0;
    command_qop.fn = fn;
    command_qop.host_qid = qid[HOST_QID_W-1:0];
    command_qop.base = cmd_q.sqe.dptr1[HOST_ADDR_W-1:MIN_PAGE_SHIFT];
    command_qop.size = qsize[QPTR_W-1:0];
    unique case (kind_q)
      KindCreateCq: begin
        command_qop.op = QOP_CREATE_CQ;
        command_qop.qidx = cq_index_q;
        command_qop.ien = cdw11[1];
        command_qop.vector = vector_q;
      end
      KindCreateSq: begin
        command_qop.op = QOP_CREATE_SQ;
        command_qop.qidx = sq_index_q;
        command_qop.cqidx = cqid_index_q;
        command_qop.prio = hal_prio_e'(cdw11[2:1]);
      end
      KindDeleteSq: begin
        command_qop.op   = QOP_STOP_SQ;
        command_qop.qidx = sq_index_q;
      end
      default: begin
        command_qop.op   = QOP_DELETE_CQ;
        command_qop.qidx = cq_index_q;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cmd_q <= '0;
      resume_q <= 1'b0;
      settle_q <= '0;
      cpl_q <= '0;
      qop_q <= '0;
      delete_slot_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (slot_ready != '0) begin
            delete_slot_q <= ready_slot;
            state_q <= StDeleteQop;
          end else if (cmd_valid_i) begin
            cmd_q   <= cmd_i;
            state_q <= StDecode;
          end
        end
        StDecode: begin
          state_q <= StCheck;
        end
        StCheck: begin
          cpl_q <= '{tag: cmd_q.tag, status: check_status, dw0: '0};
          qop_q <= command_qop;
          if (check_fail) begin
            state_q <= StCpl;
          end else begin
            unique case (kind_q)
              KindFeature: begin
                state_q <= is_set_q && apst_q ? StMove : StFeat;
              end
              KindMailbox: begin
                state_q <= StMailbox;
              end
              KindHmbSet: begin
                state_q <= StHmbSet;
              end
              KindDeleteSq: begin
                if (slot_free) begin
                  state_q <= StQop;
                end else if (slot_ready != '0) begin
                  delete_slot_q <= ready_slot;
                  resume_q <= 1'b1;
                  state_q <= StDeleteQop;
                end
              end
              default: begin
                state_q <= StQop;
              end
            endcase
          end
        end
        StQop: begin
          if (qop_ready_i) begin
            settle_q <= QopSettle;
            state_q  <= StSettle;
          end
        end
        StSettle: begin
          settle_q <= settle_q - 2'd1;
          if (settle_q == '0) begin
            state_q <= qop_q.op == QOP_STOP_SQ ? StIdle : StCpl;
          end
        end
        StMove: begin
          if (move_ready_i) begin
            state_q <= StMoveWait;
          end
        end
        StMoveWait: begin
          if (move_done_i) begin
            if (move_error_i) begin
              cpl_q.status <= status_generic(SC_DATA_TRANSFER_ERROR);
              cpl_q.dw0 <= '0;
              state_q <= StCpl;
            end else if (is_set_q) begin
              state_q <= StFeat;
            end else begin
              state_q <= StCpl;
            end
          end
        end
        StFeat: begin
          if (feat_req_ready_i) begin
            state_q <= StFeatWait;
          end
        end
        StFeatWait: begin
          if (feat_rsp_valid_i) begin
            cpl_q.status <= feat_rsp_i.status;
            cpl_q.dw0 <= feat_rsp_i.dw0;
            state_q <= StCpl;
          end
        end
        StMailbox: begin
          if (mbx_ready_i) begin
            state_q <= StIdle;
          end
        end
        StCpl: begin
          if (cpl_ready_i) begin
            resume_q <= 1'b0;
            state_q  <= resume_q ? StCheck : StIdle;
          end
        end
        StDeleteQop: begin
          if (qop_ready_i) begin
            settle_q <= QopSettle;
            state_q  <= StDeleteSettle;
          end
        end
        StHmbSet: begin
          if (hmb_set_ready_i) begin
            state_q <= StIdle;
          end
        end
        default: begin
          settle_q <= settle_q - 2'd1;
          if (settle_q == '0) begin
            cpl_q   <= '{tag: slot_tag_q[delete_slot_q], status: STATUS_SUCCESS, dw0: '0};
            state_q <= StCpl;
          end
        end
      endcase

      // a successful get of apst sends the staging buffer after the response
      if (state_q == StFeatWait && feat_rsp_valid_i && !is_set_q && apst_q &&
          feat_rsp_i.status == STATUS_SUCCESS && cdw10[10:8] < 3'(SEL_CAPABILITIES)) begin
        state_q <= StMove;
      end

      // every successful get of the buffer sends its attributes, also for sel 3
      if (state_q == StFeatWait && feat_rsp_valid_i && hmb_q &&
          feat_rsp_i.status == STATUS_SUCCESS) begin
        state_q <= StMove;
      end
    end
  end

  // delete slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_qidx_q <= '0;
      slot_tag_q <= '0;
      slot_fn_q <= '0;
      slot_settle_q <= '0;
      slot_drained_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSlots; i++) begin
        slot_drained_q[i] <= !queue_bit(sq_busy_i, slot_qidx_q[i]);
        if (slot_settle_q[i] != '0) begin
          slot_settle_q[i] <= slot_settle_q[i] - 4'd1;
        end
      end
      if (state_q == StSettle && settle_q == '0 && qop_q.op == QOP_STOP_SQ) begin
        slot_valid_q[free_slot] <= 1'b1;
        slot_qidx_q[free_slot] <= qop_q.qidx;
        slot_tag_q[free_slot] <= cmd_q.tag;
        slot_fn_q[free_slot] <= qop_q.fn;
        slot_settle_q[free_slot] <= StopSettle;
        slot_drained_q[free_slot] <= 1'b0;
      end
      if (state_q == StDeleteSettle && settle_q == '0) begin
        slot_valid_q[delete_slot_q] <= 1'b0;
      end
    end
  end

  // outputs
  hal_qop_t delete_qop;

  always_comb begin
    delete_qop = '0;
    delete_qop.op = QOP_DELETE_SQ;
    delete_qop.qidx = slot_qidx_q[delete_slot_q];
    delete_qop.fn = slot_fn_q[delete_slot_q];
  end

  assign cmd_ready_o = state_q == StIdle && slot_ready == '0;
  assign qop_valid_o = state_q == StQop || state_q == StDeleteQop;
  assign qop_o = state_q == StDeleteQop ? delete_qop : qop_q;

  assign feat_req_valid_o = state_q == StFeat;
  assign feat_req_o = '{
          set: is_set_q,
          fn: fn,
          fid: fid,
          sel: hal_sel_e'(cdw10[10:8]),
          sv: is_set_q && cdw10[31],
          cdw11: cdw11
      };

  assign move_valid_o = state_q == StMove;
  assign move_o = '{
          tag: cmd_q.tag,
          dir: is_set_q ? MOVE_FROM_HOST : MOVE_TO_HOST,
          buffer: hmb_q ? MOVE_BUF_HMB : MOVE_BUF_APST,
          total: XFER_LEN_W'(hmb_q ? HmbAttrBytes : ApstBytes),
          cmd_offset: '0,
          length: 13'(hmb_q ? HmbAttrBytes : ApstBytes),
          buf_row: '0
      };
  assign move_fn_o = fn;

  assign mbx_valid_o = state_q == StMailbox;
  assign mbx_o = cmd_q;
  assign mbx_aer_o = opcode == OPC_ADM_ASYNC_EVENT;

  assign cpl_valid_o = state_q == StCpl;
  assign cpl_o = cpl_q;

  // set features 0dh goes to the buffer unit, which completes it later
  assign hmb_set_valid_o = state_q == StHmbSet;
  assign hmb_set_o = '{
          tag: cmd_q.tag,
          ehm: cdw11[0],
          mr: cdw11[1],
          hmnare: cdw11[2],
          hsize: cmd_q.sqe.cdw12,
          list_addr: {cmd_q.sqe.cdw14, cmd_q.sqe.cdw13[31:4], 4'b0},
          list_count: cmd_q.sqe.cdw15
      };

  // The attributes are sampled while the features unit executes the get, one
  // cycle before its response, so that DW0 and the data come from one cycle.
  hal_hmb_attr_t hmb_attr_q;
  logic hmb_default_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmb_attr_q <= '0;
      hmb_default_q <= 1'b0;
    end else if (state_q == StFeatWait && !feat_rsp_valid_i) begin
      hmb_attr_q <= hmb_attr_i;
      hmb_default_q <= cdw10[10:8] == 3'(SEL_DEFAULT) || cdw10[10:8] == 3'(SEL_SAVED);
    end
  end

  // bytes 3:0 hsize, 11:4 list address, 15:12 list count
  assign hmb_head_o = hmb_default_q ? '0 : {
          hmb_attr_q.list_count,
          hmb_attr_q.list_addr[63:4],
          4'b0,
          hmb_attr_q.hsize
      };

  /* verilator lint_off UNUSEDSIGNAL */
  // dw0 flags and the ignored list address bits are not part of the data
  logic [3:0] unused_attr;
  assign unused_attr = {
    hmb_attr_q.ehm, hmb_attr_q.mr, hmb_attr_q.hmnare, |hmb_attr_q.list_addr[3:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // every slot names a different queue
  logic slots_distinct;

  always_comb begin
    slots_distinct = 1'b1;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      for (int unsigned j = i + 1; j < NumSlots; j++) begin
        slots_distinct &= !(slot_valid_q[i] && slot_valid_q[j] && slot_qidx_q[i] == slot_qidx_q[j]);
      end
    end
  end

  `HAL_ASSERT(slots_distinct_a, slots_distinct)
  `HAL_ASSERT(qop_stable_a, qop_valid_o && !qop_ready_i |=> qop_valid_o && $stable(qop_o))
  `HAL_ASSERT(cpl_stable_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  `HAL_ASSERT(feat_stable_a, feat_req_valid_o && !feat_req_ready_i |=> feat_req_valid_o && $stable
                             (feat_req_o))
  `HAL_ASSERT(move_stable_a, move_valid_o && !move_ready_i |=> move_valid_o && $stable(move_o))
  `HAL_ASSERT(mbx_stable_a, mbx_valid_o && !mbx_ready_i |=> mbx_valid_o && $stable(mbx_o))
  `HAL_ASSERT(stop_has_slot_a, state_q == StQop && qop_q.op == QOP_STOP_SQ |-> slot_free)
  `HAL_ASSERT(pool_queues_only_a, qop_valid_o |-> 32'(qop_o.qidx) < NUM_POOL_QUEUES)
  `HAL_ASSERT(response_expected_a, feat_rsp_valid_i |-> state_q == StFeatWait)
  `HAL_ASSERT(hmb_set_stable_a, hmb_set_valid_o && !hmb_set_ready_i |=> hmb_set_valid_o && $stable
                                (hmb_set_o))
  `HAL_ASSERT(hmb_set_checked_a, hmb_set_valid_o |-> fn == '0 && !cdw10[SvBit])
  `HAL_ASSERT(hmb_never_to_features_a, feat_req_valid_o && hmb_q |-> !is_set_q)
  `HAL_ASSERT_KNOWN(hmb_set_valid_known_a, hmb_set_valid_o)
  `HAL_ASSERT_KNOWN(qop_valid_known_a, qop_valid_o)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(feat_valid_known_a, feat_req_valid_o)
  `HAL_ASSERT_KNOWN(move_valid_known_a, move_valid_o)
  `HAL_ASSERT_KNOWN(mbx_valid_known_a, mbx_valid_o)
  `HAL_ASSERT_KNOWN(cmd_ready_known_a, cmd_ready_o)
  `HAL_COVER(slots_full_c, slot_valid_q == '1)
  `HAL_COVER(resume_c, resume_q && state_q == StCpl)

endmodule
