module pi_guard_formal
  import hal_pkg::*;
#(
    parameter int unsigned BYTES = 8,
    // a fixed run of lanes for one case of the proof, or -1 for a free run;
    // RUN_FIRST = BYTES fixes an empty run
    parameter int RUN_FIRST = -1,
    parameter int RUN_LAST = -1,
    localparam int unsigned LaneWidth = $clog2(BYTES)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 advance_i,
    input logic [  8*BYTES-1:0] data_i,
    input logic                 empty_i,
    input logic [LaneWidth-1:0] first_i,
    input logic [LaneWidth-1:0] last_i,
    input logic [  GUARD_W-1:0] guard_i
);

  typedef logic [GUARD_W-1:0] guard_t;

  typedef struct packed {
    logic empty;
    logic [LaneWidth-1:0] first;
    logic [LaneWidth-1:0] last;
  } run_t;

  logic [BYTES-1:0] keep;
  guard_t guard;

  // any run of lanes, start and end free
  function automatic logic [BYTES-1:0] run_lanes(run_t run);
    logic [BYTES-1:0] lanes;
    for (int unsigned lane = 0; lane < BYTES; lane++) begin
      lanes[lane] = !run.empty &&
          ((LaneWidth'(lane) >= run.first && LaneWidth'(lane) <= run.last) ||
           (LaneWidth'(lane) >= run.last && LaneWidth'(lane) <= run.first));
    end
    return lanes;
  endfunction

  localparam bit Fixed = RUN_FIRST >= 0;
  localparam run_t FixedRun = '{
      empty: RUN_FIRST >= int'(BYTES),
      first: LaneWidth'(RUN_FIRST),
      last: LaneWidth'(RUN_LAST)
  };

  run_t run;

  assign run  = Fixed ? FixedRun : '{empty: empty_i, first: first_i, last: last_i};
  assign keep = run_lanes(run);

  hal_pi_guard #(
      .BYTES(BYTES)
  ) u_guard (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance_i),
      .data_i   (data_i),
      .keep_i   (keep),
      .guard_i  (guard_i),
      .guard_o  (guard)
  );

  // bytewise reference: lane 0 first, most significant bit of a byte first
  function automatic guard_t reference_crc(guard_t start, logic [8*BYTES-1:0] data,
                                           logic [BYTES-1:0] valid);
    guard_t crc;
    crc = start;
    for (int unsigned lane = 0; lane < BYTES; lane++) begin
      if (valid[lane]) begin
        crc ^= guard_t'(data[8*lane+:8]) << 8;
        for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[GUARD_W-1] ? ((crc << 1) ^ GUARD_POLY) : (crc << 1);
        end
      end
    end
    return crc;
  endfunction

  // the inputs as they move through the network's two stages
  logic [8*BYTES-1:0] data1_q;
  logic [8*BYTES-1:0] data2_q;
  run_t run1_q;
  run_t run2_q;
  logic [BYTES-1:0] keep1_q;
  logic [BYTES-1:0] keep2_q;
  logic filled1_q;
  logic filled2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled1_q <= 1'b0;
      filled2_q <= 1'b0;
    end else if (advance_i) begin
      filled1_q <= 1'b1;
      filled2_q <= filled1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      data1_q <= data_i;
      run1_q  <= run;
      data2_q <= data1_q;
      run2_q  <= run1_q;
    end
  end

  assign keep1_q = run_lanes(Fixed ? FixedRun : run1_q);
  assign keep2_q = run_lanes(Fixed ? FixedRun : run2_q);

  // stage 1 holds the crc of the zero-filled beat, the run's length and the
  // lanes after it; stage 2 the crc of the run and its advance matrix
  logic [8*BYTES-1:0] masked1;
  int unsigned count1;
  int unsigned trail1;
  logic stage1_matches;
  logic stage2_matches;
  logic guard_matches;

  always_comb begin
    count1 = 0;
    trail1 = 0;
    for (int unsigned lane = 0; lane < BYTES; lane++) begin
      masked1[8*lane+:8] = keep1_q[lane] ? data1_q[8*lane+:8] : 8'h00;
      if (keep1_q[lane]) begin
        count1++;
        trail1 = BYTES - 1 - lane;
      end
    end
    stage1_matches = !filled1_q ||
        (u_guard.beat_crc_q == reference_crc('0, masked1, '1) &&
         32'(u_guard.count_q) == count1 && 32'(u_guard.trail_q) == trail1);
  end

  always_comb begin
    guard_t base;
    base = reference_crc('0, data2_q, keep2_q);
    stage2_matches = !filled2_q || u_guard.partial_q == base;
    for (int unsigned column = 0; column < GUARD_W; column++) begin
      if (filled2_q && u_guard.matrix_q[column] !=
          reference_crc(guard_t'(1) << column, '0, keep2_q)) begin
        stage2_matches = 1'b0;
      end
    end
    guard_matches = !filled2_q || guard == reference_crc(guard_i, data2_q, keep2_q);
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (stage1_matches);
      assert (stage2_matches);
      assert (guard_matches);
    end
  end
`else
  stage1_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage1_matches);
  stage2_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage2_matches);
  guard_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_matches);
`endif

endmodule
