module hal_hmb_set
  import hal_pkg::*;
  import hal_hmb_pkg::*;
#(
    parameter int unsigned DESCS = HMB_DESCS,
    localparam int unsigned IndexWidth = $clog2(DESCS),
    localparam int unsigned CountWidth = $clog2(DESCS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // set features and its answer
    input  logic          set_valid_i,
    output logic          set_ready_o,
    input  hal_hmb_set_t  set_i,
    output logic          done_valid_o,
    input  logic          done_ready_i,
    output hal_hmb_done_t done_o,
    output hal_hmb_attr_t attr_o,
    output logic          evt_valid_o,
    input  logic          evt_ready_i,
    output hal_event_t    evt_o,

    // firmware limits
    input logic [          31:0] hmmin_i,
    input logic [HMB_MAXD_W-1:0] hmmaxd_i,
    input logic                  hmnar_i,
    input logic                  release_i,

    // function 0
    input logic [HMB_MPS_W-1:0] cc_mps_i,
    input logic                 reset_i,

    // list read on the dma read client
    output logic             list_req_valid_o,
    input  logic             list_req_ready_i,
    output hal_dma_rd_req_t  list_req_o,
    input  logic             list_beat_valid_i,
    output logic             list_beat_ready_o,
    input  hal_dma_rd_beat_t list_beat_i,
    output logic             list_busy_o,

    // descriptor table
    output logic                             table_start_o,
    output logic                             table_load_valid_o,
    output logic           [ IndexWidth-1:0] table_load_index_o,
    output hmb_host_page_t                   table_load_page_o,
    output logic           [HMB_BSIZE_W-1:0] table_load_size_o,
    output logic           [  HMB_MPS_W-1:0] table_mps_o,
    input  hmb_sum_t                         table_sum_i,
    output logic                             table_commit_o,
    output logic           [ IndexWidth-1:0] table_read_index_o,
    input  hmb_desc_t                        table_read_desc_i,

    // access path
    input logic reads_idle_i,
    input logic host_idle_i,

    // buffer state
    output logic                      enabled_o,
    output logic                      released_o,
    output logic                      epoch_o,
    output logic                      hmnare_o,
    output hmb_sum_t                  hsize_o,
    output logic     [CountWidth-1:0] count_o,
    output logic     [           7:0] state_o
);

  `include "hal_assert.svh"

  localparam int unsigned EntriesPerBeat = BEAT_BYTES / HMB_DESC_BYTES;
  localparam int unsigned SlotWidth = $clog2(EntriesPerBeat);
  localparam int unsigned EntryBits = HMB_DESC_BYTES * 8;
  localparam int unsigned ListLengthWidth = CHUNK_LEN_W;
  localparam int unsigned EntryShift = $clog2(HMB_DESC_BYTES);
  localparam hmb_sum_t OffsetGranules = hmb_sum_t'(1) << HMB_GRANULE_W;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  hmb_set_state_e state_q;
  hmb_set_state_e state_d;

  // the set in progress
  // ehm is decided at the accept
  /* verilator lint_off UNUSEDSIGNAL */
  hal_hmb_set_t op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HMB_MPS_W-1:0] mps_q;
  logic abort_q;

  // answers
  logic done_valid_q;
  hal_hmb_done_t done_q;
  logic evt_valid_q;
  hal_event_t evt_q;

  // kept record and the enabled buffer
  logic record_q;
  logic [HMB_HSIZE_W-1:0] record_hsize_q;
  logic [HMB_MPS_W-1:0] record_mps_q;
  haddr_t record_addr_q;
  count_t record_count_q;
  logic enabled_q;
  logic released_q;
  logic epoch_q;
  logic mr_q;
  logic hmnare_q;
  logic returned_q;
  hmb_sum_t hsize_q;

  // accept and immediate answers
  logic set_fire;
  logic idle;
  logic op_enable;
  logic op_disable;
  logic done_load;
  hal_hmb_done_t done_value;
  logic finish;
  hal_status_t finish_status;

  assign idle = state_q == SET_IDLE;
  assign set_ready_o = !done_valid_q && state_q != SET_FINISH && state_q != SET_DECIDE;
  assign set_fire = set_valid_i && set_ready_o;
  assign op_enable = set_fire && idle && !reset_i && set_i.ehm && !enabled_q;
  assign op_disable = set_fire && idle && !reset_i && !set_i.ehm && enabled_q;

  always_comb begin
    done_load  = 1'b0;
    done_value = '{tag: set_i.tag, drop: 1'b0, status: STATUS_SUCCESS};
    if (set_fire) begin
      if (reset_i) begin
        done_load = 1'b1;
        done_value.drop = 1'b1;
      end else if (!idle || (set_i.ehm && enabled_q)) begin
        done_load = 1'b1;
        done_value.status = status_generic(SC_COMMAND_SEQUENCE_ERROR);
      end else if (!set_i.ehm) begin
        done_load = !enabled_q;
      end
    end else if (finish) begin
      done_load = 1'b1;
      done_value = '{
          tag: op_q.tag,
          drop: abort_q,
          status: abort_q ? STATUS_SUCCESS : finish_status
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else if (done_load) begin
      done_valid_q <= 1'b1;
      done_q <= done_value;
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q  <= '0;
      mps_q <= '0;
    end else if (op_enable || op_disable) begin
      op_q  <= set_i;
      mps_q <= cc_mps_i;
    end
  end

  // check 5, on the registered set
  logic [HMB_HSIZE_W+HMB_MPS_W-1:0] want_granules;
  logic count_ok;
  logic size_ok;
  logic check_ok;

  assign want_granules = (HMB_HSIZE_W + HMB_MPS_W)'(op_q.hsize) << mps_q;
  assign count_ok = op_q.list_count != '0 && op_q.list_count <= 32'(hmmaxd_i) &&
      32'(hmmaxd_i) <= DESCS;
  assign size_ok = op_q.hsize != '0 && want_granules >= (HMB_HSIZE_W + HMB_MPS_W)'(hmmin_i) &&
      hmb_sum_t'(want_granules) <= OffsetGranules;
  assign check_ok = count_ok && size_ok;

  // list requests, split at 512-byte host boundaries
  haddr_t list_addr_q;
  logic [ListLengthWidth:0] list_left_q;
  logic [ListLengthWidth-1:0] list_chunk;
  logic [ListLengthWidth:0] block_room;
  count_t issued_q;
  logic list_fire;

  assign block_room = (ListLengthWidth + 1)'(CHUNK_BYTES) -
      (ListLengthWidth + 1)'(list_addr_q[HMB_WINDOW_SHIFT-1:0]);
  assign list_chunk = ListLengthWidth'((list_left_q < block_room) ? list_left_q : block_room);
  assign list_req_valid_o = state_q == SET_LIST_REQ;
  assign list_req_o = '{addr: list_addr_q, length: list_chunk, fn: '0};
  assign list_fire = list_req_valid_o && list_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_addr_q <= '0;
      list_left_q <= '0;
      issued_q <= '0;
    end else if (state_q == SET_CHECK) begin
      list_addr_q <= {op_q.list_addr[HOST_ADDR_W-1:EntryShift], EntryShift'(0)};
      list_left_q <= (ListLengthWidth + 1)'(op_q.list_count[CountWidth-1:0]) << EntryShift;
      issued_q <= '0;
    end else if (list_fire) begin
      list_addr_q <= list_addr_q + haddr_t'(list_chunk);
      list_left_q <= list_left_q - (ListLengthWidth + 1)'(list_chunk);
      issued_q <= issued_q + count_t'(list_chunk >> EntryShift);
    end
  end

  // walk the entries, one per cycle
  slot_t slot_q;
  count_t walk_q;
  logic walk_take;
  logic walk_done;
  // bytes 15:12 of an entry are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EntryBits-1:0] walk_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic list_error_q;

  assign walk_take = (state_q == SET_LIST_REQ || state_q == SET_LIST_WAIT) &&
      list_beat_valid_i && walk_q < issued_q;
  assign walk_done = walk_q == issued_q;
  assign walk_entry = list_beat_i.data[slot_q*EntryBits+:EntryBits];
  assign list_beat_ready_o = walk_take &&
      (slot_q == slot_t'(EntriesPerBeat - 1) || walk_q + count_t'(1) == issued_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      walk_q <= '0;
      list_error_q <= 1'b0;
    end else if (state_q == SET_CHECK) begin
      slot_q <= op_q.list_addr[EntryShift+:SlotWidth];
      walk_q <= '0;
      list_error_q <= 1'b0;
    end else if (walk_take) begin
      slot_q <= slot_q + slot_t'(1);
      walk_q <= walk_q + count_t'(1);
      if (list_beat_i.resp != DMA_OK) begin
        list_error_q <= 1'b1;
      end
    end
  end

  // entry stage: checks 7, record compare and the table load
  logic entry_valid_q;
  logic [IndexWidth-1:0] entry_index_q;
  haddr_t entry_addr_q;
  logic [HMB_BSIZE_W-1:0] entry_size_q;
  logic [(1<<HMB_MPS_W)-1:0] granule_mask;
  logic entry_bad;
  logic entry_same;
  logic entry_error_q;
  logic match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= walk_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_take) begin
      entry_index_q <= IndexWidth'(walk_q);
      entry_addr_q  <= walk_entry[0+:HOST_ADDR_W];
      entry_size_q  <= walk_entry[HOST_ADDR_W+:HMB_BSIZE_W];
    end
  end

  assign granule_mask = (1 << HMB_MPS_W)'((hmb_sum_t'(1) << mps_q) - hmb_sum_t'(1));
  assign entry_bad = entry_size_q == '0 || entry_addr_q[MIN_PAGE_SHIFT-1:0] != '0 ||
      (entry_addr_q[MIN_PAGE_SHIFT+:(1<<HMB_MPS_W)] & granule_mask) != '0;
  assign entry_same = table_read_desc_i.page == entry_addr_q[HOST_ADDR_W-1:MIN_PAGE_SHIFT] &&
      table_read_desc_i.size == entry_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_error_q <= 1'b0;
      match_q <= 1'b0;
    end else if (state_q == SET_CHECK) begin
      entry_error_q <= 1'b0;
      match_q <= op_q.mr && record_q && record_hsize_q == op_q.hsize && record_mps_q == mps_q &&
          record_addr_q == {op_q.list_addr[HOST_ADDR_W-1:EntryShift], EntryShift'(0)} &&
          32'(record_count_q) == op_q.list_count;
    end else if (entry_valid_q) begin
      entry_error_q <= entry_error_q || entry_bad;
      match_q <= match_q && entry_same;
    end
  end

  assign table_start_o = state_q == SET_CHECK;
  assign table_load_valid_o = entry_valid_q;
  assign table_load_index_o = entry_index_q;
  assign table_load_page_o = entry_addr_q[HOST_ADDR_W-1:MIN_PAGE_SHIFT];
  assign table_load_size_o = entry_size_q;
  assign table_mps_o = mps_q;
  assign table_read_index_o = entry_index_q;

  // outcome of the list, once the last entry is in the sum
  hal_status_t list_status;
  logic list_ok;

  always_comb begin
    list_status = STATUS_SUCCESS;
    if (list_error_q) begin
      list_status = status_generic(SC_DATA_TRANSFER_ERROR);
    end else if (entry_error_q || table_sum_i != hmb_sum_t'(want_granules)) begin
      list_status = status_generic(SC_INVALID_FIELD);
    end
  end

  assign list_ok = list_status == STATUS_SUCCESS;

  // sequence
  hal_status_t result_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SET_IDLE: begin
        if (op_enable) begin
          state_d = SET_CHECK;
        end else if (op_disable) begin
          state_d = SET_DISABLE_EVENT;
        end
      end
      SET_CHECK: begin
        if (abort_q || !check_ok) begin
          state_d = SET_FINISH;
        end else if (reads_idle_i) begin
          state_d = SET_LIST_REQ;
        end
      end
      SET_LIST_REQ: begin
        if (list_fire && list_left_q == (ListLengthWidth + 1)'(list_chunk)) begin
          state_d = SET_LIST_WAIT;
        end
      end
      SET_LIST_WAIT: begin
        if (walk_done && !entry_valid_q) begin
          state_d = SET_DECIDE;
        end
      end
      SET_DECIDE: begin
        state_d = (abort_q || !list_ok) ? SET_FINISH : SET_ENABLE_EVENT;
      end
      SET_ENABLE_EVENT: begin
        if (evt_ready_i) begin
          state_d = SET_FINISH;
        end
      end
      SET_DISABLE_EVENT: begin
        if (evt_ready_i) begin
          state_d = abort_q ? SET_FINISH : SET_RELEASE_WAIT;
        end
      end
      SET_RELEASE_WAIT: begin
        if (abort_q || reset_i) begin
          state_d = SET_FINISH;
        end else if (release_i) begin
          state_d = SET_DRAIN;
        end
      end
      SET_DRAIN: begin
        if (abort_q || reset_i || host_idle_i) begin
          state_d = SET_FINISH;
        end
      end
      SET_FINISH: begin
        if (!done_valid_q) begin
          state_d = SET_IDLE;
        end
      end
      default: state_d = SET_IDLE;
    endcase
  end

  assign finish = state_q == SET_FINISH && !done_valid_q;
  assign finish_status = result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SET_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // a reset of function 0 drops the set in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else if (state_q == SET_IDLE) begin
      abort_q <= 1'b0;
    end else if (reset_i) begin
      abort_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= STATUS_SUCCESS;
    end else if (state_q == SET_CHECK) begin
      result_q <= check_ok ? STATUS_SUCCESS : status_generic(SC_INVALID_FIELD);
    end else if (state_q == SET_DECIDE) begin
      result_q <= list_status;
    end else if (op_disable) begin
      result_q <= STATUS_SUCCESS;
    end
  end

  // the buffer and its record
  logic commit;
  logic record_drop;

  assign commit = state_q == SET_DECIDE && !abort_q && list_ok;
  assign record_drop = state_q == SET_DECIDE && !abort_q && !list_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= 1'b0;
      record_hsize_q <= '0;
      record_mps_q <= '0;
      record_addr_q <= '0;
      record_count_q <= '0;
      mr_q <= 1'b0;
      hmnare_q <= 1'b0;
      returned_q <= 1'b0;
      hsize_q <= '0;
    end else if (commit) begin
      record_q <= 1'b1;
      record_hsize_q <= op_q.hsize;
      record_mps_q <= mps_q;
      record_addr_q <= {op_q.list_addr[HOST_ADDR_W-1:EntryShift], EntryShift'(0)};
      record_count_q <= count_t'(op_q.list_count);
      mr_q <= op_q.mr;
      hmnare_q <= op_q.hmnare && hmnar_i;
      returned_q <= match_q;
      hsize_q <= hmb_sum_t'(want_granules);
    end else if (record_drop) begin
      record_q <= 1'b0;
    end
  end

  logic disable_now;

  assign disable_now = reset_i || (state_q == SET_DRAIN && host_idle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      released_q <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      if (disable_now) begin
        enabled_q  <= 1'b0;
        released_q <= 1'b0;
      end else if (commit) begin
        enabled_q <= 1'b1;
        epoch_q   <= !epoch_q;
      end else if (state_q == SET_RELEASE_WAIT && release_i) begin
        released_q <= 1'b1;
      end
    end
  end

  // events
  logic [15:0] event_count;

  assign event_count = 16'(op_q.list_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else if (commit) begin
      evt_valid_q <= 1'b1;
      evt_q <= '{
          arg1: op_q.hsize,
          arg0: event_count,
          reserved: '0,
          fn: '0,
          reason: {7'b0, match_q},
          kind: EVT_HMB_ENABLED
      };
    end else if (op_disable) begin
      evt_valid_q <= 1'b1;
      evt_q <= '{
          arg1: '0,
          arg0: '0,
          reserved: '0,
          fn: '0,
          reason: '0,
          kind: EVT_HMB_DISABLE_REQUEST
      };
    end else if (evt_ready_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;
  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign table_commit_o = commit;
  assign list_busy_o = state_q == SET_LIST_REQ || state_q == SET_LIST_WAIT ||
      (state_q == SET_DECIDE && !walk_done);

  assign attr_o = enabled_q ? hal_hmb_attr_t
'{
          ehm: 1'b1,
          mr: mr_q,
          hmnare: hmnare_q,
          hsize: record_hsize_q,
          list_addr: record_addr_q,
          list_count: 32'(record_count_q)
      }
      : '0;

  assign enabled_o = enabled_q;
  assign released_o = released_q;
  assign epoch_o = epoch_q;
  assign hmnare_o = enabled_q && hmnare_q;
  assign hsize_o = hsize_q;
  assign count_o = record_count_q;

  always_comb begin
    state_o = '0;
    state_o[HMB_STATE_ENABLED] = enabled_q;
    state_o[HMB_STATE_LOADING] = state_q == SET_LIST_REQ || state_q == SET_LIST_WAIT;
    state_o[HMB_STATE_RELEASE_WAIT] = state_q == SET_DISABLE_EVENT || state_q == SET_RELEASE_WAIT;
    state_o[HMB_STATE_DRAINING] = state_q == SET_DRAIN;
    state_o[HMB_STATE_RECORD] = record_q;
    state_o[HMB_STATE_HMNARE] = enabled_q && hmnare_q;
    state_o[HMB_STATE_RETURNED] = returned_q;
  end

  `HAL_ASSERT_INIT(entry_fits_beat_a, BEAT_BYTES % HMB_DESC_BYTES == 0)
  `HAL_ASSERT(done_stable_a, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o))
  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(list_req_stable_a,
              list_req_valid_o && !list_req_ready_i |=> list_req_valid_o && $stable(list_req_o))
  `HAL_ASSERT(
      list_req_block_a,
      list_req_valid_o |-> list_chunk != '0 && 32'(list_req_o.addr[HMB_WINDOW_SHIFT-1:0]) + 32'(list_chunk) <= CHUNK_BYTES)
  `HAL_ASSERT(list_alone_a, list_req_valid_o |-> reads_idle_i)
  `HAL_ASSERT(
      list_last_beat_a,
      list_beat_ready_o && list_beat_valid_i && walk_q + count_t'(1) == issued_q && list_left_q == '0 |-> list_beat_i.last)
  `HAL_ASSERT(no_answer_collision_a, !(set_fire && finish))
  `HAL_ASSERT(enable_has_record_a, enabled_q |-> record_q)
  `HAL_ASSERT(release_only_enabled_a, released_q |-> enabled_q)
  `HAL_ASSERT(count_bounded_a, 32'(record_count_q) <= DESCS)
  `HAL_ASSERT_KNOWN(done_valid_known_a, done_valid_o)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(set_ready_known_a, set_ready_o)
  `HAL_COVER(returned_c, commit && match_q)
  `HAL_COVER(list_error_c, record_drop && list_error_q)
  `HAL_COVER(abort_list_c, state_q == SET_LIST_WAIT && abort_q)
  `HAL_COVER(busy_answer_c, set_fire && !idle)

endmodule
