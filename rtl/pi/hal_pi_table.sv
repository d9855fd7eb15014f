module hal_pi_table
  import hal_pkg::*;
#(
    parameter type row_t = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input logic write_i,
    input tag_t write_tag_i,
    input row_t write_row_i,

    input  logic read_i,
    input  tag_t read_tag_i,
    output row_t read_row_o
);

  `include "hal_assert.svh"

  hal_ram_1r1w #(
      .WIDTH($bits(row_t)),
      .DEPTH(NUM_TAGS)
  ) u_ram (
      .clk_i          (clk_i),
      .read_enable_i  (read_i),
      .read_address_i (read_tag_i),
      .read_data_o    (read_row_o),
      .write_enable_i (write_i),
      .write_address_i(write_tag_i),
      .write_data_i   (write_row_i)
  );

`ifndef SYNTHESIS
  // the dispatch order guarantees two cycles between a row's write and its
  // first read, so the table needs no bypass
  logic written_q;
  tag_t written_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      written_tag_q <= '0;
    end else begin
      written_q <= write_i;
      written_tag_q <= write_tag_i;
    end
  end

  `HAL_ASSERT(read_same_cycle_a, !(read_i && write_i && read_tag_i == write_tag_i))
  `HAL_ASSERT(read_next_cycle_a, !(read_i && written_q && read_tag_i == written_tag_q))
`endif
  `HAL_ASSERT_KNOWN(write_known_a, write_i)
  `HAL_ASSERT(write_tag_known_a, write_i |-> !$isunknown(write_tag_i))

endmodule
