module hal_pi_guard
  import hal_pkg::*;
#(
    parameter int unsigned BYTES = HOST_STRB_W,
    localparam int unsigned CountWidth = $clog2(BYTES + 1),
    localparam int unsigned TrailWidth = (BYTES > 1) ? $clog2(BYTES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // a beat of data with a contiguous run of valid lanes, lane 0 first
    input logic               advance_i,
    input logic [8*BYTES-1:0] data_i,
    input logic [  BYTES-1:0] keep_i,

    // two advances later: the running guard before and after the run
    input  logic [GUARD_W-1:0] guard_i,
    output logic [GUARD_W-1:0] guard_o
);

  `include "hal_assert.svh"

  typedef logic [GUARD_W-1:0] guard_t;
  // column j is the image of guard bit j
  typedef guard_t [GUARD_W-1:0] matrix_t;
  // indexed by a full count or trail field; entries past the largest
  // value repeat it
  typedef matrix_t [2**CountWidth-1:0] advance_table_t;
  typedef matrix_t [2**TrailWidth-1:0] rewind_table_t;
  typedef logic [GUARD_W-1:0][8*BYTES-1:0] crc_mask_t;

  // constant tables

  function automatic guard_t times_x(guard_t value);
    return value[GUARD_W-1] ? ((value << 1) ^ GUARD_POLY) : (value << 1);
  endfunction

  // the polynomial has a constant term, so x has an inverse
  function automatic guard_t divide_x(guard_t value);
    return value[0] ? (((value ^ GUARD_POLY) >> 1) | guard_t'(1 << (GUARD_W - 1))) : (value >> 1);
  endfunction

  function automatic matrix_t identity();
    matrix_t result;
    for (int unsigned column = 0; column < GUARD_W; column++) begin
      result[column] = guard_t'(1) << column;
    end
    return result;
  endfunction

  // entry n multiplies by x^(8n): the guard advanced over n bytes
  function automatic advance_table_t advance_table();
    advance_table_t result;
    result[0] = identity();
    for (int unsigned count = 1; count < 2 ** CountWidth; count++) begin
      for (int unsigned column = 0; column < GUARD_W; column++) begin
        guard_t value;
        value = result[count-1][column];
        for (int unsigned bit_index = 0; bit_index < 8 && count <= BYTES; bit_index++) begin
          value = times_x(value);
        end
        result[count][column] = value;
      end
    end
    return result;
  endfunction

  // entry t multiplies by x^(-8t): removes t trailing zero bytes from a crc
  function automatic rewind_table_t rewind_table();
    rewind_table_t result;
    result[0] = identity();
    for (int unsigned count = 1; count < 2 ** TrailWidth; count++) begin
      for (int unsigned column = 0; column < GUARD_W; column++) begin
        guard_t value;
        value = result[count-1][column];
        for (int unsigned bit_index = 0; bit_index < 8 && count < BYTES; bit_index++) begin
          value = divide_x(value);
        end
        result[count][column] = value;
      end
    end
    return result;
  endfunction

  // data bit b of lane i is followed by 8(BYTES-1-i)+b bits, so it adds
  // x^(16+8(BYTES-1-i)+b) to a crc with initial value 0
  function automatic crc_mask_t crc_mask();
    crc_mask_t result;
    guard_t value;
    result = '0;
    value  = guard_t'(1);
    for (int unsigned step = 0; step < GUARD_W; step++) begin
      value = times_x(value);
    end
    for (int lane = BYTES - 1; lane >= 0; lane--) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        for (int unsigned out = 0; out < GUARD_W; out++) begin
          result[out][8*lane+bit_index] = value[out];
        end
        value = times_x(value);
      end
    end
    return result;
  endfunction

  localparam advance_table_t Advance = advance_table();
  localparam rewind_table_t Rewind = rewind_table();
  localparam crc_mask_t CrcMask = crc_mask();

  function automatic guard_t multiply(matrix_t matrix, guard_t value);
    guard_t result;
    result = '0;
    for (int unsigned column = 0; column < GUARD_W; column++) begin
      result ^= matrix[column] & {GUARD_W{value[column]}};
    end
    return result;
  endfunction

  // stage 1: crc of the whole beat with the invalid lanes zeroed

  logic [8*BYTES-1:0] masked;
  guard_t beat_crc;
  logic [CountWidth-1:0] count;
  logic [TrailWidth-1:0] trail;

  always_comb begin
    for (int unsigned lane = 0; lane < BYTES; lane++) begin
      masked[8*lane+:8] = data_i[8*lane+:8] & {8{keep_i[lane]}};
    end
    for (int unsigned out = 0; out < GUARD_W; out++) begin
      beat_crc[out] = ^(masked & CrcMask[out]);
    end
  end

  always_comb begin
    count = '0;
    trail = '0;
    for (int unsigned lane = 0; lane < BYTES; lane++) begin
      count += CountWidth'(keep_i[lane]);
      if (keep_i[lane]) begin
        trail = TrailWidth'(BYTES - 1 - lane);
      end
    end
  end

  guard_t beat_crc_q;
  logic [CountWidth-1:0] count_q;
  logic [TrailWidth-1:0] trail_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      beat_crc_q <= beat_crc;
      count_q <= count;
      trail_q <= trail;
    end
  end

  // stage 2: crc of the run alone, and the advance over its length

  guard_t partial_q;
  matrix_t matrix_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      partial_q <= multiply(Rewind[trail_q], beat_crc_q);
      matrix_q  <= Advance[count_q];
    end
  end

  assign guard_o = multiply(matrix_q, guard_i) ^ partial_q;

  `HAL_ASSERT_INIT(bytes_check_a, BYTES >= 2)
  `HAL_ASSERT_KNOWN(advance_known_a, advance_i)

endmodule
