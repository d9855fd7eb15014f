module tb_hal_hmb;
  import hal_pkg::*;

  localparam longint Watchdog = 2_000_000;
  localparam longint HostBase = 64'h0000_0040_0000_0000;
  localparam longint HostStride = 64'h0000_0000_0100_0000;
  localparam longint ListBase = 64'h0000_0020_0000_1000;
  localparam int LatencyLimit = 24;

  logic clk;
  logic rst_n;

  logic hmb_req_valid;
  logic hmb_req_ready;
  hal_hmb_req_t hmb_req;
  logic hmb_wdata_valid;
  logic hmb_wdata_ready;
  hal_hmb_wbeat_t hmb_wdata;
  logic hmb_rdata_valid;
  logic hmb_rdata_ready;
  hal_hmb_rbeat_t hmb_rdata;
  logic hmb_wrsp_valid;
  logic hmb_wrsp_ready;
  hal_hmb_wrsp_t hmb_wrsp;
  logic rd_req_valid;
  logic rd_req_ready;
  hal_dma_rd_req_t rd_req;
  logic rd_beat_valid;
  logic rd_beat_ready;
  hal_dma_rd_beat_t rd_beat;
  logic wr_req_valid;
  logic wr_req_ready;
  hal_dma_wr_req_t wr_req;
  logic wr_beat_valid;
  logic wr_beat_ready;
  hal_dma_wr_beat_t wr_beat;
  logic wr_rsp_valid;
  hal_dma_wr_rsp_t wr_rsp;
  logic set_valid;
  logic set_ready;
  hal_hmb_set_t set;
  logic done_valid;
  logic done_ready;
  hal_hmb_done_t done;
  hal_hmb_attr_t attr;
  hal_regbus_req_t reg_req;
  hal_regbus_rdata_t reg_rdata;
  logic cfg_error;
  logic evt_valid;
  logic evt_ready;
  hal_event_t evt;
  logic [3:0] cc_mps;
  logic fn_reset;
  logic busy;
  logic close;
  logic closed;

  hal_hmb u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .hmb_req_valid_i  (hmb_req_valid),
      .hmb_req_ready_o  (hmb_req_ready),
      .hmb_req_i        (hmb_req),
      .hmb_wdata_valid_i(hmb_wdata_valid),
      .hmb_wdata_ready_o(hmb_wdata_ready),
      .hmb_wdata_i      (hmb_wdata),
      .hmb_rdata_valid_o(hmb_rdata_valid),
      .hmb_rdata_ready_i(hmb_rdata_ready),
      .hmb_rdata_o      (hmb_rdata),
      .hmb_wrsp_valid_o (hmb_wrsp_valid),
      .hmb_wrsp_ready_i (hmb_wrsp_ready),
      .hmb_wrsp_o       (hmb_wrsp),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_ready_o  (rd_beat_ready),
      .rd_beat_i        (rd_beat),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_ready_i   (wr_req_ready),
      .wr_req_o         (wr_req),
      .wr_beat_valid_o  (wr_beat_valid),
      .wr_beat_ready_i  (wr_beat_ready),
      .wr_beat_o        (wr_beat),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_i         (wr_rsp),
      .set_valid_i      (set_valid),
      .set_ready_o      (set_ready),
      .set_i            (set),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .attr_o           (attr),
      .reg_i            (reg_req),
      .reg_rdata_o      (reg_rdata),
      .cfg_error_o      (cfg_error),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready),
      .evt_o            (evt),
      .cc_mps_i         (cc_mps),
      .reset_i          (fn_reset),
      .busy_o           (busy),
      .close_i          (close),
      .closed_o         (closed)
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

  function automatic void fail(string what);
    check(what, 0, 1);
  endfunction

  // host memory: bytes never written read as a function of their address
  byte unsigned host_mem[longint];

  function automatic byte unsigned pattern(longint addr);
    return byte'(addr[7:0] ^ addr[15:8] ^ (addr[23:16] * 3) ^ (addr[31:24] * 7) ^ 8'h5a);
  endfunction

  function automatic byte unsigned host_byte(longint addr);
    return host_mem.exists(addr) ? host_mem[addr] : pattern(addr);
  endfunction

  // host behaviour
  int rd_latency_min;
  int rd_latency_max;
  int wr_latency_min;
  int wr_latency_max;
  int dma_ready_percent;
  int beat_ready_percent;
  int rdata_ready_percent;
  int wrsp_ready_percent;
  int req_percent;
  bit bme;
  longint error_low;
  longint error_high;

  `include "tb_hal_hmb_host.svh"
  `include "tb_hal_hmb_model.svh"
  `include "tb_hal_hmb_steps.svh"
  `include "tb_hal_hmb_tests.svh"

  hmb_tests tests;

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired in test %s", test_name);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "enable_1";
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
