module tb_hal_rr_arb;

  localparam int Harnesses = 5;

  logic clk;
  logic rst_n;
  int cycles;
  logic done[Harnesses];
  int errors[Harnesses];
  int grants[Harnesses];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  arb_harness #(
      .N(1)
  ) u_arb_1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycles_i(cycles),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .grants_o(grants[0])
  );

  arb_harness #(
      .N(2)
  ) u_arb_2 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycles_i(cycles),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .grants_o(grants[1])
  );

  arb_harness #(
      .N(5)
  ) u_arb_5 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycles_i(cycles),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .grants_o(grants[2])
  );

  arb_harness #(
      .N(16)
  ) u_arb_16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycles_i(cycles),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .grants_o(grants[3])
  );

  arb_harness #(
      .N(64)
  ) u_arb_64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycles_i(cycles),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .grants_o(grants[4])
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < Harnesses; i++) begin
      wait (done[i]);
    end
    total_errors = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_errors += errors[i];
      $display("arbiter harness %0d: %0d grants, %0d errors", i, grants[i], errors[i]);
      if (grants[i] < cycles / 10) begin
        $error("arbiter harness %0d granted too little", i);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", total_errors);
    end
    $finish;
  end

endmodule
