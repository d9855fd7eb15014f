module tb_formal;
  import hal_pkg::*;

  localparam int unsigned Lists = 4;
  localparam int unsigned Functions = 4;
  localparam int unsigned Tags = 16;
  localparam int unsigned ListWidth = $clog2(Lists);
  localparam int unsigned TagCountWidth = $clog2(Tags + 1);

  logic clk;
  logic rst_n;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flop queues
  logic       fifo_flush;
  logic       fifo_in_valid;
  logic [3:0] fifo_in_data;
  logic       fifo_out_ready;

  fifo_formal #(
      .DEPTH(3),
      .WIDTH(4)
  ) u_fifo_3 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (fifo_flush),
      .in_valid_i   (fifo_in_valid),
      .in_data_i    (fifo_in_data),
      .out_ready_i  (fifo_out_ready),
      .model_count_o()
  );

  fifo_formal #(
      .DEPTH(4),
      .WIDTH(4)
  ) u_fifo_4 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (fifo_flush),
      .in_valid_i   (fifo_in_valid),
      .in_data_i    (fifo_in_data),
      .out_ready_i  (fifo_out_ready),
      .model_count_o()
  );

  // RAM queue
  logic        ram_flush;
  logic        ram_in_valid;
  logic        ram_out_ready;
  logic [63:0] ram_sequence;
  logic [ 6:0] ram_count;
  int          ram_full_cycles;

  fifo_ram_formal #(
      .DEPTH(65),
      .WIDTH(64)
  ) u_fifo_ram (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (ram_flush),
      .in_valid_i     (ram_in_valid),
      .in_data_i      (ram_sequence),
      .out_ready_i    (ram_out_ready),
      .push_sequence_o(ram_sequence),
      .model_count_o  (ram_count)
  );

  // arbiters
  logic [4:0] arb_request;
  logic       arb_advance;

  arb_formal #(
      .N(4)
  ) u_arb_4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .request_i(arb_request[3:0]),
      .advance_i(arb_advance)
  );

  arb_formal #(
      .N(5)
  ) u_arb_5 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .request_i(arb_request),
      .advance_i(arb_advance)
  );

  arb_staged_formal #(
      .N    (5),
      .GROUP(2)
  ) u_arb_staged_5 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .request_i(arb_request),
      .advance_i(arb_advance)
  );

  // completion lists
  logic                                    cq_append_valid;
  logic [ListWidth-1:0]                    cq_append_list;
  tag_t                                    cq_append_tag;
  logic                                    cq_pop_valid;
  logic [ListWidth-1:0]                    cq_pop_list;
  logic [    Lists-1:0]                    cq_clear;
  logic [    Lists-1:0][TagCountWidth-1:0] cq_count;
  logic [     Tags-1:0]                    cq_held;
  logic [    Lists-1:0]                    cq_pop_allowed;
  int                                      cq_pops;

  cq_list_formal #(
      .LISTS(Lists),
      .TAGS (Tags)
  ) u_cq_list (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .append_valid_i(cq_append_valid),
      .append_list_i (cq_append_list),
      .append_tag_i  (cq_append_tag),
      .pop_valid_i   (cq_pop_valid),
      .pop_list_i    (cq_pop_list),
      .clear_i       (cq_clear),
      .model_count_o (cq_count),
      .held_o        (cq_held),
      .pop_allowed_o (cq_pop_allowed)
  );

  // per-function tag lists
  logic                                    tl_append_valid;
  tag_t                                    tl_append_tag;
  fn_t                                     tl_append_fn;
  logic                                    tl_pop_valid;
  fn_t                                     tl_pop_fn;
  logic [Functions-1:0][TagCountWidth-1:0] tl_count;
  logic [     Tags-1:0]                    tl_held;
  logic [   NUM_FN-1:0]                    tl_head_valid;
  int                                      tl_pops;

  tag_list_formal #(
      .FUNCTIONS(Functions),
      .TAGS     (Tags)
  ) u_tag_list (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .append_valid_i(tl_append_valid),
      .append_tag_i  (tl_append_tag),
      .append_fn_i   (tl_append_fn),
      .pop_valid_i   (tl_pop_valid),
      .pop_fn_i      (tl_pop_fn),
      .model_count_o (tl_count),
      .held_o        (tl_held),
      .head_valid_o  (tl_head_valid)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // a free tag at random, or none
  function automatic bit pick_tag(logic [Tags-1:0] held, output tag_t tag);
    int unsigned start;
    start = $urandom % Tags;
    for (int unsigned step = 0; step < Tags; step++) begin
      if (!held[(start+step)%Tags]) begin
        tag = tag_t'((start + step) % Tags);
        return 1'b1;
      end
    end
    tag = '0;
    return 1'b0;
  endfunction

  task automatic drive_idle();
    fifo_flush = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;
    ram_flush = 1'b0;
    ram_in_valid = 1'b0;
    ram_out_ready = 1'b0;
    arb_request = '0;
    arb_advance = 1'b0;
    cq_append_valid = 1'b0;
    cq_append_list = '0;
    cq_append_tag = '0;
    cq_pop_valid = 1'b0;
    cq_pop_list = '0;
    cq_clear = '0;
    tl_append_valid = 1'b0;
    tl_append_tag = '0;
    tl_append_fn = '0;
    tl_pop_valid = 1'b0;
    tl_pop_fn = '0;
  endtask

  // new inputs after each falling edge, from the state the edge before left
  task automatic drive(int cycle);
    int unsigned phase;
    phase = (cycle / 400) % 4;

    fifo_flush = chance(2);
    fifo_in_valid = chance(phase == 0 ? 80 : 50);
    fifo_in_data = 4'($urandom);
    fifo_out_ready = chance(phase == 1 ? 80 : 40);

    ram_flush = chance(phase == 3 ? 1 : 0);
    ram_in_valid = chance(phase == 0 ? 90 : 50);
    ram_out_ready = chance(phase == 0 ? 10 : (phase == 2 ? 100 : 60));

    for (int unsigned i = 0; i < 5; i++) begin
      if (chance(10)) begin
        arb_request[i] = !arb_request[i];
      end
    end
    arb_advance = chance(60);

    cq_clear = '0;
    if (chance(1)) begin
      cq_clear[$urandom%Lists] = 1'b1;
    end
    cq_append_list = ListWidth'($urandom);
    cq_append_valid = chance(phase == 1 ? 30 : 60) && pick_tag(cq_held, cq_append_tag);
    cq_pop_list = ListWidth'($urandom);
    cq_pop_valid = chance(phase == 0 ? 30 : 70) && cq_count[cq_pop_list] != '0 &&
        cq_pop_allowed[cq_pop_list];

    tl_append_fn = fn_t'($urandom % Functions);
    tl_append_valid = chance(phase == 1 ? 30 : 60) && pick_tag(tl_held, tl_append_tag);
    tl_pop_fn = fn_t'($urandom % Functions);
    tl_pop_valid = chance(phase == 0 ? 30 : 70) && tl_head_valid[tl_pop_fn];
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    drive_idle();
    ram_full_cycles = 0;
    cq_pops = 0;
    tl_pops = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      drive(cycle);
      @(posedge clk);
      ram_full_cycles += int'(ram_count == 7'd65);
      cq_pops += int'(cq_pop_valid);
      tl_pops += int'(tl_pop_valid);
      @(negedge clk);
    end

    drive_idle();
    repeat (2) @(posedge clk);
    $display("full RAM queue cycles %0d, list pops %0d and %0d", ram_full_cycles, cq_pops, tl_pops);
    if (ram_full_cycles == 0 || cq_pops == 0 || tl_pops == 0) begin
      $error("stimulus did not reach a full RAM queue or pop the lists");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
