module hal_prp_walk_issue
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // walk table
    input  logic   [ NUM_WALKS-1:0] request_i,
    input  walk_t  [ NUM_WALKS-1:0] walks_i,
    output logic                    pick_o,
    output logic   [WALK_IDX_W-1:0] pick_walk_o,
    output logic                    issue_o,
    output logic   [WALK_IDX_W-1:0] issue_walk_o,
    output logic                    issue_meta_o,
    output haddr_t                  next_addr_o,
    output logic   [          31:0] next_left_o,

    // list reads
    output logic            rd_req_valid_o,
    input  logic            rd_req_ready_i,
    output hal_dma_rd_req_t rd_req_o,

    // issued reads, oldest first
    output logic                   read_valid_o,
    input  logic                   read_pop_i,
    output logic [ WALK_IDX_W-1:0] read_walk_o,
    output logic [     LANE_W-1:0] read_lane_o,
    output logic [CHUNK_LEN_W-1:0] read_length_o
);

  `include "hal_assert.svh"

  typedef logic [WALK_IDX_W-1:0] walk_idx_t;

  typedef struct packed {
    walk_idx_t walk;
    logic [LANE_W-1:0] lane;
    logic [CHUNK_LEN_W-1:0] length;
  } list_read_t;

  localparam int unsigned ChunkShift = $clog2(CHUNK_BYTES);
  localparam int unsigned DescriptorBytes = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  // the index output of the arbiter is used instead of its one-hot grant
  logic [NUM_WALKS-1:0] read_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  walk_idx_t read_walk;
  logic read_any;
  logic pick;
  logic stage_move;
  logic issue;
  logic stage_valid_q;
  logic stage_meta_q;
  walk_idx_t stage_walk_q;
  fn_t stage_fn_q;
  haddr_t stage_addr_q;
  logic [31:0] stage_left_q;
  logic [CHUNK_LEN_W:0] stage_boundary_q;
  haddr_t pick_addr;
  logic [32:0] left_after;
  logic reaches_boundary;
  logic [CHUNK_LEN_W-1:0] issue_length;
  logic [HOST_ADDR_W-ChunkShift-1:0] next_block;
  haddr_t next_read_addr;
  logic [31:0] next_read_left;
  logic calc_valid_q;
  logic calc_meta_q;
  walk_idx_t calc_walk_q;
  fn_t calc_fn_q;
  haddr_t calc_addr_q;
  logic [CHUNK_LEN_W-1:0] calc_length_q;
  haddr_t calc_next_addr_q;
  logic [31:0] calc_next_left_q;
  logic req_valid_q;
  hal_dma_rd_req_t req_q;
  logic reads_ready;
  list_read_t reads_head;
  logic [$clog2(NUM_WALKS+1)-1:0] reads_count;

  hal_rr_arb #(
      .N(NUM_WALKS)
  ) u_read_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .advance_i    (pick),
      .grant_o      (read_grant),
      .grant_index_o(read_walk),
      .grant_valid_o(read_any)
  );

  // The picked walk moves to WalkIssue and its address is copied, so that
  // the read length and the next address are worked out from registers. They
  // are registered again before the issue, because the boundary compare and
  // the subtract behind it leave no room for the walk table's write select.
  assign issue = calc_valid_q && (!req_valid_q || rd_req_ready_i) && reads_ready;
  assign stage_move = stage_valid_q && (!calc_valid_q || issue);
  assign pick = read_any && (!stage_valid_q || stage_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      calc_valid_q  <= 1'b0;
    end else begin
      if (pick) begin
        stage_valid_q <= 1'b1;
      end else if (stage_move) begin
        stage_valid_q <= 1'b0;
      end
      if (stage_move) begin
        calc_valid_q <= 1'b1;
      end else if (issue) begin
        calc_valid_q <= 1'b0;
      end
    end
  end

  assign pick_addr = walks_i[read_walk].meta_read ? walks_i[read_walk].meta_addr :
      walks_i[read_walk].read_addr;

  // bytes to the next 512-byte boundary
  always_ff @(posedge clk_i) begin
    if (pick) begin
      stage_walk_q <= read_walk;
      stage_meta_q <= walks_i[read_walk].meta_read;
      stage_fn_q <= walks_i[read_walk].fn;
      stage_addr_q <= pick_addr;
      stage_left_q <= walks_i[read_walk].meta_read ? 32'(DescriptorBytes) :
          walks_i[read_walk].read_left;
      stage_boundary_q <= (CHUNK_LEN_W + 1)'(CHUNK_BYTES) -
          (CHUNK_LEN_W + 1)'(pick_addr[ChunkShift-1:0]);
    end
  end

  // a read that reaches the boundary leaves the address on it; one subtract
  // gives both the compare and the bytes left
  assign left_after = {1'b0, stage_left_q} - 33'(stage_boundary_q);
  assign reaches_boundary = !left_after[32];
  assign issue_length = reaches_boundary ? CHUNK_LEN_W'(stage_boundary_q) :
      CHUNK_LEN_W'(stage_left_q);
  assign next_block = stage_addr_q[HOST_ADDR_W-1:ChunkShift] + (HOST_ADDR_W - ChunkShift)'(1);
  assign next_read_addr = reaches_boundary ? {next_block, ChunkShift'(0)} :
      {stage_addr_q[HOST_ADDR_W-1:ChunkShift], stage_addr_q[ChunkShift-1:0] + stage_left_q[ChunkShift-1:0]};
  assign next_read_left = reaches_boundary ? left_after[31:0] : '0;

  always_ff @(posedge clk_i) begin
    if (stage_move) begin
      calc_meta_q <= stage_meta_q;
      calc_walk_q <= stage_walk_q;
      calc_fn_q <= stage_fn_q;
      calc_addr_q <= stage_addr_q;
      calc_length_q <= issue_length;
      calc_next_addr_q <= next_read_addr;
      calc_next_left_q <= next_read_left;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q.addr <= calc_addr_q;
      req_q.length <= calc_length_q;
      req_q.fn <= calc_fn_q;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  hal_fifo #(
      .data_t(list_read_t),
      .DEPTH (NUM_WALKS)
  ) u_reads (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue),
      .in_ready_o(reads_ready),
      .in_data_i('{walk: calc_walk_q, lane: calc_addr_q[LANE_W-1:0], length: calc_length_q}),
      .out_valid_o(read_valid_o),
      .out_ready_i(read_pop_i),
      .out_data_o(reads_head),
      .count_o(reads_count)
  );

  assign pick_o = pick;
  assign pick_walk_o = read_walk;
  assign issue_o = issue;
  assign issue_walk_o = calc_walk_q;
  assign issue_meta_o = calc_meta_q;
  assign next_addr_o = calc_next_addr_q;
  assign next_left_o = calc_next_left_q;
  assign read_walk_o = reads_head.walk;
  assign read_lane_o = reads_head.lane;
  assign read_length_o = reads_head.length;

  `HAL_ASSERT(stage_walk_a, stage_valid_q |-> walks_i[stage_walk_q].state == WalkIssue)
  `HAL_ASSERT(calc_walk_a, calc_valid_q |-> walks_i[calc_walk_q].state == WalkIssue)
  `HAL_ASSERT(stage_other_walk_a, stage_valid_q && calc_valid_q |-> stage_walk_q != calc_walk_q)
  `HAL_ASSERT(reads_bound_a, 32'(reads_count) <= NUM_WALKS)
  `HAL_ASSERT(meta_read_whole_a,
              issue && calc_meta_q |-> calc_length_q == CHUNK_LEN_W'(DescriptorBytes))

endmodule
