module hal_admin_evt
  import hal_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [EVT_SOURCES-1:0] evt_valid_i,
    output logic       [EVT_SOURCES-1:0] evt_ready_o,
    input  hal_event_t [EVT_SOURCES-1:0] evt_i,
    input  logic                         access_valid_i,
    input  logic                         access_write_i,
    input  logic       [  FW_ADDR_W-1:0] access_addr_i,
    input  logic       [           31:0] access_wdata_i,
    output logic                         access_done_o,
    output logic       [           31:0] access_rdata_o,
    output logic                         pending_o
);

  `include "hal_assert.svh"

  localparam int unsigned Depth = 32;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned OverflowBit = 31;

  // arg0 of the head event, a word of its own because dw0 has no room for it
  localparam logic [FW_ADDR_W-1:0] FwEvtArg0 = 16'h2110;

  logic active_q;
  logic [EVT_SOURCES-1:0] grant;
  logic grant_valid;
  hal_event_t granted;
  logic push;
  logic pop;
  logic in_ready;
  logic out_valid;
  hal_event_t head;
  logic [CountWidth-1:0] count;
  logic overflow_q;
  logic [EVT_SOURCES-1:0] request;

  // no source is taken while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  hal_rr_arb #(
      .N(EVT_SOURCES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request),
      .advance_i    (1'b1),
      .grant_o      (grant),
      /* verilator lint_off PINCONNECTEMPTY */
      // the one-hot grant selects the event
      .grant_index_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid_o(grant_valid)
  );

  // Placement events wait for room because their own queue counts what it
  // loses. Buffer events wait because a lost one would stall the Set Features
  // that raised it. A granted event of another source is dropped when full.
  always_comb begin
    request = evt_valid_i & {EVT_SOURCES{active_q}};
    if (!in_ready) begin
      request[EVT_SRC_FDP] = 1'b0;
      request[EVT_SRC_HMB] = 1'b0;
    end
  end

  assign evt_ready_o = grant;
  always_comb begin
    granted = '0;
    for (int unsigned i = 0; i < EVT_SOURCES; i++) begin
      granted |= evt_i[i] & {$bits(hal_event_t) {grant[i]}};
    end
  end
  assign push = grant_valid && in_ready;

  hal_fifo #(
      .data_t(hal_event_t),
      .DEPTH (Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (in_ready),
      .in_data_i  (granted),
      .out_valid_o(out_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (count)
  );

  // firmware access
  logic write;
  logic read_done_q;
  logic [31:0] rdata_q;

  assign write = access_valid_i && access_write_i;
  assign pop   = write && access_addr_i == FW_EVT_POP && out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (grant_valid && !in_ready) begin
      overflow_q <= 1'b1;
    end else if (write && access_addr_i == FW_EVT_STATUS && access_wdata_i[OverflowBit]) begin
      overflow_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      read_done_q <= access_valid_i && !access_write_i && !read_done_q;
      rdata_q <= '0;
      if (access_valid_i && !access_write_i) begin
        unique case (access_addr_i)
          FW_EVT_STATUS: rdata_q <= {overflow_q, 25'b0, 6'(count)};
          FW_EVT_DW0: rdata_q <= out_valid ? {12'b0, head.fn, head.reason, head.kind} : '0;
          FW_EVT_DW1: rdata_q <= out_valid ? head.arg1 : '0;
          FwEvtArg0: rdata_q <= out_valid ? 32'(head.arg0) : '0;
          default: rdata_q <= '0;
        endcase
      end
    end
  end

  assign access_done_o = write || read_done_q;
  assign access_rdata_o = rdata_q;
  assign pending_o = out_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // the reserved field of an event is not shown to firmware
  logic [3:0] unused_reserved;
  assign unused_reserved = head.reserved;
  /* verilator lint_on UNUSEDSIGNAL */

  `HAL_ASSERT(ready_onehot_a, $onehot0(evt_ready_o))
  `HAL_ASSERT(ready_only_valid_a, (evt_ready_o & ~evt_valid_i) == '0)
  `HAL_ASSERT(overflow_when_full_a, grant_valid && !in_ready |=> overflow_q)
  `HAL_ASSERT(count_range_a, 32'(count) <= Depth)
  `HAL_ASSERT(placement_waits_a, grant[EVT_SRC_FDP] |-> in_ready)
  `HAL_ASSERT(buffer_waits_a, grant[EVT_SRC_HMB] |-> in_ready)
  `HAL_ASSERT_KNOWN(ready_known_a, evt_ready_o)
  `HAL_COVER(overflow_c, grant_valid && !in_ready)
  `HAL_COVER(two_sources_c, $countones(evt_valid_i) > 1)

endmodule
