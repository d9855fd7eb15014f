module fifo_ram_formal #(
    parameter int unsigned DEPTH = 65,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    input  logic [     WIDTH-1:0] in_data_i,
    input  logic                  out_ready_i,
    output logic [     WIDTH-1:0] push_sequence_o,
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

  // every push carries its sequence number, which the queue never inspects,
  // so in-order delivery means each pop returns the next number expected.
  data_t  push_sequence_q;
  data_t  pop_sequence_q;
  count_t model_count_q;
  logic   model_ready;
  logic   model_push;
  logic   model_pop;

  assign model_ready = model_count_q != count_t'(DEPTH);
  assign model_push = in_valid_i && model_ready;
  assign model_pop = out_ready_i && model_count_q != '0;
  assign push_sequence_o = push_sequence_q;
  assign model_count_o = model_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_sequence_q <= '0;
      pop_sequence_q  <= '0;
      model_count_q   <= '0;
    end else if (flush_i) begin
      pop_sequence_q  <= push_sequence_q + data_t'(model_push);
      push_sequence_q <= push_sequence_q + data_t'(model_push);
      model_count_q   <= '0;
    end else begin
      push_sequence_q <= push_sequence_q + data_t'(model_push);
      pop_sequence_q  <= pop_sequence_q + data_t'(model_pop);
      model_count_q   <= model_count_q - count_t'(model_pop) + count_t'(model_push);
    end
  end

  // properties
  logic sequence_legal;
  logic count_matches;
  logic ready_matches;
  logic valid_matches;
  logic data_matches;

  assign sequence_legal = in_data_i == push_sequence_q;
  assign count_matches  = count == model_count_q;
  assign ready_matches  = in_ready == model_ready;
  assign valid_matches  = out_valid == (model_count_q != '0);
  assign data_matches   = !out_valid || out_data == pop_sequence_q;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (sequence_legal);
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
  sequence_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) in_data_i == push_sequence_q);

  count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == model_ready);
  valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (model_count_q != '0));
  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_data == pop_sequence_q);
`endif

endmodule
