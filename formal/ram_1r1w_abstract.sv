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

  // one array in place of the macro tiles, same read timing
  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      memory_q[write_address_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_data_o <= memory_q[read_address_i];
    end
  end

endmodule
