module hal_features_device
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // firmware access to the device-wide words of function 0's block
    input  logic        fw_write_i,
    input  logic [ 5:0] fw_offset_i,
    input  logic [31:0] fw_wdata_i,
    output logic [31:0] fw_rdata_o,

    // get and set features
    input  logic [ 7:0] fid_i,
    input  logic        set_i,
    input  logic        save_i,
    input  logic [31:0] cdw11_i,
    output logic [31:0] current_o,
    output logic [31:0] default_o,
    output logic [31:0] saved_o,
    output logic        saved_valid_o,
    output logic        apst_saved_valid_o,

    // enable, controller reset or flr of function 0
    input logic load_i,

    input  logic      [PS_W-1:0] device_ps_i,
    output hal_hctm_t            hctm_o,
    output logic                 apst_enable_o,
    output logic                 host_ps_valid_o,
    output logic      [PS_W-1:0] host_ps_o
);

  `include "hal_assert.svh"

  // power management value, cdw11 bits 7:0
  typedef struct packed {
    logic [2:0] wh;
    logic [PS_W-1:0] ps;
  } pm_value_t;

  typedef struct packed {
    logic hctm;
    logic apst;
    logic pm;
  } saved_valid_t;

  logic [2:0] pm_hint_q;
  pm_value_t pm_default_q;
  pm_value_t pm_saved_q;
  logic apste_current_q;
  logic apste_default_q;
  logic apste_saved_q;
  hal_hctm_t hctm_current_q;
  hal_hctm_t hctm_default_q;
  hal_hctm_t hctm_saved_q;
  saved_valid_t saved_valid_q;

  // value updates: firmware writes first, then a set, then a load of function 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_hint_q <= '0;
      pm_default_q <= '0;
      pm_saved_q <= '0;
      apste_current_q <= 1'b0;
      apste_default_q <= 1'b0;
      apste_saved_q <= 1'b0;
      hctm_current_q <= '0;
      hctm_default_q <= '0;
      hctm_saved_q <= '0;
      saved_valid_q <= '0;
    end else begin
      // firmware
      if (fw_write_i) begin
        unique case (fw_offset_i)
          FW_FEAT_PM_DEFAULT: pm_default_q <= fw_wdata_i[7:0];
          FW_FEAT_PM_SAVED: pm_saved_q <= fw_wdata_i[7:0];
          FW_FEAT_APST_DEFAULT: apste_default_q <= fw_wdata_i[0];
          FW_FEAT_APST_SAVED: apste_saved_q <= fw_wdata_i[0];
          FW_FEAT_HCTM_DEFAULT: hctm_default_q <= fw_wdata_i;
          FW_FEAT_HCTM_SAVED: hctm_saved_q <= fw_wdata_i;
          FW_FEAT_SAVED_VALID: begin
            saved_valid_q.pm   <= fw_wdata_i[FID_POWER_MGMT[4:0]];
            saved_valid_q.apst <= fw_wdata_i[FID_APST[4:0]];
            saved_valid_q.hctm <= fw_wdata_i[FID_HCTM[4:0]];
          end
          default: ;
        endcase
      end

      // set features
      if (set_i) begin
        unique case (fid_i)
          FID_POWER_MGMT: pm_hint_q <= cdw11_i[7:5];
          FID_APST: apste_current_q <= cdw11_i[0];
          FID_HCTM: hctm_current_q <= cdw11_i;
          default: ;
        endcase
      end
      if (save_i) begin
        unique case (fid_i)
          FID_POWER_MGMT: begin
            pm_saved_q <= cdw11_i[7:0];
            saved_valid_q.pm <= 1'b1;
          end
          FID_APST: begin
            apste_saved_q <= cdw11_i[0];
            saved_valid_q.apst <= 1'b1;
          end
          FID_HCTM: begin
            hctm_saved_q <= cdw11_i;
            saved_valid_q.hctm <= 1'b1;
          end
          default: ;
        endcase
      end

      // enable, controller reset or flr of function 0
      if (load_i) begin
        pm_hint_q <= saved_valid_q.pm ? pm_saved_q.wh : pm_default_q.wh;
        apste_current_q <= saved_valid_q.apst ? apste_saved_q : apste_default_q;
        hctm_current_q <= saved_valid_q.hctm ? hctm_saved_q : hctm_default_q;
      end
    end
  end

  // values of the requested feature
  always_comb begin
    current_o = '0;
    default_o = '0;
    saved_o = '0;
    saved_valid_o = 1'b0;
    unique case (fid_i)
      FID_POWER_MGMT: begin
        current_o = 32'({pm_hint_q, device_ps_i});
        default_o = 32'(pm_default_q);
        saved_o = 32'(pm_saved_q);
        saved_valid_o = saved_valid_q.pm;
      end
      FID_APST: begin
        current_o = 32'(apste_current_q);
        default_o = 32'(apste_default_q);
        saved_o = 32'(apste_saved_q);
        saved_valid_o = saved_valid_q.apst;
      end
      FID_HCTM: begin
        current_o = hctm_current_q;
        default_o = hctm_default_q;
        saved_o = hctm_saved_q;
        saved_valid_o = saved_valid_q.hctm;
      end
      default: ;
    endcase
  end

  // firmware reads
  always_comb begin
    fw_rdata_o = '0;
    unique case (fw_offset_i)
      FW_FEAT_PM_DEFAULT: fw_rdata_o = 32'(pm_default_q);
      FW_FEAT_PM_SAVED: fw_rdata_o = 32'(pm_saved_q);
      FW_FEAT_APST_DEFAULT: fw_rdata_o = 32'(apste_default_q);
      FW_FEAT_APST_SAVED: fw_rdata_o = 32'(apste_saved_q);
      FW_FEAT_HCTM_DEFAULT: fw_rdata_o = hctm_default_q;
      FW_FEAT_HCTM_SAVED: fw_rdata_o = hctm_saved_q;
      FW_FEAT_SAVED_VALID: begin
        fw_rdata_o[FID_POWER_MGMT[4:0]] = saved_valid_q.pm;
        fw_rdata_o[FID_APST[4:0]] = saved_valid_q.apst;
        fw_rdata_o[FID_HCTM[4:0]] = saved_valid_q.hctm;
      end
      default: ;
    endcase
  end

  // power state requests from a set or a load of function 0
  logic host_ps_valid_q;
  logic [PS_W-1:0] host_ps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ps_valid_q <= 1'b0;
      host_ps_q <= '0;
    end else begin
      host_ps_valid_q <= 1'b0;
      if (load_i) begin
        host_ps_valid_q <= 1'b1;
        host_ps_q <= saved_valid_q.pm ? pm_saved_q.ps : pm_default_q.ps;
      end else if (set_i && fid_i == FID_POWER_MGMT) begin
        host_ps_valid_q <= 1'b1;
        host_ps_q <= cdw11_i[PS_W-1:0];
      end
    end
  end

  assign host_ps_valid_o = host_ps_valid_q;
  assign host_ps_o = host_ps_q;
  assign hctm_o = hctm_current_q;
  assign apst_enable_o = apste_current_q;
  assign apst_saved_valid_o = saved_valid_q.apst;

  `HAL_ASSERT_KNOWN(host_ps_valid_known_a, host_ps_valid_o)
  `HAL_ASSERT(set_or_save_a, save_i |-> set_i)
  `HAL_ASSERT(no_set_at_load_a,
              load_i |-> !(set_i && fid_i inside {FID_POWER_MGMT, FID_APST, FID_HCTM}))

endmodule
