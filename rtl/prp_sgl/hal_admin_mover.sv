module hal_admin_mover
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // move requests
    input  logic          move_req_valid_i,
    output logic          move_req_ready_o,
    input  hal_move_req_t move_req_i,
    output logic          move_done_valid_o,
    output logic          move_done_error_o,

    // context read, ahead of the walker
    output logic          ctx_rd_valid_o,
    output tag_t          ctx_rd_tag_o,
    input  hal_ctx_data_t ctx_i,

    // buffer rows
    output logic                   buf_rd_valid_o,
    output logic [            5:0] buf_rd_row_o,
    input  logic [HOST_DATA_W-1:0] buf_rd_data_i,
    output logic                   buf_wr_valid_o,
    output logic [            5:0] buf_wr_row_o,
    output logic [HOST_DATA_W-1:0] buf_wr_data_o,

    // host reads and writes
    output logic             rd_req_valid_o,
    input  logic             rd_req_ready_i,
    output hal_dma_rd_req_t  rd_req_o,
    input  logic             rd_beat_valid_i,
    output logic             rd_beat_ready_o,
    input  hal_dma_rd_beat_t rd_beat_i,
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // one move at a time, so the cookie carries nothing
    input  hal_dma_wr_rsp_t  wr_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "hal_assert.svh"

  typedef enum logic [3:0] {
    MoveIdle,
    MoveContext,
    MoveSetup,
    MovePlan,
    MoveListStep,
    MoveListAddress,
    MoveListRequest,
    MoveListBeat,
    MoveChunk,
    MoveStage,
    MoveWriteRequest,
    MoveWriteBeats,
    MoveReadRequest,
    MoveReadBeats,
    MoveFlush,
    MoveFinish
  } move_state_e;

  // a move of 4 KiB to an address off a 512-byte boundary takes nine chunks
  localparam int unsigned MoveChunks = MBX_BUFFER_ROWS * 64 / CHUNK_BYTES + 1;
  localparam int unsigned OutstandingW = 4;
  localparam int unsigned EntryShift = 3;
  localparam logic [12:0] EntryBytes = 13'd8;

  move_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the buffer select is routed by the admin unit, the context keeps fields for other readers
  hal_move_req_t req_q;
  hal_ctx_data_t ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic error_q;
  logic [12:0] moved_q;
  logic [12:0] fill_q;
  beat_data_t acc_q;
  logic [OutstandingW-1:0] outstanding_q;

  // The position of the next byte is kept relative to the end of the PRP1
  // part (negative inside it) and advances with moved_q. It starts from
  // position + offset - page, in which the offset and the negated page share
  // no bit, so one add sets it up and the plan needs no compare.
  logic [XFER_LEN_W:0] relative_q;
  logic [XFER_LEN_W:0] total_less_q;
  logic [XFER_LEN_W-1:0] list_entries_q;
  logic single_page_q;
  logic [PAGE_W-1:0] page;
  logic [PAGE_W-1:0] page_mask;
  logic [PAGE_W-1:0] first_offset;
  logic [XFER_LEN_W:0] list_span;
  logic past_first;
  logic [XFER_LEN_W-1:0] page_index;
  logic [XFER_LEN_W-1:0] in_page;

  assign page = page_bytes(ctx_q.mps);
  assign page_mask = ~(PAGE_W'('1) << (MIN_PAGE_SHIFT + 32'(ctx_q.mps)));
  assign first_offset = ctx_q.dptr1[PAGE_W-1:0] & page_mask;
  assign list_span = total_less_q + (XFER_LEN_W + 1)'(first_offset);
  assign past_first = !relative_q[XFER_LEN_W];
  assign page_index = XFER_LEN_W'(relative_q >> (MIN_PAGE_SHIFT + 32'(ctx_q.mps)));
  assign in_page = XFER_LEN_W'(relative_q) & XFER_LEN_W'(page_mask);

  // list entry cache and walk
  logic cache_valid_q;
  logic [XFER_LEN_W-1:0] cache_index_q;
  haddr_t cache_entry_q;
  haddr_t list_addr_q;
  logic [XFER_LEN_W-1:0] list_index_q;
  logic [XFER_LEN_W-1:0] list_left_q;
  logic [PAGE_W-1:0] page_left_q;
  logic chain_q;
  logic [XFER_LEN_W-1:0] entry_index_q;
  haddr_t entry_addr_q;
  logic [63:0] entry;
  logic entry_misaligned;

  // a chain pointer, like a data entry, must have page offset 0
  assign entry = rd_beat_i.data[32'(entry_addr_q[LANE_W-1:3])*64+:64];
  assign entry_misaligned = (entry[PAGE_W-1:0] & page_mask) != '0;

  // chunk
  haddr_t chunk_addr_q;
  logic [CHUNK_LEN_W-1:0] chunk_length_q;
  haddr_t plan_addr;
  logic [XFER_LEN_W-1:0] plan_length;
  haddr_t plan_addr_q;
  logic [XFER_LEN_W-1:0] plan_length_q;

  logic [ROW_W:0] beat_q;
  logic [ROW_W:0] last_beat_q;
  logic [LANE_W:0] beat_last_lane_q;
  logic host_last;
  logic [6:0] row_q;
  logic rows_fresh_q;
  logic [5:0] last_row_q;
  logic last_chunk_q;
  logic [LANE_W:0] last_lane_q;

  assign host_last = beat_q == last_beat_q;

  // staging toward the host
  // The row, lane and shift of each staged row are registered with its read
  // request, and the last row of the chunk is registered a cycle after the
  // chunk is cut, because the sums from moved_q in front of the stage rotation
  // were too slow for the clock. The first row is always requested, so the
  // first stage cycle needs no last row.
  logic stage_write_q;
  logic [5:0] stage_row_q;
  logic [8:0] stage_lane0_q;
  logic [LANE_W:0] stage_first_q;
  lane_mask_t stage_mask;
  beat_data_t stage_data;
  logic [LANE_W:0] stage_last;
  logic [LANE_W:0] beat_first;
  logic [LANE_W:0] beat_final;
  lane_mask_t beat_mask;

  assign stage_last = (stage_row_q == last_row_q) ? last_lane_q : (LANE_W + 1)'(HOST_STRB_W - 1);
  assign stage_mask = rotate_lanes(lane_range(stage_first_q, stage_last),
                                   stage_lane0_q[LANE_W-1:0]);
  assign stage_data = rotate_bytes(buf_rd_data_i, stage_lane0_q[LANE_W-1:0]);

  assign beat_first = (beat_q == '0) ? (LANE_W + 1)'(chunk_addr_q[LANE_W-1:0]) : '0;
  assign beat_final = host_last ? beat_last_lane_q : (LANE_W + 1)'(HOST_STRB_W - 1);
  assign beat_mask = lane_range(beat_first, beat_final);

  beat_data_t staged_row;

  hal_chunk_buffer u_stage (
      .clk_i      (clk_i),
      .write_i    (stage_write_q),
      .row_i      (stage_lane0_q[8:6]),
      .split_i    (stage_lane0_q[LANE_W-1:0]),
      .data_i     (stage_data),
      .mask_i     (stage_mask),
      .read_row_i (chunk_addr_q[8:6] + ROW_W'(beat_q)),
      .read_data_o(staged_row)
  );

  // rows from the host
  logic [LANE_W-1:0] to_buffer_q;
  beat_data_t arriving;
  lane_mask_t arriving_mask;
  logic [6:0] piece;
  logic row_complete;
  lane_mask_t upper;
  beat_data_t merged;
  beat_data_t carried;

  assign arriving = rotate_bytes(rd_beat_i.data, to_buffer_q);
  assign arriving_mask = rotate_lanes(beat_mask, to_buffer_q);
  assign piece = 7'(beat_final) - 7'(beat_first) + 7'd1;
  assign row_complete = 7'(fill_q[5:0]) + piece >= 7'(HOST_STRB_W);
  assign upper = lane_range((LANE_W + 1)'(fill_q[5:0]), (LANE_W + 1)'(HOST_STRB_W - 1));

  always_comb begin
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      merged[l*8+:8]  = (arriving_mask[l] && upper[l]) ? arriving[l*8+:8] : acc_q[l*8+:8];
      carried[l*8+:8] = (arriving_mask[l] && !upper[l]) ? arriving[l*8+:8] : 8'h00;
    end
  end

  // outputs
  logic list_beat;
  logic data_beat;
  logic request_rows;

  assign move_req_ready_o = state_q == MoveIdle;
  assign ctx_rd_valid_o = move_req_valid_i && move_req_ready_o;
  assign ctx_rd_tag_o = move_req_i.tag;

  assign rd_req_valid_o = state_q == MoveListRequest || state_q == MoveReadRequest;
  assign rd_req_o = '{
          addr: (state_q == MoveListRequest) ? entry_addr_q : chunk_addr_q,
          length: (state_q == MoveListRequest) ? CHUNK_LEN_W'(EntryBytes) : chunk_length_q,
          fn: ctx_q.fn
      };
  assign list_beat = state_q == MoveListBeat && rd_beat_valid_i;
  assign data_beat = state_q == MoveReadBeats && rd_beat_valid_i;
  assign rd_beat_ready_o = list_beat || data_beat;

  assign wr_req_valid_o = state_q == MoveWriteRequest;
  assign wr_req_o = '{addr: chunk_addr_q, length: chunk_length_q, fn: ctx_q.fn, cookie: '0};
  assign wr_beat_valid_o = state_q == MoveWriteBeats;

  always_comb begin
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      wr_beat_o.data[l*8+:8] = beat_mask[l] ? staged_row[l*8+:8] : 8'h00;
    end
    wr_beat_o.last = host_last;
  end

  assign request_rows = state_q == MoveStage && (rows_fresh_q || row_q <= {1'b0, last_row_q});
  assign buf_rd_valid_o = request_rows;
  assign buf_rd_row_o = req_q.buf_row + row_q[5:0];

  assign buf_wr_valid_o = (data_beat && (row_complete || (host_last && last_chunk_q))) ||
      state_q == MoveFlush;
  assign buf_wr_row_o = req_q.buf_row + fill_q[11:6];
  assign buf_wr_data_o = (state_q == MoveFlush) ? acc_q : merged;

  // plan the next chunk
  // Inside PRP1 the relative position is the offset in the page less one
  // page, so the same length and lane sum serve both cases. A list entry or
  // PRP2 page in use has a zero page offset, and PRP1 is never read past its
  // page, so no add carries out of the page.
  assign plan_length = XFER_LEN_W'(page) - in_page;

  always_comb begin
    plan_addr = (ctx_q.dptr1 & ~haddr_t'(page_mask)) | haddr_t'(in_page);
    if (past_first) begin
      plan_addr = (single_page_q ? ctx_q.dptr2 : cache_entry_q) | haddr_t'(in_page);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MoveIdle;
      req_q <= '0;
      ctx_q <= '0;
      error_q <= 1'b0;
      moved_q <= '0;
      relative_q <= '0;
      total_less_q <= '0;
      list_entries_q <= '0;
      single_page_q <= 1'b0;
      fill_q <= '0;
      acc_q <= '0;
      cache_valid_q <= 1'b0;
      cache_index_q <= '0;
      cache_entry_q <= '0;
      list_addr_q <= '0;
      list_index_q <= '0;
      list_left_q <= '0;
      page_left_q <= '0;
      chain_q <= 1'b0;
      entry_index_q <= '0;
      entry_addr_q <= '0;
      chunk_addr_q <= '0;
      chunk_length_q <= '0;
      plan_addr_q <= '0;
      plan_length_q <= '0;
      beat_q <= '0;
      row_q <= '0;
      last_beat_q <= '0;
      beat_last_lane_q <= '0;
      rows_fresh_q <= 1'b0;
      last_row_q <= '0;
      last_chunk_q <= 1'b0;
      last_lane_q <= '0;
      to_buffer_q <= '0;
      stage_write_q <= 1'b0;
      stage_row_q <= '0;
      stage_lane0_q <= '0;
      stage_first_q <= '0;
    end else begin
      // moved_q, chunk_addr_q and chunk_length_q hold from the cycle after
      // MoveChunk until the chunk's last host beat, and no beat moves in that
      // first cycle
      last_beat_q <= beat_count(chunk_addr_q[LANE_W-1:0], chunk_length_q) - (ROW_W + 1)'(1);
      beat_last_lane_q <= final_lane(chunk_addr_q[LANE_W-1:0], chunk_length_q[LANE_W-1:0]);
      rows_fresh_q <= state_q == MoveChunk;
      last_row_q <= 6'((moved_q + 13'(chunk_length_q) - 13'd1) >> 6);
      last_chunk_q <= moved_q + 13'(chunk_length_q) == req_q.length;
      last_lane_q <= final_lane(moved_q[5:0], chunk_length_q[LANE_W-1:0]);
      to_buffer_q <= LANE_W'(moved_q) - chunk_addr_q[LANE_W-1:0];
      stage_write_q <= request_rows;
      stage_row_q <= row_q[5:0];
      stage_lane0_q <= chunk_addr_q[8:0] - moved_q[8:0] + {row_q[2:0], 6'd0};
      stage_first_q <= (row_q[5:0] == moved_q[11:6]) ? (LANE_W + 1)'(moved_q[5:0]) : '0;
      case (state_q)
        MoveIdle: begin
          if (move_req_valid_i) begin
            req_q   <= move_req_i;
            state_q <= MoveContext;
          end
        end
        MoveContext: begin
          ctx_q <= ctx_i;
          error_q <= 1'b0;
          moved_q <= '0;
          total_less_q <= (XFER_LEN_W + 1)'(req_q.total) - (XFER_LEN_W + 1)'(1);
          fill_q <= '0;
          acc_q <= '0;
          cache_valid_q <= 1'b0;
          state_q <= (req_q.length == '0) ? MoveFinish : MoveSetup;
        end
        // The set-up add does not take relative_q, so that it is not merged
        // with the per-chunk add behind a select that waits for the beat
        // valid input. total_less_q has its top bit set only for an empty
        // command.
        MoveSetup: begin
          relative_q <= (XFER_LEN_W + 1)'(req_q.cmd_offset) +
              ((XFER_LEN_W + 1)'(first_offset) | ~(XFER_LEN_W + 1)'(page_mask));
          list_entries_q <= XFER_LEN_W'(list_span >> (MIN_PAGE_SHIFT + 32'(ctx_q.mps)));
          single_page_q <= total_less_q[XFER_LEN_W] ||
              (list_span >> (MIN_PAGE_SHIFT + 1 + 32'(ctx_q.mps))) == '0;
          state_q <= MovePlan;
        end
        // the plan is registered here and cut to the chunk rules in MoveChunk
        MovePlan: begin
          plan_addr_q   <= plan_addr;
          plan_length_q <= plan_length;
          if (!past_first || single_page_q || (cache_valid_q && cache_index_q == page_index)) begin
            state_q <= MoveChunk;
            if (past_first && single_page_q && (ctx_q.dptr2[PAGE_W-1:0] & page_mask) != '0) begin
              error_q <= 1'b1;
              state_q <= MoveFinish;
            end
          end else begin
            list_addr_q <= ctx_q.dptr2;
            list_index_q <= page_index;
            list_left_q <= list_entries_q;
            page_left_q <= (page - (ctx_q.dptr2[PAGE_W-1:0] & page_mask)) >> 3;
            state_q <= MoveListStep;
            if (ctx_q.dptr2[2:0] != '0) begin
              error_q <= 1'b1;
              state_q <= MoveFinish;
            end
          end
        end
        // the entry is picked, then its address is added in a cycle of its own
        MoveListStep: begin
          if (list_index_q < XFER_LEN_W'(page_left_q) - XFER_LEN_W'(1) ||
              list_left_q <= XFER_LEN_W'(page_left_q)) begin
            chain_q <= 1'b0;
            entry_index_q <= list_index_q;
          end else begin
            chain_q <= 1'b1;
            entry_index_q <= XFER_LEN_W'(page_left_q) - XFER_LEN_W'(1);
          end
          state_q <= MoveListAddress;
        end
        // an entry lies in the list page of list_addr_q, so the add stays in the page
        MoveListAddress: begin
          entry_addr_q <= {
            list_addr_q[HOST_ADDR_W-1:PAGE_W],
            list_addr_q[PAGE_W-1:0] + (PAGE_W'(entry_index_q) << EntryShift)
          };
          state_q <= MoveListRequest;
        end
        MoveListRequest: begin
          if (rd_req_ready_i) begin
            state_q <= MoveListBeat;
          end
        end
        MoveListBeat: begin
          if (rd_beat_valid_i) begin
            if (rd_beat_i.resp != DMA_OK) begin
              error_q <= 1'b1;
              state_q <= MoveFinish;
            end else if (chain_q) begin
              list_addr_q <= entry;
              list_index_q <= list_index_q - XFER_LEN_W'(page_left_q - PAGE_W'(1));
              list_left_q <= list_left_q - XFER_LEN_W'(page_left_q - PAGE_W'(1));
              page_left_q <= page >> EntryShift;
              state_q <= MoveListStep;
              if (entry_misaligned) begin
                error_q <= 1'b1;
                state_q <= MoveFinish;
              end
            end else begin
              cache_valid_q <= 1'b1;
              cache_index_q <= page_index;
              cache_entry_q <= entry;
              state_q <= MovePlan;
              if (entry_misaligned) begin
                error_q <= 1'b1;
                state_q <= MoveFinish;
              end
            end
          end
        end
        MoveChunk: begin
          logic [XFER_LEN_W-1:0] length;
          length = plan_length_q;
          if (length > XFER_LEN_W'(req_q.length - moved_q)) begin
            length = XFER_LEN_W'(req_q.length - moved_q);
          end
          if (length > XFER_LEN_W'(CHUNK_BYTES) - XFER_LEN_W'(plan_addr_q[8:0])) begin
            length = XFER_LEN_W'(CHUNK_BYTES) - XFER_LEN_W'(plan_addr_q[8:0]);
          end
          chunk_addr_q <= plan_addr_q;
          chunk_length_q <= CHUNK_LEN_W'(length);
          beat_q <= '0;
          row_q <= {1'b0, moved_q[11:6]};
          state_q <= (req_q.dir == MOVE_TO_HOST) ? MoveStage : MoveReadRequest;
        end
        MoveStage: begin
          if (request_rows) begin
            row_q <= row_q + 7'd1;
          end else if (!stage_write_q) begin
            state_q <= MoveWriteRequest;
          end
        end
        MoveWriteRequest: begin
          if (wr_req_ready_i) begin
            state_q <= MoveWriteBeats;
          end
        end
        MoveWriteBeats: begin
          if (wr_beat_ready_i) begin
            beat_q <= beat_q + (ROW_W + 1)'(1);
            if (host_last) begin
              moved_q <= moved_q + 13'(chunk_length_q);
              relative_q <= relative_q + (XFER_LEN_W + 1)'(chunk_length_q);
              state_q <= last_chunk_q ? MoveFinish : MovePlan;
            end
          end
        end
        MoveReadRequest: begin
          if (rd_req_ready_i) begin
            state_q <= MoveReadBeats;
          end
        end
        MoveReadBeats: begin
          if (rd_beat_valid_i) begin
            beat_q <= beat_q + (ROW_W + 1)'(1);
            fill_q <= fill_q + 13'(piece);
            acc_q  <= row_complete ? carried : merged;
            if (rd_beat_i.resp != DMA_OK) begin
              error_q <= 1'b1;
            end
            if (host_last) begin
              moved_q <= moved_q + 13'(chunk_length_q);
              relative_q <= relative_q + (XFER_LEN_W + 1)'(chunk_length_q);
              if (rd_beat_i.resp != DMA_OK || error_q) begin
                state_q <= MoveFinish;
              end else if (last_chunk_q) begin
                state_q <= (row_complete && (fill_q + 13'(piece)) % 13'd64 != '0) ?
                    MoveFlush : MoveFinish;
              end else begin
                state_q <= MovePlan;
              end
            end
          end
        end
        MoveFlush: begin
          state_q <= MoveFinish;
        end
        default: begin
          if (outstanding_q == '0) begin
            state_q <= MoveIdle;
          end
        end
      endcase
    end
  end

  // write responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(wr_req_valid_o && wr_req_ready_i) -
          OutstandingW'(wr_rsp_valid_i);
    end
  end

  logic rsp_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_error_q <= 1'b0;
    end else if (state_q == MoveContext) begin
      rsp_error_q <= 1'b0;
    end else if (wr_rsp_valid_i && wr_rsp_i.resp != DMA_OK) begin
      rsp_error_q <= 1'b1;
    end
  end

  assign move_done_valid_o = state_q == MoveFinish && outstanding_q == '0;
  assign move_done_error_o = error_q || rsp_error_q;

  // checks
  `HAL_ASSERT(rd_req_hold_a, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                             (rd_req_o))
  `HAL_ASSERT(wr_req_hold_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable
                             (wr_req_o))
  `HAL_ASSERT(wr_beat_hold_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                              (wr_beat_o))
  `HAL_ASSERT_KNOWN(rd_req_known_a, rd_req_valid_o)
  `HAL_ASSERT_KNOWN(wr_req_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(done_known_a, move_done_valid_o)
  `HAL_ASSERT(
      rd_boundary_a,
      rd_req_valid_o |-> 32'(rd_req_o.addr[8:0]) + 32'(rd_req_o.length) <= CHUNK_BYTES && rd_req_o.length != '0)
  `HAL_ASSERT(
      wr_boundary_a,
      wr_req_valid_o |-> 32'(wr_req_o.addr[8:0]) + 32'(wr_req_o.length) <= CHUNK_BYTES && wr_req_o.length != '0)
`ifndef SYNTHESIS
  // the chunk plan by whole adds and compares, for the checks only
  logic [XFER_LEN_W-1:0] position;
  logic [XFER_LEN_W-1:0] first_length;
  logic [XFER_LEN_W-1:0] added_relative;
  logic added_single;
  haddr_t added_addr;
  logic [XFER_LEN_W-1:0] added_end;
  logic [XFER_LEN_W-1:0] added_entries;

  assign position = XFER_LEN_W'(req_q.cmd_offset) + XFER_LEN_W'(moved_q);
  assign first_length = XFER_LEN_W'(page - page_offset(ctx_q.dptr1[PAGE_W-1:0], ctx_q.mps));
  assign added_relative = position - first_length;
  assign added_single = req_q.total <= first_length + XFER_LEN_W'(page);
  assign added_entries = (req_q.total - first_length + XFER_LEN_W'(page) - XFER_LEN_W'(1)) >>
      (MIN_PAGE_SHIFT + 32'(ctx_q.mps));

  always_comb begin
    added_addr = ctx_q.dptr1 + haddr_t'(position);
    added_end  = first_length;
    if (position >= first_length) begin
      added_addr = (added_single ? ctx_q.dptr2 : cache_entry_q) +
          haddr_t'(XFER_LEN_W'(added_relative & XFER_LEN_W'(page - PAGE_W'(1))));
      added_end = first_length + (((added_relative >> (MIN_PAGE_SHIFT + 32'(ctx_q.mps))) +
          XFER_LEN_W'(1)) << (MIN_PAGE_SHIFT + 32'(ctx_q.mps)));
    end
  end
`endif
  `HAL_ASSERT(
      relative_a,
      state_q == MovePlan |-> relative_q == (XFER_LEN_W + 1)'(position) - (XFER_LEN_W + 1)'(first_length))
  `HAL_ASSERT(single_page_a, state_q == MovePlan |-> single_page_q == added_single)
  `HAL_ASSERT(list_entries_a,
              state_q == MovePlan && !single_page_q |-> list_entries_q == added_entries)
  `HAL_ASSERT(
      entry_page_a,
      state_q == MoveListAddress |=> entry_addr_q == list_addr_q + (haddr_t'(entry_index_q) << EntryShift))
  `HAL_ASSERT(plan_addr_a, state_q == MoveChunk |-> plan_addr_q == added_addr)
  `HAL_ASSERT(plan_length_a, state_q == MoveChunk |-> plan_length_q == added_end - position)
  `HAL_ASSERT(
      last_chunk_a,
      data_beat || wr_beat_valid_o |-> last_chunk_q == (moved_q + 13'(chunk_length_q) == req_q.length))
  `HAL_ASSERT(move_end_a,
              data_beat |-> (13'(piece) + fill_q == req_q.length) == (host_last && last_chunk_q))
  `HAL_ASSERT(
      last_row_a,
      state_q == MoveStage && !rows_fresh_q |-> last_row_q == 6'((moved_q + 13'(chunk_length_q) - 13'd1) >> 6))
  `HAL_ASSERT(first_row_a, state_q == MoveStage && rows_fresh_q |-> row_q == {1'b0, moved_q[11:6]} &&
                          chunk_length_q != '0)
  `HAL_ASSERT(stage_lane_a, stage_write_q |-> stage_lane0_q == chunk_addr_q[8:0] - moved_q[8:0] +
                            {stage_row_q[2:0], 6'd0})
  `HAL_ASSERT(to_buffer_a, data_beat |-> to_buffer_q == LANE_W'(moved_q) - chunk_addr_q[LANE_W-1:0])
  `HAL_ASSERT(last_beat_a, data_beat || wr_beat_valid_o |-> last_beat_q == beat_count(
              chunk_addr_q[LANE_W-1:0], chunk_length_q) - (ROW_W + 1)'(1) &&
              beat_last_lane_q == final_lane(
              chunk_addr_q[LANE_W-1:0], chunk_length_q[LANE_W-1:0]))
  `HAL_ASSERT(outstanding_range_a, outstanding_q <= OutstandingW'(MoveChunks))
  `HAL_ASSERT(rsp_expected_a, wr_rsp_valid_i |-> outstanding_q != '0)
  `HAL_ASSERT(beat_expected_a,
              rd_beat_valid_i |-> state_q == MoveListBeat || state_q == MoveReadBeats)
  `HAL_ASSERT(beat_last_a, data_beat |-> rd_beat_i.last == host_last)
  `HAL_ASSERT(length_range_a, move_req_valid_i |-> move_req_i.length <= 13'd4096)

endmodule
