module hal_cq_list
  import hal_pkg::*;
#(
    parameter int unsigned LISTS = 16,
    localparam int unsigned ListWidth = (LISTS > 1) ? $clog2(LISTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 append_valid_i,
    input logic [ListWidth-1:0] append_list_i,
    input tag_t                 append_tag_i,

    input  logic                 pop_valid_i,
    input  logic [ListWidth-1:0] pop_list_i,
    output tag_t                 pop_tag_o,

    input  logic [LISTS-1:0] clear_i,
    output logic [LISTS-1:0] nonempty_o,
    output logic [LISTS-1:0] pop_allowed_o
);

  `include "hal_assert.svh"

  typedef logic [ListWidth-1:0] list_t;

  tag_t [LISTS-1:0] head_q;
  tag_t [LISTS-1:0] tail_q;
  logic [LISTS-1:0] nonempty_q;

  tag_t pop_head;
  tag_t pop_tail;
  tag_t append_tail;
  logic pop_last;
  logic append_same;
  logic append_linked;

  // a list index past the last list reads as an empty list
  logic pop_in_range;
  logic append_in_range;

  assign pop_in_range = 32'(pop_list_i) < LISTS;
  assign append_in_range = 32'(append_list_i) < LISTS;
  assign pop_head = pop_in_range ? head_q[pop_list_i] : '0;
  assign pop_tail = pop_in_range ? tail_q[pop_list_i] : '0;
  assign append_tail = append_in_range ? tail_q[append_list_i] : '0;
  assign pop_tag_o = pop_head;

  assign append_same = append_valid_i && pop_valid_i && append_list_i == pop_list_i;
  assign pop_last = pop_valid_i && pop_head == pop_tail;

  // an append links behind the old tail unless the list is empty
  assign append_linked = append_valid_i && append_in_range && nonempty_q[append_list_i];

  // next pointers
  tag_t next_read;

  hal_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_next (
      .clk_i          (clk_i),
      .read_enable_i  (pop_valid_i),
      .read_address_i (pop_head),
      .read_data_o    (next_read),
      .write_enable_i (append_linked),
      .write_address_i(append_tail),
      .write_data_i   (append_tag_i)
  );

  // the head moves one cycle after its pop, once the next pointer is read.
  // an append behind a single-entry list that is popped in the same cycle
  // writes the pointer being read, so its tag is forwarded instead.
  logic  pending_q;
  list_t pending_list_q;
  logic  forward_q;
  tag_t  forward_tag_q;
  tag_t  pending_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_list_q <= '0;
      forward_q <= 1'b0;
      forward_tag_q <= '0;
    end else begin
      pending_q <= pop_valid_i && (!pop_last || append_same) &&
          !(pop_in_range && clear_i[pop_list_i]);
      pending_list_q <= pop_list_i;
      forward_q <= pop_last && append_same;
      forward_tag_q <= append_tag_i;
    end
  end

  assign pending_head = forward_q ? forward_tag_q : next_read;

  for (genvar l = 0; l < LISTS; l++) begin : g_list
    logic pop_here;
    logic append_here;
    logic settle_here;

    assign pop_here = pop_valid_i && pop_list_i == list_t'(l);
    assign append_here = append_valid_i && append_list_i == list_t'(l);
    assign settle_here = pending_q && pending_list_q == list_t'(l);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[l] <= '0;
        tail_q[l] <= '0;
        nonempty_q[l] <= 1'b0;
      end else if (clear_i[l]) begin
        nonempty_q[l] <= 1'b0;
      end else begin
        if (settle_here) begin
          head_q[l] <= pending_head;
        end
        if (append_here) begin
          tail_q[l] <= append_tag_i;
          if (!nonempty_q[l]) begin
            head_q[l] <= append_tag_i;
          end
        end
        if (append_here) begin
          nonempty_q[l] <= 1'b1;
        end else if (pop_here && pop_last) begin
          nonempty_q[l] <= 1'b0;
        end
      end
    end

    assign pop_allowed_o[l] = !settle_here;
  end

  assign nonempty_o = nonempty_q;

  `HAL_ASSERT_INIT(lists_check_a, LISTS >= 2)
  `HAL_ASSERT(pop_nonempty_a, pop_valid_i |-> nonempty_q[pop_list_i])
  `HAL_ASSERT(pop_settled_a, pop_valid_i |-> pop_allowed_o[pop_list_i])
  `HAL_ASSERT(pop_range_a, pop_valid_i |-> 32'(pop_list_i) < LISTS)
  `HAL_ASSERT(append_range_a, append_valid_i |-> 32'(append_list_i) < LISTS)
  `HAL_ASSERT(settle_nonempty_a,
              pending_q |-> nonempty_q[pending_list_q] || clear_i[pending_list_q])
  `HAL_ASSERT_KNOWN(pop_known_a, pop_valid_i)
  `HAL_ASSERT_KNOWN(append_known_a, append_valid_i)
  `HAL_COVER(append_pop_same_c, append_same && pop_last)

endmodule
