module hal_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "hal_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  `HAL_ASSERT(stays_released_a, rst_no |=> rst_no)
  `HAL_ASSERT(release_delay_a, $rose(rst_no) |-> $past(rst_ni))
  `HAL_ASSERT_KNOWN(output_known_a, rst_no)

endmodule
