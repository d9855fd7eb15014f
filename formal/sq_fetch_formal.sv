module sq_fetch_formal
  import hal_pkg::*;
#(
    parameter int unsigned BLOCKS = 2,
    parameter int unsigned QUEUES = 2,
    parameter int unsigned ENTRIES = 6,
    parameter int unsigned MAX_COUNT = 3,
    localparam int unsigned BlockW = (BLOCKS > 1) ? $clog2(BLOCKS) : 1,
    localparam int unsigned Requests = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pick_valid_i,
    input logic                    pick_sq_i,
    input logic [PICK_CNT_W-1:0]   pick_count_i,
    input logic                    rd_req_ready_i,
    input logic                    rd_beat_valid_i,
    input logic                    rd_beat_retired_i,
    input logic                    sqe_ready_i,
    input logic [QUEUES-1:0]       bme_i
);

  typedef logic [BlockW-1:0] block_t;
  typedef logic [PICK_CNT_W-1:0] count_t;

  localparam qptr_t Size = qptr_t'(ENTRIES - 1);

  function automatic qptr_t advance(qptr_t index, count_t count);
    logic [QPTR_W:0] sum;
    sum = (QPTR_W + 1)'(index) + (QPTR_W + 1)'(count);
    return (sum > (QPTR_W + 1)'(Size)) ? qptr_t'(sum - (QPTR_W + 1)'(ENTRIES)) : qptr_t'(sum);
  endfunction

  // design
  hal_pick_t pick;
  logic pick_ready;
  logic rd_req_valid;
  hal_dma_rd_req_t rd_req;
  logic unused_beat_ready;
  hal_dma_rd_beat_t rd_beat;
  logic unused_land_valid;
  qidx_t unused_land_sq;
  logic [PICK_CNT_W-1:0] unused_land_count;
  logic sqe_valid;
  hal_sqe_msg_t sqe;
  logic unused_unreserve_valid;
  hal_reserve_t unused_unreserve;
  logic unused_fatal_valid;
  fn_t unused_fatal_fn;
  logic [NUM_FN-1:0] unused_busy;
  logic [NUM_FN-1:0] unused_full;
  qptr_t [QUEUES-1:0] cursor_q;

  always_comb begin
    pick = '0;
    pick.sq = qidx_t'(pick_sq_i);
    pick.fn = fn_t'(pick_sq_i);
    pick.base = page_addr_t'(pick_sq_i) + page_addr_t'(1);
    pick.size = Size;
    pick.start = cursor_q[pick_sq_i];
    pick.count = pick_count_i;
  end

  hal_sq_fetch #(
      .BLOCKS(BLOCKS)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pick_valid_i      (pick_valid_i),
      .pick_ready_o      (pick_ready),
      .pick_i            (pick),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req),
      .rd_beat_valid_i   (rd_beat_valid_i),
      .rd_beat_ready_o   (unused_beat_ready),
      .rd_beat_i         (rd_beat),
      .land_valid_o      (unused_land_valid),
      .land_sq_o         (unused_land_sq),
      .land_count_o      (unused_land_count),
      .sqe_valid_o       (sqe_valid),
      .sqe_ready_i       (sqe_ready_i),
      .sqe_o             (sqe),
      .unreserve_valid_o (unused_unreserve_valid),
      .unreserve_o       (unused_unreserve),
      .sq_stopped_i      ('0),
      .fn_quiesce_i      ('0),
      .pcie_bme_i        (NUM_FN'(bme_i)),
      .fatal_valid_o     (unused_fatal_valid),
      .fatal_fn_o        (unused_fatal_fn),
      .fn_fetch_busy_o   (unused_busy),
      .fn_prefetch_full_o(unused_full)
  );

  // host: every entry holds its own address, reads return in request order
  haddr_t [Requests-1:0] request_addr_q;
  count_t [Requests-1:0] request_entries_q;
  logic [2:0] request_count_q;
  count_t beat_index_q;
  logic req_fire;
  logic beat_last;
  haddr_t beat_addr;

  assign req_fire = rd_req_valid && rd_req_ready_i;
  assign beat_addr = request_addr_q[0] + haddr_t'({beat_index_q, 6'b0});
  assign beat_last = beat_index_q + 1'b1 == request_entries_q[0];

  always_comb begin
    rd_beat = '0;
    rd_beat.data = HOST_DATA_W'(beat_addr);
    rd_beat.resp = rd_beat_retired_i ? DMA_RETIRED : DMA_OK;
    rd_beat.last = beat_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_addr_q <= '0;
      request_entries_q <= '0;
      request_count_q <= '0;
      beat_index_q <= '0;
    end else begin
      if (rd_beat_valid_i && beat_last) begin
        for (int unsigned i = 0; i + 1 < Requests; i++) begin
          request_addr_q[i] <= request_addr_q[i+1];
          request_entries_q[i] <= request_entries_q[i+1];
        end
      end
      if (req_fire) begin
        request_addr_q[request_count_q-3'(rd_beat_valid_i && beat_last)] <= rd_req.addr;
        request_entries_q[request_count_q-3'(rd_beat_valid_i && beat_last)] <=
            count_t'(rd_req.length >> 6);
      end
      request_count_q <= request_count_q + 3'(req_fire) - 3'(rd_beat_valid_i && beat_last);
      if (rd_beat_valid_i) begin
        beat_index_q <= beat_last ? '0 : beat_index_q + 1'b1;
      end
    end
  end

  // picks follow each queue, a block is owned from its allocation until its last entry is read
  logic allocate;
  block_t alloc_block;
  logic [BLOCKS-1:0] owned_q;
  logic [BLOCKS-1:0] block_sq_q;
  qptr_t [BLOCKS-1:0] block_start_q;
  count_t [BLOCKS-1:0] block_count_q;
  count_t [BLOCKS-1:0] block_delivered_q;
  qptr_t [QUEUES-1:0] next_q;
  logic deliver;
  logic deliver_sq;
  qptr_t deliver_index;
  logic read;
  block_t read_block;
  count_t read_slot;

  assign allocate = pick_valid_i && pick_ready;
  assign alloc_block = u_fetch.alloc_block;
  assign deliver = sqe_valid && sqe_ready_i;
  assign deliver_sq = sqe.sqe[MIN_PAGE_SHIFT+:2] == 2'd2;
  assign deliver_index = qptr_t'(sqe.sqe[MIN_PAGE_SHIFT-1:6]);

  assign read = u_fetch.deliver_read;
  assign read_block = u_fetch.deliver_block_q;
  assign read_slot = u_fetch.deliver_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
      owned_q <= '0;
      block_sq_q <= '0;
      block_start_q <= '0;
      block_count_q <= '0;
      block_delivered_q <= '0;
      next_q <= '0;
    end else begin
      if (allocate) begin
        cursor_q[pick_sq_i] <= advance(cursor_q[pick_sq_i], pick_count_i);
        owned_q[alloc_block] <= 1'b1;
        block_sq_q[alloc_block] <= pick_sq_i;
        block_start_q[alloc_block] <= cursor_q[pick_sq_i];
        block_count_q[alloc_block] <= pick_count_i;
        block_delivered_q[alloc_block] <= '0;
      end
      if (deliver) begin
        next_q[deliver_sq] <= advance(next_q[deliver_sq], count_t'(1));
      end
      if (read) begin
        block_delivered_q[read_block] <= block_delivered_q[read_block] + 1'b1;
        if (block_delivered_q[read_block] + 1'b1 == block_count_q[read_block]) begin
          owned_q[read_block] <= 1'b0;
        end
      end
    end
  end

  // environment
  logic pick_legal;
  logic beat_legal;

  assign pick_legal = !pick_valid_i || (pick_count_i != '0 && 32'(pick_count_i) <= MAX_COUNT);
  assign beat_legal = !rd_beat_valid_i || request_count_q != '0;

  // properties
  logic alloc_unowned;
  logic land_owned;
  logic deliver_in_order;
  logic deliver_owned;
  logic requests_bounded;
  block_t land_block;
  qptr_t land_slot;
  logic land_sq;
  qptr_t land_index;

  assign land_block = u_fetch.track_head.block;
  assign land_slot = qptr_t'(u_fetch.track_head.slot) + qptr_t'(u_fetch.beat_slot_q);
  assign land_sq = beat_addr[MIN_PAGE_SHIFT+:2] == 2'd2;
  assign land_index = qptr_t'(beat_addr[MIN_PAGE_SHIFT-1:6]);

  assign alloc_unowned = !allocate || !owned_q[alloc_block];
  assign land_owned = !u_fetch.beat_ok ||
      (owned_q[land_block] && block_sq_q[land_block] == land_sq &&
       land_slot < qptr_t'(block_count_q[land_block]) &&
       land_index == advance(block_start_q[land_block], count_t'(land_slot)));
  assign deliver_in_order = !deliver ||
      (sqe.sq == qidx_t'(deliver_sq) && deliver_index == next_q[deliver_sq]);
  assign deliver_owned = !read ||
      (owned_q[read_block] && read_slot == block_delivered_q[read_block] &&
       read_slot < block_count_q[read_block]);
  assign requests_bounded = 32'(request_count_q) <= Requests;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (pick_legal);
    assume (beat_legal);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (alloc_unowned);
      assert (land_owned);
      assert (deliver_in_order);
      assert (deliver_owned);
      assert (requests_bounded);
    end
  end
`endif

endmodule
