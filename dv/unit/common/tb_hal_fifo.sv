module tb_hal_fifo;

  typedef struct packed {
    logic [3:0]  kind;
    logic [9:0]  tag;
    logic [17:0] length;
  } entry_t;

  localparam int Harnesses = 5;

  logic clk;
  logic rst_n;
  int push_percent;
  int pop_percent;
  logic flush_enable;
  int errors[Harnesses];
  int pops[Harnesses];
  int cycles;
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_harness #(
      .data_t(logic [7:0]),
      .DEPTH (2)
  ) u_flops_2 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i (pop_percent),
      .flush_enable_i(flush_enable),
      .errors_o      (errors[0]),
      .pops_o        (pops[0])
  );

  fifo_harness #(
      .data_t(entry_t),
      .DEPTH (5)
  ) u_flops_5 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i (pop_percent),
      .flush_enable_i(flush_enable),
      .errors_o      (errors[1]),
      .pops_o        (pops[1])
  );

  fifo_harness #(
      .data_t(logic [127:0]),
      .DEPTH (48)
  ) u_ram_48 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i (pop_percent),
      .flush_enable_i(flush_enable),
      .errors_o      (errors[2]),
      .pops_o        (pops[2])
  );

  fifo_harness #(
      .data_t(logic [199:0]),
      .DEPTH (37)
  ) u_ram_37 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i (pop_percent),
      .flush_enable_i(flush_enable),
      .errors_o      (errors[3]),
      .pops_o        (pops[3])
  );

  fifo_harness #(
      .data_t(logic [63:0]),
      .DEPTH (65)
  ) u_ram_65 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i (pop_percent),
      .flush_enable_i(flush_enable),
      .errors_o      (errors[4]),
      .pops_o        (pops[4])
  );

  // rate phases: full rate both ways, filling, draining, random
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    rst_n = 1'b0;
    push_percent = 0;
    pop_percent = 0;
    flush_enable = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase * 500 < cycles; phase++) begin
      case (phase % 6)
        0: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        1: begin
          push_percent = 90;
          pop_percent  = 30;
        end
        2: begin
          push_percent = 20;
          pop_percent  = 100;
        end
        3: begin
          push_percent = 100;
          pop_percent  = 95;
        end
        4: begin
          push_percent = 50;
          pop_percent  = 50;
        end
        default: begin
          push_percent = 70;
          pop_percent  = 70;
        end
      endcase
      flush_enable = phase % 7 == 5;
      repeat (500) @(negedge clk);
    end
    total_errors = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_errors += errors[i];
      $display("fifo harness %0d: %0d pops, %0d errors", i, pops[i], errors[i]);
      if (pops[i] < cycles / 10) begin
        $error("fifo harness %0d moved too little data", i);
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
