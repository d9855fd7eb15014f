module fifo_harness #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   push_percent_i,
    input  int   pop_percent_i,
    input  logic flush_enable_i,
    output int   errors_o,
    output int   pops_o
);

  localparam int unsigned Width = $bits(data_t);

  logic flush;
  logic in_valid;
  logic in_ready;
  data_t in_data;
  logic out_valid;
  logic out_ready;
  data_t out_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  data_t model[$];
  logic accepted;

  hal_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  function automatic data_t random_data();
    logic [Width-1:0] bits = '0;
    for (int unsigned i = 0; i < Width; i += 32) begin
      bits = (bits << 32) | Width'($urandom());
    end
    return data_t'(bits);
  endfunction

  // stimulus, valid and data held until accepted
  initial begin
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = random_data();
  end

  always @(negedge clk_i) begin
    if (!in_valid || accepted) begin
      in_valid <= int'($urandom_range(99)) < push_percent_i;
      in_data  <= random_data();
    end
    out_ready <= int'($urandom_range(99)) < pop_percent_i;
    flush <= flush_enable_i && $urandom_range(999) == 0;
  end

  // check against the queue model
  initial begin
    errors_o = 0;
    pops_o   = 0;
    accepted = 1'b0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (int'(count) != model.size()) begin
        $error("fifo %0d: count %0d, model %0d", DEPTH, count, model.size());
        errors_o++;
      end
      if (in_ready != (model.size() < DEPTH)) begin
        $error("fifo %0d: in_ready %0b with %0d entries", DEPTH, in_ready, model.size());
        errors_o++;
      end
      if (out_valid != (model.size() > 0)) begin
        $error("fifo %0d: out_valid %0b with %0d entries", DEPTH, out_valid, model.size());
        errors_o++;
      end
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          $error("fifo %0d: popped %h, expected %h", DEPTH, out_data, model[0]);
          errors_o++;
        end
        void'(model.pop_front());
        pops_o++;
      end
      accepted = in_valid && in_ready;
      if (accepted) begin
        model.push_back(in_data);
      end
      if (flush) begin
        model.delete();
      end
    end
  end

endmodule
