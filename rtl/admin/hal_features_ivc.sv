module hal_features_ivc
  import hal_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [     NUM_FN-1:0] fn_load_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the vector grants are used here
    input  hal_grant_t [     NUM_FN-1:0] grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [     NUM_FN-1:0] default_i,
    input  logic                         fw_saved_write_i,
    input  logic                         fw_valid_write_i,
    input  logic       [            3:0] fw_word_i,
    input  logic       [           31:0] fw_wdata_i,
    output logic       [           31:0] fw_saved_rdata_o,
    output logic       [           31:0] fw_valid_rdata_o,
    input  logic                         set_valid_i,
    input  logic                         set_save_i,
    input  vec_t                         set_vector_i,
    input  logic                         set_cd_i,
    input  vec_t                         get_vector_i,
    output logic                         get_current_o,
    output logic                         get_saved_o,
    output logic                         get_saved_valid_o,
    output logic       [NUM_VECTORS-1:0] vector_cd_o
);

  `include "hal_assert.svh"

  localparam int unsigned VectorWords = (NUM_VECTORS + 31) / 32;

  function automatic logic vector_bit(logic [NUM_VECTORS-1:0] bits, vec_t index);
    return 32'(index) < NUM_VECTORS && bits[index];
  endfunction

  function automatic logic [31:0] vector_word(logic [NUM_VECTORS-1:0] bits, logic [3:0] word);
    logic [VectorWords*32-1:0] padded;
    logic [31:0] value;
    padded = (VectorWords * 32)'(bits);
    value  = '0;
    for (int unsigned index = 0; index < VectorWords; index++) begin
      if (32'(word) == index) begin
        value = padded[32*index+:32];
      end
    end
    return value;
  endfunction

  logic [NUM_VECTORS-1:0] ivc_current_q;
  logic [NUM_VECTORS-1:0] ivc_saved_q;
  logic [NUM_VECTORS-1:0] ivc_saved_valid_q;

  // interrupt vector configuration load, one function per cycle
  logic [NUM_FN-1:0] ivc_restore_pending_q;
  logic [NUM_FN-1:0] ivc_restore_pick;
  logic ivc_restore_active_q;
  logic [VEC_CNT_W:0] ivc_restore_start_q;
  logic [VEC_CNT_W:0] ivc_restore_end_q;
  logic ivc_restore_default_q;

  always_comb begin
    ivc_restore_pick = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (ivc_restore_pending_q[f] && ivc_restore_pick == '0) begin
        ivc_restore_pick[f] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ivc_restore_pending_q <= '0;
      ivc_restore_active_q <= 1'b0;
      ivc_restore_start_q <= '0;
      ivc_restore_end_q <= '0;
      ivc_restore_default_q <= 1'b0;
    end else begin
      ivc_restore_pending_q <= (ivc_restore_pending_q & ~ivc_restore_pick) | fn_load_i;
      ivc_restore_active_q  <= ivc_restore_pick != '0;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (ivc_restore_pick[f]) begin
          ivc_restore_start_q <= (VEC_CNT_W + 1)'(grant_i[f].vec_base);
          ivc_restore_end_q <= (VEC_CNT_W + 1)'(grant_i[f].vec_base) +
                               (VEC_CNT_W + 1)'(grant_i[f].vec_count);
          ivc_restore_default_q <= default_i[f];
        end
      end
    end
  end

  logic [NUM_VECTORS-1:0] restore_range;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
      restore_range[v] = ivc_restore_active_q && (VEC_CNT_W + 1)'(v) >= ivc_restore_start_q &&
                         (VEC_CNT_W + 1)'(v) < ivc_restore_end_q;
    end
  end

  // vector bits: firmware writes, then a set, then a load sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ivc_current_q <= '0;
      ivc_saved_q <= '0;
      ivc_saved_valid_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
        if (v / 32 == 32'(fw_word_i)) begin
          if (fw_saved_write_i) begin
            ivc_saved_q[v] <= fw_wdata_i[v%32];
          end
          if (fw_valid_write_i) begin
            ivc_saved_valid_q[v] <= fw_wdata_i[v%32];
          end
        end
      end
      if (set_valid_i) begin
        ivc_current_q[set_vector_i] <= set_cd_i;
        if (set_save_i) begin
          ivc_saved_q[set_vector_i] <= set_cd_i;
          ivc_saved_valid_q[set_vector_i] <= 1'b1;
        end
      end
      for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
        if (restore_range[v]) begin
          ivc_current_q[v] <= ivc_saved_valid_q[v] ? ivc_saved_q[v] : ivc_restore_default_q;
        end
      end
    end
  end

  // firmware reads
  assign fw_saved_rdata_o  = vector_word(ivc_saved_q, fw_word_i);
  assign fw_valid_rdata_o  = vector_word(ivc_saved_valid_q, fw_word_i);

  assign get_current_o     = vector_bit(ivc_current_q, get_vector_i);
  assign get_saved_o       = vector_bit(ivc_saved_q, get_vector_i);
  assign get_saved_valid_o = vector_bit(ivc_saved_valid_q, get_vector_i);
  assign vector_cd_o       = ivc_current_q;

  `HAL_ASSERT(set_vector_range_a, set_valid_i |-> 32'(set_vector_i) < NUM_VECTORS)
  `HAL_ASSERT(set_outside_load_a, set_valid_i |-> !vector_bit(restore_range, set_vector_i))
  `HAL_ASSERT(one_bitmap_write_a, !(fw_saved_write_i && fw_valid_write_i))
  `HAL_COVER(restore_two_c, $countones(ivc_restore_pending_q) > 1)

endmodule
