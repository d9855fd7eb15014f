module hal_be_abort
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              abort_valid_i,
    output logic              abort_ready_o,
    input  fn_t               abort_fn_i,
    input  logic [NUM_FN-1:0] fn_drained_i,
    input  logic [NUM_FN-1:0] fn_h2d_busy_i,

    // write stream occupancy
    input logic [1:0] stream_count_i,
    input logic       stream_pop_i,

    // command queue to the back end
    input  logic picked_send_i,
    input  logic cmd_ready_i,
    input  logic cmd_sent_i,
    output logic hold_o,
    output logic push_o,
    output fn_t  fn_o
);

  `include "hal_assert.svh"

  typedef enum logic [2:0] {
    AbortIdle,
    AbortDrain,
    AbortStream,
    AbortSend,
    AbortWait,
    AbortDone
  } abort_state_e;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  abort_state_e abort_state_q;
  fn_t abort_fn_q;
  logic [1:0] stream_left_q;

  assign hold_o = abort_state_q == AbortSend;
  // the abort waits for the sends already picked, which the pick counted
  // against the queue space but an abort push does not
  assign push_o = hold_o && !picked_send_i && cmd_ready_i;
  assign fn_o = abort_fn_q;
  assign abort_ready_o = abort_state_q == AbortDone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_state_q <= AbortIdle;
      abort_fn_q <= '0;
      stream_left_q <= '0;
    end else begin
      unique case (abort_state_q)
        AbortIdle: begin
          if (running_q && abort_valid_i) begin
            abort_fn_q <= abort_fn_i;
            abort_state_q <= AbortDrain;
          end
        end
        AbortDrain: begin
          // beats already past the mover may still sit in the write stream
          if (fn_drained_i[abort_fn_q] && !fn_h2d_busy_i[abort_fn_q]) begin
            stream_left_q <= stream_count_i - 2'(stream_pop_i);
            abort_state_q <= AbortStream;
          end
        end
        AbortStream: begin
          if (stream_left_q == '0) begin
            abort_state_q <= AbortSend;
          end else if (stream_pop_i) begin
            stream_left_q <= stream_left_q - 2'd1;
          end
        end
        AbortSend: begin
          if (push_o) begin
            abort_state_q <= AbortWait;
          end
        end
        AbortWait: begin
          if (cmd_sent_i) begin
            abort_state_q <= AbortDone;
          end
        end
        AbortDone: begin
          abort_state_q <= AbortIdle;
        end
        default: begin
          abort_state_q <= AbortIdle;
        end
      endcase
    end
  end

  `HAL_ASSERT(abort_fn_stable_a, abort_state_q != AbortIdle |-> abort_fn_i == abort_fn_q)
  `HAL_ASSERT(abort_held_a, abort_state_q != AbortIdle |-> abort_valid_i)
  `HAL_ASSERT(stream_pop_a, stream_pop_i |-> stream_count_i != '0)
  `HAL_ASSERT_KNOWN(abort_state_known_a, abort_state_q)
  `HAL_COVER(abort_c, abort_ready_o)

endmodule
