module hal_qstate_pointer
  import hal_pkg::*;
  import hal_qstate_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   commit_valid_i,
    input  qidx_t                  commit_sq_i,
    input  logic  [PICK_CNT_W-1:0] commit_count_i,
    input  logic                   land_valid_i,
    input  qidx_t                  land_sq_i,
    input  logic  [PICK_CNT_W-1:0] land_count_i,
    input  qptr_t [    QUEUES-1:0] sq_size_i,
    input  qptr_t [    QUEUES-1:0] sq_tail_i,
    input  qptr_t [    QUEUES-1:0] sq_fptr_i,
    input  qptr_t [    QUEUES-1:0] sq_head_i,
    output logic                   commit_valid_o,
    output qidx_t                  commit_sq_o,
    output qptr_t                  commit_fptr_o,
    output logic                   land_valid_o,
    output qidx_t                  land_sq_o,
    output qptr_t                  land_head_o
);

  `include "hal_assert.svh"

  localparam int unsigned IndexWidth = $clog2(QUEUES);

  // per-queue array reads, an index past the last queue reads zero
  function automatic qptr_t read_pointer(qptr_t [QUEUES-1:0] values, qidx_t index);
    return (32'(index) < QUEUES) ? values[index[IndexWidth-1:0]] : '0;
  endfunction

  // commits and lands are taken in one cycle and written in the next, so that the sum starts
  // from registers. A second update of the same SQ starts from the one being written.
  logic commit_valid_q;
  qidx_t commit_sq_q;
  logic [PICK_CNT_W-1:0] commit_count_q;
  qptr_t commit_base_q;
  qptr_t commit_size_q;
  qptr_t commit_fptr;
  logic land_valid_q;
  qidx_t land_sq_q;
  logic [PICK_CNT_W-1:0] land_count_q;
  qptr_t land_base_q;
  qptr_t land_size_q;
  qptr_t land_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      land_valid_q   <= 1'b0;
    end else begin
      commit_valid_q <= commit_valid_i;
      land_valid_q   <= land_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      commit_sq_q <= commit_sq_i;
      commit_count_q <= commit_count_i;
      commit_base_q <= (commit_valid_q && commit_sq_q == commit_sq_i) ? commit_fptr : read_pointer(
          sq_fptr_i, commit_sq_i
      );
      commit_size_q <= read_pointer(sq_size_i, commit_sq_i);
    end
    if (land_valid_i) begin
      land_sq_q <= land_sq_i;
      land_count_q <= land_count_i;
      land_base_q <= (land_valid_q && land_sq_q == land_sq_i) ? land_head : read_pointer(
          sq_head_i, land_sq_i
      );
      land_size_q <= read_pointer(sq_size_i, land_sq_i);
    end
  end

  assign commit_fptr = ring_advance(commit_base_q, commit_count_q, commit_size_q);
  assign land_head = ring_advance(land_base_q, land_count_q, land_size_q);

  assign commit_valid_o = commit_valid_q;
  assign commit_sq_o = commit_sq_q;
  assign commit_fptr_o = commit_fptr;
  assign land_valid_o = land_valid_q;
  assign land_sq_o = land_sq_q;
  assign land_head_o = land_head;

  // fetch pointer never passes the tail, head never passes the fetch pointer
  `HAL_ASSERT(fptr_within_tail_a,
              commit_valid_q |-> (QPTR_W + 1)'(commit_count_q) <= ring_distance(
              commit_base_q, read_pointer(sq_tail_i, commit_sq_q), commit_size_q))
  `HAL_ASSERT(head_within_fptr_a, land_valid_q |-> (QPTR_W + 1)'(land_count_q) <= ring_distance(
                                  land_base_q, read_pointer(sq_fptr_i, land_sq_q), land_size_q))

endmodule
