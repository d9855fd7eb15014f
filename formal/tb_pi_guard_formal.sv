module tb_pi_guard_formal;
  import hal_pkg::*;

  localparam int unsigned Bytes = 8;
  localparam int unsigned LaneWidth = $clog2(Bytes);

  logic clk;
  logic rst_n;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic advance;
  logic [8*Bytes-1:0] data;
  logic empty;
  logic [LaneWidth-1:0] first;
  logic [LaneWidth-1:0] last;
  logic [GUARD_W-1:0] guard;

  pi_guard_formal #(
      .BYTES(Bytes)
  ) u_formal (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .advance_i(advance),
      .data_i   (data),
      .empty_i  (empty),
      .first_i  (first),
      .last_i   (last),
      .guard_i  (guard)
  );

  // the network at the full beat width, checked by the same harness
  pi_guard_formal #(
      .BYTES(HOST_STRB_W)
  ) u_full (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .advance_i(advance),
      .data_i   ({8{data}}),
      .empty_i  (empty),
      .first_i  ({3'(first ^ last), first}),
      .last_i   ({3'(last), last}),
      .guard_i  (guard)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  int advances;

  always @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= chance(70);
      if (advance) begin
        advances++;
      end
      data  <= {$urandom, $urandom};
      empty <= chance(5);
      first <= LaneWidth'($urandom);
      last  <= LaneWidth'($urandom);
      guard <= GUARD_W'($urandom);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    advances = 0;
    data = '0;
    empty = 1'b0;
    first = '0;
    last = '0;
    guard = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    $display("advances %0d", advances);
    if (advances < cycles / 2) begin
      $error("stimulus exercised too little of the network");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
