module hal_arb_rotate #(
    parameter int unsigned N = 16,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [         N-1:0] request_i,
    input  logic [IndexWidth-1:0] start_i,
    output logic [         N-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o,
    output logic                  grant_valid_o
);

  `include "hal_assert.svh"

  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 1;

  typedef logic [N-1:0] vector_t;

  // log-depth prefix or, bit i covers bits 0 to i
  function automatic vector_t prefix_or(vector_t value);
    vector_t level;
    level = value;
    for (int unsigned l = 0; l < Levels; l++) begin
      vector_t shifted;
      shifted = level << (1 << l);
      level   = level | shifted;
    end
    return level;
  endfunction

  function automatic vector_t first_one(vector_t value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  vector_t at_or_after;
  vector_t masked;

  // a start index at or past N selects from the bottom
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      at_or_after[i] = 32'(i) >= 32'(start_i);
    end
  end

  assign masked = request_i & at_or_after;
  assign grant_o = (|masked) ? first_one(masked) : first_one(request_i);
  assign grant_valid_o = |request_i;

  always_comb begin
    grant_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index_o |= grant_o[i] ? IndexWidth'(i) : '0;
    end
  end

  `HAL_ASSERT_INIT(size_check_a, N >= 2)

endmodule
