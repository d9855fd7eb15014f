module tb_decode_reset;

  import hal_pkg::*;

  localparam int ResetCycles = 16;
  localparam int AcceptLimit = 32;

  logic clk;
  logic rst_n;

  logic sqe_valid;
  logic sqe_ready;
  hal_sqe_msg_t sqe;
  hal_ns_t [NUM_NS-1:0] ns;
  logic [NUM_FN-1:0][NUM_NS-1:0] ns_attach;
  logic [NUM_FN-1:0][3:0] cc_mps;
  hal_fdp_cfg_t fdp_cfg;
  hal_fdp_row_t [NUM_NS-1:0] fdp_rows;
  logic tag_valid;
  logic tag_ready;
  tag_t tag;
  logic ctx_wr_valid;
  tag_t ctx_wr_tag;
  hal_ctx_t ctx_wr;
  logic cpl_valid;
  hal_cpl_req_t cpl;
  logic disp_valid;
  hal_tag_msg_t disp;
  logic walk_valid;
  hal_tag_msg_t walk;
  logic admin_valid;
  hal_admin_cmd_t admin;
  logic fdp_evt_valid;
  hal_fdp_event_t fdp_evt;

  hal_decode u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sqe_valid_i    (sqe_valid),
      .sqe_ready_o    (sqe_ready),
      .sqe_i          (sqe),
      .ns_i           (ns),
      .ns_attach_i    (ns_attach),
      .cc_mps_i       (cc_mps),
      .fdp_cfg_i      (fdp_cfg),
      .fdp_rows_i     (fdp_rows),
      .tag_valid_i    (tag_valid),
      .tag_ready_o    (tag_ready),
      .tag_i          (tag),
      .ctx_wr_valid_o (ctx_wr_valid),
      .ctx_wr_tag_o   (ctx_wr_tag),
      .ctx_wr_o       (ctx_wr),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (1'b1),
      .cpl_o          (cpl),
      .disp_valid_o   (disp_valid),
      .disp_ready_i   (1'b1),
      .disp_o         (disp),
      .walk_valid_o   (walk_valid),
      .walk_ready_i   (1'b1),
      .walk_o         (walk),
      .admin_valid_o  (admin_valid),
      .admin_ready_i  (1'b1),
      .admin_o        (admin),
      .fdp_evt_valid_o(fdp_evt_valid),
      .fdp_evt_o      (fdp_evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;

  // no handshake output may be high while the unit is in reset
  task automatic check_reset_outputs(int round);
    if (sqe_ready || tag_ready || ctx_wr_valid || cpl_valid || disp_valid || walk_valid ||
        admin_valid || fdp_evt_valid) begin
      $error("reset %0d: ready %b%b valid %b%b%b%b%b%b while rst_ni is low", round, sqe_ready,
             tag_ready, ctx_wr_valid, cpl_valid, disp_valid, walk_valid, admin_valid,
             fdp_evt_valid);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    ns = '0;
    ns_attach = '0;
    cc_mps = '0;
    fdp_cfg = '0;
    fdp_rows = '0;
    sqe = '0;
    tag = '0;
    sqe_valid = 1'b1;
    tag_valid = 1'b1;

    // entries and tags are offered throughout, before and after each reset
    for (int round = 0; round < 2; round++) begin
      int waited;
      rst_n = 1'b0;
      repeat (ResetCycles) begin
        @(negedge clk);
        check_reset_outputs(round);
      end
      rst_n  = 1'b1;
      waited = 0;
      while (!(sqe_ready && sqe_valid) && waited < AcceptLimit) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= AcceptLimit) begin
        $error("reset %0d: no entry accepted in %0d cycles after reset", round, AcceptLimit);
        errors++;
      end
      repeat ($urandom_range(20, 5)) @(posedge clk);
      @(negedge clk);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
