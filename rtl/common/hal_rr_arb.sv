module hal_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] request_i,
    input  logic                  advance_i,
    output logic [         N-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o,
    output logic                  grant_valid_o
);

  `include "hal_assert.svh"

  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 1;

  typedef logic [N-1:0] vector_t;

  // Kogge-Stone prefix OR, bit i covers bits 0 to i
  function automatic vector_t prefix_or(vector_t value);
    vector_t level;
    level = value;
    for (int unsigned l = 0; l < Levels; l++) begin
      level = level | (level << (1 << l));
    end
    return level;
  endfunction

  // bits at or above the priority pointer
  vector_t mask_q;
  vector_t mask_d;
  vector_t masked;
  vector_t masked_above;
  vector_t plain_above;
  vector_t masked_grant;
  vector_t plain_grant;

  // bits at and above the first request, with and without the pointer
  assign masked = request_i & mask_q;
  assign masked_above = prefix_or(masked);
  assign plain_above = prefix_or(request_i);
  assign masked_grant = masked & ~(masked_above << 1);
  assign plain_grant = request_i & ~(plain_above << 1);
  assign grant_o = (|masked) ? masked_grant : plain_grant;
  assign grant_valid_o = |request_i;

  typedef logic [IndexWidth-1:0][N-1:0] index_masks_t;

  // mask b holds the positions whose index has bit b set
  function automatic index_masks_t index_masks();
    index_masks_t masks;
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      for (int unsigned i = 0; i < N; i++) begin
        masks[b][i] = ((i >> b) & 1) != 0;
      end
    end
    return masks;
  endfunction

  localparam index_masks_t IndexMasks = index_masks();

  always_comb begin
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      grant_index_o[b] = |(grant_o & IndexMasks[b]);
    end
  end

  // Pointer moves one past the grant, and an all-zero mask restarts at bit 0.
  // The mask is taken from the prefix of the request, not of the grant, so
  // that a wide arbiter has one prefix network on its path to mask_q.
  assign mask_d = (|masked) ? masked_above << 1 : plain_above << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      mask_q <= mask_d;
    end
  end

  `HAL_ASSERT_INIT(size_check_a, N >= 1)
  `HAL_ASSERT(grant_onehot_a, $onehot0(grant_o))
  `HAL_ASSERT(grant_requested_a, (grant_o & ~request_i) == '0)
  `HAL_ASSERT(grant_valid_a, grant_valid_o == (grant_o != '0))
  `HAL_ASSERT_KNOWN(grant_known_a, grant_o)
  `HAL_COVER(all_requesting_c, &request_i)

endmodule
