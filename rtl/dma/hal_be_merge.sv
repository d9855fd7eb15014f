module hal_be_merge #(
    parameter type data_t = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // two packet sources, served round robin
    input  logic  a_valid_i,
    output logic  a_ready_o,
    input  data_t a_data_i,
    input  logic  a_last_i,
    input  logic  b_valid_i,
    output logic  b_ready_o,
    input  data_t b_data_i,
    input  logic  b_last_i,

    // merged transfers, one per accepted beat
    input  logic  out_ready_i,
    output logic  out_valid_o,
    output data_t out_data_o,
    output logic  out_first_o,
    output logic  out_b_o
);

  `include "hal_assert.svh"

  logic in_packet_q;
  logic owner_b_q;
  logic prefer_b_q;
  logic a_fire;
  logic b_fire;

  // A ready at a packet boundary looks only at the other source's valid, so
  // neither ready depends on its own valid.
  always_comb begin
    if (in_packet_q) begin
      a_ready_o = out_ready_i && !owner_b_q;
      b_ready_o = out_ready_i && owner_b_q;
    end else begin
      a_ready_o = out_ready_i && !(b_valid_i && prefer_b_q);
      b_ready_o = out_ready_i && !(a_valid_i && !prefer_b_q);
    end
  end

  assign a_fire = a_valid_i && a_ready_o;
  assign b_fire = b_valid_i && b_ready_o;

  assign out_valid_o = a_fire || b_fire;
  assign out_data_o = b_fire ? b_data_i : a_data_i;
  assign out_first_o = !in_packet_q;
  assign out_b_o = b_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      owner_b_q   <= 1'b0;
      prefer_b_q  <= 1'b0;
    end else if (out_valid_o) begin
      in_packet_q <= b_fire ? !b_last_i : !a_last_i;
      owner_b_q   <= b_fire;
      if (!in_packet_q) begin
        prefer_b_q <= a_fire;
      end
    end
  end

  `HAL_ASSERT(one_source_a, !(a_fire && b_fire))
  `HAL_ASSERT(owner_kept_a, in_packet_q && out_valid_o |-> b_fire == owner_b_q)
  `HAL_ASSERT(fire_ready_a, out_valid_o |-> out_ready_i)
  `HAL_ASSERT_KNOWN(valid_known_a, {a_valid_i, b_valid_i})
  `HAL_ASSERT_KNOWN(ready_known_a, {a_ready_o, b_ready_o})
  `HAL_COVER(switch_c, out_valid_o && !in_packet_q && b_fire != owner_b_q)
  `HAL_COVER(contend_c, out_valid_o && !in_packet_q && a_valid_i && b_valid_i)

endmodule
