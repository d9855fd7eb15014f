module tb_hal_admin_mbx;
  import hal_pkg::*;
  import admin_tb_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  // a held tag's completion is offered in the fourth cycle after its status
  // write is taken, while no push holds the tag table
  localparam int unsigned FirmwareDelay = 4;

  logic clk;
  logic rst_n;
  logic access_valid;
  logic access_write;
  logic [FW_ADDR_W-1:0] access_addr;
  logic [31:0] access_wdata;
  logic access_done;
  logic [31:0] access_rdata;
  logic push_valid;
  logic push_ready;
  hal_admin_cmd_t push;
  logic push_aer;
  logic exec_valid;
  logic exec_ready;
  hal_cpl_req_t exec_cpl;
  logic hmb_valid;
  logic hmb_ready;
  hal_hmb_done_t hmb_done;
  logic cpl_valid;
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] aer_held;

  hal_admin_mbx dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .access_valid_i  (access_valid),
      .access_write_i  (access_write),
      .access_addr_i   (access_addr),
      .access_wdata_i  (access_wdata),
      .access_done_o   (access_done),
      .access_rdata_o  (access_rdata),
      .push_valid_i    (push_valid),
      .push_ready_o    (push_ready),
      .push_i          (push),
      .push_aer_i      (push_aer),
      .lookup_valid_i  (1'b0),
      .lookup_tag_i    ('0),
      .lookup_done_o   (),
      .lookup_held_o   (),
      .lookup_fn_o     (),
      .exec_cpl_valid_i(exec_valid),
      .exec_cpl_ready_o(exec_ready),
      .exec_cpl_i      (exec_cpl),
      .hmb_done_valid_i(hmb_valid),
      .hmb_done_ready_o(hmb_ready),
      .hmb_done_i      (hmb_done),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .fn_aer_held_o   (aer_held),
      .pending_o       (),
      .cpl_tag_error_o ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int checks;
  longint cycle;
  int stall_percent;
  int gap_max;
  int offered;
  int left;

  // reference order: first offer, then firmware, buffer unit, sequencer
  hal_cpl_req_t expected[$];
  hal_cpl_req_t firmware_cpl;
  logic [FirmwareDelay-1:0] firmware_due_q;
  logic firmware_held;
  logic access_open_q;
  logic exec_waits_q;
  logic hmb_waits_q;
  logic exec_taken_q;
  logic hmb_taken_q;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (firmware_due_q[FirmwareDelay-1]) begin
        expected.push_back(firmware_cpl);
        offered++;
      end
      if (hmb_valid && !hmb_waits_q) begin
        expected.push_back('{tag: hmb_done.tag, dw0: '0,
                             status: hmb_done.drop ? AbortRequested : hmb_done.status});
        offered++;
      end
      if (exec_valid && !exec_waits_q) begin
        expected.push_back(exec_cpl);
        offered++;
      end
      firmware_due_q <= {firmware_due_q[FirmwareDelay-2:0], access_valid && !access_open_q &&
                         access_write && access_addr == FW_MBX_CPL_STATUS && firmware_held};
      access_open_q <= access_valid && !access_done;
      hmb_waits_q <= hmb_valid && !hmb_ready;
      exec_waits_q <= exec_valid && !exec_ready;
      hmb_taken_q <= hmb_valid && hmb_ready;
      exec_taken_q <= exec_valid && exec_ready;
      if (cpl_valid && cpl_ready) check_output();
    end
  end

  always @(negedge clk) begin
    cpl_ready <= $urandom_range(99) >= stall_percent;
  end

  task automatic check_output();
    checks++;
    left++;
    if (expected.size() == 0) begin
      $display("ERROR: cycle %0d: completion of tag %0d with none offered", cycle, cpl.tag);
      errors++;
    end else begin
      if (cpl != expected[0]) begin
        $display("ERROR: cycle %0d: completion %p, expected %p", cycle, cpl, expected[0]);
        errors++;
      end
      void'(expected.pop_front());
    end
  endtask

  // firmware slave access, held until answered
  task automatic access(logic [FW_ADDR_W-1:0] addr, logic [31:0] data);
    access_valid = 1'b1;
    access_write = 1'b1;
    access_addr = addr;
    access_wdata = data;
    do @(negedge clk); while (!access_done);
    @(negedge clk);
    access_valid = 1'b0;
  endtask

  task automatic push_command(int unsigned tag);
    push_valid = 1'b1;
    push = '0;
    push.tag = tag_t'(tag);
    push.fn = fn_t'(tag % NUM_FN);
    push_aer = $urandom_range(3) == 0;
    while (!push_ready) @(negedge clk);
    @(negedge clk);
    push_valid = 1'b0;
    access(FW_MBX_CMD_POP, 0);
  endtask

  // firmware completes its own tags, and now and then one it does not hold
  task automatic firmware(int count);
    for (int i = 0; i < count; i++) begin
      int unsigned tag = 32'(i % 256);
      firmware_held = $urandom_range(9) != 0;
      if (firmware_held) push_command(tag);
      repeat ($urandom_range(gap_max)) @(negedge clk);
      firmware_cpl = '{tag: tag_t'(tag), status: hal_status_t'($urandom), dw0: $urandom};
      access(FW_MBX_CPL_TAG, 32'(tag));
      access(FW_MBX_CPL_DW0, firmware_cpl.dw0);
      access(FW_MBX_CPL_STATUS, 32'(firmware_cpl.status));
    end
  endtask

  // a block source offers back to back or after a gap, and holds its offer
  task automatic sequencer(int count);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(1)) repeat ($urandom_range(gap_max)) @(negedge clk);
      exec_valid = 1'b1;
      exec_cpl = '{tag: tag_t'(512 + i % 256), status: hal_status_t'($urandom), dw0: $urandom};
      do @(negedge clk); while (!exec_taken_q);
      exec_valid = 1'b0;
    end
  endtask

  task automatic buffer_unit(int count);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(1)) repeat ($urandom_range(gap_max)) @(negedge clk);
      hmb_valid = 1'b1;
      hmb_done = '{tag: tag_t'(768 + i % 256), drop: 1'($urandom), status: hal_status_t'($urandom)};
      do @(negedge clk); while (!hmb_taken_q);
      hmb_valid = 1'b0;
    end
  endtask

  task automatic run_phase(int stall, int gap, int rounds);
    stall_percent = stall;
    gap_max = gap;
    fork
      firmware(rounds / 4);
      sequencer(rounds);
      buffer_unit(rounds);
    join
  endtask

  task automatic finish_checks();
    stall_percent = 0;
    repeat (50) @(negedge clk);
    checks++;
    if (expected.size() != 0 || left != offered) begin
      $display("ERROR: %0d offers, %0d completions", offered, left);
      errors++;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      checks++;
      if (aer_held[f] != '0) begin
        $display("ERROR: function %0d still holds %0d event requests", f, aer_held[f]);
        errors++;
      end
    end
  endtask

  initial begin
    int seed;
    int rounds;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 400;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    offered = 0;
    left = 0;
    firmware_due_q = '0;
    firmware_held = 1'b0;
    firmware_cpl = '0;
    access_open_q = 1'b0;
    exec_waits_q = 1'b0;
    hmb_waits_q = 1'b0;
    exec_taken_q = 1'b0;
    hmb_taken_q = 1'b0;
    access_valid = 1'b0;
    access_write = 1'b0;
    access_addr = '0;
    access_wdata = '0;
    push_valid = 1'b0;
    push = '0;
    push_aer = 1'b0;
    exec_valid = 1'b0;
    exec_cpl = '0;
    hmb_valid = 1'b0;
    hmb_done = '0;
    cpl_ready = 1'b1;
    stall_percent = 0;
    gap_max = 4;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (NUM_TAGS + 20) @(negedge clk);

    run_phase(0, 6, rounds);
    run_phase(50, 6, rounds);
    run_phase(85, 6, rounds);
    run_phase(95, 2, rounds);
    finish_checks();

    if (errors == 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(negedge clk);
    $fatal(1, "watchdog: %0d cycles", Watchdog);
  end

endmodule
