module tb_hal_ram;

  localparam int Harnesses = 11;

  logic clk;
  int cycles;
  logic done[Harnesses];
  int errors[Harnesses];
  int counts[Harnesses];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flops, then macro tiles of several kinds
  ram_1p_harness #(
      .WIDTH(100),
      .DEPTH(20)
  ) u_1p_flops (
      .clk_i   (clk),
      .cycles_i(cycles),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .reads_o (counts[0])
  );

  ram_1p_harness #(
      .WIDTH(128),
      .DEPTH(272)
  ) u_1p_272x128 (
      .clk_i   (clk),
      .cycles_i(cycles),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .reads_o (counts[1])
  );

  ram_1p_harness #(
      .WIDTH(512),
      .DEPTH(256)
  ) u_1p_256x512 (
      .clk_i   (clk),
      .cycles_i(cycles),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .reads_o (counts[2])
  );

  ram_1p_harness #(
      .WIDTH(10),
      .DEPTH(1024)
  ) u_1p_1024x10 (
      .clk_i   (clk),
      .cycles_i(cycles),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .reads_o (counts[3])
  );

  ram_1p_harness #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_1p_64x512 (
      .clk_i   (clk),
      .cycles_i(cycles),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .reads_o (counts[4])
  );

  ram_1p_harness #(
      .WIDTH(256),
      .DEPTH(1024)
  ) u_1p_1024x256 (
      .clk_i   (clk),
      .cycles_i(cycles),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .reads_o (counts[5])
  );

  ram_1r1w_harness #(
      .WIDTH(64),
      .DEPTH(48)
  ) u_1r1w_flops (
      .clk_i       (clk),
      .cycles_i    (cycles),
      .done_o      (done[6]),
      .errors_o    (errors[6]),
      .collisions_o(counts[6])
  );

  ram_1r1w_harness #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_1r1w_300x100 (
      .clk_i       (clk),
      .cycles_i    (cycles),
      .done_o      (done[7]),
      .errors_o    (errors[7]),
      .collisions_o(counts[7])
  );

  ram_1r1w_harness #(
      .WIDTH(512),
      .DEPTH(1024)
  ) u_1r1w_1024x512 (
      .clk_i       (clk),
      .cycles_i    (cycles),
      .done_o      (done[8]),
      .errors_o    (errors[8]),
      .collisions_o(counts[8])
  );

  ram_1r1w_harness #(
      .WIDTH(200),
      .DEPTH(40)
  ) u_1r1w_40x200 (
      .clk_i       (clk),
      .cycles_i    (cycles),
      .done_o      (done[9]),
      .errors_o    (errors[9]),
      .collisions_o(counts[9])
  );

  ram_1r1w_harness #(
      .WIDTH(128),
      .DEPTH(2048)
  ) u_1r1w_2048x128 (
      .clk_i       (clk),
      .cycles_i    (cycles),
      .done_o      (done[10]),
      .errors_o    (errors[10]),
      .collisions_o(counts[10])
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    repeat (2) @(posedge clk);
    for (int i = 0; i < Harnesses; i++) begin
      wait (done[i]);
    end
    total_errors = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_errors += errors[i];
      $display("ram harness %0d: %0d reads or collisions, %0d errors", i, counts[i], errors[i]);
      if (counts[i] < cycles / 20) begin
        $error("ram harness %0d exercised too little", i);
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
