module hal_sq_fetch_issue
  import hal_pkg::*;
#(
    parameter  int unsigned BLOCK_W = PF_BLOCK_W,
    localparam int unsigned BlockW  = BLOCK_W,
    localparam int unsigned SlotW   = $clog2(PF_BLOCK_ENTRIES)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             load_valid_i,
    output logic                             load_ready_o,
    input  logic            [    BlockW-1:0] load_block_i,
    input  page_addr_t                       load_base_i,
    input  qptr_t                            load_size_i,
    input  qptr_t                            load_start_i,
    input  logic            [PICK_CNT_W-1:0] load_count_i,
    input  fn_t                              load_fn_i,
    input  logic                             track_ready_i,
    output logic                             issue_valid_o,
    output logic            [    BlockW-1:0] issue_block_o,
    output logic            [     SlotW-1:0] issue_slot_o,
    output logic            [PICK_CNT_W-1:0] issue_entries_o,
    output logic                             issue_last_o,
    output logic                             rd_req_valid_o,
    input  logic                             rd_req_ready_i,
    output hal_dma_rd_req_t                  rd_req_o
);

  `include "hal_assert.svh"

  localparam int unsigned EntryShift = $clog2(SQE_BYTES);
  localparam int unsigned PageEntryW = MIN_PAGE_SHIFT - EntryShift;

  typedef logic [PICK_CNT_W-1:0] count_t;

  logic busy_q;
  logic [BlockW-1:0] block_q;
  page_addr_t base_q;
  qptr_t size_q;
  qptr_t index_q;
  count_t count_q;
  count_t issued_q;
  fn_t fn_q;

  count_t remaining;
  count_t to_boundary;
  logic [QPTR_W:0] to_end;
  count_t entries;
  logic [QPTR_W:0] next_index;
  logic request_free;
  logic issue;
  logic last_piece;

  // piece size: end of pick, 512-byte boundary, end of queue
  assign remaining = count_q - issued_q;
  assign to_boundary = count_t'(PF_BLOCK_ENTRIES) - count_t'(index_q[SlotW-1:0]);
  assign to_end = (QPTR_W + 1)'(size_q) + 1'b1 - (QPTR_W + 1)'(index_q);

  always_comb begin
    entries = (remaining < to_boundary) ? remaining : to_boundary;
    if ((QPTR_W + 1)'(entries) > to_end) begin
      entries = count_t'(to_end);
    end
  end

  assign next_index = (QPTR_W + 1)'(index_q) + (QPTR_W + 1)'(entries);
  assign request_free = !rd_req_valid_o || rd_req_ready_i;
  assign issue = busy_q && request_free && track_ready_i;
  assign last_piece = entries == remaining;
  assign load_ready_o = !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      issued_q <= '0;
    end else if (load_valid_i && load_ready_o) begin
      busy_q   <= 1'b1;
      issued_q <= '0;
    end else if (issue) begin
      busy_q   <= !last_piece;
      issued_q <= issued_q + entries;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_i && load_ready_o) begin
      block_q <= load_block_i;
      base_q <= load_base_i;
      size_q <= load_size_i;
      index_q <= load_start_i;
      count_q <= load_count_i;
      fn_q <= load_fn_i;
    end else if (issue) begin
      index_q <= (next_index > (QPTR_W + 1)'(size_q)) ? '0 : qptr_t'(next_index);
    end
  end

  // request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
    end else if (issue) begin
      rd_req_valid_o <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_req_valid_o <= 1'b0;
    end
  end

  // the queue is physically contiguous from its page-aligned base
  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_req_o.addr <= {
        base_q + page_addr_t'(index_q[QPTR_W-1:PageEntryW]),
        index_q[PageEntryW-1:0],
        {EntryShift{1'b0}}
      };
      rd_req_o.length <= CHUNK_LEN_W'(entries) << EntryShift;
      rd_req_o.fn <= fn_q;
    end
  end

  assign issue_valid_o = issue;
  assign issue_block_o = block_q;
  assign issue_slot_o = SlotW'(issued_q);
  assign issue_entries_o = entries;
  assign issue_last_o = last_piece;

  `HAL_ASSERT_KNOWN(rd_req_valid_known_a, rd_req_valid_o)
  `HAL_ASSERT(rd_req_stable_a, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                               (rd_req_o))
  `HAL_ASSERT(rd_req_within_chunk_a,
              rd_req_valid_o |-> 32'(rd_req_o.addr[8:0]) + 32'(rd_req_o.length) <= CHUNK_BYTES)
  `HAL_ASSERT(rd_req_length_a,
              rd_req_valid_o |-> rd_req_o.length != '0 && rd_req_o.length[EntryShift-1:0] == '0)
  `HAL_ASSERT(piece_nonempty_a, issue |-> entries != '0)
  `HAL_ASSERT(
      load_count_a,
      load_valid_i && load_ready_o |-> load_count_i != '0 && load_count_i <= count_t'(PF_BLOCK_ENTRIES))
  `HAL_ASSERT(load_start_a, load_valid_i && load_ready_o |-> load_start_i <= load_size_i)

endmodule
