module hal_fdp_status
  import hal_pkg::*;
#(
    parameter int unsigned READ_PORTS = 2
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              live_i,
    input  logic                                              ruh_valid_i,
    output logic                                              ruh_ready_o,
    input  hal_ruh_update_t                                   ruh_i,
    input  logic            [READ_PORTS-1:0][FDP_GROUP_W-1:0] read_group_i,
    input  logic            [READ_PORTS-1:0][    RUHID_W-1:0] read_ruhid_i,
    output logic            [READ_PORTS-1:0][   EARUTR_W-1:0] read_earutr_o,
    output logic            [READ_PORTS-1:0][    RUAMW_W-1:0] read_ruamw_o
);

  `include "hal_assert.svh"

  typedef struct packed {
    logic [RUAMW_W-1:0]  ruamw;
    logic [EARUTR_W-1:0] earutr;
  } entry_t;

  // accepted update, written in the next cycle
  logic write_valid_q;
  hal_ruh_update_t write_q;

  assign ruh_ready_o = live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_q <= '0;
    end else begin
      write_valid_q <= ruh_valid_i && ruh_ready_o;
      if (ruh_valid_i && ruh_ready_o) begin
        write_q <= ruh_i;
      end
    end
  end

  // one bank of flops per reclaim group; a read before any update must
  // return zero, so every entry has an asynchronous reset
  entry_t [FDP_GROUPS-1:0][FDP_RUHS-1:0] bank_q;

  for (genvar g = 0; g < FDP_GROUPS; g++) begin : g_bank
    for (genvar r = 0; r < FDP_RUHS; r++) begin : g_entry
      logic write_here;

      assign write_here = write_valid_q && write_q.group == FDP_GROUP_W'(g) &&
          write_q.ruhid == RUHID_W'(r);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_q[g][r] <= '0;
        end else if (write_here) begin
          bank_q[g][r] <= '{ruamw: write_q.ruamw, earutr: write_q.earutr};
        end
      end
    end
  end

  // read ports
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
    entry_t entry;

    assign entry = bank_q[read_group_i[p]][read_ruhid_i[p]];
    assign read_earutr_o[p] = entry.earutr;
    assign read_ruamw_o[p] = entry.ruamw;
  end

  `HAL_ASSERT_KNOWN(ruh_ready_known_a, ruh_ready_o)
  `HAL_ASSERT_KNOWN(ruh_valid_known_a, ruh_valid_i)
  `HAL_ASSERT(write_known_a, write_valid_q |-> !$isunknown(write_q))
  `HAL_COVER(update_c, ruh_valid_i && ruh_ready_o)
  `HAL_COVER(update_every_cycle_c, write_valid_q && ruh_valid_i && ruh_ready_o)

endmodule
