module hal_features_apst
  import hal_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              stage_wr_valid_i,
    input  logic     [             1:0]       stage_wr_row_i,
    input  logic     [ HOST_DATA_W-1:0]       stage_wr_data_i,
    input  logic     [             1:0]       stage_rd_row_i,
    output logic     [ HOST_DATA_W-1:0]       stage_rd_data_o,
    input  logic     [        PS_W-1:0]       npss_i,
    output logic                              stage_invalid_o,
    input  logic                              load_valid_i,
    input  hal_sel_e                          load_sel_i,
    input  logic                              load_saved_valid_i,
    input  logic                              commit_valid_i,
    input  logic                              commit_save_i,
    input  logic                              restore_i,
    input  logic                              restore_saved_i,
    input  logic                              reg_valid_i,
    input  logic                              reg_write_i,
    input  logic     [             1:0]       reg_table_i,
    input  logic     [             5:0]       reg_dword_i,
    input  logic     [            31:0]       reg_wdata_i,
    output logic     [            31:0]       reg_rdata_o,
    output logic     [APST_ENTRIES-1:0][63:0] table_o
);

  `include "hal_assert.svh"

  localparam int unsigned TableBits = APST_ENTRIES * 64;
  localparam int unsigned RowBits = HOST_DATA_W;

  // firmware table selector
  localparam logic [1:0] TableDefault = 2'd1;
  localparam logic [1:0] TableSaved = 2'd2;
  localparam logic [1:0] TableCurrent = 2'd3;

  typedef logic [TableBits-1:0] table_t;

  // byte b of the data structure sits at bits 8b+7:8b of every table
  table_t default_q;
  table_t saved_q;
  table_t current_q;
  table_t staging_q;
  logic [RowBits-1:0] stage_rd_data_q;

  // staging buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '0;
    end else if (load_valid_i) begin
      unique case (load_sel_i)
        SEL_DEFAULT: staging_q <= default_q;
        SEL_SAVED:   staging_q <= load_saved_valid_i ? saved_q : default_q;
        default:     staging_q <= current_q;
      endcase
    end else if (stage_wr_valid_i) begin
      staging_q[stage_wr_row_i*RowBits+:RowBits] <= stage_wr_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_rd_data_q <= '0;
    end else begin
      stage_rd_data_q <= staging_q[stage_rd_row_i*RowBits+:RowBits];
    end
  end

  assign stage_rd_data_o = stage_rd_data_q;

  // an enabled entry must name a supported state
  always_comb begin
    stage_invalid_o = 1'b0;
    for (int unsigned n = 0; n < APST_ENTRIES; n++) begin
      stage_invalid_o |= staging_q[64*n+8+:24] != '0 && staging_q[64*n+3+:PS_W] > npss_i;
    end
  end

  // tables; a commit wins over a firmware write in the same cycle
  logic fw_write;
  assign fw_write = reg_valid_i && reg_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_q <= '0;
      saved_q   <= '0;
      current_q <= '0;
    end else begin
      if (fw_write && reg_table_i == TableDefault) begin
        default_q[32*reg_dword_i+:32] <= reg_wdata_i;
      end
      if (fw_write && reg_table_i == TableSaved) begin
        saved_q[32*reg_dword_i+:32] <= reg_wdata_i;
      end
      if (commit_valid_i) begin
        current_q <= staging_q;
        if (commit_save_i) begin
          saved_q <= staging_q;
        end
      end
      if (restore_i) begin
        current_q <= restore_saved_i ? saved_q : default_q;
      end
    end
  end

  // firmware reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rdata_o <= '0;
    end else if (reg_valid_i) begin
      unique case (reg_table_i)
        TableDefault: reg_rdata_o <= default_q[32*reg_dword_i+:32];
        TableSaved:   reg_rdata_o <= saved_q[32*reg_dword_i+:32];
        TableCurrent: reg_rdata_o <= current_q[32*reg_dword_i+:32];
        default:      reg_rdata_o <= '0;
      endcase
    end
  end

  assign table_o = current_q;

  `HAL_ASSERT(load_or_write_a, !(load_valid_i && stage_wr_valid_i))
  `HAL_ASSERT(commit_not_restore_a, !(commit_valid_i && restore_i))
  `HAL_ASSERT_KNOWN(stage_wr_known_a, stage_wr_valid_i)
  `HAL_ASSERT_KNOWN(commit_known_a, commit_valid_i)

endmodule
