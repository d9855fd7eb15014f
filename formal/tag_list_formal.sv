module tag_list_formal
  import hal_pkg::*;
#(
    parameter int unsigned FUNCTIONS = 2,
    parameter int unsigned TAGS = 4,
    parameter bit REGISTER_HEAD = 1'b0,
    localparam int unsigned CountWidth = $clog2(TAGS + 1),
    localparam int unsigned TagIndexWidth = (TAGS > 1) ? $clog2(TAGS) : 1,
    localparam int unsigned FunctionIndexWidth = (FUNCTIONS > 1) ? $clog2(FUNCTIONS) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 append_valid_i,
    input  tag_t                                 append_tag_i,
    input  fn_t                                  append_fn_i,
    input  logic                                 pop_valid_i,
    input  fn_t                                  pop_fn_i,
    output logic [FUNCTIONS-1:0][CountWidth-1:0] model_count_o,
    output logic [     TAGS-1:0]                 held_o,
    output logic [   NUM_FN-1:0]                 head_valid_o
);

  typedef logic [CountWidth-1:0] count_t;

  tag_t [NUM_FN-1:0] head_tag;

  hal_tag_list #(
      .REGISTER_HEAD(REGISTER_HEAD)
  ) u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_tag_i  (append_tag_i),
      .append_fn_i   (append_fn_i),
      .pop_valid_i   (pop_valid_i),
      .pop_fn_i      (pop_fn_i),
      .head_valid_o  (head_valid_o),
      .head_tag_o    (head_tag)
  );

  // reference queues for the functions in use
  tag_t   model_q      [FUNCTIONS] [TAGS];
  count_t model_count_q[FUNCTIONS];
  tag_t   model_head;

  assign model_head = model_q[pop_fn_i[FunctionIndexWidth-1:0]][0];

  for (genvar f = 0; f < FUNCTIONS; f++) begin : g_model
    logic   pop_here;
    logic   append_here;
    count_t after_pop;

    assign pop_here = pop_valid_i && pop_fn_i == fn_t'(f);
    assign append_here = append_valid_i && append_fn_i == fn_t'(f);
    assign after_pop = model_count_q[f] - count_t'(pop_here);
    assign model_count_o[f] = model_count_q[f];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        model_count_q[f] <= '0;
      end else begin
        model_count_q[f] <= after_pop + count_t'(append_here);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < TAGS; i++) begin
        if (append_here && count_t'(i) == after_pop) begin
          model_q[f][i] <= append_tag_i;
        end else if (pop_here && i + 1 < TAGS) begin
          model_q[f][i] <= model_q[f][i+1];
        end
      end
    end
  end

  // tags on some list
  always_comb begin
    held_o = '0;
    for (int unsigned f = 0; f < FUNCTIONS; f++) begin
      for (int unsigned i = 0; i < TAGS; i++) begin
        if (count_t'(i) < model_count_q[f] && 32'(model_q[f][i]) < TAGS) begin
          held_o[model_q[f][i][TagIndexWidth-1:0]] = 1'b1;
        end
      end
    end
  end

  // environment, every tag is owned by one list at a time
  logic append_legal;
  logic pop_legal;

  assign append_legal = !append_valid_i ||
      (32'(append_fn_i) < FUNCTIONS && 32'(append_tag_i) < TAGS &&
       (!held_o[append_tag_i[TagIndexWidth-1:0]] || (pop_valid_i && model_head == append_tag_i)));
  assign pop_legal = !pop_valid_i || (32'(pop_fn_i) < FUNCTIONS && head_valid_o[pop_fn_i]);

  // a list waiting for its next head has one one cycle later
  logic [NUM_FN-1:0] waiting;
  logic [NUM_FN-1:0] waiting_q;

  always_comb begin
    waiting = '0;
    for (int unsigned f = 0; f < FUNCTIONS; f++) begin
      waiting[f] = model_count_q[f] != '0 && !head_valid_o[f];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting;
    end
  end

  // properties
  logic valid_consistent;
  logic order_matches;
  logic settled;

  always_comb begin
    valid_consistent = 1'b1;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (head_valid_o[f] && (f >= FUNCTIONS || model_count_q[f] == '0)) begin
        valid_consistent = 1'b0;
      end
    end
  end

  assign order_matches = !pop_valid_i || head_tag[pop_fn_i] == model_head;
  assign settled = (waiting_q & waiting) == '0;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (append_legal);
    assume (pop_legal);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (valid_consistent);
      assert (order_matches);
      assert (settled);
    end
  end
`else
  append_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) append_legal);
  pop_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_legal);

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_i |-> head_tag[pop_fn_i] == model_head);

  for (genvar f = 0; f < NUM_FN; f++) begin : g_checks
    if (f < FUNCTIONS) begin : g_used
      valid_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid_o[f] |-> model_count_q[f] != '0);
      settle_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) waiting[f] |=> !waiting[f]);
    end else begin : g_unused
      idle_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid_o[f]);
    end
  end
`endif

endmodule
