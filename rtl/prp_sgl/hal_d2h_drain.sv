module hal_d2h_drain
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
  import hal_d2h_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // closed chunks
    input  logic        staged_valid_i,
    output logic        staged_pop_o,
    input  d2h_staged_t staged_i,

    // metadata writes
    input  logic [1:0][HOST_DATA_W-1:0] meta_data_i,
    output logic                        meta_pop_o,
    output logic                        read_meta_o,

    // chunk buffers
    output logic       [CHUNK_BUF_W-1:0] read_buffer_o,
    output logic       [      ROW_W-1:0] read_row_o,
    input  beat_data_t                   read_data_i,
    output logic                         release_valid_o,
    output logic       [CHUNK_BUF_W-1:0] release_buffer_o,

    // host writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,

    // events
    output logic                  data_dec_valid_o,
    output tag_t                  data_dec_tag_o,
    output logic                  wr_issue_valid_o,
    output tag_t                  wr_issue_tag_o,
    output logic                  wr_done_valid_o,
    output tag_t                  wr_done_tag_o,
    output logic                  error_valid_o,
    output tag_t                  error_tag_o,
    output logic                  free_valid_o,
    output logic [SEG_SLOT_W-1:0] free_slot_o
);

  `include "hal_assert.svh"

  // requested chunks waiting for their beats
  typedef struct packed {
    logic meta;
    logic [CHUNK_BUF_W-1:0] buffer;
    logic [ROW_W-1:0] row;
    logic [LANE_W:0] first;
    logic [LANE_W:0] final_lane;
    logic [ROW_W:0] beats;
  } burst_t;

  localparam int unsigned Bursts = 2;

  logic request_accept;
  logic marker_pop;
  logic burst_ready;
  logic burst_valid;
  burst_t burst_in;
  burst_t burst;
  logic burst_pop;
  logic [$clog2(Bursts+1)-1:0] burst_count;

  // a request may go out while the beats of the one before are still sent
  assign wr_req_valid_o = staged_valid_i && !staged_i.marker && burst_ready;
  assign wr_req_o = '{
          addr: staged_i.addr,
          length: staged_i.length,
          fn: staged_i.fn,
          cookie: DMA_COOKIE_W'(staged_i.tag)
      };
  assign request_accept = wr_req_valid_o && wr_req_ready_i;
  assign marker_pop = staged_valid_i && staged_i.marker;
  assign staged_pop_o = request_accept || marker_pop;

  assign burst_in = '{
          meta: staged_i.meta,
          buffer: staged_i.buffer,
          row: staged_i.addr[8:6],
          first: (LANE_W + 1)'(staged_i.addr[LANE_W-1:0]),
          final_lane: final_lane(staged_i.addr[LANE_W-1:0], staged_i.length[LANE_W-1:0]),
          beats: beat_count(staged_i.addr[LANE_W-1:0], staged_i.length)
      };

  hal_fifo #(
      .data_t(burst_t),
      .DEPTH (Bursts)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (request_accept),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst),
      .count_o    (burst_count)
  );

  // beats
  logic [ROW_W:0] beat_q;
  logic beat_last;
  logic beat_accept;
  logic [LANE_W:0] beat_first;
  logic [LANE_W:0] beat_final;
  lane_mask_t beat_mask;

  assign beat_last = beat_q == burst.beats - (ROW_W + 1)'(1);
  assign beat_first = (beat_q == '0) ? burst.first : '0;
  assign beat_final = beat_last ? burst.final_lane : (LANE_W + 1)'(HOST_STRB_W - 1);
  assign beat_mask = lane_range(beat_first, beat_final);
  assign read_buffer_o = burst.buffer;
  assign read_row_o = burst.row + ROW_W'(beat_q);

  assign wr_beat_valid_o = burst_valid;
  assign beat_accept = wr_beat_valid_o && wr_beat_ready_i;
  assign burst_pop = beat_accept && beat_last;

  beat_data_t beat_data;

  assign beat_data = burst.meta ? meta_data_i[beat_q[0]] : read_data_i;

  always_comb begin
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      wr_beat_o.data[l*8+:8] = beat_mask[l] ? beat_data[l*8+:8] : 8'h00;
    end
    wr_beat_o.last = beat_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (burst_pop) begin
      beat_q <= '0;
    end else if (beat_accept) begin
      beat_q <= beat_q + (ROW_W + 1)'(1);
    end
  end

  assign release_valid_o = burst_pop && !burst.meta;
  assign release_buffer_o = burst.buffer;
  assign meta_pop_o = burst_pop && burst.meta;
  assign read_meta_o = burst.meta;

  // events
  // The write ready of the DMA arrives late, so the write issue and data
  // decrement leave flops one cycle after the accept. They move together,
  // so the data count of a tag never reaches zero ahead of its write count.
  tag_t event_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_dec_valid_o <= 1'b0;
      wr_issue_valid_o <= 1'b0;
    end else begin
      data_dec_valid_o <= (request_accept || marker_pop) && staged_i.decrement;
      wr_issue_valid_o <= request_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    event_tag_q <= staged_i.tag;
  end

  assign data_dec_tag_o = event_tag_q;
  assign wr_issue_tag_o = event_tag_q;
  assign free_valid_o = (request_accept || marker_pop) && staged_i.release_slot;
  assign free_slot_o = staged_i.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_o <= 1'b0;
      wr_done_tag_o <= '0;
      error_valid_o <= 1'b0;
      error_tag_o <= '0;
    end else begin
      wr_done_valid_o <= wr_rsp_valid_i;
      wr_done_tag_o <= tag_t'(wr_rsp_i.cookie);
      error_valid_o <= wr_rsp_valid_i && wr_rsp_i.resp != DMA_OK;
      error_tag_o <= tag_t'(wr_rsp_i.cookie);
    end
  end

  // checks
  `HAL_ASSERT(req_stable_a, wr_req_valid_o && !wr_req_ready_i |=> $stable(wr_req_o))
  `HAL_ASSERT(req_hold_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o)
  `HAL_ASSERT(beat_hold_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                           (wr_beat_o.last) && $stable(read_row_o) && $stable(read_buffer_o))
  `HAL_ASSERT_KNOWN(req_valid_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(beat_valid_known_a, wr_beat_valid_o)
  `HAL_ASSERT(
      req_boundary_a,
      wr_req_valid_o |-> 32'(wr_req_o.addr[8:0]) + 32'(wr_req_o.length) <= CHUNK_BYTES && wr_req_o.length != '0)
  `HAL_ASSERT(burst_bound_a, 32'(burst_count) <= Bursts)
  `HAL_ASSERT(meta_burst_a, wr_beat_valid_o && burst.meta |-> burst.beats <= (ROW_W + 1)'(2))
  `HAL_ASSERT(meta_no_dec_a,
              staged_valid_i && staged_i.meta |-> !staged_i.decrement && !staged_i.marker)
  `HAL_COVER(meta_write_c, request_accept && staged_i.meta)
  `HAL_COVER(meta_two_beats_c, burst_pop && burst.meta && beat_q == (ROW_W + 1)'(1))
  `HAL_COVER(request_during_beats_c, request_accept && wr_beat_valid_o)
`ifndef SYNTHESIS
  // every response comes at least a cycle after the issue event of its write
  int unsigned open_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_writes_q <= 0;
    end else begin
      open_writes_q <= open_writes_q + 32'(wr_issue_valid_o) - 32'(wr_done_valid_o);
    end
  end

  `HAL_ASSERT(done_after_issue_a, wr_done_valid_o |-> open_writes_q != 0)
`endif

endmodule
