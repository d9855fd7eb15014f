module hal_arb_credit
  import hal_pkg::*;
  import hal_arb_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  hal_arb_feat_t [          NUM_FN-1:0]                           arb_feat_i,
    input  logic          [          NUM_FN-1:0][                     7:0] fn_weight_i,
    input  fn_t                                                            sel_fn_i,
    input  logic                                                           sel_limited_i,
    input  hal_prio_e                                                      sel_class_i,
    input  logic                                                           sel_fn_reload_i,
    input  credit_t                                                        sel_fn_credit_i,
    input  logic                                                           sel_class_reload_i,
    input  class_credit_t                                                  sel_class_credit_i,
    input  logic                                                           read_i,
    input  logic                                                           form_i,
    input  logic          [ARB_PICK_INDEX_W-1:0]                           form_index_i,
    input  count_t                                                         form_count_i,
    output logic                                                           update_o,
    output credit_t       [          NUM_FN-1:0]                           fn_credit_o,
    output logic          [          NUM_FN-1:0]                           fn_credited_o,
    output class_credit_t [          NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credit_o,
    output logic          [          NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credited_o
);

  `include "hal_assert.svh"

credit_t [NUM_FN-1:0] fn_credit_q;
  class_credit_t [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credit_q;

  // credits after the update of the last formed pick, which stage 1 reads
  credit_t [NUM_FN-1:0] fn_credit_now;
  class_credit_t [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credit_now;
  logic [NUM_FN-1:0] fn_credited_now;
  logic [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credited_now;

  // credits after each possible count, indexed by the count modulo 8 (8 is entry 0), are
  // registered to keep synthesis from moving the subtraction behind the late count
  credit_t [MAX_PICK-1:0] fn_credit_after_q;
  class_credit_t [MAX_PICK-1:0] class_credit_after_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      for (int unsigned k = 0; k < MAX_PICK; k++) begin
        fn_credit_after_q[k] <= sel_fn_credit_i - credit_t'((k == 0) ? MAX_PICK : k);
        class_credit_after_q[k] <= sel_class_credit_i - class_credit_t'((k == 0) ? MAX_PICK : k);
      end
    end
  end

  // Credits are written in the cycle after the pick is formed, from the registered count
  // index, so that the late count drives only a few flops. Stage 1 of the next selection runs in
  // that cycle and reads the written values through fn_credit_now and class_credit_now. The
  // selection registers still hold the formed pick then, because they load only after it.
  logic credit_update_q;
  logic [ARB_PICK_INDEX_W-1:0] credit_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_update_q <= 1'b0;
      credit_index_q  <= '0;
    end else begin
      credit_update_q <= form_i;
      if (form_i) begin
        credit_index_q <= form_index_i;
      end
    end
  end

  // A reload never gives a zero credit, so the credited flags take the reload without its
  // weights, which keeps the weight inputs out of the function pick.
  logic fn_after_credited;
  logic class_after_credited;

  assign fn_after_credited = fn_credit_after_q[credit_index_q] != '0;
  assign class_after_credited = class_credit_after_q[credit_index_q] != '0;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_credited_now[f] = fn_credit_q[f] != '0;
      for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
        class_credited_now[f][k] = class_credit_q[f][k] != '0;
      end
      if (credit_update_q && fn_t'(f) == sel_fn_i) begin
        fn_credited_now[f] = fn_after_credited;
      end else if (credit_update_q && sel_fn_reload_i) begin
        fn_credited_now[f] = 1'b1;
      end
      if (credit_update_q && sel_limited_i && fn_t'(f) == sel_fn_i) begin
        for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
          if (hal_prio_e'(k + 1) == sel_class_i) begin
            class_credited_now[f][k] = class_after_credited;
          end else if (sel_class_reload_i) begin
            class_credited_now[f][k] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    fn_credit_now = fn_credit_q;
    class_credit_now = class_credit_q;
    if (credit_update_q) begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (fn_t'(f) == sel_fn_i) begin
          fn_credit_now[f] = fn_credit_after_q[credit_index_q];
        end else if (sel_fn_reload_i) begin
          fn_credit_now[f] = weight_of(fn_weight_i[f]);
        end
      end
      if (sel_limited_i) begin
        for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
          if (hal_prio_e'(k + 1) == sel_class_i) begin
            class_credit_now[sel_fn_i][k] = class_credit_after_q[credit_index_q];
          end else if (sel_class_reload_i) begin
            class_credit_now[sel_fn_i][k] = class_weight_of(
                arb_feat_i[sel_fn_i].hpw, arb_feat_i[sel_fn_i].mpw, arb_feat_i[sel_fn_i].lpw, k);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fn_credit_q <= '0;
      class_credit_q <= '0;
    end else begin
      fn_credit_q <= fn_credit_now;
      class_credit_q <= class_credit_now;
    end
  end

  assign update_o = credit_update_q;
  assign fn_credit_o = fn_credit_now;
  assign fn_credited_o = fn_credited_now;
  assign class_credit_o = class_credit_now;
  assign class_credited_o = class_credited_now;

`ifndef SYNTHESIS
  // the credited flags against the credit values they stand for
  logic [NUM_FN-1:0] fn_credited_values;
  logic [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] class_credited_values;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      fn_credited_values[f] = fn_credit_now[f] != '0;
      for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
        class_credited_values[f][k] = class_credit_now[f][k] != '0;
      end
    end
  end

  // entries of each weighted class since its function's last class reload, against the
  // credit that reload gave it
  class_credit_t [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] round_used_q;
  class_credit_t [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] round_credit_q;
  logic [NUM_FN-1:0][ARB_WEIGHTED_CLASSES-1:0] round_within;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_used_q   <= '0;
      round_credit_q <= '0;
    end else if (form_i && sel_limited_i) begin
      for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
        class_credit_t used;
        used = sel_class_reload_i ? '0 : round_used_q[sel_fn_i][k];
        if (hal_prio_e'(k + 1) == sel_class_i) begin
          used = used + class_credit_t'(form_count_i);
          if (sel_class_reload_i) begin
            round_credit_q[sel_fn_i][k] <= sel_class_credit_i;
          end
        end else if (sel_class_reload_i) begin
          round_credit_q[sel_fn_i][k] <= class_weight_of(
              arb_feat_i[sel_fn_i].hpw, arb_feat_i[sel_fn_i].mpw, arb_feat_i[sel_fn_i].lpw, k);
        end
        round_used_q[sel_fn_i][k] <= used;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      for (int unsigned k = 0; k < ARB_WEIGHTED_CLASSES; k++) begin
        round_within[f][k] = round_used_q[f][k] <= round_credit_q[f][k];
      end
    end
  end

  `HAL_ASSERT(round_within_weight_a, &round_within)
  `HAL_ASSERT(credited_now_a,
              fn_credited_now == fn_credited_values && class_credited_now == class_credited_values)
`endif

  `HAL_ASSERT_KNOWN(credit_update_known_a, credit_update_q)

endmodule
