module hal_fdp_events
  import hal_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           pid_evt_valid_i,
    input  hal_fdp_event_t pid_evt_i,
    output logic           evt_valid_o,
    input  logic           evt_ready_i,
    output hal_event_t     evt_o,
    output logic           lost_o
);

  `include "hal_assert.svh"

  localparam int unsigned Depth = 4;

  logic queue_ready;
  hal_fdp_event_t head;

  hal_fifo #(
      .data_t(hal_fdp_event_t),
      .DEPTH (Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pid_evt_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  (pid_evt_i),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the ready output tells a full queue
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a pulse that finds the queue full is only counted
  assign lost_o = pid_evt_valid_i && !queue_ready;

  assign evt_o = '{
          kind: EVT_FDP_INVALID_PID,
          reason: '0,
          fn: head.fn,
          reserved: '0,
          arg0: head.pid,
          arg1: 32'(head.ns) + 32'd1
      };

  `HAL_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `HAL_ASSERT(lost_only_full_a, lost_o |-> pid_evt_valid_i && !queue_ready)
  `HAL_ASSERT_KNOWN(pid_evt_valid_known_a, pid_evt_valid_i)
  `HAL_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `HAL_ASSERT_KNOWN(evt_ready_known_a, evt_ready_i)
  `HAL_ASSERT_KNOWN(lost_known_a, lost_o)
  `HAL_COVER(lost_c, lost_o)
  `HAL_COVER(lost_during_pop_c, lost_o && evt_ready_i)

endmodule
