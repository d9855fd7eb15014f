module hal_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     read_enable_i,
    input  logic [$clog2(DEPTH)-1:0] read_address_i,
    output logic [        WIDTH-1:0] read_data_o,
    input  logic                     write_enable_i,
    input  logic [$clog2(DEPTH)-1:0] write_address_i,
    input  logic [        WIDTH-1:0] write_data_i
);

  `include "hal_assert.svh"

  localparam int unsigned FlopLimit = 4096;

  // register-file macros of the PDK, one read and one write port
  typedef enum logic [1:0] {
    Macro128x64,
    Macro64x64,
    Macro32x46,
    MacroCount
  } macro_e;

  localparam int unsigned MacroDepth[MacroCount] = '{128, 64, 32};
  localparam int unsigned MacroWidth[MacroCount] = '{64, 64, 46};
  // area in units of 0.01 square micrometres
  localparam longint unsigned MacroArea[MacroCount] = '{28090, 23408, 10214};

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
        selected |= memory_q[i] & {WIDTH{read_address_i == $clog2(DEPTH)'(i)}};
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        memory_q[write_address_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_data_q <= selected;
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
    logic [TileAddressWidth-1:0] tile_read_address;
    logic [TileAddressWidth-1:0] tile_write_address;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic [Columns*TileWidth-1:0] row_read_data[2**RowWidth];

    assign padded_write_data  = (Columns * TileWidth)'(write_data_i);
    assign tile_read_address  = TileAddressWidth'(read_address_i);
    assign tile_write_address = TileAddressWidth'(write_address_i);
    if (Rows > 1) begin : g_row
      assign read_row  = RowWidth'(read_address_i >> TileAddressWidth);
      assign write_row = RowWidth'(write_address_i >> TileAddressWidth);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // row of the last read, the macros hold their outputs
    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic tile_read_enable;
      logic tile_write_enable;
      assign tile_read_enable  = read_enable_i && read_row == RowWidth'(r);
      assign tile_write_enable = write_enable_i && write_row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        logic [TileWidth-1:0] tile_write_data;
        logic [TileWidth-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[c*TileWidth+:TileWidth];
        assign row_read_data[r][c*TileWidth+:TileWidth] = tile_read_data;

        case (Kind)
          Macro128x64: begin : g_tile
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (tile_read_enable),
                .raddr_in (tile_read_address),
                .rdata_out(tile_read_data),
                .wen_in   (tile_write_enable),
                .waddr_in (tile_write_address),
                .wdata_in (tile_write_data),
                .wmask_in ('1)
            );
          end
          Macro64x64: begin : g_tile
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (tile_read_enable),
                .raddr_in (tile_read_address),
                .rdata_out(tile_read_data),
                .wen_in   (tile_write_enable),
                .waddr_in (tile_write_address),
                .wdata_in (tile_write_data),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_tile
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (tile_read_enable),
                .raddr_in (tile_read_address),
                .rdata_out(tile_read_data),
                .wen_in   (tile_write_enable),
                .waddr_in (tile_write_address),
                .wdata_in (tile_write_data),
                .wmask_in ('1)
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
  `HAL_ASSERT_CLK(read_range_a, read_enable_i |-> 32'(read_address_i) < DEPTH, clk_i, checks_armed)
  `HAL_ASSERT_CLK(write_range_a, write_enable_i |-> 32'(write_address_i) < DEPTH, clk_i,
                  checks_armed)
  `HAL_ASSERT_CLK(enable_known_a, !$isunknown({read_enable_i, write_enable_i}), clk_i, checks_armed)
  `HAL_ASSERT_CLK(read_known_a, read_enable_i |-> !$isunknown(read_address_i), clk_i, checks_armed)
  `HAL_ASSERT_CLK(write_known_a, write_enable_i |-> !$isunknown(write_address_i), clk_i,
                  checks_armed)

endmodule
