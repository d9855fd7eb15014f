module tb_admin_access_handshake;

  import hal_pkg::*;

  localparam int ResetCycles = 8;
  localparam int DoneLimit = 32;
  localparam int Rounds = 4;

  logic clk;
  logic rst_n;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one access bus per block, held until done as the firmware interface does
  logic mbx_valid;
  logic mbx_write;
  logic [FW_ADDR_W-1:0] mbx_addr;
  logic mbx_done;
  logic [31:0] mbx_rdata;
  logic move_valid;
  logic move_write;
  logic [FW_ADDR_W-1:0] move_addr;
  logic move_done;
  logic [31:0] move_rdata;

  // outputs that stay idle here
  logic mbx_push_ready;
  logic mbx_lookup_done;
  logic mbx_lookup_held;
  fn_t mbx_lookup_fn;
  logic mbx_exec_cpl_ready;
  logic mbx_cpl_valid;
  hal_cpl_req_t mbx_cpl;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] mbx_aer_held;
  logic mbx_pending;
  logic mbx_tag_error;
  logic move_exec_ready;
  logic move_exec_done;
  logic move_exec_error;
  logic move_lookup_valid;
  tag_t move_lookup_tag;
  logic move_req_valid;
  hal_move_req_t move_req;
  logic [HOST_DATA_W-1:0] move_buf_rd_data;
  logic move_apst_wr_valid;
  logic [1:0] move_apst_wr_row;
  logic [HOST_DATA_W-1:0] move_apst_wr_data;
  logic [1:0] move_apst_rd_row;
  logic mbx_hmb_done_ready;

  hal_admin_mbx u_mbx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .access_valid_i  (mbx_valid),
      .access_write_i  (mbx_write),
      .access_addr_i   (mbx_addr),
      .access_wdata_i  (32'h0000_0005),
      .access_done_o   (mbx_done),
      .access_rdata_o  (mbx_rdata),
      .push_valid_i    (1'b0),
      .push_ready_o    (mbx_push_ready),
      .push_i          ('0),
      .push_aer_i      (1'b0),
      .lookup_valid_i  (1'b0),
      .lookup_tag_i    ('0),
      .lookup_done_o   (mbx_lookup_done),
      .lookup_held_o   (mbx_lookup_held),
      .lookup_fn_o     (mbx_lookup_fn),
      .exec_cpl_valid_i(1'b0),
      .exec_cpl_ready_o(mbx_exec_cpl_ready),
      .exec_cpl_i      ('0),
      .hmb_done_valid_i(1'b0),
      .hmb_done_ready_o(mbx_hmb_done_ready),
      .hmb_done_i      ('0),
      .cpl_valid_o     (mbx_cpl_valid),
      .cpl_ready_i     (1'b1),
      .cpl_o           (mbx_cpl),
      .fn_aer_held_o   (mbx_aer_held),
      .pending_o       (mbx_pending),
      .cpl_tag_error_o (mbx_tag_error)
  );

  hal_admin_move u_move (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .access_valid_i   (move_valid),
      .access_write_i   (move_write),
      .access_addr_i    (move_addr),
      .access_wdata_i   (32'h0000_0005),
      .access_done_o    (move_done),
      .access_rdata_o   (move_rdata),
      .exec_valid_i     (1'b0),
      .exec_ready_o     (move_exec_ready),
      .exec_req_i       ('0),
      .exec_fn_i        ('0),
      .exec_done_o      (move_exec_done),
      .exec_error_o     (move_exec_error),
      .lookup_valid_o   (move_lookup_valid),
      .lookup_tag_o     (move_lookup_tag),
      .lookup_done_i    (1'b0),
      .lookup_held_i    (1'b0),
      .lookup_fn_i      ('0),
      .fn_quiesce_i     ('0),
      .move_req_valid_o (move_req_valid),
      .move_req_ready_i (1'b0),
      .move_req_o       (move_req),
      .move_done_valid_i(1'b0),
      .move_done_error_i(1'b0),
      .buf_rd_valid_i   (1'b0),
      .buf_rd_row_i     ('0),
      .buf_rd_data_o    (move_buf_rd_data),
      .buf_wr_valid_i   (1'b0),
      .buf_wr_row_i     ('0),
      .buf_wr_data_i    ('0),
      .apst_wr_valid_o  (move_apst_wr_valid),
      .apst_wr_row_o    (move_apst_wr_row),
      .apst_wr_data_o   (move_apst_wr_data),
      .apst_rd_row_o    (move_apst_rd_row),
      .apst_rd_data_i   ('0),
      .hmb_head_i       ('0)
  );

  // a block answers only an access it has been given
  always @(posedge clk) begin
    if (rst_n && mbx_done && !mbx_valid) begin
      $error("mailbox done without an access");
      errors++;
    end
    if (rst_n && move_done && !move_valid) begin
      $error("move block done without an access");
      errors++;
    end
  end

  // latency in cycles from the cycle valid is raised to the cycle done is seen
  task automatic mbx_access(input logic write, input logic [FW_ADDR_W-1:0] addr, output int latency);
    mbx_valid = 1'b1;
    mbx_write = write;
    mbx_addr  = addr;
    latency   = 0;
    forever begin
      @(posedge clk);
      if (mbx_done) break;
      latency++;
      if (latency > DoneLimit) $fatal(1, "mailbox access %h: no done in %0d cycles", addr, latency);
    end
    @(negedge clk);
    mbx_valid = 1'b0;
  endtask

  task automatic move_access(input logic write, input logic [FW_ADDR_W-1:0] addr,
                             output int latency);
    move_valid = 1'b1;
    move_write = write;
    move_addr  = addr;
    latency    = 0;
    forever begin
      @(posedge clk);
      if (move_done) break;
      latency++;
      if (latency > DoneLimit) $fatal(1, "move access %h: no done in %0d cycles", addr, latency);
    end
    @(negedge clk);
    move_valid = 1'b0;
  endtask

  // even rounds start an access in the first cycle after reset, odd rounds wait
  task automatic check_round(int round);
    int mbx_latency[2];
    int move_latency[2];
    logic write;

    write = round >= 2;
    mbx_valid = 1'b0;
    move_valid = 1'b0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    if (round % 2 == 1) begin
      repeat (4) @(negedge clk);
    end
    for (int access = 0; access < 2; access++) begin
      fork
        mbx_access(write, write ? FW_MBX_CPL_TAG : FW_MBX_STATUS, mbx_latency[access]);
        move_access(write, FW_MOVE_TAG, move_latency[access]);
      join
      repeat ($urandom_range(20, 5)) @(negedge clk);
    end
    $display("round %0d: mailbox %0d and %0d cycles, move %0d and %0d cycles", round,
             mbx_latency[0], mbx_latency[1], move_latency[0], move_latency[1]);
    if (mbx_latency[0] != mbx_latency[1] || move_latency[0] != move_latency[1]) begin
      $error("round %0d: the first access after reset took a different time", round);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    mbx_valid = 1'b0;
    mbx_write = 1'b0;
    mbx_addr = '0;
    move_valid = 1'b0;
    move_write = 1'b0;
    move_addr = '0;
    rst_n = 1'b0;
    @(negedge clk);
    for (int round = 0; round < Rounds; round++) begin
      check_round(round);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
