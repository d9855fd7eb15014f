module hal_ctrl_fn
  import hal_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           reg_write_i,
    input  logic           [BAR_OFF_W-1:0] reg_offset_i,
    input  logic           [         31:0] reg_wdata_i,
    input  logic           [         31:0] reg_wmask_i,
    input  logic                           bme_i,
    input  logic                           flr_i,
    input  logic           [TAG_CNT_W-1:0] tags_held_i,
    input  logic           [TAG_CNT_W-1:0] aer_held_i,
    input  logic                           fetch_busy_i,
    input  logic                           dma_busy_i,
    input  logic                           msix_busy_i,
    input  logic                           doorbell_held_i,
    input  logic                           shn_ack_i,
    input  logic                           fetch_fatal_i,
    input  logic                           cq_fatal_i,
    input  logic                           enable_grant_i,
    output logic                           enable_request_o,
    output logic                           aq_cfg_valid_o,
    output logic                           abort_request_o,
    input  logic                           abort_accept_i,
    output logic                           event_request_o,
    output hal_event_e                     event_kind_o,
    output logic           [         15:0] event_arg0_o,
    input  logic                           event_grant_i,
    output hal_cc_t                        cc_o,
    output hal_csts_t                      csts_o,
    output logic           [   QPTR_W-1:0] asqs_o,
    output logic           [   QPTR_W-1:0] acqs_o,
    output page_addr_t                     asq_o,
    output page_addr_t                     acq_o,
    output logic                           running_o,
    output logic                           quiesce_o,
    output logic                           clear_o,
    output logic                           flr_o,
    output logic                           flr_done_o,
    output logic                           in_flr_o,
    output logic                           doorbell_open_o,
    output hal_fn_status_t                 status_o
);

  `include "hal_assert.svh"

  typedef enum logic [3:0] {
    StIdle,
    StEnable,
    StFailed,
    StReady,
    StShutdownDrain,
    StShutdownAck,
    StShutdownDone,
    StQuiesce,
    StClear,
    StSettle1,
    StSettle2,
    StSettle3,
    StFlrDone
  } state_e;

  // event kinds in the order they leave
  typedef enum logic [2:0] {
    EvEnable,
    EvFatalFetch,
    EvFatalCq,
    EvShutdown,
    EvReset,
    EvFlr,
    EvCount
  } event_index_e;

  typedef logic [EvCount-1:0] event_set_t;

  state_e state_q;
  state_e state_d;
  hal_cc_t cc_q;
  hal_cc_t cc_d;
  logic [QPTR_W-1:0] asqs_q;
  logic [QPTR_W-1:0] asqs_d;
  logic [QPTR_W-1:0] acqs_q;
  logic [QPTR_W-1:0] acqs_d;
  page_addr_t asq_q;
  page_addr_t asq_d;
  page_addr_t acq_q;
  page_addr_t acq_d;
  logic rdy_q;
  logic rdy_d;
  logic cfs_q;
  logic cfs_d;
  logic [1:0] shst_q;
  logic [1:0] shst_d;
  logic flr_mode_q;
  logic flr_mode_d;
  logic abrupt_q;
  logic abrupt_d;
  logic abort_q;
  logic abort_d;
  logic bme_q;
  event_set_t events_q;
  event_set_t events_d;
  event_set_t event_raise;
  event_set_t event_select;

  // register writes
  logic admin_writable;
  hal_cc_t cc_written;
  logic [QPTR_W-1:0] asqs_written;
  logic [QPTR_W-1:0] acqs_written;
  logic [19:0] asq_low_written;
  logic [31:0] asq_high_written;
  logic [19:0] acq_low_written;
  logic [31:0] acq_high_written;
  logic write_cc;
  logic write_aqa;
  logic write_asq_low;
  logic write_asq_high;
  logic write_acq_low;
  logic write_acq_high;
  logic registers_reset;

  assign admin_writable = !cc_q.en && !rdy_q;

  assign write_cc = reg_write_i && reg_offset_i == REG_CC;
  assign write_aqa = reg_write_i && reg_offset_i == REG_AQA;
  assign write_asq_low = reg_write_i && reg_offset_i == REG_ASQ_LO;
  assign write_asq_high = reg_write_i && reg_offset_i == REG_ASQ_HI;
  assign write_acq_low = reg_write_i && reg_offset_i == REG_ACQ_LO;
  assign write_acq_high = reg_write_i && reg_offset_i == REG_ACQ_HI;

  // byte enables apply to every writable field
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign cc_written = hal_cc_t'(merge(cc_q, reg_wdata_i, reg_wmask_i));
  assign asqs_written = QPTR_W'(merge(32'(asqs_q), 32'(reg_wdata_i[11:0]), 32'(reg_wmask_i[11:0])));
  assign acqs_written = QPTR_W'(merge(
      32'(acqs_q), 32'(reg_wdata_i[27:16]), 32'(reg_wmask_i[27:16])
  ));
  assign asq_low_written = 20'(merge(
      32'(asq_q[31:12]), 32'(reg_wdata_i[31:12]), 32'(reg_wmask_i[31:12])
  ));
  assign asq_high_written = merge(asq_q[63:32], reg_wdata_i, reg_wmask_i);
  assign acq_low_written = 20'(merge(
      32'(acq_q[31:12]), 32'(reg_wdata_i[31:12]), 32'(reg_wmask_i[31:12])
  ));
  assign acq_high_written = merge(acq_q[63:32], reg_wdata_i, reg_wmask_i);

  always_comb begin
    cc_d   = cc_q;
    asqs_d = asqs_q;
    acqs_d = acqs_q;
    asq_d  = asq_q;
    acq_d  = acq_q;

    if (write_cc) begin
      cc_d = cc_written;
      cc_d.reserved_3_1 = '0;
      cc_d.reserved_31_24 = '0;
      // the reserved shutdown value leaves the field as it was
      if (cc_written.shn == 2'b11) begin
        cc_d.shn = cc_q.shn;
      end
      if (!admin_writable) begin
        cc_d.css = cc_q.css;
        cc_d.mps = cc_q.mps;
        cc_d.ams = cc_q.ams;
      end
    end
    if (admin_writable) begin
      if (write_aqa) begin
        asqs_d = asqs_written;
        acqs_d = acqs_written;
      end
      if (write_asq_low) begin
        asq_d[31:12] = asq_low_written;
      end
      if (write_asq_high) begin
        asq_d[63:32] = asq_high_written;
      end
      if (write_acq_low) begin
        acq_d[31:12] = acq_low_written;
      end
      if (write_acq_high) begin
        acq_d[63:32] = acq_high_written;
      end
    end

    if (registers_reset) begin
      cc_d   = '0;
      asqs_d = '0;
      acqs_d = '0;
      asq_d  = '0;
      acq_d  = '0;
    end
  end

  // enable check
  logic enable_ok;

  assign enable_ok = cc_q.css == 3'b000 && cc_q.mps <= CAP_MPSMAX &&
      (cc_q.ams == AMS_RR || cc_q.ams == AMS_WRR_URGENT) && asqs_q != '0 && acqs_q != '0;

  // quiesce is complete
  logic drained;

  assign drained = tags_held_i == '0 && !fetch_busy_i && !dma_busy_i && !msix_busy_i &&
      !abort_q && events_q == '0 && !doorbell_held_i;

  // controller state
  logic start_reset;
  logic fatal_window;

  assign fatal_window = state_q inside {StReady, StShutdownDrain, StShutdownAck, StShutdownDone,
                                        StQuiesce} && !flr_mode_q;

  always_comb begin
    state_d = state_q;
    rdy_d = rdy_q;
    cfs_d = cfs_q;
    shst_d = shst_q;
    flr_mode_d = flr_mode_q;
    abrupt_d = abrupt_q;
    abort_d = abort_q;
    event_raise = '0;
    start_reset = 1'b0;
    registers_reset = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (cc_q.en && enable_grant_i) begin
          state_d = StEnable;
        end
      end
      StEnable: begin
        if (enable_ok) begin
          state_d = StReady;
          rdy_d = 1'b1;
          event_raise[EvEnable] = 1'b1;
        end else begin
          state_d = StFailed;
          cfs_d   = 1'b1;
        end
      end
      StFailed: begin
        if (!cc_q.en) begin
          state_d = StIdle;
          cfs_d   = 1'b0;
        end
      end
      StReady: begin
        if (!cc_q.en) begin
          start_reset = 1'b1;
        end else if (cc_q.shn != SHN_NONE) begin
          state_d  = StShutdownDrain;
          shst_d   = SHST_OCCURRING;
          abrupt_d = cc_q.shn == SHN_ABRUPT;
        end
      end
      StShutdownDrain: begin
        if (!cc_q.en) begin
          start_reset = 1'b1;
        end else if (abrupt_q || (tags_held_i == aer_held_i && !fetch_busy_i)) begin
          state_d = StShutdownAck;
          event_raise[EvShutdown] = 1'b1;
        end
      end
      StShutdownAck: begin
        if (!cc_q.en) begin
          start_reset = 1'b1;
        end else if (shn_ack_i) begin
          state_d = StShutdownDone;
          shst_d  = SHST_COMPLETE;
        end
      end
      StShutdownDone: begin
        if (!cc_q.en) begin
          start_reset = 1'b1;
        end
      end
      StQuiesce: begin
        if (drained) begin
          state_d = StClear;
        end
      end
      StClear: begin
        state_d = StSettle1;
      end
      StSettle1: begin
        state_d = StSettle2;
      end
      StSettle2: begin
        state_d = StSettle3;
      end
      StSettle3: begin
        rdy_d  = 1'b0;
        cfs_d  = 1'b0;
        shst_d = SHST_NORMAL;
        if (flr_mode_q) begin
          state_d = StFlrDone;
          registers_reset = 1'b1;
        end else begin
          state_d = StIdle;
        end
      end
      StFlrDone: begin
        if (!flr_i) begin
          state_d = StIdle;
          flr_mode_d = 1'b0;
        end
      end
      default: begin
        state_d = StIdle;
      end
    endcase

    if (start_reset) begin
      state_d = StQuiesce;
      abort_d = 1'b1;
      event_raise[EvReset] = 1'b1;
    end

    // an flr takes over any state but the one-cycle enable check
    if (flr_i && !flr_mode_q && state_q != StEnable) begin
      flr_mode_d = 1'b1;
      event_raise[EvFlr] = 1'b1;
      event_raise[EvReset] = 1'b0;
      if (state_q != StQuiesce) begin
        state_d = StQuiesce;
        abort_d = 1'b1;
      end
    end

    if ((fetch_fatal_i || cq_fatal_i) && fatal_window) begin
      cfs_d = 1'b1;
      event_raise[EvFatalFetch] = fetch_fatal_i;
      event_raise[EvFatalCq] = cq_fatal_i;
    end

    if (abort_accept_i) begin
      abort_d = 1'b0;
    end
  end

  // pending events, the lowest index leaves first
  always_comb begin
    event_select = '0;
    for (int unsigned i = 0; i < EvCount; i++) begin
      if (events_q[i] && event_select == '0) begin
        event_select[i] = 1'b1;
      end
    end
  end

  assign events_d = (events_q & ~(event_select &{EvCount{event_grant_i}})) | event_raise;

  always_comb begin
    event_kind_o = EVT_NONE;
    event_arg0_o = '0;
    unique case (1'b1)
      event_select[EvEnable]: event_kind_o = EVT_CTRL_ENABLE;
      event_select[EvFatalFetch]: event_kind_o = EVT_FATAL_FETCH;
      event_select[EvFatalCq]: event_kind_o = EVT_FATAL_CQ_WRITE;
      event_select[EvShutdown]: begin
        event_kind_o = EVT_SHUTDOWN;
        event_arg0_o = abrupt_q ? 16'(SHN_ABRUPT) : 16'(SHN_NORMAL);
      end
      event_select[EvReset]: event_kind_o = EVT_CTRL_RESET;
      event_select[EvFlr]: event_kind_o = EVT_FLR;
      default: event_kind_o = EVT_NONE;
    endcase
  end

  assign event_request_o = events_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cc_q <= '0;
      asqs_q <= '0;
      acqs_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
      rdy_q <= 1'b0;
      cfs_q <= 1'b0;
      shst_q <= SHST_NORMAL;
      flr_mode_q <= 1'b0;
      abrupt_q <= 1'b0;
      abort_q <= 1'b0;
      bme_q <= 1'b0;
      events_q <= '0;
    end else begin
      state_q <= state_d;
      cc_q <= cc_d;
      asqs_q <= asqs_d;
      acqs_q <= acqs_d;
      asq_q <= asq_d;
      acq_q <= acq_d;
      rdy_q <= rdy_d;
      cfs_q <= cfs_d;
      shst_q <= shst_d;
      flr_mode_q <= flr_mode_d;
      abrupt_q <= abrupt_d;
      abort_q <= abort_d;
      bme_q <= bme_i;
      events_q <= events_d;
    end
  end

  // outputs
  logic quiescing;

  assign quiescing = state_q inside {StQuiesce, StClear, StSettle1, StSettle2, StSettle3};

  assign enable_request_o = state_q == StIdle && cc_q.en && !flr_i;
  assign aq_cfg_valid_o = state_q == StEnable && enable_ok;
  assign abort_request_o = abort_q;
  assign running_o = state_q == StReady && cc_q.en && cc_q.shn == SHN_NONE && !cfs_q && bme_q;
  assign quiesce_o = quiescing;
  assign clear_o = state_q == StClear;
  assign flr_o = flr_mode_q;
  assign flr_done_o = state_q == StFlrDone;
  // the flr ends for bar accesses when flr_done_o rises, while flr_i may stay high
  assign in_flr_o = (flr_mode_q || flr_i) && state_q != StFlrDone;
  assign doorbell_open_o = rdy_q && !flr_i &&
      state_q inside {StReady, StShutdownDrain, StShutdownAck, StShutdownDone};

  assign cc_o = cc_q;
  assign asqs_o = asqs_q;
  assign acqs_o = acqs_q;
  assign asq_o = asq_q;
  assign acq_o = acq_q;

  always_comb begin
    csts_o = '0;
    csts_o.rdy = rdy_q;
    csts_o.cfs = cfs_q;
    csts_o.shst = shst_q;
  end

  always_comb begin
    status_o = '0;
    status_o.en = cc_q.en;
    status_o.rdy = rdy_q;
    status_o.cfs = cfs_q;
    status_o.shst = shst_q;
    status_o.quiesce = quiescing;
  end

  // assertions
  `HAL_ASSERT(enable_needs_grant_a, state_q == StEnable |-> $past(enable_grant_i))
  `HAL_ASSERT(
      no_lost_event_a,
      (event_raise & events_q & ~(event_select &{EvCount{event_grant_i}}) & ~(event_set_t'(1) << EvFatalFetch) & ~(event_set_t'(1) << EvFatalCq)) == '0)
  `HAL_ASSERT(abort_only_in_quiesce_a, abort_q |-> state_q == StQuiesce)
  `HAL_ASSERT(clear_one_cycle_a, clear_o |=> !clear_o)
  `HAL_ASSERT(ready_bit_in_state_a,
              state_q inside {StReady, StShutdownDrain, StShutdownAck, StShutdownDone} |-> rdy_q)
  `HAL_ASSERT(shutdown_done_a, state_q == StShutdownDone |-> shst_q == SHST_COMPLETE)
  `HAL_ASSERT(reserved_zero_a, cc_q.reserved_3_1 == '0 && cc_q.reserved_31_24 == '0)
  `HAL_ASSERT(running_not_quiesced_a, running_o |-> !quiescing && !flr_mode_q)
  `HAL_ASSERT_KNOWN(state_known_a, state_q)

endmodule
