module hal_admin_move
  import hal_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            access_valid_i,
    input  logic                            access_write_i,
    input  logic          [  FW_ADDR_W-1:0] access_addr_i,
    input  logic          [           31:0] access_wdata_i,
    output logic                            access_done_o,
    output logic          [           31:0] access_rdata_o,
    input  logic                            exec_valid_i,
    output logic                            exec_ready_o,
    input  hal_move_req_t                   exec_req_i,
    input  fn_t                             exec_fn_i,
    output logic                            exec_done_o,
    output logic                            exec_error_o,
    output logic                            lookup_valid_o,
    output tag_t                            lookup_tag_o,
    input  logic                            lookup_done_i,
    input  logic                            lookup_held_i,
    input  fn_t                             lookup_fn_i,
    input  logic          [     NUM_FN-1:0] fn_quiesce_i,
    output logic                            move_req_valid_o,
    input  logic                            move_req_ready_i,
    output hal_move_req_t                   move_req_o,
    input  logic                            move_done_valid_i,
    input  logic                            move_done_error_i,
    input  logic                            buf_rd_valid_i,
    input  logic          [            5:0] buf_rd_row_i,
    output logic          [HOST_DATA_W-1:0] buf_rd_data_o,
    input  logic                            buf_wr_valid_i,
    input  logic          [            5:0] buf_wr_row_i,
    input  logic          [HOST_DATA_W-1:0] buf_wr_data_i,
    output logic                            apst_wr_valid_o,
    output logic          [            1:0] apst_wr_row_o,
    output logic          [HOST_DATA_W-1:0] apst_wr_data_o,
    output logic          [            1:0] apst_rd_row_o,
    input  logic          [HOST_DATA_W-1:0] apst_rd_data_i,
    input  logic          [          127:0] hmb_head_i
);

  `include "hal_assert.svh"

  localparam int unsigned BufferBytes = MBX_BUFFER_ROWS * BEAT_BYTES;
  localparam int unsigned RowWidth = $clog2(MBX_BUFFER_ROWS);
  localparam int unsigned DwordsPerRow = HOST_DATA_W / 32;
  localparam int unsigned ControlDirBit = 31;

  typedef enum logic [1:0] {
    EngIdle,
    EngLookup,
    EngIssue,
    EngWait
  } engine_e;

  typedef enum logic [1:0] {
    BufIdle,
    BufRead,
    BufData,
    BufWrite
  } buffer_e;

  // firmware move registers
  tag_t move_tag_q;
  logic [XFER_OFF_W-1:0] move_offset_q;
  logic [XFER_LEN_W-1:0] move_total_q;
  logic [31:0] move_control_q;
  logic fw_busy_q;
  logic fw_done_q;
  logic fw_error_q;
  logic fw_start_q;

  // engine
  engine_e engine_q;
  logic owner_exec_q;
  hal_move_req_t req_q;
  logic exec_done_q;
  logic exec_error_q;
  logic fw_check_failed;
  hal_move_req_t fw_req;

  assign fw_req = '{
          tag: move_tag_q,
          dir: hal_move_dir_e'(move_control_q[ControlDirBit]),
          buffer: MOVE_BUF_MAILBOX,
          total: move_total_q,
          cmd_offset: move_offset_q,
          length: move_control_q[12:0],
          buf_row: move_control_q[16+:RowWidth]
      };

  // a firmware move must fit the buffer and the command's data
  assign fw_check_failed = !lookup_held_i || fn_quiesce_i[lookup_fn_i] ||
                           fw_req.length == '0 || 32'(fw_req.length) > BufferBytes ||
                           32'(fw_req.buf_row) * BEAT_BYTES + 32'(fw_req.length) > BufferBytes ||
                           32'(fw_req.cmd_offset) + 32'(fw_req.length) > 32'(fw_req.total);

  assign exec_ready_o = engine_q == EngIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= EngIdle;
      owner_exec_q <= 1'b0;
      req_q <= '0;
      exec_done_q <= 1'b0;
      exec_error_q <= 1'b0;
    end else begin
      exec_done_q <= 1'b0;
      unique case (engine_q)
        EngIdle: begin
          if (exec_valid_i) begin
            if (fn_quiesce_i[exec_fn_i]) begin
              exec_done_q  <= 1'b1;
              exec_error_q <= 1'b1;
            end else begin
              owner_exec_q <= 1'b1;
              req_q <= exec_req_i;
              engine_q <= EngIssue;
            end
          end else if (fw_start_q) begin
            owner_exec_q <= 1'b0;
            engine_q <= EngLookup;
          end
        end
        EngLookup: begin
          if (lookup_done_i) begin
            req_q <= fw_req;
            engine_q <= fw_check_failed ? EngIdle : EngIssue;
          end
        end
        EngIssue: begin
          if (move_req_ready_i) begin
            engine_q <= EngWait;
          end
        end
        default: begin
          if (move_done_valid_i) begin
            engine_q <= EngIdle;
            if (owner_exec_q) begin
              exec_done_q  <= 1'b1;
              exec_error_q <= move_done_error_i;
            end
          end
        end
      endcase
    end
  end

  assign lookup_valid_o = engine_q == EngIdle && !exec_valid_i && fw_start_q;
  assign lookup_tag_o = move_tag_q;
  assign move_req_valid_o = engine_q == EngIssue;
  assign move_req_o = req_q;
  assign exec_done_o = exec_done_q;
  assign exec_error_o = exec_error_q;

  // firmware access
  logic seen_q;
  logic accept;
  logic buffer_access;
  logic simple_done_q;
  logic [31:0] rdata_q;
  logic fw_finish;
  logic fw_finish_error;

  assign accept = access_valid_i && !seen_q;
  assign buffer_access = access_addr_i >= FW_MBX_BUFFER;
  assign fw_finish = (engine_q == EngLookup && lookup_done_i && fw_check_failed) ||
                     (engine_q == EngWait && move_done_valid_i && !owner_exec_q);
  assign fw_finish_error = engine_q == EngLookup || move_done_error_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      simple_done_q <= 1'b0;
      rdata_q <= '0;
      move_tag_q <= '0;
      move_offset_q <= '0;
      move_total_q <= '0;
      move_control_q <= '0;
      fw_busy_q <= 1'b0;
      fw_done_q <= 1'b0;
      fw_error_q <= 1'b0;
      fw_start_q <= 1'b0;
    end else begin
      seen_q <= access_valid_i && !access_done_o;
      simple_done_q <= accept && !buffer_access;
      if (accept && !buffer_access && access_write_i) begin
        unique case (access_addr_i)
          FW_MOVE_TAG: move_tag_q <= access_wdata_i[TAG_W-1:0];
          FW_MOVE_CMD_OFFSET: move_offset_q <= access_wdata_i[XFER_OFF_W-1:0];
          FW_MOVE_TOTAL: move_total_q <= access_wdata_i[XFER_LEN_W-1:0];
          FW_MOVE_CONTROL: begin
            if (!fw_busy_q) begin
              move_control_q <= access_wdata_i;
              fw_busy_q <= 1'b1;
              fw_done_q <= 1'b0;
              fw_error_q <= 1'b0;
              fw_start_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
      if (accept && !buffer_access && !access_write_i) begin
        unique case (access_addr_i)
          FW_MOVE_TAG: rdata_q <= 32'(move_tag_q);
          FW_MOVE_CMD_OFFSET: rdata_q <= 32'(move_offset_q);
          FW_MOVE_TOTAL: rdata_q <= 32'(move_total_q);
          FW_MOVE_CONTROL: rdata_q <= move_control_q;
          FW_MOVE_STATUS: rdata_q <= {29'b0, fw_error_q, fw_done_q, fw_busy_q};
          default: rdata_q <= '0;
        endcase
      end
      if (lookup_valid_o) begin
        fw_start_q <= 1'b0;
      end
      if (fw_finish) begin
        fw_busy_q  <= 1'b0;
        fw_done_q  <= 1'b1;
        fw_error_q <= fw_finish_error;
      end
    end
  end

  // mailbox data buffer, the apst staging buffer while an apst move runs, and
  // the buffer attributes (row 0 from hmb_head_i, zero beyond) in a buffer move
  logic apst_route;
  logic hmb_route;
  logic rd_apst_q;
  logic rd_hmb_q;
  logic rd_hmb_head_q;
  logic prp_read;
  logic prp_write;
  buffer_e buffer_q;
  logic [RowWidth-1:0] fw_row;
  logic [$clog2(DwordsPerRow)-1:0] fw_dword;
  logic fw_read;
  logic fw_write;
  logic [HOST_DATA_W-1:0] merged_q;
  logic ram_read_enable;
  logic [RowWidth-1:0] ram_read_row;
  logic [HOST_DATA_W-1:0] ram_read_data;
  logic ram_write_enable;
  logic [RowWidth-1:0] ram_write_row;
  logic [HOST_DATA_W-1:0] ram_write_data;
  logic [31:0] buffer_dword;

  assign apst_route = (engine_q == EngIssue || engine_q == EngWait) &&
                      req_q.buffer == MOVE_BUF_APST;
  assign hmb_route = (engine_q == EngIssue || engine_q == EngWait) && req_q.buffer == MOVE_BUF_HMB;
  assign prp_read = buf_rd_valid_i && !apst_route && !hmb_route;
  assign prp_write = buf_wr_valid_i && !apst_route && !hmb_route;
  assign fw_row = access_addr_i[6+:RowWidth];
  assign fw_dword = access_addr_i[5:2];
  assign fw_read = buffer_q == BufRead && !prp_read;
  assign fw_write = buffer_q == BufWrite && !prp_write;
  assign buffer_dword = ram_read_data[32*fw_dword+:32];

  // firmware takes the buffer ports only in cycles the mover leaves free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= BufIdle;
      merged_q <= '0;
    end else begin
      unique case (buffer_q)
        BufIdle: begin
          if (accept && buffer_access) begin
            buffer_q <= BufRead;
          end
        end
        BufRead: begin
          if (fw_read) begin
            buffer_q <= BufData;
          end
        end
        BufData: begin
          merged_q <= ram_read_data;
          merged_q[32*fw_dword+:32] <= access_wdata_i;
          buffer_q <= access_write_i ? BufWrite : BufIdle;
        end
        default: begin
          if (fw_write) begin
            buffer_q <= BufIdle;
          end
        end
      endcase
    end
  end

  assign ram_read_enable = prp_read || fw_read;
  assign ram_read_row = prp_read ? buf_rd_row_i : fw_row;
  assign ram_write_enable = prp_write || fw_write;
  assign ram_write_row = prp_write ? buf_wr_row_i : fw_row;
  assign ram_write_data = prp_write ? buf_wr_data_i : merged_q;

  hal_ram_1r1w #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(MBX_BUFFER_ROWS)
  ) u_buffer (
      .clk_i          (clk_i),
      .read_enable_i  (ram_read_enable),
      .read_address_i (ram_read_row),
      .read_data_o    (ram_read_data),
      .write_enable_i (ram_write_enable),
      .write_address_i(ram_write_row),
      .write_data_i   (ram_write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_apst_q <= 1'b0;
      rd_hmb_q <= 1'b0;
      rd_hmb_head_q <= 1'b0;
    end else begin
      rd_apst_q <= buf_rd_valid_i && apst_route;
      rd_hmb_q <= buf_rd_valid_i && hmb_route;
      rd_hmb_head_q <= buf_rd_row_i == '0;
    end
  end

  always_comb begin
    if (rd_apst_q) begin
      buf_rd_data_o = apst_rd_data_i;
    end else if (rd_hmb_q) begin
      buf_rd_data_o = rd_hmb_head_q ? HOST_DATA_W'(hmb_head_i) : '0;
    end else begin
      buf_rd_data_o = ram_read_data;
    end
  end

  assign apst_rd_row_o   = buf_rd_row_i[1:0];
  assign apst_wr_valid_o = buf_wr_valid_i && apst_route;
  assign apst_wr_row_o   = buf_wr_row_i[1:0];
  assign apst_wr_data_o  = buf_wr_data_i;

  assign access_done_o   = simple_done_q || (buffer_q == BufData && !access_write_i) || fw_write;
  assign access_rdata_o  = buffer_q == BufData ? buffer_dword : rdata_q;

  `HAL_ASSERT(move_req_stable_a,
              move_req_valid_o && !move_req_ready_i |=> move_req_valid_o && $stable(move_req_o))
  `HAL_ASSERT(buffer_one_direction_a, !(buf_rd_valid_i && buf_wr_valid_i))
  `HAL_ASSERT(buffer_only_in_move_a,
              buf_rd_valid_i || buf_wr_valid_i |-> engine_q == EngIssue || engine_q == EngWait)
  `HAL_ASSERT(done_only_in_move_a, move_done_valid_i |-> engine_q == EngWait)
  `HAL_ASSERT(
      apst_rows_a,
      apst_route && (buf_rd_valid_i || buf_wr_valid_i) |-> (buf_rd_valid_i ? buf_rd_row_i : buf_wr_row_i) < 6'd4)
  `HAL_ASSERT(hmb_to_host_only_a, hmb_route |-> !buf_wr_valid_i)
  `HAL_ASSERT(exec_one_at_a_time_a, exec_valid_i && !exec_ready_o |=> exec_valid_i)
  `HAL_ASSERT_KNOWN(move_req_valid_known_a, move_req_valid_o)
  `HAL_ASSERT_KNOWN(buf_rd_known_a, buf_rd_valid_i)
  `HAL_ASSERT_KNOWN(buf_wr_known_a, buf_wr_valid_i)
  `HAL_COVER(fw_waits_for_mover_c, buffer_q == BufRead && prp_read)
  `HAL_COVER(fw_move_refused_c, fw_finish && engine_q == EngLookup)

endmodule
