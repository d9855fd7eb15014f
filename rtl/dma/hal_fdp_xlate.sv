module hal_fdp_xlate
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // rows of update commands, loaded at dispatch
    input  logic               row_valid_i,
    output logic               row_ready_o,
    input  hal_fdp_xlate_row_t row_i,

    // a row is freed after both the back end's completion of its tag and the
    // end of the tag's write data at the mover
    input logic free_valid_i,
    input tag_t free_tag_i,
    input logic done_valid_i,
    input tag_t done_tag_i,

    // write stream, one register stage
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    input  hal_be_beat_t beat_i,
    output logic         beat_valid_o,
    input  logic         beat_ready_i,
    output hal_be_beat_t beat_o
);

  `include "hal_assert.svh"

  localparam int unsigned Rows = FDP_UPDATE_ROWS;
  localparam int unsigned Lanes = HOST_DATA_W / PID_W;
  localparam int unsigned ShiftWidth = $clog2(PID_W + 1);

  typedef logic [Rows-1:0] rows_t;
  typedef logic [PID_W-1:0] pid_t;
  typedef logic [ShiftWidth-1:0] shift_t;

  // row table
  rows_t row_valid_q;
  tag_t [Rows-1:0] row_tag_q;
  hal_fdp_copy_t [Rows-1:0] row_copy_q;
  rows_t free_row;
  rows_t load_row;
  rows_t release_row;
  rows_t load_same_tag;
  rows_t completed_q;
  rows_t drained_q;
  rows_t completed_hit;
  rows_t drained_hit;
  logic done_valid_q;
  tag_t done_tag_q;

  assign row_ready_o = !(&row_valid_q);

  // lowest free row
  always_comb begin
    free_row = '0;
    for (int r = Rows - 1; r >= 0; r--) begin
      if (!row_valid_q[r]) begin
        free_row = rows_t'(1) << r;
      end
    end
  end

  assign load_row = (row_valid_i && row_ready_o) ? free_row : '0;

  // The end of the data comes from the mover in the cycle its last beat is
  // taken here, through this stage's ready, so it is registered before the
  // compare. The stage holds the copy of that beat by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_tag_q   <= '0;
    end else begin
      done_valid_q <= done_valid_i;
      if (done_valid_i) begin
        done_tag_q <= done_tag_i;
      end
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_release
    assign completed_hit[r] = free_valid_i && row_valid_q[r] && row_tag_q[r] == free_tag_i;
    assign drained_hit[r] = done_valid_q && row_valid_q[r] && row_tag_q[r] == done_tag_q;
    assign release_row[r] = (completed_q[r] || completed_hit[r]) &&
        (drained_q[r] || drained_hit[r]);
    assign load_same_tag[r] = row_tag_q[r] == row_i.tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      completed_q <= '0;
      drained_q   <= '0;
    end else begin
      row_valid_q <= (row_valid_q & ~release_row) | load_row;
      completed_q <= (completed_q | completed_hit) & ~release_row & ~load_row;
      drained_q   <= (drained_q | drained_hit) & ~release_row & ~load_row;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Rows; r++) begin
      if (load_row[r]) begin
        row_tag_q[r]  <= row_i.tag;
        row_copy_q[r] <= row_i.copy;
      end
    end
  end

  // tag lookup
  rows_t hit;
  hal_fdp_copy_t hit_copy;

  for (genvar r = 0; r < Rows; r++) begin : g_hit
    assign hit[r] = row_valid_q[r] && row_tag_q[r] == beat_i.tag;
  end

  always_comb begin
    hit_copy = '0;
    for (int unsigned r = 0; r < Rows; r++) begin
      hit_copy |= hit[r] ? row_copy_q[r] : '0;
    end
  end

  // the stage keeps the row it looked up, whatever happens to the table
  logic stage_valid_q;
  logic stage_hit_q;
  hal_be_beat_t stage_beat_q;
  hal_fdp_copy_t stage_copy_q;
  logic stage_load;

  assign beat_ready_o = !stage_valid_q || beat_ready_i;
  assign stage_load   = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_hit_q   <= 1'b0;
    end else begin
      if (beat_ready_o) begin
        stage_valid_q <= beat_valid_i;
      end
      if (stage_load) begin
        stage_hit_q <= |hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      stage_beat_q <= beat_i;
      stage_copy_q <= hit_copy;
    end
  end

  // lane translation
  shift_t group_shift;
  pid_t handle_mask;
  logic [HOST_DATA_W-1:0] translated;

  // the group is the top rgif bits and the handle the rest
  assign group_shift = shift_t'(PID_W) - shift_t'(stage_copy_q.rgif);
  assign handle_mask = {PID_W{1'b1}} >> stage_copy_q.rgif;

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    pid_t pid;
    pid_t handle;
    pid_t group;
    logic valid;
    hal_ruh_xlate_t lane;

    assign pid = stage_beat_q.data[i*PID_W+:PID_W];
    assign handle = pid & handle_mask;
    assign group = pid >> group_shift;
    assign valid = group < pid_t'(stage_copy_q.nrg) && handle < pid_t'(stage_copy_q.row.nph);

    always_comb begin
      lane = '0;
      if (valid) begin
        lane.valid = 1'b1;
        lane.group = group[FDP_GROUP_W-1:0];
        lane.ruhid = stage_copy_q.row.ruhid[handle[PH_W-1:0]];
      end
    end

    assign translated[i*PID_W+:PID_W] = lane;
  end

  always_comb begin
    beat_o = stage_beat_q;
    if (stage_hit_q) begin
      beat_o.data = translated;
    end
  end

  assign beat_valid_o = stage_valid_q;

  `HAL_ASSERT(hit_onehot_a, stage_load |-> $onehot0(hit))
  `HAL_ASSERT(out_stable_a, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `HAL_ASSERT(load_ready_a, row_valid_i |-> row_ready_o)
  `HAL_ASSERT(load_new_tag_a, row_valid_i |-> !(|(row_valid_q & ~release_row & load_same_tag)))
  `HAL_ASSERT(load_known_a, row_valid_i |-> !$isunknown(row_i))
  `HAL_ASSERT(load_handles_a, row_valid_i |-> 32'(row_i.copy.row.nph) <= FDP_NS_HANDLES)
  `HAL_ASSERT(completed_onehot_a, $onehot0(completed_hit))
  `HAL_ASSERT(drained_onehot_a, $onehot0(drained_hit))
  `HAL_ASSERT(completed_once_a, (completed_hit & completed_q) == '0)
  `HAL_ASSERT(drained_once_a, (drained_hit & drained_q) == '0)
  `HAL_ASSERT(flags_in_rows_a, ((completed_q | drained_q) & ~row_valid_q) == '0)
  `HAL_ASSERT(no_beat_after_end_a, stage_load |-> (hit & (drained_q | drained_hit)) == '0)
  `HAL_ASSERT(translate_known_a, stage_valid_q && stage_hit_q && !$isunknown(stage_beat_q.data)
                                 |-> !$isunknown(beat_o.data))
  `HAL_ASSERT_KNOWN(beat_valid_known_a, beat_valid_o)
  `HAL_ASSERT_KNOWN(row_valid_known_a, row_valid_q)
  `HAL_COVER(table_full_c, &row_valid_q)
  `HAL_COVER(translate_c, stage_valid_q && stage_hit_q)
  `HAL_COVER(beat_after_completion_c, stage_load && (hit & completed_q) != '0)
  `HAL_COVER(release_at_data_end_c, (release_row & completed_q & drained_hit) != '0)

endmodule
