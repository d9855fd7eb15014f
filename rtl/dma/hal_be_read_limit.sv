module hal_be_read_limit
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit_i,

    // read units sent and returned
    input logic                                    send_valid_i,
    input fn_t                                     send_fn_i,
    input logic [XFER_LEN_W-$clog2(CHUNK_BYTES):0] send_units_i,
    input logic                                    release_valid_i,
    input fn_t                                     release_fn_i,
    input logic [XFER_LEN_W-$clog2(CHUNK_BYTES):0] release_units_i,

    // room left per function, from the count two cycles before
    output logic [NUM_FN-1:0][XFER_LEN_W-$clog2(CHUNK_BYTES):0] room_o,
    output logic [NUM_FN-1:0]                                   unlimited_o,
    output logic [NUM_FN-1:0]                                   idle_o
);

  `include "hal_assert.svh"

  localparam int unsigned UnitWidth = XFER_LEN_W - $clog2(CHUNK_BYTES) + 1;
  localparam int unsigned OutstandingWidth = UnitWidth + TAG_W;

  typedef logic [UnitWidth-1:0] units_t;
  typedef logic [OutstandingWidth-1:0] outstanding_t;

  // read data outstanding per function, in 512-byte units
  outstanding_t [NUM_FN-1:0] outstanding_q;
  units_t [NUM_FN-1:0] room_q;
  logic [NUM_FN-1:0] unlimited_q;
  logic [NUM_FN-1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
      unlimited_q <= '1;
      idle_q <= '1;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        outstanding_t limit;
        limit = outstanding_t'(rd_limit_i[f]);
        unlimited_q[f] <= rd_limit_i[f] == '0;
        idle_q[f] <= outstanding_q[f] == '0;
        if (limit <= outstanding_q[f]) begin
          room_q[f] <= '0;
        end else if (limit - outstanding_q[f] > outstanding_t'({UnitWidth{1'b1}})) begin
          room_q[f] <= '1;
        end else begin
          room_q[f] <= units_t'(limit - outstanding_q[f]);
        end
      end
    end
  end

  assign room_o = room_q;
  assign unlimited_o = unlimited_q;
  assign idle_o = idle_q;

  // A completion's function and units come late from the record RAM, so
  // they are registered before the count update. A late release only keeps
  // the count high for a cycle longer.
  logic release_valid_q;
  fn_t release_fn_q;
  units_t release_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_fn_q <= '0;
      release_units_q <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      release_fn_q <= release_fn_i;
      release_units_q <= release_units_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        outstanding_t released;
        outstanding_t kept;
        outstanding_t grown;
        released = (release_valid_q && release_fn_q == fn_t'(f)) ?
            outstanding_t'(release_units_q) : '0;
        kept = outstanding_q[f] - released;
        grown = kept + outstanding_t'(send_units_i);
        outstanding_q[f] <= (send_valid_i && send_fn_i == fn_t'(f)) ? grown : kept;
      end
    end
  end

  `HAL_ASSERT(release_no_underflow_a,
              release_valid_q |-> outstanding_q[release_fn_q] >= outstanding_t'(release_units_q))
  for (genvar f = 0; f < NUM_FN; f++) begin : g_checks
    `HAL_ASSERT(limit_held_a,
                send_valid_i && send_fn_i == fn_t'(f) && send_units_i != '0 && rd_limit_i[f] != '0 &&
                outstanding_q[f] != '0 && $stable(
                    rd_limit_i[f]
                ) |-> outstanding_q[f] + outstanding_t'(send_units_i) <=
                    outstanding_t'(rd_limit_i[f]))
  end

endmodule
