module hal_fdp_regs
  import hal_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  hal_regbus_req_t                reg_i,
    output hal_regbus_rdata_t              reg_rdata_o,
    output logic                           cfg_error_o,
    output hal_fdp_cfg_t                   cfg_o,
    output hal_fdp_row_t      [NUM_NS-1:0] rows_o,
    input  logic                           lost_event_i
);

  `include "hal_assert.svh"

  localparam int unsigned RgifMax = 13;
  localparam int unsigned LostWidth = 32;
  localparam int unsigned RowIndexLsb = $clog2(FW_FDP_ROW_STRIDE);

  typedef logic [LostWidth-1:0] lost_count_t;

  // configuration and staging
  hal_fdp_cfg_t cfg_q;
  hal_fdp_row_t [NUM_NS-1:0] rows_q;
  hal_fdp_row_t stage_q;
  lost_count_t lost_q;
  logic cfg_error_q;
  hal_regbus_rdata_t reg_rdata_q;

  // access decode
  logic [7:0] offset;
  logic local_access;
  logic write;
  logic read;
  logic row_access;
  logic [NS_IDX_W-1:0] row_index;
  logic row_ruhid;

  assign offset = reg_i.addr[7:0];
  assign local_access = reg_i.valid && reg_i.addr[11:8] == '0;
  assign write = local_access && reg_i.write;
  assign read = local_access && !reg_i.write;
  assign row_access = offset >= FW_FDP_ROW_BASE;
  assign row_index = offset[RowIndexLsb+:NS_IDX_W];
  assign row_ruhid = offset[2];

  logic config_write;
  logic maxpids_write;
  logic stage_nph_write;
  logic stage_ruhid_write;
  logic commit_write;
  logic lost_write;

  assign config_write = write && offset == FW_FDP_CONFIG;
  assign maxpids_write = write && offset == FW_FDP_MAXPIDS;
  assign stage_nph_write = write && offset == FW_FDP_STAGE_NPH;
  assign stage_ruhid_write = write && offset == FW_FDP_STAGE_RUHID;
  assign commit_write = write && offset == FW_FDP_COMMIT;
  assign lost_write = write && offset == FW_FDP_LOST_EVENTS;

  // rejection rules
  logic new_enable;
  logic [NRG_W-1:0] new_nrg;
  logic [RGIF_W-1:0] new_rgif;
  logic [NS_IDX_W-1:0] commit_index;
  logic row_empty;
  logic nrg_fits;
  logic config_reject;
  logic commit_reject;

  assign new_enable = reg_i.wdata[0];
  assign new_nrg = reg_i.wdata[8+:NRG_W];
  assign new_rgif = reg_i.wdata[16+:RGIF_W];

  assign commit_index = reg_i.wdata[NS_IDX_W-1:0];

  always_comb begin
    row_empty = 1'b0;
    for (int unsigned n = 0; n < NUM_NS; n++) begin
      row_empty |= rows_q[n].nph == '0;
    end
  end

  // nrg of at most 2^rgif, and at most FDP_GROUPS
  always_comb begin
    nrg_fits = 32'(new_nrg) <= FDP_GROUPS;
    if (new_rgif == RGIF_W'(0)) begin
      nrg_fits = new_nrg <= NRG_W'(1);
    end else if (new_rgif == RGIF_W'(1)) begin
      nrg_fits = new_nrg <= NRG_W'(2);
    end
  end

  assign config_reject = config_write && new_enable &&
      (new_nrg == '0 || !nrg_fits || 32'(new_rgif) > RgifMax || row_empty);
  assign commit_reject = commit_write &&
      (32'(stage_q.nph) > FDP_NS_HANDLES || (cfg_q.enable && stage_q.nph == '0));

  // register updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= '0;
      stage_q <= '0;
    end else begin
      if (config_write && !config_reject) begin
        cfg_q.enable <= new_enable;
        cfg_q.nrg <= new_nrg;
        cfg_q.rgif <= new_rgif;
      end
      if (maxpids_write) begin
        cfg_q.maxpids <= reg_i.wdata[15:0];
      end
      if (stage_nph_write) begin
        stage_q.nph <= reg_i.wdata[NPH_W-1:0];
      end
      if (stage_ruhid_write) begin
        stage_q.ruhid <= reg_i.wdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (commit_write && !commit_reject) begin
      rows_q[commit_index] <= stage_q;
    end
  end

  // lost events, saturating; a clear and a loss in one cycle leave one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (lost_write) begin
      lost_q <= lost_count_t'(lost_event_i);
    end else if (lost_event_i && lost_q != '1) begin
      lost_q <= lost_q + lost_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_error_q <= 1'b0;
    end else begin
      cfg_error_q <= config_reject || commit_reject;
    end
  end

  // read data
  hal_regbus_rdata_t read_value;

  always_comb begin
    read_value = '0;
    if (row_access) begin
      if (row_ruhid) begin
        read_value = rows_q[row_index].ruhid;
      end else begin
        read_value[NPH_W-1:0] = rows_q[row_index].nph;
      end
    end else begin
      unique case (offset)
        FW_FDP_CONFIG: begin
          read_value[0] = cfg_q.enable;
          read_value[8+:NRG_W] = cfg_q.nrg;
          read_value[16+:RGIF_W] = cfg_q.rgif;
        end
        FW_FDP_MAXPIDS: read_value[15:0] = cfg_q.maxpids;
        FW_FDP_STAGE_NPH: read_value[NPH_W-1:0] = stage_q.nph;
        FW_FDP_STAGE_RUHID: read_value = stage_q.ruhid;
        FW_FDP_LOST_EVENTS: read_value = lost_q;
        default: read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rdata_q <= '0;
    end else if (reg_i.valid) begin
      reg_rdata_q <= read ? read_value : '0;
    end
  end

  assign reg_rdata_o = reg_rdata_q;
  assign cfg_error_o = cfg_error_q;
  assign cfg_o = cfg_q;
  assign rows_o = rows_q;

  // a row never holds more than FDP_NS_HANDLES handles
  logic rows_bounded;

  always_comb begin
    rows_bounded = 1'b1;
    for (int unsigned n = 0; n < NUM_NS; n++) begin
      rows_bounded &= 32'(rows_q[n].nph) <= FDP_NS_HANDLES;
    end
  end

  `HAL_ASSERT(rows_bounded_a, rows_bounded)
  `HAL_ASSERT(enabled_rows_filled_a, cfg_q.enable |-> !row_empty)
  `HAL_ASSERT(enabled_nrg_a, cfg_q.enable |-> cfg_q.nrg != '0 && 32'(cfg_q.nrg) <= FDP_GROUPS)
  `HAL_ASSERT(enabled_rgif_a, cfg_q.enable |-> 32'(cfg_q.rgif) <= RgifMax)
  `HAL_ASSERT(error_one_write_a, cfg_error_q |-> $past(config_write || commit_write))
  `HAL_ASSERT(reject_changes_nothing_a, cfg_error_q |-> $stable(cfg_q) && $stable(rows_q))
  `HAL_ASSERT_KNOWN(cfg_error_known_a, cfg_error_o)
  `HAL_ASSERT_KNOWN(cfg_enable_known_a, cfg_o.enable)
  `HAL_COVER(config_reject_c, config_reject)
  `HAL_COVER(commit_reject_c, commit_reject)
  `HAL_COVER(lost_clear_meets_loss_c, lost_write && lost_event_i)

endmodule
