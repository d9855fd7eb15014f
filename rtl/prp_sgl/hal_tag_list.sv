module hal_tag_list
  import hal_pkg::*;
#(
    parameter bit REGISTER_HEAD = 1'b0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              append_valid_i,
    input  tag_t              append_tag_i,
    input  fn_t               append_fn_i,
    input  logic              pop_valid_i,
    input  fn_t               pop_fn_i,
    output logic [NUM_FN-1:0] head_valid_o,
    output tag_t [NUM_FN-1:0] head_tag_o
);

  `include "hal_assert.svh"

  typedef logic [TAG_CNT_W-1:0] count_t;

  tag_t [NUM_FN-1:0] head_q;
  tag_t [NUM_FN-1:0] tail_q;
  count_t [NUM_FN-1:0] count_q;
  logic [NUM_FN-1:0] head_pending_q;
  logic [NUM_FN-1:0] head_valid_q;
  logic load_valid_q;
  fn_t load_fn_q;
  tag_t next_tag;
  logic link_write;
  logic link_read;

  // next pointers
  hal_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_links (
      .clk_i          (clk_i),
      .read_enable_i  (link_read),
      .read_address_i (head_q[pop_fn_i]),
      .read_data_o    (next_tag),
      .write_enable_i (link_write),
      .write_address_i(tail_q[append_fn_i]),
      .write_data_i   (append_tag_i)
  );

  assign link_read = pop_valid_i && count_q[pop_fn_i] > count_t'(1);
  assign link_write = append_valid_i &&
      (count_q[append_fn_i] - count_t'(pop_valid_i && pop_fn_i == append_fn_i)) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_fn_q <= '0;
    end else begin
      load_valid_q <= link_read;
      load_fn_q <= pop_fn_i;
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_fn
    logic   append;
    logic   pop;
    count_t after_pop;

    assign append = append_valid_i && append_fn_i == fn_t'(f);
    assign pop = pop_valid_i && pop_fn_i == fn_t'(f);
    assign after_pop = count_q[f] - count_t'(pop);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[f] <= '0;
        tail_q[f] <= '0;
        count_q[f] <= '0;
        head_pending_q[f] <= 1'b0;
        head_valid_q[f] <= 1'b0;
      end else begin
        count_q[f] <= after_pop + count_t'(append);
        head_pending_q[f] <= pop && count_q[f] > count_t'(1);
        head_valid_q[f] <= pop ? append && count_q[f] == count_t'(1) : append || count_q[f] != '0;
        if (append) begin
          tail_q[f] <= append_tag_i;
        end
        if (append && after_pop == '0) begin
          head_q[f] <= append_tag_i;
        end else if (load_valid_q && load_fn_q == fn_t'(f)) begin
          head_q[f] <= next_tag;
        end
      end
    end

    // A registered head flag, with the pop and the append selecting late,
    // serves a reader whose arbiter follows it in the same cycle. A pop from
    // a list of two or more clears the flag until the next head is loaded.
    if (REGISTER_HEAD) begin : g_registered
      assign head_valid_o[f] = head_valid_q[f];
    end else begin : g_count
      assign head_valid_o[f] = count_q[f] != '0 && !head_pending_q[f];
    end

    `HAL_ASSERT(count_range_a, count_q[f] <= count_t'(NUM_TAGS))
    `HAL_ASSERT(head_valid_a, head_valid_q[f] == (count_q[f] != '0 && !head_pending_q[f]))
  end

  assign head_tag_o = head_q;

  `HAL_ASSERT(pop_ready_a, pop_valid_i |-> head_valid_o[pop_fn_i])
  `HAL_ASSERT_KNOWN(append_known_a, append_valid_i)
  `HAL_ASSERT_KNOWN(pop_known_a, pop_valid_i)

endmodule
