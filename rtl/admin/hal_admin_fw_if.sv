module hal_admin_fw_if
  import hal_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                s_fw_awvalid_i,
    output logic                                s_fw_awready_o,
    input  logic              [  FW_ADDR_W-1:0] s_fw_awaddr_i,
    input  logic              [            2:0] s_fw_awprot_i,
    input  logic                                s_fw_wvalid_i,
    output logic                                s_fw_wready_o,
    input  logic              [LITE_DATA_W-1:0] s_fw_wdata_i,
    input  logic              [            3:0] s_fw_wstrb_i,
    output logic                                s_fw_bvalid_o,
    input  logic                                s_fw_bready_i,
    output logic              [            1:0] s_fw_bresp_o,
    input  logic                                s_fw_arvalid_i,
    output logic                                s_fw_arready_o,
    input  logic              [  FW_ADDR_W-1:0] s_fw_araddr_i,
    input  logic              [            2:0] s_fw_arprot_i,
    output logic                                s_fw_rvalid_o,
    input  logic                                s_fw_rready_i,
    output logic              [LITE_DATA_W-1:0] s_fw_rdata_o,
    output logic              [            1:0] s_fw_rresp_o,
    output logic                                access_write_o,
    output logic              [  FW_ADDR_W-1:0] access_addr_o,
    output logic              [           31:0] access_wdata_o,
    output logic                                cfg_valid_o,
    input  logic                                cfg_done_i,
    input  logic              [           31:0] cfg_rdata_i,
    output logic                                mbx_valid_o,
    input  logic                                mbx_done_i,
    input  logic              [           31:0] mbx_rdata_i,
    output logic                                move_valid_o,
    input  logic                                move_done_i,
    input  logic              [           31:0] move_rdata_i,
    output logic                                evt_valid_o,
    input  logic                                evt_done_i,
    input  logic              [           31:0] evt_rdata_i,
    output hal_regbus_req_t                     feat_reg_o,
    input  hal_regbus_rdata_t                   feat_reg_rdata_i,
    output hal_regbus_req_t                     pwr_reg_o,
    input  hal_regbus_rdata_t                   pwr_reg_rdata_i,
    output hal_regbus_req_t                     fdp_reg_o,
    input  hal_regbus_rdata_t                   fdp_reg_rdata_i,
    output hal_regbus_req_t                     hmb_reg_o,
    input  hal_regbus_rdata_t                   hmb_reg_rdata_i
);

  `include "hal_assert.svh"

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [FW_ADDR_W-1:0] CfgEnd = 16'h07FF;
  localparam logic [FW_ADDR_W-1:0] MbxBase = 16'h2000;
  localparam logic [FW_ADDR_W-1:0] MoveBase = 16'h20C0;
  localparam logic [FW_ADDR_W-1:0] MoveEnd = 16'h20FF;
  localparam logic [FW_ADDR_W-1:0] EvtBase = 16'h2100;
  localparam logic [FW_ADDR_W-1:0] EvtEnd = 16'h21FF;
  localparam logic [FW_ADDR_W-1:0] BufferEnd = 16'h3FFF;

  typedef enum logic [2:0] {
    StIdle,
    StAccess,
    StSubBlock,
    StWriteResp,
    StReadResp
  } state_e;

  typedef enum logic [3:0] {
    TargetNone,
    TargetCfg,
    TargetMbx,
    TargetMove,
    TargetEvt,
    TargetFeat,
    TargetPwr,
    TargetFdp,
    TargetHmb
  } target_e;

  // protection and byte strobes are not used, every write is a whole dword
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_awprot;
  logic [2:0] unused_arprot;
  logic [3:0] unused_wstrb;
  assign unused_awprot = s_fw_awprot_i;
  assign unused_arprot = s_fw_arprot_i;
  assign unused_wstrb  = s_fw_wstrb_i;
  /* verilator lint_on UNUSEDSIGNAL */

  logic active_q;
  logic aw_full_q;
  logic [FW_ADDR_W-1:0] aw_addr_q;
  logic w_full_q;
  logic [31:0] w_data_q;
  logic ar_full_q;
  logic [FW_ADDR_W-1:0] ar_addr_q;
  state_e state_q;
  logic write_q;
  logic [FW_ADDR_W-1:0] addr_q;
  target_e target_q;
  logic prefer_read_q;
  logic [31:0] rdata_q;

  // no channel is accepted while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign s_fw_awready_o = active_q && !aw_full_q;
  assign s_fw_wready_o  = active_q && !w_full_q;
  assign s_fw_arready_o = active_q && !ar_full_q;

  // address decode
  function automatic target_e decode(logic [FW_ADDR_W-1:0] addr);
    if (addr <= CfgEnd) begin
      return TargetCfg;
    end else if (addr >= FW_FEAT_BASE && addr <= FW_FEAT_END) begin
      return TargetFeat;
    end else if (addr >= FW_PWR_BASE && addr <= FW_PWR_END) begin
      return TargetPwr;
    end else if (addr >= FW_FDP_BASE && addr <= FW_FDP_END) begin
      return TargetFdp;
    end else if (addr >= FW_HMB_BASE && addr <= FW_HMB_END) begin
      return TargetHmb;
    end else if (addr >= MbxBase && addr < MoveBase) begin
      return TargetMbx;
    end else if ((addr >= MoveBase && addr <= MoveEnd) ||
                 (addr >= FW_MBX_BUFFER && addr <= BufferEnd)) begin
      return TargetMove;
    end else if (addr >= EvtBase && addr <= EvtEnd) begin
      return TargetEvt;
    end
    return TargetNone;
  endfunction

  logic start_write;
  logic start_read;
  logic done;
  logic [31:0] target_rdata;
  logic sub_block;
  logic [31:0] sub_block_rdata;

  assign start_write = state_q == StIdle && aw_full_q && w_full_q && (!ar_full_q || !prefer_read_q);
  assign start_read = state_q == StIdle && ar_full_q && !start_write;

  always_comb begin
    done = 1'b0;
    target_rdata = '0;
    unique case (target_q)
      TargetCfg: begin
        done = cfg_done_i;
        target_rdata = cfg_rdata_i;
      end
      TargetMbx: begin
        done = mbx_done_i;
        target_rdata = mbx_rdata_i;
      end
      TargetMove: begin
        done = move_done_i;
        target_rdata = move_rdata_i;
      end
      TargetEvt: begin
        done = evt_done_i;
        target_rdata = evt_rdata_i;
      end
      default: begin
        done = 1'b1;
      end
    endcase
  end

  assign sub_block = target_q == TargetFeat || target_q == TargetPwr || target_q == TargetFdp ||
                     target_q == TargetHmb;

  always_comb begin
    unique case (target_q)
      TargetFeat: sub_block_rdata = feat_reg_rdata_i;
      TargetPwr: sub_block_rdata = pwr_reg_rdata_i;
      TargetHmb: sub_block_rdata = hmb_reg_rdata_i;
      default: sub_block_rdata = fdp_reg_rdata_i;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q <= 1'b0;
      w_data_q <= '0;
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      state_q <= StIdle;
      write_q <= 1'b0;
      addr_q <= '0;
      target_q <= TargetNone;
      prefer_read_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      if (s_fw_awvalid_i && s_fw_awready_o) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_fw_awaddr_i;
      end
      if (s_fw_wvalid_i && s_fw_wready_o) begin
        w_full_q <= 1'b1;
        w_data_q <= s_fw_wdata_i;
      end
      if (s_fw_arvalid_i && s_fw_arready_o) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_fw_araddr_i;
      end

      unique case (state_q)
        StIdle: begin
          if (start_write) begin
            write_q <= 1'b1;
            addr_q <= {aw_addr_q[FW_ADDR_W-1:2], 2'b00};
            target_q <= decode(aw_addr_q);
            prefer_read_q <= 1'b1;
            state_q <= StAccess;
          end else if (start_read) begin
            write_q <= 1'b0;
            addr_q <= {ar_addr_q[FW_ADDR_W-1:2], 2'b00};
            target_q <= decode(ar_addr_q);
            prefer_read_q <= 1'b0;
            state_q <= StAccess;
          end
        end
        StAccess: begin
          if (sub_block) begin
            state_q <= StSubBlock;
          end else if (done) begin
            rdata_q <= target_rdata;
            state_q <= write_q ? StWriteResp : StReadResp;
          end
        end
        StSubBlock: begin
          rdata_q <= sub_block_rdata;
          state_q <= write_q ? StWriteResp : StReadResp;
        end
        StWriteResp: begin
          if (s_fw_bready_i) begin
            aw_full_q <= 1'b0;
            w_full_q  <= 1'b0;
            state_q   <= StIdle;
          end
        end
        default: begin
          if (s_fw_rready_i) begin
            ar_full_q <= 1'b0;
            state_q   <= StIdle;
          end
        end
      endcase
    end
  end

  assign access_write_o = write_q;
  assign access_addr_o = addr_q;
  assign access_wdata_o = w_data_q;
  assign cfg_valid_o = state_q == StAccess && target_q == TargetCfg;
  assign mbx_valid_o = state_q == StAccess && target_q == TargetMbx;
  assign move_valid_o = state_q == StAccess && target_q == TargetMove;
  assign evt_valid_o = state_q == StAccess && target_q == TargetEvt;

  // sub-block buses take one cycle, addresses relative to the region
  always_comb begin
    feat_reg_o = '0;
    pwr_reg_o  = '0;
    fdp_reg_o  = '0;
    hmb_reg_o  = '0;
    if (state_q == StAccess && target_q == TargetFeat) begin
      feat_reg_o = '{
          valid: 1'b1,
          write: write_q,
          addr: 12'(addr_q - FW_FEAT_BASE),
          wdata: w_data_q
      };
    end
    if (state_q == StAccess && target_q == TargetPwr) begin
      pwr_reg_o = '{
          valid: 1'b1,
          write: write_q,
          addr: 12'(addr_q - FW_PWR_BASE),
          wdata: w_data_q
      };
    end
    if (state_q == StAccess && target_q == TargetFdp) begin
      fdp_reg_o = '{
          valid: 1'b1,
          write: write_q,
          addr: 12'(addr_q - FW_FDP_BASE),
          wdata: w_data_q
      };
    end
    if (state_q == StAccess && target_q == TargetHmb) begin
      hmb_reg_o = '{
          valid: 1'b1,
          write: write_q,
          addr: 12'(addr_q - FW_HMB_BASE),
          wdata: w_data_q
      };
    end
  end

  assign s_fw_bvalid_o = state_q == StWriteResp;
  assign s_fw_bresp_o  = RespOkay;
  assign s_fw_rvalid_o = state_q == StReadResp;
  assign s_fw_rdata_o  = rdata_q;
  assign s_fw_rresp_o  = RespOkay;

  `HAL_ASSERT(rdata_stable_a, s_fw_rvalid_o && !s_fw_rready_i |=> s_fw_rvalid_o && $stable
                              (s_fw_rdata_o))
  `HAL_ASSERT(bvalid_held_a, s_fw_bvalid_o && !s_fw_bready_i |=> s_fw_bvalid_o)
  `HAL_ASSERT(one_target_a, $onehot0({cfg_valid_o, mbx_valid_o, move_valid_o, evt_valid_o,
                                      feat_reg_o.valid, pwr_reg_o.valid, fdp_reg_o.valid,
                                      hmb_reg_o.valid}))
  `HAL_ASSERT(sub_block_one_cycle_a, state_q == StAccess && sub_block |=> state_q == StSubBlock)
  `HAL_ASSERT(write_has_both_a, state_q != StIdle && write_q |-> aw_full_q && w_full_q)
  `HAL_ASSERT_KNOWN(awready_known_a, s_fw_awready_o)
  `HAL_ASSERT_KNOWN(wready_known_a, s_fw_wready_o)
  `HAL_ASSERT_KNOWN(arready_known_a, s_fw_arready_o)
  `HAL_ASSERT_KNOWN(bvalid_known_a, s_fw_bvalid_o)
  `HAL_ASSERT_KNOWN(rvalid_known_a, s_fw_rvalid_o)
  `HAL_COVER(read_write_race_c, start_write && ar_full_q)

endmodule
