module hal_features_store
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // firmware writes to the per-function blocks
    input logic        fw_write_i,
    input fn_t         fw_fn_i,
    input logic [ 5:0] fw_offset_i,
    input logic [31:0] fw_wdata_i,

    // set features
    input logic        set_i,
    input logic        save_i,
    input fn_t         fn_i,
    input logic [ 7:0] fid_i,
    input logic [31:0] cdw11_i,
    input logic [31:0] queues_i,

    // loads at an enable, controller reset or flr
    input logic [NUM_FN-1:0] fn_load_i,

    // controller reset or flr
    input logic [NUM_FN-1:0] fn_clear_i,

    output hal_arb_feat_t [NUM_FN-1:0]       arb_current_o,
    output hal_arb_feat_t [NUM_FN-1:0]       arb_default_o,
    output hal_arb_feat_t [NUM_FN-1:0]       arb_saved_o,
    output hal_coalesce_t [NUM_FN-1:0]       ic_current_o,
    output hal_coalesce_t [NUM_FN-1:0]       ic_default_o,
    output hal_coalesce_t [NUM_FN-1:0]       ic_saved_o,
    output logic          [NUM_FN-1:0]       vwc_current_o,
    output logic          [NUM_FN-1:0]       vwc_default_o,
    output logic          [NUM_FN-1:0]       vwc_saved_o,
    output logic          [NUM_FN-1:0]       ivc_default_o,
    output logic          [NUM_FN-1:0]       queues_set_o,
    output logic          [NUM_FN-1:0][31:0] queues_o,
    output logic          [NUM_FN-1:0]       arb_saved_valid_o,
    output logic          [NUM_FN-1:0]       vwc_saved_valid_o,
    output logic          [NUM_FN-1:0]       ic_saved_valid_o
);

  `include "hal_assert.svh"

  // saved-valid bits of the per-function features
  typedef struct packed {
    logic ic;
    logic vwc;
    logic arb;
  } saved_valid_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits 7:3 are dropped
  function automatic hal_arb_feat_t arb_from_dword(logic [31:0] value);
    return '{hpw: value[31:24], mpw: value[23:16], lpw: value[15:8], ab: value[2:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  hal_arb_feat_t [NUM_FN-1:0] arb_current_q;
  hal_arb_feat_t [NUM_FN-1:0] arb_default_q;
  hal_arb_feat_t [NUM_FN-1:0] arb_saved_q;
  hal_coalesce_t [NUM_FN-1:0] ic_current_q;
  hal_coalesce_t [NUM_FN-1:0] ic_default_q;
  hal_coalesce_t [NUM_FN-1:0] ic_saved_q;
  logic [NUM_FN-1:0] vwc_current_q;
  logic [NUM_FN-1:0] vwc_default_q;
  logic [NUM_FN-1:0] vwc_saved_q;
  logic [NUM_FN-1:0] ivc_default_q;
  logic [NUM_FN-1:0] queues_set_q;
  logic [NUM_FN-1:0][31:0] queues_q;
  saved_valid_t [NUM_FN-1:0] saved_valid_q;

  // value updates: firmware writes first, then a set, then a load of the function
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_current_q <= '0;
      arb_default_q <= '0;
      arb_saved_q <= '0;
      ic_current_q <= '0;
      ic_default_q <= '0;
      ic_saved_q <= '0;
      vwc_current_q <= '0;
      vwc_default_q <= '0;
      vwc_saved_q <= '0;
      ivc_default_q <= '0;
      queues_set_q <= '0;
      queues_q <= '0;
      saved_valid_q <= '0;
    end else begin
      // firmware
      if (fw_write_i) begin
        unique case (fw_offset_i)
          FW_FEAT_ARB_DEFAULT: arb_default_q[fw_fn_i] <= arb_from_dword(fw_wdata_i);
          FW_FEAT_ARB_SAVED: arb_saved_q[fw_fn_i] <= arb_from_dword(fw_wdata_i);
          FW_FEAT_VWC_DEFAULT: vwc_default_q[fw_fn_i] <= fw_wdata_i[0];
          FW_FEAT_VWC_SAVED: vwc_saved_q[fw_fn_i] <= fw_wdata_i[0];
          FW_FEAT_IC_DEFAULT: ic_default_q[fw_fn_i] <= fw_wdata_i[15:0];
          FW_FEAT_IC_SAVED: ic_saved_q[fw_fn_i] <= fw_wdata_i[15:0];
          FW_FEAT_IVC_DEFAULT: ivc_default_q[fw_fn_i] <= fw_wdata_i[16];
          FW_FEAT_SAVED_VALID: begin
            saved_valid_q[fw_fn_i].arb <= fw_wdata_i[FID_ARBITRATION[4:0]];
            saved_valid_q[fw_fn_i].vwc <= fw_wdata_i[FID_VWC[4:0]];
            saved_valid_q[fw_fn_i].ic  <= fw_wdata_i[FID_INT_COALESCING[4:0]];
          end
          default: ;
        endcase
      end

      // set features
      if (set_i) begin
        unique case (fid_i)
          FID_ARBITRATION: arb_current_q[fn_i] <= arb_from_dword(cdw11_i);
          FID_VWC: vwc_current_q[fn_i] <= cdw11_i[0];
          FID_NUM_QUEUES: begin
            queues_q[fn_i] <= queues_i;
            queues_set_q[fn_i] <= 1'b1;
          end
          FID_INT_COALESCING: ic_current_q[fn_i] <= cdw11_i[15:0];
          default: ;
        endcase
      end
      if (save_i) begin
        unique case (fid_i)
          FID_ARBITRATION: begin
            arb_saved_q[fn_i] <= arb_from_dword(cdw11_i);
            saved_valid_q[fn_i].arb <= 1'b1;
          end
          FID_VWC: begin
            vwc_saved_q[fn_i] <= cdw11_i[0];
            saved_valid_q[fn_i].vwc <= 1'b1;
          end
          FID_INT_COALESCING: begin
            ic_saved_q[fn_i] <= cdw11_i[15:0];
            saved_valid_q[fn_i].ic <= 1'b1;
          end
          default: ;
        endcase
      end

      // enable, controller reset or flr
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        if (fn_load_i[f]) begin
          arb_current_q[f] <= saved_valid_q[f].arb ? arb_saved_q[f] : arb_default_q[f];
          ic_current_q[f]  <= saved_valid_q[f].ic ? ic_saved_q[f] : ic_default_q[f];
          vwc_current_q[f] <= saved_valid_q[f].vwc ? vwc_saved_q[f] : vwc_default_q[f];
        end
        if (fn_clear_i[f]) begin
          queues_set_q[f] <= 1'b0;
        end
      end
    end
  end

  assign arb_current_o = arb_current_q;
  assign arb_default_o = arb_default_q;
  assign arb_saved_o   = arb_saved_q;
  assign ic_current_o  = ic_current_q;
  assign ic_default_o  = ic_default_q;
  assign ic_saved_o    = ic_saved_q;
  assign vwc_current_o = vwc_current_q;
  assign vwc_default_o = vwc_default_q;
  assign vwc_saved_o   = vwc_saved_q;
  assign ivc_default_o = ivc_default_q;
  assign queues_set_o  = queues_set_q;
  assign queues_o      = queues_q;

  for (genvar f = 0; f < NUM_FN; f++) begin : g_saved_valid
    assign arb_saved_valid_o[f] = saved_valid_q[f].arb;
    assign vwc_saved_valid_o[f] = saved_valid_q[f].vwc;
    assign ic_saved_valid_o[f]  = saved_valid_q[f].ic;
  end

  `HAL_ASSERT(save_with_set_a, save_i |-> set_i)
  `HAL_ASSERT(clear_is_load_a, (fn_clear_i & ~fn_load_i) == '0)
  `HAL_ASSERT(no_set_at_load_a, set_i |-> !fn_load_i[fn_i])
  `HAL_ASSERT_KNOWN(set_known_a, set_i)
  `HAL_ASSERT_KNOWN(fw_write_known_a, fw_write_i)
  `HAL_ASSERT_KNOWN(fn_load_known_a, fn_load_i)
  `HAL_COVER(set_with_fw_write_c, set_i && fw_write_i && fw_fn_i == fn_i)

endmodule
