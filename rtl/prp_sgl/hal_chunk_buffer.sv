module hal_chunk_buffer
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    write_i,
    input  logic       [ ROW_W-1:0] row_i,
    input  logic       [LANE_W-1:0] split_i,
    input  beat_data_t              data_i,
    input  lane_mask_t              mask_i,
    input  logic       [ ROW_W-1:0] read_row_i,
    output beat_data_t              read_data_o
);

  `include "hal_assert.svh"

  localparam int unsigned Rows = CHUNK_BYTES / BEAT_BYTES;

  beat_data_t rows[Rows];
  lane_mask_t below_split;

  assign below_split = (lane_mask_t'(1) << split_i) - lane_mask_t'(1);

  // lanes below the split belong to the next row
  for (genvar r = 0; r < Rows; r++) begin : g_rows
    beat_data_t row_q;
    lane_mask_t enable;

    for (genvar l = 0; l < HOST_STRB_W; l++) begin : g_lanes
      assign enable[l] = write_i && mask_i[l] &&
          (below_split[l] ? row_i + ROW_W'(1) : row_i) == ROW_W'(r);
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
        if (enable[l]) begin
          row_q[l*8+:8] <= data_i[l*8+:8];
        end
      end
    end

    assign rows[r] = row_q;
  end

  assign read_data_o = rows[read_row_i];

  `HAL_ASSERT_CLK(write_known_a, !$isunknown(write_i), clk_i, 1'b1)

endmodule
