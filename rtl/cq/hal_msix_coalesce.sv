module hal_msix_coalesce
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic           irq_valid_i,
    output logic           irq_ready_o,
    // the cq index is not needed, the admin flag already marks the admin cq
    /* verilator lint_off UNUSEDSIGNAL */
    input  hal_irq_event_t irq_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input hal_coalesce_t [     NUM_FN-1:0] coalesce_i,
    input logic          [NUM_VECTORS-1:0] vector_cd_i,
    input logic                            us_tick_i,

    // aggregation state of these vectors is dropped
    input logic [NUM_VECTORS-1:0] clear_i,

    // every event with interrupts enabled, and the vectors that fire
    output logic                   seen_valid_o,
    output vec_t                   seen_vector_o,
    output fn_t                    seen_fn_o,
    output logic [NUM_VECTORS-1:0] fire_o
);

  `include "hal_assert.svh"

  localparam int unsigned TimeWidth = 16;
  localparam int unsigned CountWidth = 8;

  typedef logic [TimeWidth-1:0] time_t;
  typedef logic [CountWidth-1:0] count_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign irq_ready_o = running_q;

  // microsecond time and each function's delay. the time limit is a maximum
  // delay, so the deadline counts from the start of the current microsecond and
  // may fire up to one microsecond early but never more than a sweep late.
  time_t now_q;
  time_t [NUM_FN-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (us_tick_i) begin
      now_q <= now_q + time_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        delay_q[f] <= (time_t'(coalesce_i[f].time_100us) << 6) +
            (time_t'(coalesce_i[f].time_100us) << 5) +
            (time_t'(coalesce_i[f].time_100us) << 2);
      end
    end
  end

  // event stage
  typedef struct packed {
    fn_t  fn;
    vec_t vector;
    logic admin;
  } event_t;

  logic   event_valid_q;
  event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      event_valid_q <= irq_valid_i && irq_ready_o && irq_i.ien;
      if (irq_valid_i && irq_ready_o) begin
        event_q <= '{fn: irq_i.fn, vector: irq_i.vector, admin: irq_i.admin};
      end
    end
  end

  count_t [NUM_VECTORS-1:0] count_q;
  logic [NUM_VECTORS-1:0] active_q;
  hal_coalesce_t setting;
  count_t count;
  logic immediate;
  logic event_fire;
  logic event_start;
  logic event_count;

  // reads by vector index see the state padded to 512 entries, so that an
  // index past the table reads 0 rather than an undefined value
  localparam int unsigned VectorSpan = 2 ** VEC_W;

  count_t [VectorSpan-1:0] count_span;
  logic   [VectorSpan-1:0] active_span;
  logic   [VectorSpan-1:0] cd_span;

  always_comb begin
    count_span = '0;
    count_span[NUM_VECTORS-1:0] = count_q;
  end

  assign active_span = VectorSpan'(active_q);
  assign cd_span = VectorSpan'(vector_cd_i);

  assign setting = coalesce_i[event_q.fn];
  assign count = count_span[event_q.vector];

  // either field zero turns coalescing off, and the admin cq never coalesces
  assign immediate = event_q.admin || cd_span[event_q.vector] || setting.threshold == '0 ||
      setting.time_100us == '0;
  assign event_fire = event_valid_q && (immediate || count >= setting.threshold);
  assign event_count = event_valid_q && !event_fire;
  assign event_start = event_count && !active_span[event_q.vector];

  assign seen_valid_o = event_valid_q;
  assign seen_vector_o = event_q.vector;
  assign seen_fn_o = event_q.fn;

  // deadlines, read by the sweep only
  localparam int unsigned SweepWidth = $clog2(NUM_VECTORS);

  typedef logic [SweepWidth-1:0] sweep_t;

  sweep_t sweep_q;
  time_t  deadline_read;
  logic   check_valid_q;
  logic   check_active_q;
  vec_t   check_vector_q;
  logic   sweep_fire;
  time_t  overdue;

  hal_ram_1r1w #(
      .WIDTH(TimeWidth),
      .DEPTH(NUM_VECTORS)
  ) u_deadline (
      .clk_i          (clk_i),
      .read_enable_i  (running_q),
      .read_address_i (sweep_q),
      .read_data_o    (deadline_read),
      .write_enable_i (event_start),
      .write_address_i(event_q.vector),
      .write_data_i   (now_q + delay_q[event_q.fn])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      check_valid_q <= 1'b0;
      check_active_q <= 1'b0;
      check_vector_q <= '0;
    end else if (running_q) begin
      sweep_q <= (sweep_q == sweep_t'(NUM_VECTORS - 1)) ? '0 : sweep_q + sweep_t'(1);
      check_valid_q <= 1'b1;
      check_active_q <= active_span[sweep_q];
      check_vector_q <= vec_t'(sweep_q);
    end
  end

  // a vector that became active after its read carries a stale deadline,
  // so it must have been active when the deadline was read
  assign overdue = now_q - deadline_read;
  assign sweep_fire = check_valid_q && check_active_q && active_span[check_vector_q] &&
      !overdue[TimeWidth-1];

  // per-vector state
  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_vector
    logic event_here;
    logic sweep_here;

    assign event_here = event_valid_q && event_q.vector == vec_t'(v);
    assign sweep_here = sweep_fire && check_vector_q == vec_t'(v);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[v]  <= '0;
        active_q[v] <= 1'b0;
      end else if (clear_i[v] || sweep_here || (event_here && event_fire)) begin
        count_q[v]  <= '0;
        active_q[v] <= 1'b0;
      end else if (event_here) begin
        count_q[v]  <= count + count_t'(1);
        active_q[v] <= 1'b1;
      end
    end

    assign fire_o[v] = (event_here && event_fire) || sweep_here;
  end

  `HAL_ASSERT_KNOWN(irq_ready_known_a, irq_ready_o)
  `HAL_ASSERT_KNOWN(fire_known_a, fire_o)
  `HAL_ASSERT(event_vector_range_a, event_valid_q |-> 32'(event_q.vector) < NUM_VECTORS)
  `HAL_ASSERT(count_below_threshold_a, event_count |-> count < setting.threshold)
  `HAL_ASSERT(active_counts_a, event_valid_q && active_span[event_q.vector] |-> count != '0)
  `HAL_ASSERT(sweep_range_a, 32'(sweep_q) < NUM_VECTORS)
  `HAL_COVER(threshold_fire_c, event_fire && !immediate)
  `HAL_COVER(sweep_fire_c, sweep_fire)
  `HAL_COVER(sweep_and_event_c, sweep_fire && event_valid_q && event_q.vector == check_vector_q)

endmodule
