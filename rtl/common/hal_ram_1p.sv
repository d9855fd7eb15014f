module hal_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] address_i,
    input  logic [        WIDTH-1:0] write_data_i,
    output logic [        WIDTH-1:0] read_data_o
);

  `include "hal_assert.svh"

  localparam int unsigned FlopLimit = 4096;

  // single-port macros of the PDK
  typedef enum logic [2:0] {
    Macro256x256,
    Macro64x256,
    Macro256x128,
    Macro256x64,
    Macro128x64,
    Macro512x8,
    MacroCount
  } macro_e;

  localparam int unsigned MacroDepth[MacroCount] = '{256, 64, 256, 256, 128, 512};
  localparam int unsigned MacroWidth[MacroCount] = '{256, 256, 128, 64, 64, 8};
  // area in units of 0.01 square micrometres
  localparam longint unsigned MacroArea[MacroCount] = '{
      279300,
      155610,
      140448,
      70224,
      36115,
      17556
  };

  function automatic int unsigned tiles(macro_e kind);
    return ((DEPTH + MacroDepth[kind] - 1) / MacroDepth[kind]) *
           ((WIDTH + MacroWidth[kind] - 1) / MacroWidth[kind]);
  endfunction

  // smallest total area, fewer tiles on a tie
  function automatic macro_e best_macro();
    macro_e best;
    best = macro_e'(0);
    for (int unsigned index = 1; index < MacroCount; index++) begin
      macro_e kind;
      kind = macro_e'(index);
      if (MacroArea[kind] * tiles(
              kind
          ) < MacroArea[best] * tiles(
              best
          ) || (MacroArea[kind] * tiles(
              kind
          ) == MacroArea[best] * tiles(
              best
          ) && tiles(
              kind
          ) < tiles(
              best
          ))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FlopLimit) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] selected;
    logic [WIDTH-1:0] read_data_q;

    // an and-or mux keeps a depth that is not a power of two in range
    always_comb begin
      selected = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        selected |= memory_q[i] & {WIDTH{address_i == $clog2(DEPTH)'(i)}};
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          memory_q[address_i] <= write_data_i;
        end else begin
          read_data_q <= selected;
        end
      end
    end

    assign read_data_o = read_data_q;

  end else begin : g_macros

    localparam macro_e Kind = best_macro();
    localparam int unsigned TileDepth = MacroDepth[Kind];
    localparam int unsigned TileWidth = MacroWidth[Kind];
    localparam int unsigned TileAddressWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*TileWidth-1:0] padded_write_data;
    logic [TileAddressWidth-1:0] tile_address;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [Columns*TileWidth-1:0] row_read_data[2**RowWidth];

    assign padded_write_data = (Columns * TileWidth)'(write_data_i);
    assign tile_address = TileAddressWidth'(address_i);
    if (Rows > 1) begin : g_row
      assign row = RowWidth'(address_i >> TileAddressWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    // row of the last read, the macros hold their outputs
    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic tile_enable;
      assign tile_enable = enable_i && row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        logic [TileWidth-1:0] tile_write_data;
        logic [TileWidth-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[c*TileWidth+:TileWidth];
        assign row_read_data[r][c*TileWidth+:TileWidth] = tile_read_data;

        case (Kind)
          Macro256x256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk   (clk_i),
                .ce_in (tile_enable),
                .we_in (write_i),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
          Macro64x256: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk   (clk_i),
                .ce_in (tile_enable),
                .we_in (write_i),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
          Macro256x128: begin : g_tile
            fakeram_256x128 u_macro (
                .clk   (clk_i),
                .ce_in (tile_enable),
                .we_in (write_i),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
          Macro256x64: begin : g_tile
            fakeram_256x64 u_macro (
                .clk   (clk_i),
                .ce_in (tile_enable),
                .we_in (write_i),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
          Macro128x64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk   (clk_i),
                .ce_in (tile_enable),
                .we_in (write_i),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
          default:
          begin : g_tile
            fakeram_512x8 u_macro (
                .clk   (clk_i),
                .ce_in (tile_enable),
                .we_in (write_i),
                .addr_in(tile_address),
                .wd_in (tile_write_data),
                .rd_out(tile_read_data)
            );
          end
        endcase
      end
    end

    // rows past the last one read as zero
    for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : g_unused_rows
      assign row_read_data[r] = '0;
    end

    assign read_data_o = row_read_data[read_row_q][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so its checks start after the first clock
  // edge, before which the state of its users is unknown.
  bit checks_armed;

  initial begin
    checks_armed = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    checks_armed = 1'b1;
  end
`endif

  `HAL_ASSERT_INIT(depth_check_a, DEPTH >= 2)
  `HAL_ASSERT_INIT(width_check_a, WIDTH >= 1)
  `HAL_ASSERT_CLK(address_range_a, enable_i |-> 32'(address_i) < DEPTH, clk_i, checks_armed)
  `HAL_ASSERT_CLK(enable_known_a, !$isunknown(enable_i), clk_i, checks_armed)
  `HAL_ASSERT_CLK(control_known_a, enable_i |-> !$isunknown({write_i, address_i}), clk_i,
                  checks_armed)

endmodule
