module hal_msix_send
  import hal_pkg::*;
#(
    parameter  int unsigned Depth      = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // checked messages
    input  logic                             push_valid_i,
    output logic                             push_ready_o,
    input  hal_dma_wr_req_t                  push_req_i,
    input  logic            [          31:0] push_data_i,
    output logic            [CountWidth-1:0] count_o,
    output logic                             drop_o,
    output logic                             busy_o,

    // message writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,

    // function state
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    output logic [NUM_FN-1:0] fn_busy_o
);

  `include "hal_assert.svh"

  typedef struct packed {
    hal_dma_wr_req_t req;
    logic [31:0]     data;
  } out_t;

  // output queue of two messages. a message behind the head is marked dropped
  // when its function's reset begins, so that the reset does not wait for a
  // stalled dma to take another function's message at the head.
  out_t push_data;
  out_t head_q;
  out_t tail_q;
  logic head_valid_q;
  logic tail_valid_q;
  logic head_dropped_q;
  logic tail_dropped_q;
  logic tail_drop;
  logic request_shown_q;
  logic request_quiesced;
  logic request_drop;
  logic req_fire;
  logic out_pop;
  logic [CountWidth-1:0] beat_count;
  logic beat_push_ready;
  logic [31:0] beat_data;

  assign push_data = '{req: push_req_i, data: push_data_i};
  assign count_o = CountWidth'(head_valid_q) + CountWidth'(tail_valid_q);
  assign push_ready_o = !tail_valid_q;
  assign tail_drop = tail_valid_q && !tail_dropped_q && fn_quiesce_i[tail_q.req.fn];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      tail_valid_q   <= 1'b0;
      head_dropped_q <= 1'b0;
      tail_dropped_q <= 1'b0;
    end else if (out_pop) begin
      head_valid_q   <= tail_valid_q || push_valid_i;
      tail_valid_q   <= tail_valid_q && push_valid_i;
      head_dropped_q <= tail_valid_q && (tail_dropped_q || tail_drop);
      tail_dropped_q <= 1'b0;
    end else begin
      head_valid_q   <= head_valid_q || push_valid_i;
      tail_valid_q   <= tail_valid_q || (head_valid_q && push_valid_i);
      tail_dropped_q <= tail_valid_q && (tail_dropped_q || tail_drop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) begin
      head_q <= tail_valid_q ? tail_q : push_data;
    end else if (push_valid_i && !head_valid_q) begin
      head_q <= push_data;
    end
    if (push_valid_i && (tail_valid_q || (head_valid_q && !out_pop))) begin
      tail_q <= push_data;
    end
  end

  // a message of a function in reset is dropped unless the dma has already
  // seen its request, which must then stay until taken
  assign request_quiesced = fn_quiesce_i[head_q.req.fn];
  assign request_drop = head_valid_q && (head_dropped_q || (request_quiesced && !request_shown_q));
  assign out_pop = req_fire || request_drop;
  assign wr_req_valid_o = head_valid_q && !head_dropped_q && 32'(beat_count) < Depth &&
      (!request_quiesced || request_shown_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_shown_q <= 1'b0;
    end else begin
      request_shown_q <= wr_req_valid_o && !wr_req_ready_i;
    end
  end

  assign wr_req_o = head_q.req;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;
  assign drop_o   = request_drop;

  // message beats
  hal_fifo #(
      .data_t(logic [31:0]),
      .DEPTH (Depth)
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire),
      .in_ready_o (beat_push_ready),
      .in_data_i  (head_q.data),
      .out_valid_o(wr_beat_valid_o),
      .out_ready_i(wr_beat_ready_i),
      .out_data_o (beat_data),
      .count_o    (beat_count)
  );

  // the data is repeated in every dword lane and the strobes pick one
  assign wr_beat_o.data = {(HOST_DATA_W / 32) {beat_data}};
  assign wr_beat_o.last = 1'b1;

  assign busy_o = head_valid_q || wr_beat_valid_o;

  // messages of each function waiting for the dma and not dropped. a reset of
  // the function must not end while one waits, because the dma would send a
  // request it takes after the reset to an address the new driver has not
  // programmed.
  logic [NUM_FN-1:0][CountWidth-1:0] fn_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_queued_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        fn_queued_q[f] <= fn_queued_q[f] + CountWidth'(push_valid_i && push_req_i.fn == fn_t'(f)) -
            CountWidth'(out_pop && !head_dropped_q && head_q.req.fn == fn_t'(f)) -
            CountWidth'(tail_drop && tail_q.req.fn == fn_t'(f));
      end
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_fn_busy
    assign fn_busy_o[f] = fn_queued_q[f] != '0;
  end

  // assertions

  `HAL_ASSERT_KNOWN(wr_req_valid_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(wr_beat_valid_known_a, wr_beat_valid_o)
  `HAL_ASSERT(wr_req_stable_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable
                               (wr_req_o))
  `HAL_ASSERT(wr_beat_stable_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                                (wr_beat_o))
  `HAL_ASSERT(out_no_overflow_a, push_valid_i |-> push_ready_o)
  `HAL_ASSERT(tail_behind_head_a, tail_valid_q |-> head_valid_q)
  `HAL_ASSERT(dropped_not_shown_a, head_valid_q && head_dropped_q |-> !request_shown_q)
  `HAL_ASSERT(beat_no_overflow_a, req_fire |-> beat_push_ready)
  `HAL_ASSERT(no_quiesced_request_a, wr_req_valid_o && !request_shown_q |-> !request_quiesced)
  `HAL_COVER(quiesce_drop_request_c, request_drop)
  `HAL_COVER(quiesce_drop_tail_c, tail_drop && request_shown_q)

`ifndef SYNTHESIS
  // the per-function counts add up to the queue occupancy
  int unsigned queued_total;

  always_comb begin
    queued_total = 0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      queued_total += 32'(fn_queued_q[f]);
    end
  end

  `HAL_ASSERT(
      fn_queued_total_a,
      queued_total == 32'(count_o) - 32'(head_valid_q && head_dropped_q) - 32'(tail_valid_q && tail_dropped_q))
`endif

endmodule
