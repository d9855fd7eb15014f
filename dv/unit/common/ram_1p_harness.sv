module ram_1p_harness #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic clk_i,
    input  int   cycles_i,
    output logic done_o,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned AddressWidth = $clog2(DEPTH);

  logic enable;
  logic write;
  logic [AddressWidth-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;

  hal_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .enable_i    (enable),
      .write_i     (write),
      .address_i   (address),
      .write_data_i(write_data),
      .read_data_o (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] bits = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      bits = (bits << 32) | WIDTH'($urandom());
    end
    return bits;
  endfunction

  // fill every word, then random reads and writes
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    reads_o = 0;
    expected_valid = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    @(negedge clk_i);
    for (int unsigned a = 0; a < DEPTH; a++) begin
      enable = 1'b1;
      write = 1'b1;
      address = AddressWidth'(a);
      write_data = random_word();
      @(negedge clk_i);
    end
    for (int i = 0; i < cycles_i; i++) begin
      enable = $urandom_range(3) != 0;
      write = $urandom_range(2) == 0;
      address = AddressWidth'($urandom_range(DEPTH - 1));
      write_data = random_word();
      @(negedge clk_i);
    end
    enable = 1'b0;
    repeat (2) @(negedge clk_i);
    done_o = 1'b1;
  end

  // read data appears one cycle after an enabled read and holds
  always @(posedge clk_i) begin
    if (expected_valid && read_data !== expected) begin
      $error("ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
      errors_o++;
    end
    if (enable && !write) begin
      expected = model[address];
      expected_valid = 1'b1;
      reads_o++;
    end
    if (enable && write) begin
      model[address] = write_data;
    end
  end

endmodule
