module hal_sq_fetch
  import hal_pkg::*;
#(
    parameter int unsigned BLOCKS = PF_BLOCKS
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              pick_valid_i,
    output logic                              pick_ready_o,
    input  hal_pick_t                         pick_i,
    output logic                              rd_req_valid_o,
    input  logic                              rd_req_ready_i,
    output hal_dma_rd_req_t                   rd_req_o,
    input  logic                              rd_beat_valid_i,
    output logic                              rd_beat_ready_o,
    input  hal_dma_rd_beat_t                  rd_beat_i,
    output logic                              land_valid_o,
    output qidx_t                             land_sq_o,
    output logic             [PICK_CNT_W-1:0] land_count_o,
    output logic                              sqe_valid_o,
    input  logic                              sqe_ready_i,
    output hal_sqe_msg_t                      sqe_o,
    output logic                              unreserve_valid_o,
    output hal_reserve_t                      unreserve_o,
    input  logic             [NUM_QUEUES-1:0] sq_stopped_i,
    input  logic             [    NUM_FN-1:0] fn_quiesce_i,
    input  logic             [    NUM_FN-1:0] pcie_bme_i,
    output logic                              fatal_valid_o,
    output fn_t                               fatal_fn_o,
    output logic             [    NUM_FN-1:0] fn_fetch_busy_o,
    output logic             [    NUM_FN-1:0] fn_prefetch_full_o
);

  `include "hal_assert.svh"

  localparam int unsigned Blocks = BLOCKS;
  localparam int unsigned BlockW = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int unsigned SlotW = $clog2(PF_BLOCK_ENTRIES);
  localparam int unsigned TrackDepth = 64;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned ShareBlocks = (BLOCKS > 1) ? BLOCKS / 2 : 1;
  localparam int unsigned HeldW = $clog2(BLOCKS + 1);

  typedef logic [BlockW-1:0] block_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [PICK_CNT_W-1:0] count_t;
  typedef logic [Blocks-1:0] block_vector_t;

  typedef enum logic [2:0] {
    BlockFree,
    BlockFetch,
    BlockRetry,
    BlockLand,
    BlockReady,
    BlockSend,
    BlockDrop
  } block_state_e;

  typedef struct packed {
    qidx_t sq;
    fn_t fn;
    logic [HOST_QID_W-1:0] host_qid;
    qidx_t cqidx;
  } route_t;

  typedef struct packed {
    route_t route;
    qptr_t  size;
    qptr_t  start;
    count_t count;
  } deliver_t;

  typedef struct packed {
    block_t block;
    slot_t  slot;
    count_t entries;
  } track_t;

  // block table
  block_state_e [Blocks-1:0] state_q;
  hal_pick_t [Blocks-1:0] info_q;
  block_vector_t [Blocks-1:0] older_q;
  block_vector_t [Blocks-1:0] fn_older_q;
  logic [Blocks-1:0] issued_all_q;
  logic [Blocks-1:0][1:0] outstanding_q;
  logic [Blocks-1:0] error_q;
  logic [Blocks-1:0] retired_q;
  count_t [Blocks-1:0] landed_q;
  count_t [Blocks-1:0] delivered_q;
  logic [NUM_FN-1:0] fatal_hold_q;

  block_vector_t free;
  block_vector_t live;
  block_vector_t unlanded;
  block_vector_t same_sq;
  block_vector_t same_fn;
  block_vector_t waiting;
  block_vector_t land_ready;
  block_vector_t deliverable;
  block_vector_t fn_head;
  block_vector_t fn_head_q;
  block_vector_t retry_ready;
  block_vector_t retry_drop;
  block_vector_t dropping;

  // Retries follow bus master enable one cycle late, because the port was too
  // slow in front of the retry select. The DMA retires a read of a function
  // whose enable is clear, so a retry that starts in that cycle is dropped there.
  logic [NUM_FN-1:0] bme_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bme_q <= '0;
    end else begin
      bme_q <= pcie_bme_i;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      free[b] = state_q[b] == BlockFree;
      live[b] = state_q[b] != BlockFree;
      unlanded[b] = state_q[b] inside {BlockFetch, BlockRetry, BlockLand};
      waiting[b] = live[b] && state_q[b] != BlockSend;
      same_sq[b] = live[b] && info_q[b].sq == pick_i.sq;
      same_fn[b] = live[b] && info_q[b].fn == pick_i.fn;
      retry_ready[b] = state_q[b] == BlockRetry && bme_q[info_q[b].fn] &&
                       !fn_quiesce_i[info_q[b].fn];
      retry_drop[b] = state_q[b] == BlockRetry && fn_quiesce_i[info_q[b].fn];
      dropping[b] = state_q[b] == BlockDrop;
    end
  end

  // Lands and deliveries of one SQ follow pick order. A block that is being
  // sent no longer holds back the younger blocks of its SQ, because the next
  // block can only be taken once the send register is free.
  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      land_ready[b]  = state_q[b] == BlockLand && (older_q[b] & unlanded) == '0;
      deliverable[b] = state_q[b] == BlockReady && (older_q[b] & waiting) == '0;
    end
  end

  // oldest deliverable block of every function
  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      fn_head[b] = deliverable[b] && (fn_older_q[b] & deliverable) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_head_q <= '0;
    end else begin
      fn_head_q <= fn_head;
    end
  end

  block_vector_t unused_alloc_grant;
  block_vector_t unused_retry_grant;
  block_vector_t unused_land_grant;
  block_vector_t unused_drop_grant;
  logic [$clog2(Blocks+1)-1:0] unused_issue_count;
  logic [$clog2(TrackDepth+1)-1:0] unused_track_count;
  logic unused_out_ready;

  // allocation
  logic allocate;
  block_t alloc_block;
  logic free_any;
  logic issue_fifo_ready;

  hal_arb_rotate #(
      .N(Blocks)
  ) u_alloc_select (
      .request_i    (free),
      .start_i      ('0),
      .grant_o      (unused_alloc_grant),
      .grant_index_o(alloc_block),
      .grant_valid_o(free_any)
  );

  // The ready is registered because a commit fans out to the quota sums. It
  // is set when a block other than the one allocated in this cycle is free, so
  // a block freed in this cycle is offered one cycle later. The issue FIFO
  // holds only allocated blocks and has a place for every block, so it has
  // room whenever a block is free.
  logic pick_ready_q;
  block_vector_t free_after;

  always_comb begin
    free_after = free;
    if (allocate) begin
      free_after[alloc_block] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_ready_q <= 1'b0;
    end else begin
      pick_ready_q <= free_after != '0;
    end
  end

  assign pick_ready_o = pick_ready_q;
  assign allocate = pick_valid_i && pick_ready_o;

  // issue
  logic   queued_valid;
  logic   queued_pop;
  block_t queued_block;
  logic   load_valid;
  logic   load_ready;
  logic   load_retry;
  logic   load_drop;
  block_t load_block;
  block_t retry_block;
  logic   retry_any;
  logic   issue_valid;
  block_t issue_block;
  slot_t  issue_slot;
  count_t issue_entries;
  logic   issue_last;
  logic   track_push_ready;

  hal_fifo #(
      .data_t(block_t),
      .DEPTH (Blocks)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (allocate),
      .in_ready_o (issue_fifo_ready),
      .in_data_i  (alloc_block),
      .out_valid_o(queued_valid),
      .out_ready_i(queued_pop),
      .out_data_o (queued_block),
      .count_o    (unused_issue_count)
  );

  hal_arb_rotate #(
      .N(Blocks)
  ) u_retry_select (
      .request_i    (retry_ready),
      .start_i      ('0),
      .grant_o      (unused_retry_grant),
      .grant_index_o(retry_block),
      .grant_valid_o(retry_any)
  );

  // a retried block goes ahead of new picks, a quiesced pick is never read
  assign load_retry = retry_any;
  assign load_block = load_retry ? retry_block : queued_block;
  assign load_drop  = !load_retry && queued_valid && fn_quiesce_i[info_q[queued_block].fn];
  assign load_valid = (load_retry || queued_valid) && !load_drop;
  assign queued_pop = !load_retry && queued_valid && (load_ready || load_drop);

  hal_sq_fetch_issue #(
      .BLOCK_W(BlockW)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_valid_i   (load_valid),
      .load_ready_o   (load_ready),
      .load_block_i   (load_block),
      .load_base_i    (info_q[load_block].base),
      .load_size_i    (info_q[load_block].size),
      .load_start_i   (info_q[load_block].start),
      .load_count_i   (info_q[load_block].count),
      .load_fn_i      (info_q[load_block].fn),
      .track_ready_i  (track_push_ready),
      .issue_valid_o  (issue_valid),
      .issue_block_o  (issue_block),
      .issue_slot_o   (issue_slot),
      .issue_entries_o(issue_entries),
      .issue_last_o   (issue_last),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o)
  );

  // landing
  logic   track_valid;
  track_t track_head;
  logic   beat;
  logic   beat_ok;
  logic   beat_end;
  slot_t  beat_slot_q;
  count_t beat_count_q;
  logic   resolve;
  logic   resolve_valid_q;
  block_t resolve_block_q;
  logic   resolve_error_q;
  logic   resolve_retired_q;

  hal_fifo #(
      .data_t(track_t),
      .DEPTH (TrackDepth)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_valid),
      .in_ready_o (track_push_ready),
      .in_data_i  ('{block: issue_block, slot: issue_slot, entries: issue_entries}),
      .out_valid_o(track_valid),
      .out_ready_i(beat_end),
      .out_data_o (track_head),
      .count_o    (unused_track_count)
  );

  assign rd_beat_ready_o = 1'b1;
  assign beat = rd_beat_valid_i && track_valid;
  assign beat_ok = beat && rd_beat_i.resp == DMA_OK;
  assign beat_end = beat && rd_beat_i.last;
  assign resolve = beat_end && issued_all_q[track_head.block] &&
                   outstanding_q[track_head.block] == 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_slot_q  <= '0;
      beat_count_q <= '0;
    end else if (beat_end) begin
      beat_slot_q  <= '0;
      beat_count_q <= '0;
    end else if (beat) begin
      beat_slot_q  <= beat_slot_q + 1'b1;
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid_q <= 1'b0;
    end else begin
      resolve_valid_q <= resolve;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve) begin
      resolve_block_q   <= track_head.block;
      resolve_error_q   <= error_q[track_head.block] || rd_beat_i.resp == DMA_ERROR;
      resolve_retired_q <= retired_q[track_head.block] || rd_beat_i.resp == DMA_RETIRED;
    end
  end

  // padded to the index range so that no read falls outside the vector
  logic [2**QIDX_W-1:0] stopped;
  assign stopped = (2 ** QIDX_W)'(sq_stopped_i);

  // outcome of a pick whose reads have all returned
  qidx_t resolve_sq;
  fn_t   resolve_fn;
  logic  resolve_fatal;
  logic  resolve_drop;
  logic  resolve_retry;

  assign resolve_sq = info_q[resolve_block_q].sq;
  assign resolve_fn = info_q[resolve_block_q].fn;
  assign resolve_fatal = resolve_valid_q && resolve_error_q;
  assign resolve_drop = resolve_valid_q && !resolve_error_q &&
      (fn_quiesce_i[resolve_fn] || stopped[resolve_sq] ||
       fatal_hold_q[resolve_fn]);
  assign resolve_retry = resolve_valid_q && !resolve_error_q && !resolve_drop && resolve_retired_q;

  // delivery
  logic deliver_valid_q;
  block_t deliver_block_q;
  deliver_t deliver_info_q;
  count_t deliver_done_q;
  logic deliver_any;
  block_t deliver_select;
  logic deliver_load;
  logic deliver_stop;
  logic deliver_read;
  logic deliver_last;
  logic read_pending_q;
  route_t read_meta_q;
  logic [HOST_DATA_W-1:0] ram_read_data;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_space;
  logic [NUM_FN-1:0] deliver_fn_head;
  logic [NUM_FN-1:0] deliver_fn_request_q;
  logic [NUM_FN-1:0] deliver_fn_grant;
  fn_t unused_deliver_fn;
  block_vector_t deliver_grant;

  // One block per turn, round robin over the functions. The heads are one
  // cycle old, which is safe because a load is never followed by another
  // load in the next cycle. The requests are registered with the heads, so
  // that the block table is not in front of the arbiter. A block written in
  // that cycle was free and so no head.
  always_comb begin
    deliver_fn_head = '0;
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (fn_head[b]) begin
        deliver_fn_head[info_q[b].fn] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_fn_request_q <= '0;
    end else begin
      deliver_fn_request_q <= deliver_fn_head;
    end
  end

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_deliver_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (deliver_fn_request_q),
      .advance_i    (deliver_load),
      .grant_o      (deliver_fn_grant),
      .grant_index_o(unused_deliver_fn),
      .grant_valid_o(deliver_any)
  );

  // the grant is one-hot, so the block's fields are taken by an and-or tree
  // straight from it rather than through an encoded index
  deliver_t deliver_info;
  deliver_t candidate;

  always_comb begin
    deliver_select = '0;
    deliver_info = '0;
    candidate = '0;
    for (int unsigned b = 0; b < Blocks; b++) begin
      deliver_grant[b] = fn_head_q[b] && deliver_fn_grant[info_q[b].fn];
      deliver_select |= deliver_grant[b] ? block_t'(b) : '0;
      candidate.route.sq = info_q[b].sq;
      candidate.route.fn = info_q[b].fn;
      candidate.route.host_qid = info_q[b].host_qid;
      candidate.route.cqidx = info_q[b].cqidx;
      candidate.size = info_q[b].size;
      candidate.start = info_q[b].start;
      candidate.count = info_q[b].count;
      deliver_info |= deliver_grant[b] ? candidate : '0;
    end
  end

  // A stopped block turns back into a waiting one, so the heads are given a
  // cycle to see it before the next load.
  logic deliver_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_hold_q <= 1'b0;
    end else begin
      deliver_hold_q <= deliver_stop;
    end
  end

  assign deliver_load = !deliver_valid_q && !deliver_hold_q && deliver_any;
  assign deliver_stop = deliver_valid_q &&
      (stopped[deliver_info_q.route.sq] || fn_quiesce_i[deliver_info_q.route.fn] ||
       fatal_hold_q[deliver_info_q.route.fn]);
  assign out_space = 32'(out_count) - 32'(sqe_valid_o && sqe_ready_i) + 32'(read_pending_q) <
                     OutDepth;
  assign deliver_read = deliver_valid_q && !deliver_stop && out_space;
  assign deliver_last = deliver_done_q + 1'b1 == deliver_info_q.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_valid_q <= 1'b0;
      deliver_done_q  <= '0;
    end else if (deliver_load) begin
      deliver_valid_q <= 1'b1;
      deliver_done_q  <= '0;
    end else if (deliver_stop || (deliver_read && deliver_last)) begin
      deliver_valid_q <= 1'b0;
    end else if (deliver_read) begin
      deliver_done_q <= deliver_done_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver_load) begin
      deliver_block_q <= deliver_select;
      deliver_info_q <= deliver_info;
    end
  end

  hal_ram_1r1w #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(Blocks * PF_BLOCK_ENTRIES)
  ) u_prefetch (
      .clk_i          (clk_i),
      .read_enable_i  (deliver_read),
      .read_address_i ({deliver_block_q, slot_t'(deliver_done_q)}),
      .read_data_o    (ram_read_data),
      .write_enable_i (beat_ok),
      .write_address_i({track_head.block, track_head.slot + beat_slot_q}),
      .write_data_i   (rd_beat_i.data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= deliver_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver_read) begin
      read_meta_q <= deliver_info_q.route;
    end
  end

  hal_fifo #(
      .data_t(hal_sqe_msg_t),
      .DEPTH (OutDepth)
  ) u_out_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(read_pending_q),
      .in_ready_o(unused_out_ready),
      .in_data_i(
      '{
          sqe: ram_read_data,
          sq: read_meta_q.sq,
          fn: read_meta_q.fn,
          host_qid: read_meta_q.host_qid,
          cqidx: read_meta_q.cqidx
      }
      ),
      .out_valid_o(sqe_valid_o),
      .out_ready_i(sqe_ready_i),
      .out_data_o(sqe_o),
      .count_o(out_count)
  );

  // land and unreserve events, one of each per cycle
  logic   land_any;
  block_t land_select;
  logic   drop_any;
  block_t drop_select;

  hal_arb_rotate #(
      .N(Blocks)
  ) u_land_select (
      .request_i    (land_ready),
      .start_i      ('0),
      .grant_o      (unused_land_grant),
      .grant_index_o(land_select),
      .grant_valid_o(land_any)
  );

  hal_arb_rotate #(
      .N(Blocks)
  ) u_drop_select (
      .request_i    (dropping),
      .start_i      ('0),
      .grant_o      (unused_drop_grant),
      .grant_index_o(drop_select),
      .grant_valid_o(drop_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_o <= 1'b0;
      unreserve_valid_o <= 1'b0;
      fatal_valid_o <= 1'b0;
    end else begin
      land_valid_o <= land_any;
      unreserve_valid_o <= drop_any;
      fatal_valid_o <= resolve_fatal;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_any) begin
      land_sq_o <= info_q[land_select].sq;
      land_count_o <= info_q[land_select].count;
    end
    if (drop_any) begin
      unreserve_o <= '{
          sq: info_q[drop_select].sq,
          fn: info_q[drop_select].fn,
          count: info_q[drop_select].count - delivered_q[drop_select]
      };
    end
    if (resolve_fatal) begin
      fatal_fn_o <= resolve_fn;
    end
  end

  // fatal fetch errors hold the function's later entries back until its reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_hold_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (fn_quiesce_i[f]) begin
          fatal_hold_q[f] <= 1'b0;
        end else if (resolve_fatal && resolve_fn == fn_t'(f)) begin
          fatal_hold_q[f] <= 1'b1;
        end
      end
    end
  end

  // block state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Blocks{BlockFree}};
      issued_all_q <= '0;
      outstanding_q <= '0;
      error_q <= '0;
      retired_q <= '0;
      landed_q <= '0;
      delivered_q <= '0;
      older_q <= '0;
      fn_older_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Blocks; b++) begin
        logic [1:0] outstanding;

        if (allocate && alloc_block == block_t'(b)) begin
          state_q[b] <= BlockFetch;
          issued_all_q[b] <= 1'b0;
          error_q[b] <= 1'b0;
          retired_q[b] <= 1'b0;
          landed_q[b] <= '0;
          delivered_q[b] <= '0;
        end

        // a free block leaves every dependency and age row
        if (state_q[b] == BlockFree) begin
          for (int unsigned o = 0; o < Blocks; o++) begin
            older_q[o][b] <= 1'b0;
            fn_older_q[o][b] <= 1'b0;
          end
        end
        if (allocate && alloc_block == block_t'(b)) begin
          older_q[b] <= same_sq;
          fn_older_q[b] <= same_fn;
        end

        if (load_retry && load_valid && load_ready && retry_block == block_t'(b)) begin
          state_q[b] <= BlockFetch;
          issued_all_q[b] <= 1'b0;
          error_q[b] <= 1'b0;
          retired_q[b] <= 1'b0;
          landed_q[b] <= '0;
        end

        if (queued_pop && load_drop && queued_block == block_t'(b)) begin
          state_q[b] <= BlockDrop;
        end

        outstanding = outstanding_q[b];
        if (issue_valid && issue_block == block_t'(b)) begin
          outstanding = outstanding + 2'd1;
          if (issue_last) begin
            issued_all_q[b] <= 1'b1;
          end
        end
        if (beat_end && track_head.block == block_t'(b)) begin
          outstanding = outstanding - 2'd1;
        end
        outstanding_q[b] <= outstanding;

        if (beat && track_head.block == block_t'(b)) begin
          if (rd_beat_i.resp == DMA_ERROR) begin
            error_q[b] <= 1'b1;
          end
          if (rd_beat_i.resp == DMA_RETIRED) begin
            retired_q[b] <= 1'b1;
          end
          if (rd_beat_i.resp == DMA_OK) begin
            landed_q[b] <= landed_q[b] + 1'b1;
          end
        end

        if (resolve_valid_q && resolve_block_q == block_t'(b)) begin
          if (resolve_fatal || resolve_drop) begin
            state_q[b] <= BlockDrop;
          end else if (resolve_retry) begin
            state_q[b] <= BlockRetry;
          end else begin
            state_q[b] <= BlockLand;
          end
        end

        if (retry_drop[b]) begin
          state_q[b] <= BlockDrop;
        end

        if (land_any && land_select == block_t'(b)) begin
          state_q[b] <= BlockReady;
        end

        if (deliver_load && deliver_grant[b]) begin
          state_q[b] <= BlockSend;
        end

        if (deliver_valid_q && deliver_block_q == block_t'(b)) begin
          if (deliver_stop) begin
            state_q[b] <= BlockDrop;
            delivered_q[b] <= deliver_done_q;
          end else if (deliver_read && deliver_last) begin
            state_q[b] <= BlockFree;
          end
        end

        if (drop_any && drop_select == block_t'(b)) begin
          state_q[b] <= BlockFree;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      info_q[alloc_block] <= pick_i;
    end
  end

  // blocks held per function, for the arbiter's share limit
  logic [NUM_FN-1:0][HeldW-1:0] held_q;
  logic sent_free;
  logic drop_free;

  assign sent_free = deliver_read && deliver_last;
  assign drop_free = drop_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      fn_prefetch_full_o <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        logic [HeldW-1:0] held;
        held = held_q[f];
        if (allocate && pick_i.fn == fn_t'(f)) begin
          held = held + 1'b1;
        end
        if (sent_free && deliver_info_q.route.fn == fn_t'(f)) begin
          held = held - 1'b1;
        end
        if (drop_free && info_q[drop_select].fn == fn_t'(f)) begin
          held = held - 1'b1;
        end
        held_q[f] <= held;
        fn_prefetch_full_o[f] <= 32'(held) >= ShareBlocks;
      end
    end
  end

  // busy functions
  always_comb begin
    fn_fetch_busy_o = '0;
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (live[b]) begin
        fn_fetch_busy_o[info_q[b].fn] = 1'b1;
      end
    end
    if (pick_valid_i) begin
      fn_fetch_busy_o[pick_i.fn] = 1'b1;
    end
    if (read_pending_q) begin
      fn_fetch_busy_o[read_meta_q.fn] = 1'b1;
    end
    if (sqe_valid_o) begin
      fn_fetch_busy_o[sqe_o.fn] = 1'b1;
    end
  end

  `HAL_ASSERT_KNOWN(pick_ready_known_a, pick_ready_o)
  `HAL_ASSERT_KNOWN(prefetch_full_known_a, fn_prefetch_full_o)
  `HAL_ASSERT_KNOWN(sqe_valid_known_a, sqe_valid_o)
  `HAL_ASSERT_KNOWN(event_known_a, {land_valid_o, unreserve_valid_o, fatal_valid_o})
  `HAL_ASSERT(sqe_stable_a, sqe_valid_o && !sqe_ready_i |=> sqe_valid_o && $stable(sqe_o))
  `HAL_ASSERT(alloc_free_a, allocate |-> state_q[alloc_block] == BlockFree)
  `HAL_ASSERT(ready_has_block_a, pick_ready_o |-> free_any && issue_fifo_ready)
  `HAL_ASSERT(beat_expected_a, rd_beat_valid_i |-> track_valid)
  `HAL_ASSERT(beat_count_a, beat |-> beat_count_q < track_head.entries)
  `HAL_ASSERT(beat_last_a, beat && beat_count_q + 1'b1 == track_head.entries |-> rd_beat_i.last)
  `HAL_ASSERT(land_count_a, land_any |-> landed_q[land_select] == info_q[land_select].count)
  `HAL_ASSERT(
      unreserve_count_a,
      unreserve_valid_o |-> unreserve_o.count != '0 && unreserve_o.count <= count_t'(MAX_PICK))
  `HAL_ASSERT(deliver_head_a, deliver_load |-> state_q[deliver_select] == BlockReady &&
              (older_q[deliver_select] & waiting) == '0)
  `HAL_ASSERT(deliver_grant_a, $onehot0(deliver_grant) && (deliver_any == (deliver_grant != '0)))
  `HAL_ASSERT(send_single_a, $onehot0({deliver_load, deliver_valid_q}))
  `HAL_ASSERT(out_no_overflow_a, read_pending_q |-> 32'(out_count) < OutDepth)
  `HAL_ASSERT(outstanding_range_a, issue_valid |-> outstanding_q[issue_block] != 2'd3)

`ifndef SYNTHESIS
  // per-SQ delivery order, checked against a shadow of the next entry index
  logic [NUM_QUEUES-1:0] shadow_valid_q;
  qptr_t shadow_next_q[NUM_QUEUES];
  qptr_t deliver_index;
  logic [QPTR_W:0] deliver_sum;

  assign deliver_sum = (QPTR_W + 1)'(deliver_info_q.start) + (QPTR_W + 1)'(deliver_done_q);
  assign deliver_index = (deliver_sum > (QPTR_W + 1)'(deliver_info_q.size)) ?
      qptr_t'(deliver_sum - (QPTR_W + 1)'(deliver_info_q.size) - 1'b1) : qptr_t'(deliver_sum);

  fn_t shadow_fn_q[NUM_QUEUES];

  // a deleted or reset queue starts again from entry 0, so its shadow is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (sq_stopped_i[q] || fn_quiesce_i[shadow_fn_q[q]]) begin
          shadow_valid_q[q] <= 1'b0;
        end
      end
      if (deliver_read) begin
        shadow_valid_q[deliver_info_q.route.sq] <= 1'b1;
        shadow_next_q[deliver_info_q.route.sq] <= (deliver_index == deliver_info_q.size) ?
            '0 : deliver_index + 1'b1;
        shadow_fn_q[deliver_info_q.route.sq] <= deliver_info_q.route.fn;
      end else if (drop_any) begin
        shadow_valid_q[info_q[drop_select].sq] <= 1'b0;
      end
    end
  end

  // reads and deliveries of a block belong to the pick that owns it
  `HAL_ASSERT(issue_owned_a, issue_valid |-> state_q[issue_block] == BlockFetch)
  `HAL_ASSERT(land_owned_a, beat_ok |-> state_q[track_head.block] == BlockFetch &&
              32'(track_head.slot) + 32'(beat_slot_q) < 32'(info_q[track_head.block].count))
  `HAL_ASSERT(deliver_owned_a, deliver_read |-> state_q[deliver_block_q] == BlockSend &&
              deliver_done_q < deliver_info_q.count)

  // held counts against the block table
  logic [NUM_FN-1:0][HeldW-1:0] held_check;

  always_comb begin
    held_check = '0;
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (live[b]) begin
        held_check[info_q[b].fn] = held_check[info_q[b].fn] + 1'b1;
      end
    end
  end

  `HAL_ASSERT(held_count_a, held_q == held_check)

  // registered delivery requests against the heads and the block table of this cycle
  logic [NUM_FN-1:0] deliver_fn_check;

  always_comb begin
    deliver_fn_check = '0;
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (fn_head_q[b]) begin
        deliver_fn_check[info_q[b].fn] = 1'b1;
      end
    end
  end

  `HAL_ASSERT(deliver_request_a, deliver_fn_request_q == deliver_fn_check)

  `HAL_ASSERT(
      sq_order_a,
      deliver_read && shadow_valid_q[deliver_info_q.route.sq] |-> deliver_index == shadow_next_q[deliver_info_q.route.sq])
`endif

endmodule
