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
    vector_t level[Levels+1];
    level[0] = value;
    for (int unsigned l = 0; l < Levels; l++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (i >= (1 << l)) begin
          level[l+1][i] = level[l][i] | level[l][i-(1<<l)];
        end else begin
          level[l+1][i] = level[l][i];
        end
      end
    end
    return level[Levels];
  endfunction

  // prefix OR of the bits below each position
  function automatic vector_t prefix_or_below(vector_t value);
    vector_t covered;
    vector_t below;
    covered = prefix_or(value);
    below   = '0;
    for (int unsigned i = 1; i < N; i++) begin
      below[i] = covered[i-1];
    end
    return below;
  endfunction

  function automatic vector_t first_one(vector_t value);
    return value & ~prefix_or_below(value);
  endfunction

  // bits at or above the priority pointer
  vector_t mask_q;
  vector_t mask_d;
  vector_t masked;
  vector_t masked_grant;
  vector_t plain_grant;

  assign masked = request_i & mask_q;
  assign masked_grant = first_one(masked);
  assign plain_grant = first_one(request_i);
  assign grant_o = (|masked) ? masked_grant : plain_grant;
  assign grant_valid_o = |request_i;

  always_comb begin
    grant_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index_o |= grant_o[i] ? IndexWidth'(i) : '0;
    end
  end

  // pointer moves one past the grant, an all-zero mask restarts at bit 0
  assign mask_d = prefix_or_below(grant_o);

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
