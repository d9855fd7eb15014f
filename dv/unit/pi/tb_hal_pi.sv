module tb_hal_pi;
  import hal_pkg::*;

  localparam longint Watchdog = 3_000_000;

  logic clk;
  logic rst_n;

  logic cmd_valid;
  hal_pi_cmd_t cmd;
  logic h2d_valid;
  logic h2d_ready;
  hal_be_beat_t h2d_in;
  logic h2d_done_valid;
  tag_t h2d_done_tag;
  logic h2d_done_with_beat;
  logic done_in_valid;
  tag_t done_in_tag;
  logic h2d_out_valid;
  logic h2d_out_ready;
  hal_be_beat_t h2d_out;
  logic h2d_done_out_valid;
  tag_t h2d_done_out_tag;
  logic [NUM_FN-1:0] fn_busy;
  logic d2h_valid;
  logic d2h_ready;
  hal_be_beat_t d2h_in;
  logic d2h_out_valid;
  logic d2h_out_ready;
  hal_be_beat_t d2h_out;
  logic meta_wr_valid;
  logic meta_wr_ready;
  hal_pi_meta_wr_t meta_wr;
  logic rd_err_valid;
  tag_t rd_err_tag;
  logic err_valid;
  hal_pi_err_t err;
  logic [NUM_FN-1:0] fn_clear;

  hal_pi u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .h2d_valid_i     (h2d_valid),
      .h2d_ready_o     (h2d_ready),
      .h2d_i           (h2d_in),
      .h2d_done_valid_i(done_in_valid),
      .h2d_done_tag_i  (done_in_tag),
      .h2d_valid_o     (h2d_out_valid),
      .h2d_ready_i     (h2d_out_ready),
      .h2d_o           (h2d_out),
      .h2d_done_valid_o(h2d_done_out_valid),
      .h2d_done_tag_o  (h2d_done_out_tag),
      .fn_h2d_busy_o   (fn_busy),
      .d2h_valid_i     (d2h_valid),
      .d2h_ready_o     (d2h_ready),
      .d2h_i           (d2h_in),
      .d2h_valid_o     (d2h_out_valid),
      .d2h_ready_i     (d2h_out_ready),
      .d2h_o           (d2h_out),
      .meta_wr_valid_o (meta_wr_valid),
      .meta_wr_ready_i (meta_wr_ready),
      .meta_wr_o       (meta_wr),
      .rd_err_valid_o  (rd_err_valid),
      .rd_err_tag_o    (rd_err_tag),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .fn_clear_i      (fn_clear)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // test state
  int errors;
  int checks;
  longint cycle;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void check(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      if (errors <= 40) $display("MISMATCH %0t [%s] %s: seen %0h, expected %0h", $time, test_name,
                                 what, seen, expected);
    end
  endfunction

  // output readiness
  int h2d_ready_percent;
  int d2h_ready_percent;
  int meta_ready_percent;
  int valid_percent;

  always @(negedge clk) begin
    h2d_out_ready <= chance(h2d_ready_percent);
    d2h_out_ready <= chance(d2h_ready_percent);
    meta_wr_ready <= chance(meta_ready_percent);
  end

  // done pulses, one a cycle, in the order the driver gave them
  tag_t done_send[$];

  always @(negedge clk) begin
    if (done_send.size() != 0) begin
      h2d_done_valid <= 1'b1;
      h2d_done_tag   <= done_send.pop_front();
    end else begin
      h2d_done_valid <= 1'b0;
    end
  end

  // cycles from a data beat taken at an input to the same beat at its
  // output; the streams keep their order and metadata beats never leave
  longint h2d_taken[$];
  longint d2h_taken[$];
  longint h2d_latency_max;
  longint d2h_latency_max;

  always @(posedge clk) begin
    longint taken;
    if (!rst_n) begin
      h2d_taken.delete();
      d2h_taken.delete();
    end else begin
      if (h2d_valid && h2d_ready && !h2d_in.meta_chunk) h2d_taken.push_back(cycle);
      if (d2h_valid && d2h_ready) d2h_taken.push_back(cycle);
      if (h2d_out_valid && h2d_out_ready && h2d_taken.size() != 0) begin
        taken = h2d_taken.pop_front();
        if (cycle - taken > h2d_latency_max) h2d_latency_max = cycle - taken;
      end
      if (d2h_out_valid && d2h_out_ready && d2h_taken.size() != 0) begin
        taken = d2h_taken.pop_front();
        if (cycle - taken > d2h_latency_max) d2h_latency_max = cycle - taken;
      end
    end
  end

  // the mover gives a write's done in the cycle its last beat is taken
  assign done_in_valid = h2d_done_valid || (h2d_valid && h2d_ready && h2d_done_with_beat);
  assign done_in_tag = h2d_done_with_beat ? h2d_in.tag : h2d_done_tag;

  `include "tb_hal_pi_model.svh"
  `include "tb_hal_pi_score.svh"
  `include "tb_hal_pi_drivers.svh"
  `include "tb_hal_pi_tests.svh"

  pi_tests tests;

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired in test %s", test_name);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "writes";
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    tests = new();
    tests.defaults();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tests.model_self_check();
    tests.run_test(test_name);
    tests.drain();
    tests.final_checks();
    if (errors == 0 && checks > 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
