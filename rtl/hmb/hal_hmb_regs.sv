module hal_hmb_regs
  import hal_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  hal_regbus_req_t   reg_i,
    output hal_regbus_rdata_t reg_rdata_o,
    output logic              cfg_error_o,

    output logic [          31:0] hmmin_o,
    output logic [HMB_MAXD_W-1:0] hmmaxd_o,
    output logic                  hmnar_o,
    output logic                  release_o,

    input logic          [7:0] state_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input hal_hmb_attr_t       attr_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "hal_assert.svh"

  localparam int unsigned OffsetWidth = $clog2(FW_HMB_END - FW_HMB_BASE + 1);
  localparam int unsigned AddrWidth = $bits(reg_i.addr);
  localparam int unsigned MaxdLsb = 0;
  localparam int unsigned ReleaseBit = 0;

  logic [OffsetWidth-1:0] offset;
  logic local_access;
  logic write;
  logic read;

  assign offset = reg_i.addr[OffsetWidth-1:0];
  assign local_access = reg_i.valid && reg_i.addr[AddrWidth-1:OffsetWidth] == '0;
  assign write = local_access && reg_i.write;
  assign read = local_access && !reg_i.write;

  logic min_write;
  logic minds_write;
  logic config_write;
  logic release_write;
  logic config_reject;
  logic [HMB_MAXD_W-1:0] new_maxd;

  assign min_write = write && offset == FW_HMB_MIN;
  assign minds_write = write && offset == FW_HMB_MINDS;
  assign config_write = write && offset == FW_HMB_CONFIG;
  assign release_write = write && offset == FW_HMB_RELEASE;
  assign new_maxd = reg_i.wdata[MaxdLsb+:HMB_MAXD_W];
  assign config_reject = config_write && 32'(new_maxd) > HMB_DESCS;

  logic [31:0] min_q;
  logic [31:0] minds_q;
  logic [HMB_MAXD_W-1:0] maxd_q;
  logic hmnar_q;
  logic release_q;
  logic cfg_error_q;
  hal_regbus_rdata_t reg_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_q <= '0;
      minds_q <= '0;
      maxd_q <= '0;
      hmnar_q <= 1'b0;
      release_q <= 1'b0;
      cfg_error_q <= 1'b0;
    end else begin
      if (min_write) begin
        min_q <= reg_i.wdata;
      end
      if (minds_write) begin
        minds_q <= reg_i.wdata;
      end
      if (config_write && !config_reject) begin
        maxd_q  <= new_maxd;
        hmnar_q <= reg_i.wdata[HMB_CONFIG_HMNAR];
      end
      release_q   <= release_write && reg_i.wdata[ReleaseBit];
      cfg_error_q <= config_reject;
    end
  end

  // read data
  hal_regbus_rdata_t read_value;

  always_comb begin
    read_value = '0;
    unique case (offset)
      FW_HMB_MIN: read_value = min_q;
      FW_HMB_MINDS: read_value = minds_q;
      FW_HMB_CONFIG: begin
        read_value[MaxdLsb+:HMB_MAXD_W] = maxd_q;
        read_value[HMB_CONFIG_HMNAR] = hmnar_q;
      end
      FW_HMB_STATE: read_value[7:0] = state_i;
      FW_HMB_HSIZE: read_value = attr_i.hsize;
      FW_HMB_LIST_LO: read_value = attr_i.list_addr[31:0];
      FW_HMB_LIST_HI: read_value = attr_i.list_addr[63:32];
      FW_HMB_LIST_COUNT: read_value = attr_i.list_count;
      default: read_value = '0;
    endcase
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
  assign hmmin_o = min_q;
  assign hmmaxd_o = maxd_q;
  assign hmnar_o = hmnar_q;
  assign release_o = release_q;

  `HAL_ASSERT(maxd_bounded_a, 32'(maxd_q) <= HMB_DESCS)
  `HAL_ASSERT(error_one_write_a, cfg_error_q |-> $past(config_write))
  `HAL_ASSERT(reject_changes_nothing_a, cfg_error_q |-> $stable(maxd_q) && $stable(hmnar_q))
  `HAL_ASSERT_KNOWN(cfg_error_known_a, cfg_error_o)
  `HAL_ASSERT_KNOWN(release_known_a, release_o)
  `HAL_COVER(config_reject_c, config_reject)

endmodule
