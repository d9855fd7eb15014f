module arb_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WaitWidth = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] request_i,
    input logic         advance_i
);

  typedef logic [N-1:0] vector_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [WaitWidth-1:0] wait_t;

  vector_t grant;
  index_t  grant_index;
  logic    grant_valid;

  hal_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // reference arbiter, searches from the index after the last winner
  index_t  start_q;
  index_t  model_index;
  logic    model_valid;
  vector_t model_grant;

  always_comb begin
    model_index = '0;
    model_valid = 1'b0;
    for (int unsigned step = 0; step < N; step++) begin
      int unsigned candidate;
      candidate = (int'(start_q) + step) % N;
      if (!model_valid && request_i[candidate]) begin
        model_index = index_t'(candidate);
        model_valid = 1'b1;
      end
    end
    model_grant = model_valid ? vector_t'(1) << model_index : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (advance_i && model_valid) begin
      start_q <= (int'(model_index) == N - 1) ? '0 : model_index + index_t'(1);
    end
  end

  // advances that passed over each held request
  wait_t [N-1:0] wait_q;

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!request_i[i] || (advance_i && grant[i])) begin
        wait_q[i] <= '0;
      end else if (advance_i && grant_valid && wait_q[i] != wait_t'(N)) begin
        wait_q[i] <= wait_q[i] + wait_t'(1);
      end
    end
  end

  // properties
  logic onehot;
  logic requested;
  logic valid_matches;
  logic index_matches;
  logic reference_matches;
  logic wait_bounded;

  assign onehot = (grant & (grant - vector_t'(1))) == '0;
  assign requested = (grant & ~request_i) == '0;
  assign valid_matches = grant_valid == (request_i != '0);
  assign index_matches = !grant_valid || grant == vector_t'(1) << grant_index;
  assign reference_matches = grant == model_grant;

  always_comb begin
    wait_bounded = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      if (wait_q[i] > wait_t'(N - 1)) begin
        wait_bounded = 1'b0;
      end
    end
  end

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
      assert (onehot);
      assert (requested);
      assert (valid_matches);
      assert (index_matches);
      assert (reference_matches);
      assert (wait_bounded);
    end
  end
`else
  onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~request_i) == '0);
  valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (request_i != '0));
  index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid |-> grant == vector_t'(1) << grant_index);
  reference_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant == model_grant);

  for (genvar i = 0; i < N; i++) begin : g_progress
    progress_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_q[i] == wait_t'(N - 1) && request_i[i] && advance_i |-> grant[i]);
  end
`endif

endmodule
