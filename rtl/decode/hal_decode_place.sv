module hal_decode_place
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stage 1 command
    input logic                load_i,
    input logic                write_i,
    input logic [         3:0] dtype_i,
    input logic [   PID_W-1:0] pid_i,
    input logic [NS_IDX_W-1:0] ns_i,

    // configuration, sampled at load
    input hal_fdp_cfg_t              cfg_i,
    input hal_fdp_row_t [NUM_NS-1:0] rows_i,

    // stage 2 lookup
    output hal_fdp_copy_t copy_o,
    output hal_place_t    place_o,
    output logic          pid_invalid_o
);

  `include "hal_assert.svh"

  localparam int unsigned ShiftWidth = 2 * PID_W;

  typedef logic [PID_W-1:0] pid_t;

  // stage 1: row read, identifier split, group compare
  hal_fdp_row_t row;
  /* verilator lint_off UNUSEDSIGNAL */
  // the low half holds the handle bits shifted out of the group
  logic [ShiftWidth-1:0] pid_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  pid_t group;
  pid_t handle_mask;
  pid_t handle;
  logic group_ok;

  assign row = rows_i[ns_i];

  // the group is the top rgif bits, so rgif 0 leaves it zero
  assign pid_shifted = ShiftWidth'(pid_i) << cfg_i.rgif;
  assign group = pid_shifted[ShiftWidth-1:PID_W];
  assign handle_mask = pid_t'('1) >> cfg_i.rgif;
  assign handle = pid_i & handle_mask;
  assign group_ok = group < pid_t'(cfg_i.nrg);

  hal_fdp_copy_t copy_q;
  logic placed_q;
  logic host_pid_q;
  logic group_ok_q;
  logic [FDP_GROUP_W-1:0] group_q;
  logic handle_high_q;
  logic [NPH_W-1:0] handle_low_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      copy_q.nrg <= cfg_i.nrg;
      copy_q.rgif <= cfg_i.rgif;
      copy_q.row <= row;
      placed_q <= write_i && cfg_i.enable;
      host_pid_q <= dtype_i == DTYPE_PLACEMENT;
      group_ok_q <= group_ok;
      group_q <= group[FDP_GROUP_W-1:0];
      handle_high_q <= handle[PID_W-1:NPH_W] != '0;
      handle_low_q <= handle[NPH_W-1:0];
    end
  end

  // stage 2: handle compare, ruhid select
  logic handle_ok;
  logic pid_valid;
  logic [RUHID_W-1:0] host_ruhid;
  logic [RUHID_W-1:0] default_ruhid;

  assign handle_ok = !handle_high_q && handle_low_q < copy_q.row.nph;
  assign pid_valid = group_ok_q && handle_ok;
  assign host_ruhid = copy_q.row.ruhid[handle_low_q[PH_W-1:0]];
  assign default_ruhid = copy_q.row.ruhid[0];

  always_comb begin
    place_o = '0;
    if (placed_q) begin
      place_o.valid = 1'b1;
      if (host_pid_q && pid_valid) begin
        place_o.host_pid = 1'b1;
        place_o.group = group_q;
        place_o.ruhid = host_ruhid;
      end else begin
        place_o.ruhid = default_ruhid;
      end
    end
  end

  assign pid_invalid_o = placed_q && host_pid_q && !pid_valid;
  assign copy_o = copy_q;

  // a commit never leaves more handles in a row than it holds
  `HAL_ASSERT(row_handles_a, load_i |-> 32'(row.nph) <= FDP_NS_HANDLES)
  `HAL_ASSERT(group_fits_a, placed_q && host_pid_q && pid_valid |-> 32'(group_q) < FDP_GROUPS)
  `HAL_ASSERT(pid_invalid_placed_a, pid_invalid_o |-> place_o.valid && !place_o.host_pid)
  `HAL_ASSERT(place_known_a, load_i |-> !$isunknown({cfg_i, row, write_i, dtype_i, pid_i}))

endmodule
