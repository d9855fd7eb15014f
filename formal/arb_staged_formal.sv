module arb_staged_formal #(
    parameter int unsigned N = 6,
    parameter int unsigned GROUP = 2,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Groups = (N + GROUP - 1) / GROUP
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] request_i,
    input logic         advance_i
);

  typedef logic [N-1:0] vector_t;
  typedef logic [IndexWidth-1:0] index_t;

  vector_t grant;
  index_t  grant_index;
  logic    grant_valid;

  hal_rr_arb_staged #(
      .N    (N),
      .GROUP(GROUP)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // Reference arbiter. It grants from the requests of the cycle before,
  // without the one granted and advanced then: first the group after the last
  // advanced group that has such a request, then inside it the request after
  // the last one advanced there.
  vector_t offered_q;
  logic [3:0] group_start_q;
  logic [3:0] local_start_q[Groups];
  logic model_valid;
  int unsigned model_index;
  vector_t model_grant;

  always_comb begin
    model_valid = 1'b0;
    model_index = 0;
    for (int unsigned step = 0; step < Groups; step++) begin
      int unsigned g;
      g = (32'(group_start_q) + step) % Groups;
      for (int unsigned i = 0; i < GROUP; i++) begin
        int unsigned candidate;
        candidate = g * GROUP + (32'(local_start_q[g]) + i) % GROUP;
        if (!model_valid && candidate < N && offered_q[candidate]) begin
          model_valid = 1'b1;
          model_index = candidate;
        end
      end
    end
    model_grant = model_valid ? vector_t'(1) << model_index : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
      group_start_q <= '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        local_start_q[g] <= '0;
      end
    end else begin
      offered_q <= request_i & ~(advance_i ? model_grant : '0);
      if (advance_i && model_valid) begin
        group_start_q <= 4'((model_index / GROUP + 1) % Groups);
        local_start_q[model_index/GROUP] <= 4'((model_index % GROUP + 1) % GROUP);
      end
    end
  end

  // properties
  logic onehot;
  logic valid_matches;
  logic index_matches;
  logic reference_matches;

  assign onehot = (grant & (grant - vector_t'(1))) == '0;
  assign valid_matches = grant_valid == (grant != '0);
  assign index_matches = !grant_valid || grant == vector_t'(1) << grant_index;
  assign reference_matches = grant == model_grant;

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
      assert (valid_matches);
      assert (index_matches);
      assert (reference_matches);
    end
  end
`else
  onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (grant != '0));
  index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid |-> grant == vector_t'(1) << grant_index);
  reference_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant == model_grant);
`endif

endmodule
