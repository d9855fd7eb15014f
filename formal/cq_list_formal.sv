module cq_list_formal
  import hal_pkg::*;
#(
    parameter int unsigned LISTS = 2,
    parameter int unsigned TAGS = 4,
    localparam int unsigned ListWidth = (LISTS > 1) ? $clog2(LISTS) : 1,
    localparam int unsigned CountWidth = $clog2(TAGS + 1),
    localparam int unsigned TagIndexWidth = (TAGS > 1) ? $clog2(TAGS) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 append_valid_i,
    input  logic [ListWidth-1:0]                 append_list_i,
    input  tag_t                                 append_tag_i,
    input  logic                                 pop_valid_i,
    input  logic [ListWidth-1:0]                 pop_list_i,
    input  logic [    LISTS-1:0]                 clear_i,
    output logic [    LISTS-1:0][CountWidth-1:0] model_count_o,
    output logic [     TAGS-1:0]                 held_o,
    output logic [    LISTS-1:0]                 pop_allowed_o
);

  typedef logic [ListWidth-1:0] list_t;
  typedef logic [CountWidth-1:0] count_t;

  tag_t pop_tag;
  logic [LISTS-1:0] nonempty;

  hal_cq_list #(
      .LISTS(LISTS)
  ) u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_list_i (append_list_i),
      .append_tag_i  (append_tag_i),
      .pop_valid_i   (pop_valid_i),
      .pop_list_i    (pop_list_i),
      .pop_tag_o     (pop_tag),
      .clear_i       (clear_i),
      .nonempty_o    (nonempty),
      .pop_allowed_o (pop_allowed_o)
  );

  // reference queues, a clear drops the whole list and any append to it
  tag_t   model_q      [LISTS] [TAGS];
  count_t model_count_q[LISTS];
  tag_t   model_head;

  assign model_head = model_q[pop_list_i][0];

  for (genvar l = 0; l < LISTS; l++) begin : g_model
    logic   pop_here;
    logic   append_here;
    count_t after_pop;

    assign pop_here = pop_valid_i && pop_list_i == list_t'(l);
    assign append_here = append_valid_i && append_list_i == list_t'(l);
    assign after_pop = model_count_q[l] - count_t'(pop_here);
    assign model_count_o[l] = model_count_q[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        model_count_q[l] <= '0;
      end else if (clear_i[l]) begin
        model_count_q[l] <= '0;
      end else begin
        model_count_q[l] <= after_pop + count_t'(append_here);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < TAGS; i++) begin
        if (append_here && count_t'(i) == after_pop) begin
          model_q[l][i] <= append_tag_i;
        end else if (pop_here && i + 1 < TAGS) begin
          model_q[l][i] <= model_q[l][i+1];
        end
      end
    end
  end

  // tags on some list
  always_comb begin
    held_o = '0;
    for (int unsigned l = 0; l < LISTS; l++) begin
      for (int unsigned i = 0; i < TAGS; i++) begin
        if (count_t'(i) < model_count_q[l] && 32'(model_q[l][i]) < TAGS) begin
          held_o[model_q[l][i][TagIndexWidth-1:0]] = 1'b1;
        end
      end
    end
  end

  // environment, every tag is owned by one list at a time
  logic append_legal;
  logic pop_legal;

  assign append_legal = !append_valid_i ||
      (32'(append_list_i) < LISTS && 32'(append_tag_i) < TAGS &&
       (!held_o[append_tag_i[TagIndexWidth-1:0]] || (pop_valid_i && model_head == append_tag_i)));
  assign pop_legal = !pop_valid_i ||
      (32'(pop_list_i) < LISTS && model_count_q[pop_list_i] != '0 && pop_allowed_o[pop_list_i]);

  // a blocked list is free again one cycle later
  logic [LISTS-1:0] blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      blocked_q <= ~pop_allowed_o;
    end
  end

  // properties
  logic nonempty_matches;
  logic order_matches;
  logic unblocked;

  always_comb begin
    nonempty_matches = 1'b1;
    for (int unsigned l = 0; l < LISTS; l++) begin
      if (nonempty[l] != (model_count_q[l] != '0)) begin
        nonempty_matches = 1'b0;
      end
    end
  end

  assign order_matches = !pop_valid_i || pop_tag == model_head;
  assign unblocked = (blocked_q & ~pop_allowed_o) == '0;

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
      assert (nonempty_matches);
      assert (order_matches);
      assert (unblocked);
    end
  end
`else
  append_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) append_legal);
  pop_legal_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_legal);

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> pop_tag == model_head);

  for (genvar l = 0; l < LISTS; l++) begin : g_checks
    nonempty_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        nonempty[l] == (model_count_q[l] != '0));
    unblocked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_allowed_o[l] |=> pop_allowed_o[l]);
  end
`endif

endmodule
