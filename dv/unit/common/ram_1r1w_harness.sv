module ram_1r1w_harness #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic clk_i,
    input  int   cycles_i,
    output logic done_o,
    output int   errors_o,
    output int   collisions_o
);

  localparam int unsigned AddressWidth = $clog2(DEPTH);

  logic read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [WIDTH-1:0] read_data;
  logic write_enable;
  logic [AddressWidth-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;

  hal_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i          (clk_i),
      .read_enable_i  (read_enable),
      .read_address_i (read_address),
      .read_data_o    (read_data),
      .write_enable_i (write_enable),
      .write_address_i(write_address),
      .write_data_i   (write_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] bits = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      bits = (bits << 32) | WIDTH'($urandom());
    end
    return bits;
  endfunction

  // fill every word, then random traffic with frequent same-address pairs
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    collisions_o = 0;
    expected_valid = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    @(negedge clk_i);
    for (int unsigned a = 0; a < DEPTH; a++) begin
      write_enable = 1'b1;
      write_address = AddressWidth'(a);
      write_data = random_word();
      @(negedge clk_i);
    end
    for (int i = 0; i < cycles_i; i++) begin
      read_enable = $urandom_range(3) != 0;
      write_enable = $urandom_range(3) != 0;
      read_address = AddressWidth'($urandom_range(DEPTH - 1));
      write_address = $urandom_range(3) == 0 ? read_address :
          AddressWidth'($urandom_range(DEPTH - 1));
      write_data = random_word();
      @(negedge clk_i);
    end
    read_enable  = 1'b0;
    write_enable = 1'b0;
    repeat (2) @(negedge clk_i);
    done_o = 1'b1;
  end

  // a read beside a write of the same address returns the old word
  always @(posedge clk_i) begin
    if (expected_valid && read_data !== expected) begin
      $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
      errors_o++;
    end
    if (read_enable) begin
      expected = model[read_address];
      expected_valid = 1'b1;
      if (write_enable && write_address == read_address) begin
        collisions_o++;
      end
    end
    if (write_enable) begin
      model[write_address] = write_data;
    end
  end

endmodule
