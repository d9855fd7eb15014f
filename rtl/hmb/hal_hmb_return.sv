module hal_hmb_return
  import hal_pkg::*;
  import hal_hmb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // answers in request order
    input  logic             read_push_valid_i,
    output logic             read_push_ready_o,
    input  hmb_read_entry_t  read_push_i,
    input  logic             write_push_valid_i,
    output logic             write_push_ready_o,
    input  hmb_write_entry_t write_push_i,

    // dma read beats of served reads and write responses
    input  logic             rd_beat_valid_i,
    output logic             rd_beat_ready_o,
    input  hal_dma_rd_beat_t rd_beat_i,
    input  logic             wr_rsp_valid_i,
    input  hal_dma_wr_rsp_t  wr_rsp_i,
    input  logic             reset_i,
    output logic             read_done_o,
    output logic             slot_release_o,
    output hmb_write_idx_t   slot_release_index_o,

    // back end
    output logic           rdata_valid_o,
    input  logic           rdata_ready_i,
    output hal_hmb_rbeat_t rdata_o,
    output logic           wrsp_valid_o,
    input  logic           wrsp_ready_i,
    output hal_hmb_wrsp_t  wrsp_o,

    output logic busy_o
);

  `include "hal_assert.svh"

  localparam int unsigned ReadCountWidth = $clog2(HMB_READS + 1);
  localparam int unsigned WriteCountWidth = $clog2(HMB_WRITES + 1);

  function automatic hal_hmb_status_e host_status(hal_dma_resp_e resp, logic in_reset);
    unique case (resp)
      DMA_OK: return HMB_SUCCESS;
      DMA_RETIRED: return in_reset ? HMB_ABORTED : HMB_HOST_ERROR;
      default: return HMB_HOST_ERROR;
    endcase
  endfunction

  // read answers
  logic read_valid;
  logic read_pop;
  hmb_read_entry_t read_head;
  logic [ReadCountWidth-1:0] read_count;

  hal_fifo #(
      .data_t(hmb_read_entry_t),
      .DEPTH (HMB_READS)
  ) u_reads (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_push_valid_i),
      .in_ready_o (read_push_ready_o),
      .in_data_i  (read_push_i),
      .out_valid_o(read_valid),
      .out_ready_i(read_pop),
      .out_data_o (read_head),
      .count_o    (read_count)
  );

  logic rdata_valid_q;
  hal_hmb_rbeat_t rdata_q;
  hmb_beat_t beat_q;
  logic rdata_space;
  logic beat_ready;
  logic beat_fire;
  logic beat_last;
  hmb_lane_t lane_low;
  hmb_lane_t lane_high;
  logic [HOST_STRB_W-1:0] keep;

  assign rdata_space = !rdata_valid_q || rdata_ready_i;
  assign beat_ready = read_valid && (!read_head.served || rd_beat_valid_i);
  assign beat_fire = rdata_space && beat_ready;
  assign beat_last = beat_q == read_head.last_beat;
  assign read_pop = beat_fire && beat_last;
  assign rd_beat_ready_o = beat_fire && read_head.served;
  assign read_done_o = rd_beat_ready_o && rd_beat_valid_i && rd_beat_i.last;

  assign lane_low = beat_q == '0 ? read_head.first_lane : '0;
  assign lane_high = beat_last ? read_head.last_lane : '1;

  always_comb begin
    for (int unsigned i = 0; i < HOST_STRB_W; i++) begin
      keep[i] = !read_head.empty && hmb_lane_t'(i) >= lane_low && hmb_lane_t'(i) <= lane_high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_fire) begin
      beat_q <= beat_last ? '0 : beat_q + hmb_beat_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_valid_q <= 1'b0;
    end else if (rdata_space) begin
      rdata_valid_q <= beat_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      rdata_q <= '{
          id: read_head.id,
          data: read_head.served ? rd_beat_i.data : '0,
          keep: keep,
          status: read_head.served ? host_status(rd_beat_i.resp, reset_i) : read_head.status,
          last: beat_last
      };
    end
  end

  assign rdata_valid_o = rdata_valid_q;
  assign rdata_o = rdata_q;

  // write answers
  logic write_valid;
  logic write_pop;
  hmb_write_entry_t write_head;
  logic [WriteCountWidth-1:0] write_count;
  logic [HMB_WRITES-1:0] slot_done_q;
  hal_hmb_status_e slot_status_q[HMB_WRITES];
  logic wrsp_valid_q;
  hal_hmb_wrsp_t wrsp_q;
  logic wrsp_space;
  hmb_write_idx_t rsp_slot;

  hal_fifo #(
      .data_t(hmb_write_entry_t),
      .DEPTH (HMB_WRITES)
  ) u_writes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_push_valid_i),
      .in_ready_o (write_push_ready_o),
      .in_data_i  (write_push_i),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .out_data_o (write_head),
      .count_o    (write_count)
  );

  assign rsp_slot = hmb_write_idx_t'(wr_rsp_i.cookie);
  assign wrsp_space = !wrsp_valid_q || wrsp_ready_i;
  assign write_pop = wrsp_space && write_valid && (!write_head.served || slot_done_q[write_head.slot]);
  assign slot_release_o = write_pop && write_head.served;
  assign slot_release_index_o = write_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_done_q <= '0;
    end else begin
      for (int unsigned w = 0; w < HMB_WRITES; w++) begin
        if (wr_rsp_valid_i && rsp_slot == hmb_write_idx_t'(w)) begin
          slot_done_q[w] <= 1'b1;
        end else if (slot_release_o && write_head.slot == hmb_write_idx_t'(w)) begin
          slot_done_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_rsp_valid_i) begin
      slot_status_q[rsp_slot] <= host_status(wr_rsp_i.resp, reset_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrsp_valid_q <= 1'b0;
    end else if (wrsp_space) begin
      wrsp_valid_q <= write_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_pop) begin
      wrsp_q <= '{
          id: write_head.id,
          status: write_head.served ? slot_status_q[write_head.slot] : write_head.status
      };
    end
  end

  assign wrsp_valid_o = wrsp_valid_q;
  assign wrsp_o = wrsp_q;
  assign busy_o = read_valid || rdata_valid_q || write_valid || wrsp_valid_q;

  `HAL_ASSERT(rdata_stable_a, rdata_valid_o && !rdata_ready_i |=> rdata_valid_o && $stable(rdata_o))
  `HAL_ASSERT(wrsp_stable_a, wrsp_valid_o && !wrsp_ready_i |=> wrsp_valid_o && $stable(wrsp_o))
  `HAL_ASSERT(dma_last_matches_a,
              rd_beat_ready_o && rd_beat_valid_i |-> rd_beat_i.last == beat_last)
  `HAL_ASSERT(rsp_slot_open_a, wr_rsp_valid_i |-> !slot_done_q[rsp_slot])
  `HAL_ASSERT(read_room_a, read_push_valid_i |-> read_push_ready_o)
  `HAL_ASSERT(write_room_a, write_push_valid_i |-> write_push_ready_o)
  `HAL_ASSERT(read_count_a, 32'(read_count) <= HMB_READS)
  `HAL_ASSERT(write_count_a, 32'(write_count) <= HMB_WRITES)
  `HAL_ASSERT_KNOWN(rdata_valid_known_a, rdata_valid_o)
  `HAL_ASSERT_KNOWN(wrsp_valid_known_a, wrsp_valid_o)
  `HAL_COVER(rdata_stall_c, rdata_valid_o && !rdata_ready_i)
  `HAL_COVER(wrsp_wait_c, write_valid && write_head.served && !slot_done_q[write_head.slot])

endmodule
