module hal_arb_summary
  import hal_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic       [NUM_POOL_QUEUES-1:0]                      pool_ready_i,
    input  logic       [                3:0][NUM_POOL_QUEUES-1:0] prio_match_i,
    input  hal_grant_t [         NUM_FN-1:0]                      grant_i,
    input  logic                                                  update_valid_i,
    input  fn_t                                                   update_fn_i,
    input  logic       [                3:0]                      update_ready_i,
    output logic       [         NUM_FN-1:0][                3:0] class_ready_o
);

  `include "hal_assert.svh"

fn_t scan_fn_q;
  fn_t scan_next_fn;
  logic [POOL_CNT_W:0] scan_base_q;
  logic [POOL_CNT_W:0] scan_limit_q;
  logic [NUM_POOL_QUEUES-1:0] scan_range;
  logic [3:0] scan_ready;
  logic [NUM_FN-1:0][3:0] class_ready_q;

  // one function per cycle, every function within NUM_FN cycles
  assign scan_next_fn = scan_fn_q + fn_t'(1);

  // the range of the next function is registered a cycle ahead to keep the grant ports short
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_fn_q <= '0;
      scan_base_q <= '0;
      scan_limit_q <= '0;
    end else begin
      scan_fn_q <= scan_next_fn;
      scan_base_q <= (POOL_CNT_W + 1)'(grant_i[scan_next_fn].sq_base);
      scan_limit_q <= (POOL_CNT_W + 1)'(grant_i[scan_next_fn].sq_base) +
          (POOL_CNT_W + 1)'(grant_i[scan_next_fn].sq_count);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_POOL_QUEUES; i++) begin
      scan_range[i] = (POOL_CNT_W + 1)'(i) >= scan_base_q && (POOL_CNT_W + 1)'(i) < scan_limit_q;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      scan_ready[c] = |(pool_ready_i & scan_range & prio_match_i[c]);
    end
  end

  // the selection stage writes back what it saw for its own function
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_ready_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (update_valid_i && update_fn_i == fn_t'(f)) begin
          class_ready_q[f] <= update_ready_i;
        end else if (scan_fn_q == fn_t'(f)) begin
          class_ready_q[f] <= scan_ready;
        end
      end
    end
  end

  assign class_ready_o = class_ready_q;

  logic unused_grant;
  always_comb begin
    unused_grant = 1'b0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      unused_grant ^= ^{grant_i[f].cq_count, grant_i[f].cq_base, grant_i[f].vec_count,
                        grant_i[f].vec_base};
    end
  end

  `HAL_ASSERT_KNOWN(class_ready_known_a, class_ready_q)
  `HAL_ASSERT(update_known_a, update_valid_i |-> !$isunknown({update_fn_i, update_ready_i}))

endmodule
