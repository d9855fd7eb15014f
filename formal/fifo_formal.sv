module fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    input  logic [     WIDTH-1:0] in_data_i,
    input  logic                  out_ready_i,
    output logic [CountWidth-1:0] model_count_o
);

  typedef logic [WIDTH-1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   in_ready;
  logic   out_valid;
  data_t  out_data;
  count_t count;

  hal_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // reference queue, entry 0 is the oldest
  data_t model_q[DEPTH];
  count_t model_count_q;
  logic model_ready;
  logic model_push;
  logic model_pop;
  count_t model_after_pop;

  assign model_ready = model_count_q != count_t'(DEPTH);
  assign model_push = in_valid_i && model_ready;
  assign model_pop = out_ready_i && model_count_q != '0;
  assign model_after_pop = model_count_q - count_t'(model_pop);
  assign model_count_o = model_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_after_pop + count_t'(model_push);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (model_push && count_t'(i) == model_after_pop) begin
        model_q[i] <= in_data_i;
      end else if (model_pop && i + 1 < DEPTH) begin
        model_q[i] <= model_q[i+1];
      end
    end
  end

  // properties
  logic count_matches;
  logic ready_matches;
  logic valid_matches;
  logic data_matches;

  assign count_matches = count == model_count_q;
  assign ready_matches = in_ready == model_ready;
  assign valid_matches = out_valid == (model_count_q != '0);
  assign data_matches  = !out_valid || out_data == model_q[0];

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (count_matches);
      assert (ready_matches);
      assert (valid_matches);
      assert (data_matches);
    end
  end
`else
  count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == model_ready);
  valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (model_count_q != '0));
  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_data == model_q[0]);
`endif

endmodule
