module arb_harness #(
    parameter int unsigned N = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   cycles_i,
    output logic done_o,
    output int   errors_o,
    output int   grants_o
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] request;
  logic advance;
  logic [N-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic grant_valid;
  int pointer;
  int expected;
  int waited[N];
  int window_count[N];
  int window_grants;
  logic saturated;
  logic [N-1:0] served;

  hal_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request),
      .advance_i    (advance),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // saturated phase first (fairness windows), then random requests
  initial begin
    done_o = 1'b0;
    request = '0;
    advance = 1'b0;
    saturated = 1'b0;
    @(posedge rst_ni);
    @(negedge clk_i);
    saturated = 1'b1;
    for (int i = 0; i < 8 * N; i++) begin
      request = '1;
      advance = 1'b1;
      @(negedge clk_i);
    end
    saturated = 1'b0;
    for (int i = 0; i < cycles_i; i++) begin
      for (int unsigned r = 0; r < N; r++) begin
        // a request stays up until granted, as a client would hold it
        if (!request[r] || served[r]) begin
          request[r] = $urandom_range(3) == 0;
        end
      end
      advance = $urandom_range(2) != 0;
      @(negedge clk_i);
    end
    request = '0;
    advance = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
  end

  // reference: first requester at or after the pointer
  initial begin
    errors_o = 0;
    grants_o = 0;
    pointer = 0;
    window_grants = 0;
    for (int r = 0; r < N; r++) begin
      waited[r] = 0;
      window_count[r] = 0;
    end
  end

  always @(posedge clk_i) begin
    served = advance ? grant : '0;
    if (rst_ni) begin
      expected = -1;
      for (int k = 0; k < N; k++) begin
        if (expected < 0 && request[(pointer+k)%N]) begin
          expected = (pointer + k) % N;
        end
      end
      if (grant_valid != (expected >= 0)) begin
        $error("arb %0d: grant_valid %0b, expected %0b", N, grant_valid, expected >= 0);
        errors_o++;
      end
      if (expected >= 0 && (grant != (N'(1) << expected) || int'(grant_index) != expected)) begin
        $error("arb %0d: grant %b index %0d, expected %0d", N, grant, grant_index, expected);
        errors_o++;
      end
      if (expected < 0 && grant != '0) begin
        $error("arb %0d: grant %b without request", N, grant);
        errors_o++;
      end

      if (advance && expected >= 0) begin
        grants_o++;
        pointer = (expected + 1) % N;
        // starvation bound: fewer than N other grants while waiting
        for (int r = 0; r < N; r++) begin
          if (r == expected || !request[r]) begin
            waited[r] = 0;
          end else if (request[r]) begin
            waited[r]++;
            if (waited[r] >= N) begin
              $error("arb %0d: requester %0d waited %0d grants", N, r, waited[r]);
              errors_o++;
            end
          end
        end
        // fairness: every window of N saturated grants covers each once
        if (saturated) begin
          window_count[expected]++;
          window_grants++;
          if (window_grants == N) begin
            for (int r = 0; r < N; r++) begin
              if (window_count[r] != 1) begin
                $error("arb %0d: requester %0d got %0d grants in a window", N, r, window_count[r]);
                errors_o++;
              end
              window_count[r] = 0;
            end
            window_grants = 0;
          end
        end
      end
    end
  end

endmodule
