module hal_hmb_table
  import hal_pkg::*;
  import hal_hmb_pkg::*;
#(
    parameter int unsigned DESCS = HMB_DESCS,
    localparam int unsigned IndexWidth = $clog2(DESCS)
) (
    input logic clk_i,
    input logic rst_ni,

    // list entries, in list order after a start
    input  logic                             start_i,
    input  logic                             load_valid_i,
    input  logic           [ IndexWidth-1:0] load_index_i,
    input  hmb_host_page_t                   load_page_i,
    input  logic           [HMB_BSIZE_W-1:0] load_size_i,
    input  hmb_sum_t                         load_granules_i,
    output hmb_sum_t                         sum_o,
    input  logic                             commit_i,

    // kept record, for the returned compare
    input  logic      [IndexWidth-1:0] read_index_i,
    output hmb_desc_t                  read_desc_o,

    // active table
    output hmb_granule_t   [DESCS-1:0] start_o,
    output hmb_host_page_t [DESCS-1:0] bias_o
);

  `include "hal_assert.svh"

  // staging, written as the list arrives
  hmb_desc_t [DESCS-1:0] stage_desc_q;
  hmb_granule_t [DESCS-1:0] stage_start_q;
  hmb_host_page_t [DESCS-1:0] stage_bias_q;
  // The running sum saturates one bit above the largest buffer (2^28 granules),
  // so its adder is 29 bits wide and not 42. A saturated sum only has to differ
  // from every HSIZE, which no enable then matches.
  localparam int unsigned RunWidth = HMB_GRANULE_W + 1;

  logic [RunWidth-1:0] run_q;
  logic over_q;
  logic [RunWidth:0] run_next;
  logic load_over;
  hmb_sum_t sum;

  assign load_over = |load_granules_i[HMB_SUM_W-1:RunWidth];
  assign run_next = {1'b0, run_q} + {1'b0, load_granules_i[RunWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= '0;
      over_q <= 1'b0;
    end else if (start_i) begin
      run_q  <= '0;
      over_q <= 1'b0;
    end else if (load_valid_i) begin
      run_q  <= run_next[RunWidth-1:0];
      over_q <= over_q || load_over || run_next[RunWidth];
    end
  end

  assign sum = over_q ? '1 : hmb_sum_t'(run_q);

  // the bias turns an offset into a host page with one add; only starts below
  // 2^40 bytes reach the active table, so the subtract takes the low granule bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_desc_q  <= '0;
      stage_start_q <= '0;
      stage_bias_q  <= '0;
    end else if (load_valid_i) begin
      stage_desc_q[load_index_i]  <= '{page: load_page_i, size: load_size_i};
      stage_start_q[load_index_i] <= hmb_granule_t'(run_q);
      stage_bias_q[load_index_i]  <= load_page_i - hmb_host_page_t'(hmb_granule_t'(run_q));
    end
  end

  // active table and record
  hmb_desc_t [DESCS-1:0] desc_q;
  hmb_granule_t [DESCS-1:0] start_q;
  hmb_host_page_t [DESCS-1:0] bias_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q  <= '0;
      start_q <= '0;
      bias_q  <= '0;
    end else if (commit_i) begin
      desc_q  <= stage_desc_q;
      start_q <= stage_start_q;
      bias_q  <= stage_bias_q;
    end
  end

  assign sum_o = sum;
  assign read_desc_o = desc_q[read_index_i];
  assign start_o = start_q;
  assign bias_o = bias_q;

  `HAL_ASSERT_INIT(descs_check_a, DESCS >= 2 && DESCS <= HMB_DESCS)
  `HAL_ASSERT(no_load_at_commit_a, commit_i |-> !load_valid_i && !start_i)
  `HAL_ASSERT(sum_exact_a, !over_q |-> sum_o == hmb_sum_t'(run_q))
  `HAL_COVER(over_c, load_valid_i && !over_q && (load_over || run_next[RunWidth]))
  `HAL_ASSERT_KNOWN(commit_known_a, commit_i)
  `HAL_COVER(load_c, load_valid_i)
  `HAL_COVER(commit_c, commit_i)

endmodule
