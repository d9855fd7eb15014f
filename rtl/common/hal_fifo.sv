module hal_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  data_t                       in_data_i,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output data_t                       out_data_o,
    output logic  [$clog2(DEPTH+1)-1:0] count_o
);

  `include "hal_assert.svh"

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned FlopLimit = 4096;
  localparam bit UseRam = (Width * DEPTH) > FlopLimit;

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   push;
  logic   pop;
  count_t count_d;
  count_t count_q;

  assign push = in_valid_i & in_ready_o;
  assign pop  = out_valid_o & out_ready_i;

  // occupancy
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + count_t'(1);
    end else if (pop && !push) begin
      count_d = count_q - count_t'(1);
    end
    if (flush_i) begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign in_ready_o = count_q != count_t'(DEPTH);
  assign count_o = count_q;

  function automatic pointer_t increment(pointer_t pointer);
    return (pointer == pointer_t'(DEPTH - 1)) ? '0 : pointer + pointer_t'(1);
  endfunction

  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  logic write_enable;
  logic read_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
    end else if (write_enable) begin
      write_pointer_q <= increment(write_pointer_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q <= '0;
    end else if (flush_i) begin
      read_pointer_q <= '0;
    end else if (read_enable) begin
      read_pointer_q <= increment(read_pointer_q);
    end
  end

  if (!UseRam) begin : g_flops

    data_t storage_q[DEPTH];

    assign write_enable = push;
    assign read_enable  = pop;

    always_ff @(posedge clk_i) begin
      if (push) begin
        storage_q[write_pointer_q] <= in_data_i;
      end
    end

    // an and-or mux keeps a depth that is not a power of two in range
    always_comb begin
      out_data_o = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        out_data_o |= storage_q[i] & {Width{read_pointer_q == pointer_t'(i)}};
      end
    end

    assign out_valid_o = count_q != '0;

  end else begin : g_ram

    // the output stage holds three entries so that the read decision
    // uses registered state only and still sustains a pop every cycle.
    // a push goes straight to the stage while the RAM is empty, even
    // beside a read landing in the same cycle, to avoid a bubble.
    localparam int unsigned StageDepth = 3;

    typedef logic [1:0] stage_count_t;

    count_t ram_count_q;
    logic read_pending_q;
    stage_count_t stage_count_q;
    stage_count_t stage_count_next;
    stage_count_t bypass_index;
    data_t stage_q[StageDepth];
    data_t ram_read_data;
    logic stage_space;
    logic bypass;

    assign stage_space = ({1'b0, stage_count_q} + 3'(read_pending_q)) < 3'(StageDepth);
    assign bypass = push && ram_count_q == '0 && stage_space;
    assign write_enable = push && !bypass;
    assign read_enable = ram_count_q != '0 && stage_space;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else if (flush_i) begin
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else begin
        ram_count_q <= ram_count_q + count_t'(write_enable) - count_t'(read_enable);
        read_pending_q <= read_enable;
      end
    end

    hal_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i          (clk_i),
        .read_enable_i  (read_enable),
        .read_address_i (read_pointer_q),
        .read_data_o    (ram_read_data),
        .write_enable_i (write_enable),
        .write_address_i(write_pointer_q),
        .write_data_i   (in_data_i)
    );

    // output stage
    assign stage_count_next = stage_count_q - stage_count_t'(pop);
    assign bypass_index = stage_count_next + stage_count_t'(read_pending_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_count_q <= '0;
      end else if (flush_i) begin
        stage_count_q <= '0;
      end else begin
        stage_count_q <= bypass_index + stage_count_t'(bypass);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < StageDepth; i++) begin
        if (read_pending_q && stage_count_next == stage_count_t'(i)) begin
          stage_q[i] <= ram_read_data;
        end else if (bypass && bypass_index == stage_count_t'(i)) begin
          stage_q[i] <= in_data_i;
        end else if (pop && i < StageDepth - 1) begin
          stage_q[i] <= stage_q[i+1];
        end
      end
    end

    assign out_valid_o = stage_count_q != '0;
    assign out_data_o  = stage_q[0];

    `HAL_ASSERT(stage_no_overflow_a, 32'(stage_count_q) + 32'(read_pending_q) <= StageDepth)
    `HAL_ASSERT(stage_filled_a, ram_count_q != '0 |-> stage_count_q != '0)
    `HAL_ASSERT(ram_no_overflow_a, ram_count_q <= count_t'(DEPTH))
    `HAL_ASSERT(ram_count_consistent_a,
                count_q == ram_count_q + count_t'(stage_count_q) + count_t'(read_pending_q))

  end

  `HAL_ASSERT_INIT(depth_check_a, DEPTH >= 2)
  `HAL_ASSERT(count_range_a, count_q <= count_t'(DEPTH))
  `HAL_ASSERT(valid_matches_count_a, out_valid_o == (count_q != '0))
  `HAL_ASSERT(no_push_when_full_a, count_q == count_t'(DEPTH) |-> !in_ready_o)
  `HAL_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `HAL_ASSERT_KNOWN(in_ready_known_a, in_ready_o)
  `HAL_COVER(full_c, count_q == count_t'(DEPTH))
  `HAL_COVER(push_pop_c, push && pop)

endmodule
