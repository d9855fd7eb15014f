module hal_features_ivc
  import hal_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [     NUM_FN-1:0] fn_clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the vector grants are used here
    input  hal_grant_t [     NUM_FN-1:0] grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [     NUM_FN-1:0] saved_valid_i,
    input  logic       [     NUM_FN-1:0] default_i,
    input  logic                         fw_write_i,
    input  logic       [            3:0] fw_word_i,
    input  logic       [           31:0] fw_wdata_i,
    output logic       [           31:0] fw_rdata_o,
    input  logic                         set_valid_i,
    input  logic                         set_save_i,
    input  vec_t                         set_vector_i,
    input  logic                         set_cd_i,
    input  vec_t                         get_vector_i,
    output logic                         get_current_o,
    output logic                         get_saved_o,
    output logic       [NUM_VECTORS-1:0] vector_cd_o
);

  `include "hal_assert.svh"

  localparam int unsigned VectorWords = (NUM_VECTORS + 31) / 32;

  function automatic logic vector_bit(logic [NUM_VECTORS-1:0] bits, vec_t index);
    return 32'(index) < NUM_VECTORS && bits[index];
  endfunction

  logic [NUM_VECTORS-1:0] ivc_current_q;
  logic [NUM_VECTORS-1:0] ivc_saved_q;

  // interrupt vector configuration restore, one function per cycle
  logic [NUM_FN-1:0] ivc_restore_pending_q;
  logic [NUM_FN-1:0] ivc_restore_pick;
  logic ivc_restore_active_q;
  logic [VEC_CNT_W:0] ivc_restore_start_q;
  logic [VEC_CNT_W:0] ivc_restore_end_q;
  logic ivc_restore_saved_q;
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
      ivc_restore_saved_q <= 1'b0;
      ivc_restore_default_q <= 1'b0;
    end else begin
      ivc_restore_pending_q <= (ivc_restore_pending_q & ~ivc_restore_pick) | fn_clear_i;
      ivc_restore_active_q  <= ivc_restore_pick != '0;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (ivc_restore_pick[f]) begin
          ivc_restore_start_q <= (VEC_CNT_W + 1)'(grant_i[f].vec_base);
          ivc_restore_end_q <= (VEC_CNT_W + 1)'(grant_i[f].vec_base) +
                               (VEC_CNT_W + 1)'(grant_i[f].vec_count);
          ivc_restore_saved_q <= saved_valid_i[f];
          ivc_restore_default_q <= default_i[f];
        end
      end
    end
  end

  // vector bits: firmware writes, then a set, then a restore sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ivc_current_q <= '0;
      ivc_saved_q   <= '0;
    end else begin
      if (fw_write_i) begin
        for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
          if (v / 32 == 32'(fw_word_i)) begin
            ivc_saved_q[v] <= fw_wdata_i[v%32];
          end
        end
      end
      if (set_valid_i) begin
        ivc_current_q[set_vector_i] <= set_cd_i;
        if (set_save_i) begin
          ivc_saved_q[set_vector_i] <= set_cd_i;
        end
      end
      if (ivc_restore_active_q) begin
        for (int unsigned v = 0; v < NUM_VECTORS; v++) begin
          if ((VEC_CNT_W + 1)'(v) >= ivc_restore_start_q &&
              (VEC_CNT_W + 1)'(v) < ivc_restore_end_q) begin
            ivc_current_q[v] <= ivc_restore_saved_q ? ivc_saved_q[v] : ivc_restore_default_q;
          end
        end
      end
    end
  end

  // firmware reads of the saved bits
  logic [VectorWords*32-1:0] ivc_saved_padded;

  assign ivc_saved_padded = (VectorWords * 32)'(ivc_saved_q);

  always_comb begin
    fw_rdata_o = '0;
    for (int unsigned word = 0; word < VectorWords; word++) begin
      if (32'(fw_word_i) == word) begin
        fw_rdata_o = ivc_saved_padded[32*word+:32];
      end
    end
  end

  assign get_current_o = vector_bit(ivc_current_q, get_vector_i);
  assign get_saved_o   = vector_bit(ivc_saved_q, get_vector_i);
  assign vector_cd_o   = ivc_current_q;

  `HAL_ASSERT(set_vector_range_a, set_valid_i |-> 32'(set_vector_i) < NUM_VECTORS)
  `HAL_COVER(restore_two_c, $countones(ivc_restore_pending_q) > 1)

endmodule
