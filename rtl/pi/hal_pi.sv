module hal_pi
  import hal_pkg::*;
  import hal_pi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // command fields, written at dispatch for every dispatched command
    input logic        cmd_valid_i,
    input hal_pi_cmd_t cmd_i,

    // host to device: from the mover, to the back-end port
    input  logic              h2d_valid_i,
    output logic              h2d_ready_o,
    input  hal_be_beat_t      h2d_i,
    input  logic              h2d_done_valid_i,
    input  tag_t              h2d_done_tag_i,
    output logic              h2d_valid_o,
    input  logic              h2d_ready_i,
    output hal_be_beat_t      h2d_o,
    output logic              h2d_done_valid_o,
    output tag_t              h2d_done_tag_o,
    output logic [NUM_FN-1:0] fn_h2d_busy_o,

    // device to host: from the back-end port, to the chunker
    input  logic            d2h_valid_i,
    output logic            d2h_ready_o,
    input  hal_be_beat_t    d2h_i,
    output logic            d2h_valid_o,
    input  logic            d2h_ready_i,
    output hal_be_beat_t    d2h_o,
    output logic            meta_wr_valid_o,
    input  logic            meta_wr_ready_i,
    output hal_pi_meta_wr_t meta_wr_o,
    output logic            rd_err_valid_o,
    output tag_t            rd_err_tag_o,

    // join
    output logic        err_valid_o,
    output hal_pi_err_t err_o,

    // function state
    input logic [NUM_FN-1:0] fn_clear_i
);

  `include "hal_assert.svh"

  // command tables, one copy per engine

  pi_h2d_row_t h2d_row;
  pi_d2h_row_t d2h_row;
  logic block_4k;

  assign block_4k = cmd_i.lbads == 4'(LBADS_4K);

  assign h2d_row = '{
          fn: cmd_i.fn,
          meta: cmd_i.meta,
          meta_host: cmd_i.meta_host,
          pi_type: cmd_i.pi_type,
          prinfo: cmd_i.prinfo,
          block_4k: block_4k,
          ilbrt: cmd_i.ilbrt,
          lbat: cmd_i.lbat,
          lbatm: cmd_i.lbatm
      };

  assign d2h_row = '{
          meta: cmd_i.meta,
          meta_host: cmd_i.meta_host,
          pi_type: cmd_i.pi_type,
          prinfo: cmd_i.prinfo,
          block_4k: block_4k,
          ilbrt: cmd_i.ilbrt,
          lbat: cmd_i.lbat,
          lbatm: cmd_i.lbatm,
          meta_addr: cmd_i.meta_addr
      };

  logic h2d_table_read;
  tag_t h2d_table_tag;
  pi_h2d_row_t h2d_table_row;
  logic d2h_table_read;
  tag_t d2h_table_tag;
  pi_d2h_row_t d2h_table_row;

  hal_pi_table #(
      .row_t(pi_h2d_row_t)
  ) u_h2d_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (cmd_valid_i),
      .write_tag_i(cmd_i.tag),
      .write_row_i(h2d_row),
      .read_i     (h2d_table_read),
      .read_tag_i (h2d_table_tag),
      .read_row_o (h2d_table_row)
  );

  hal_pi_table #(
      .row_t(pi_d2h_row_t)
  ) u_d2h_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (cmd_valid_i),
      .write_tag_i(cmd_i.tag),
      .write_row_i(d2h_row),
      .read_i     (d2h_table_read),
      .read_tag_i (d2h_table_tag),
      .read_row_o (d2h_table_row)
  );

  // engines

  logic h2d_err_valid;
  hal_pi_err_t h2d_err;
  logic d2h_err_valid;
  hal_pi_err_t d2h_err;

  hal_pi_h2d u_h2d (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (h2d_valid_i),
      .in_ready_o  (h2d_ready_o),
      .in_i        (h2d_i),
      .done_valid_i(h2d_done_valid_i),
      .done_tag_i  (h2d_done_tag_i),
      .out_valid_o (h2d_valid_o),
      .out_ready_i (h2d_ready_i),
      .out_o       (h2d_o),
      .done_valid_o(h2d_done_valid_o),
      .done_tag_o  (h2d_done_tag_o),
      .fn_busy_o   (fn_h2d_busy_o),
      .table_read_o(h2d_table_read),
      .table_tag_o (h2d_table_tag),
      .table_row_i (h2d_table_row),
      .err_valid_o (h2d_err_valid),
      .err_o       (h2d_err),
      .fn_clear_i  (fn_clear_i)
  );

  hal_pi_d2h u_d2h (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (d2h_valid_i),
      .in_ready_o     (d2h_ready_o),
      .in_i           (d2h_i),
      .out_valid_o    (d2h_valid_o),
      .out_ready_i    (d2h_ready_i),
      .out_o          (d2h_o),
      .meta_wr_valid_o(meta_wr_valid_o),
      .meta_wr_ready_i(meta_wr_ready_i),
      .meta_wr_o      (meta_wr_o),
      .rd_err_valid_o (rd_err_valid_o),
      .rd_err_tag_o   (rd_err_tag_o),
      .err_valid_o    (d2h_err_valid),
      .err_o          (d2h_err),
      .table_read_o   (d2h_table_read),
      .table_tag_o    (d2h_table_tag),
      .table_row_i    (d2h_table_row),
      .clear_valid_i  (cmd_valid_i),
      .clear_tag_i    (cmd_i.tag)
  );

  // join: each engine fails at most once per block, so one waiting slot
  // covers two failures in the same cycle
  logic pending_valid_q;
  hal_pi_err_t pending_q;
  logic err_valid_q;
  hal_pi_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= pending_valid_q || h2d_err_valid || d2h_err_valid;
      if (pending_valid_q) begin
        err_q <= pending_q;
        pending_valid_q <= h2d_err_valid || d2h_err_valid;
        pending_q <= h2d_err_valid ? h2d_err : d2h_err;
      end else if (h2d_err_valid) begin
        err_q <= h2d_err;
        pending_valid_q <= d2h_err_valid;
        pending_q <= d2h_err;
      end else if (d2h_err_valid) begin
        err_q <= d2h_err;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // checks
  `HAL_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `HAL_ASSERT(cmd_lbads_a, cmd_valid_i && cmd_i.meta |-> cmd_i.lbads == 4'(LBADS_512) ||
                           cmd_i.lbads == 4'(LBADS_4K))
  `HAL_ASSERT(cmd_meta_host_a, cmd_valid_i && cmd_i.meta_host |-> cmd_i.meta)
  `HAL_ASSERT(cmd_pi_meta_a, cmd_valid_i && cmd_i.pi_type != PI_NONE |-> cmd_i.meta)
  `HAL_ASSERT(err_room_a, pending_valid_q |-> !(h2d_err_valid && d2h_err_valid))

endmodule
