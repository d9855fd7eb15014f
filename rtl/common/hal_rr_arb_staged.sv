module hal_rr_arb_staged #(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP = 16,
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

  localparam int unsigned Groups = (N + GROUP - 1) / GROUP;
  localparam int unsigned Padded = Groups * GROUP;
  localparam int unsigned LocalWidth = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;

  typedef logic [GROUP-1:0] local_t;
  typedef logic [LocalWidth-1:0] local_index_t;

  // bits of a group above an index
  function automatic local_t above(local_index_t index);
    local_t bits;
    for (int unsigned i = 0; i < GROUP; i++) begin
      bits[i] = 32'(i) > 32'(index);
    end
    return bits;
  endfunction

  // index of the lowest set bit, as a tree over pairs of blocks
  function automatic local_index_t lowest(local_t value);
    local_t any;
    local_index_t index[GROUP];
    for (int unsigned i = 0; i < GROUP; i++) begin
      any[i]   = value[i];
      index[i] = '0;
    end
    for (int unsigned l = 0; l < $clog2(GROUP); l++) begin
      for (int unsigned j = 0; j < (GROUP >> (l + 1)); j++) begin
        index[j] = any[2*j] ? index[2*j] : index[2*j+1] | local_index_t'(1 << l);
        any[j]   = any[2*j] | any[2*j+1];
      end
    end
    return index[0];
  endfunction

  // Each group registers one candidate, round robin inside the group, and
  // the grant chooses among the candidates, round robin over the groups. A
  // candidate granted in this cycle is still requested, so the next one of
  // its group is searched above it and without it. Past the last request the
  // search wraps to the lowest one, which both cases share.
  logic [Padded-1:0] padded;
  local_t [Groups-1:0] request;
  logic [Groups-1:0] cand_valid_q;
  local_index_t [Groups-1:0] cand_index_q;
  logic [Groups-1:0] last_valid_q;
  local_index_t [Groups-1:0] last_index_q;
  logic [Groups-1:0] keep_valid;
  local_index_t [Groups-1:0] keep_index;
  logic [Groups-1:0] move_valid;
  local_index_t [Groups-1:0] move_index;
  logic [Groups-1:0] group_grant;
  logic [GroupWidth-1:0] group_index;
  logic [Groups-1:0] taken;
  local_t [Groups-1:0] grant;
  local_index_t local_index;

  assign padded  = Padded'(request_i);
  assign request = padded;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      local_t keep_masked;
      local_t move_masked;
      local_index_t plain_index;

      plain_index = lowest(request[g]);

      keep_masked = request[g] & (last_valid_q[g] ? above(last_index_q[g]) : '1);
      keep_valid[g] = |request[g];
      keep_index[g] = (|keep_masked) ? lowest(keep_masked) : plain_index;

      move_masked = request[g] & above(cand_index_q[g]);
      move_valid[g] = |move_masked || (keep_valid[g] && plain_index != cand_index_q[g]);
      move_index[g] = (|move_masked) ? lowest(move_masked) : plain_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cand_index_q <= '0;
      last_valid_q <= '0;
      last_index_q <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        cand_valid_q[g] <= taken[g] ? move_valid[g] : keep_valid[g];
        cand_index_q[g] <= taken[g] ? move_index[g] : keep_index[g];
        if (taken[g]) begin
          last_valid_q[g] <= 1'b1;
          last_index_q[g] <= cand_index_q[g];
        end
      end
    end
  end

  // grant among the candidates
  hal_rr_arb #(
      .N(Groups)
  ) u_groups (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (cand_valid_q),
      .advance_i    (advance_i),
      .grant_o      (group_grant),
      .grant_index_o(group_index),
      .grant_valid_o(grant_valid_o)
  );

  assign taken = advance_i ? group_grant : '0;

  always_comb begin
    local_index = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      grant[g] = group_grant[g] ? local_t'(1) << cand_index_q[g] : '0;
      local_index |= group_grant[g] ? cand_index_q[g] : '0;
    end
  end

  assign grant_o = N'(grant);
  assign grant_index_o = IndexWidth'(32'(group_index) * GROUP + 32'(local_index));

  `HAL_ASSERT_INIT(group_size_a, GROUP >= 1 && (GROUP & (GROUP - 1)) == 0)
  `HAL_ASSERT(grant_onehot_a, $onehot0(grant_o))
  `HAL_ASSERT(grant_valid_a, grant_valid_o == (grant_o != '0))
  `HAL_ASSERT(grant_in_range_a, grant_valid_o |-> 32'(grant_index_o) < N)
  `HAL_ASSERT_KNOWN(grant_known_a, grant_o)
  `HAL_COVER(refill_c, (taken & move_valid) != '0)

endmodule
