module hal_admin_mbx
  import hal_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          access_valid_i,
    input  logic                                          access_write_i,
    input  logic           [FW_ADDR_W-1:0]                access_addr_i,
    input  logic           [         31:0]                access_wdata_i,
    output logic                                          access_done_o,
    output logic           [         31:0]                access_rdata_o,
    input  logic                                          push_valid_i,
    output logic                                          push_ready_o,
    input  hal_admin_cmd_t                                push_i,
    input  logic                                          push_aer_i,
    input  logic                                          lookup_valid_i,
    input  tag_t                                          lookup_tag_i,
    output logic                                          lookup_done_o,
    output logic                                          lookup_held_o,
    output fn_t                                           lookup_fn_o,
    input  logic                                          exec_cpl_valid_i,
    output logic                                          exec_cpl_ready_o,
    input  hal_cpl_req_t                                  exec_cpl_i,
    input  logic                                          hmb_done_valid_i,
    output logic                                          hmb_done_ready_o,
    input  hal_hmb_done_t                                 hmb_done_i,
    output logic                                          cpl_valid_o,
    input  logic                                          cpl_ready_i,
    output hal_cpl_req_t                                  cpl_o,
    output logic           [   NUM_FN-1:0][TAG_CNT_W-1:0] fn_aer_held_o,
    output logic                                          pending_o,
    output logic                                          cpl_tag_error_o
);

  `include "hal_assert.svh"

  localparam int unsigned CmdDepth = 16;
  localparam int unsigned CplDepth = 2;
  localparam int unsigned StatusWidth = $bits(hal_status_t);
  localparam logic [FW_ADDR_W-1:0] EntryEnd = FW_MBX_CMD_ENTRY + 16'h003F;

  // owner of every tag that firmware holds
  typedef struct packed {
    logic held;
    logic aer;
    fn_t  fn;
  } tag_entry_t;

  typedef enum logic [2:0] {
    CplIdle,
    CplRead,
    CplCheck,
    CplRelease,
    CplSend
  } cpl_state_e;

  // command fifo
  logic cmd_in_ready;
  logic cmd_out_valid;
  logic cmd_pop;
  hal_admin_cmd_t cmd_head;
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;
  logic push_fire;

  assign push_fire = push_valid_i && push_ready_o;

  hal_fifo #(
      .data_t(hal_admin_cmd_t),
      .DEPTH (CmdDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_fire),
      .in_ready_o (cmd_in_ready),
      .in_data_i  (push_i),
      .out_valid_o(cmd_out_valid),
      .out_ready_i(cmd_pop),
      .out_data_o (cmd_head),
      .count_o    (cmd_count)
  );

  // tag table, cleared after reset
  logic init_q;
  tag_t init_tag_q;
  logic ram_enable;
  logic ram_write;
  tag_t ram_tag;
  tag_entry_t ram_wdata;
  tag_entry_t ram_rdata;
  logic lookup_pending_q;
  tag_t lookup_tag_q;
  logic lookup_read_q;
  cpl_state_e cpl_state_q;
  tag_t cpl_tag_q;
  logic cpl_read;
  logic cpl_release;
  logic lookup_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_tag_q <= '0;
    end else if (init_q) begin
      init_tag_q <= init_tag_q + tag_t'(1);
      if (init_tag_q == tag_t'(NUM_TAGS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign push_ready_o = !init_q && cmd_in_ready;

  // one table access per cycle: clear, push, completion, move lookup
  always_comb begin
    ram_enable = 1'b1;
    ram_write = 1'b1;
    ram_tag = init_tag_q;
    ram_wdata = '0;
    cpl_read = 1'b0;
    cpl_release = 1'b0;
    lookup_read = 1'b0;
    if (init_q) begin
      ram_tag = init_tag_q;
    end else if (push_fire) begin
      ram_tag   = push_i.tag;
      ram_wdata = '{held: 1'b1, aer: push_aer_i, fn: push_i.fn};
    end else if (cpl_state_q == CplRead) begin
      ram_write = 1'b0;
      ram_tag   = cpl_tag_q;
      cpl_read  = 1'b1;
    end else if (cpl_state_q == CplRelease) begin
      ram_tag = cpl_tag_q;
      cpl_release = 1'b1;
    end else if (lookup_pending_q) begin
      ram_write = 1'b0;
      ram_tag = lookup_tag_q;
      lookup_read = 1'b1;
    end else begin
      ram_enable = 1'b0;
      ram_write  = 1'b0;
    end
  end

  hal_ram_1p #(
      .WIDTH($bits(tag_entry_t)),
      .DEPTH(NUM_TAGS)
  ) u_tag_table (
      .clk_i       (clk_i),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .address_i   (ram_tag),
      .write_data_i(ram_wdata),
      .read_data_o (ram_rdata)
  );

  // move lookups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_pending_q <= 1'b0;
      lookup_tag_q <= '0;
      lookup_read_q <= 1'b0;
    end else begin
      lookup_read_q <= lookup_read;
      if (lookup_valid_i) begin
        lookup_pending_q <= 1'b1;
        lookup_tag_q <= lookup_tag_i;
      end else if (lookup_read) begin
        lookup_pending_q <= 1'b0;
      end
    end
  end

  assign lookup_done_o = lookup_read_q;
  assign lookup_held_o = ram_rdata.held;
  assign lookup_fn_o   = ram_rdata.fn;

  // firmware access
  logic seen_q;
  logic accept;
  logic write;
  logic simple_done_q;
  logic cpl_done;
  logic [31:0] rdata_q;
  logic [31:0] cpl_dw0_q;
  hal_status_t cpl_status_q;
  logic cpl_aer_q;
  fn_t cpl_fn_q;

  assign accept  = access_valid_i && !seen_q;
  assign write   = accept && access_write_i;
  assign cmd_pop = write && access_addr_i == FW_MBX_CMD_POP && cmd_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      simple_done_q <= 1'b0;
      rdata_q <= '0;
      cpl_tag_q <= '0;
      cpl_dw0_q <= '0;
      cpl_status_q <= '0;
    end else begin
      seen_q <= access_valid_i && !access_done_o;
      simple_done_q <= accept && !(access_write_i && access_addr_i == FW_MBX_CPL_STATUS);
      if (write) begin
        unique case (access_addr_i)
          FW_MBX_CPL_TAG: cpl_tag_q <= access_wdata_i[TAG_W-1:0];
          FW_MBX_CPL_DW0: cpl_dw0_q <= access_wdata_i;
          FW_MBX_CPL_STATUS: cpl_status_q <= access_wdata_i[StatusWidth-1:0];
          default: ;
        endcase
      end
      if (accept && !access_write_i) begin
        rdata_q <= '0;
        if (access_addr_i >= FW_MBX_CMD_ENTRY && access_addr_i <= EntryEnd) begin
          rdata_q <= cmd_out_valid ? cmd_head.sqe[32*access_addr_i[5:2]+:32] : '0;
        end else begin
          unique case (access_addr_i)
            FW_MBX_STATUS: rdata_q <= 32'(cmd_count);
            FW_MBX_CMD_TAG:
            rdata_q <= cmd_out_valid ? {12'b0, cmd_head.fn, 6'b0, cmd_head.tag} : '0;
            FW_MBX_CPL_TAG: rdata_q <= 32'(cpl_tag_q);
            FW_MBX_CPL_DW0: rdata_q <= cpl_dw0_q;
            default: rdata_q <= '0;
          endcase
        end
      end
    end
  end

  // firmware completion: look the tag up, release it, then send
  logic fw_cpl_valid;
  logic fw_take;
  logic cpl_in_ready;
  logic cpl_push;
  hal_cpl_req_t cpl_in;

  assign fw_cpl_valid = cpl_state_q == CplSend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q <= CplIdle;
      cpl_aer_q <= 1'b0;
      cpl_fn_q <= '0;
    end else begin
      unique case (cpl_state_q)
        CplIdle: begin
          if (write && access_addr_i == FW_MBX_CPL_STATUS) begin
            cpl_state_q <= CplRead;
          end
        end
        CplRead: begin
          if (cpl_read) begin
            cpl_state_q <= CplCheck;
          end
        end
        CplCheck: begin
          cpl_aer_q <= ram_rdata.aer;
          cpl_fn_q <= ram_rdata.fn;
          cpl_state_q <= ram_rdata.held ? CplRelease : CplIdle;
        end
        CplRelease: begin
          if (cpl_release) begin
            cpl_state_q <= CplSend;
          end
        end
        CplSend: begin
          if (fw_take) begin
            cpl_state_q <= CplIdle;
          end
        end
        default: begin
          cpl_state_q <= CplIdle;
        end
      endcase
    end
  end

  assign cpl_done = (cpl_state_q == CplCheck && !ram_rdata.held) ||
                    fw_take;
  assign cpl_tag_error_o = cpl_state_q == CplCheck && !ram_rdata.held;
  assign access_done_o = simple_done_q || cpl_done;
  assign access_rdata_o = rdata_q;

  // A dropped buffer set still sends its completion, with Command Abort
  // Requested: function 0 is quiesced, so the CQ frees the tag without posting.
  hal_cpl_req_t hmb_cpl;

  assign hmb_cpl = '{
          tag: hmb_done_i.tag,
          status: hmb_done_i.drop ? status_generic(SC_ABORT_REQUESTED) : hmb_done_i.status,
          dw0: '0
      };

  // completion merge in order of first offer
  logic hmb_before_fw_q;
  logic exec_before_fw_q;
  logic exec_before_hmb_q;
  logic fw_blocked;
  logic hmb_blocked;
  logic exec_blocked;
  logic fw_go;
  logic hmb_go;
  logic fw_wait;
  logic hmb_wait;
  logic exec_wait;

  // A set bit means that the later source of its pair in tie order has waited
  // longer. That source holds its valid while it waits, so the bit alone blocks
  // the other one, which keeps the buffer unit's valid out of firmware's take
  // and out of its own ready.
  assign fw_blocked = hmb_before_fw_q || exec_before_fw_q;
  assign hmb_blocked = (fw_cpl_valid && !hmb_before_fw_q) || exec_before_hmb_q;
  assign exec_blocked = (fw_cpl_valid && !exec_before_fw_q) ||
                        (hmb_done_valid_i && !exec_before_hmb_q);

  assign fw_go = fw_cpl_valid && !fw_blocked;
  assign hmb_go = hmb_done_valid_i && !hmb_blocked;
  assign fw_take = fw_go && cpl_in_ready;
  assign hmb_done_ready_o = cpl_in_ready && !hmb_blocked;
  assign exec_cpl_ready_o = cpl_in_ready && !exec_blocked;

  always_comb begin
    cpl_in = exec_cpl_i;
    if (fw_go) begin
      cpl_in = '{tag: cpl_tag_q, status: cpl_status_q, dw0: cpl_dw0_q};
    end else if (hmb_go) begin
      cpl_in = hmb_cpl;
    end
  end

  assign cpl_push = fw_go || hmb_go || (exec_cpl_valid_i && !exec_blocked);

  // age update
  assign fw_wait = fw_cpl_valid && !fw_take;
  assign hmb_wait = hmb_done_valid_i && !hmb_done_ready_o;
  assign exec_wait = exec_cpl_valid_i && !exec_cpl_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmb_before_fw_q <= 1'b0;
      exec_before_fw_q <= 1'b0;
      exec_before_hmb_q <= 1'b0;
    end else begin
      hmb_before_fw_q <= hmb_wait && (!fw_wait || hmb_before_fw_q);
      exec_before_fw_q <= exec_wait && (!fw_wait || exec_before_fw_q);
      exec_before_hmb_q <= exec_wait && (!hmb_wait || exec_before_hmb_q);
    end
  end

  hal_fifo #(
      .data_t(hal_cpl_req_t),
      .DEPTH (CplDepth)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy of the completion fifo is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // asynchronous event requests held by firmware
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] aer_held_q;
  logic aer_release;

  assign aer_release = fw_take && cpl_aer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aer_held_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        aer_held_q[f] <= aer_held_q[f] +
                         TAG_CNT_W'(push_fire && push_aer_i && push_i.fn == fn_t'(f)) -
                         TAG_CNT_W'(aer_release && cpl_fn_q == fn_t'(f));
      end
    end
  end

  assign fn_aer_held_o = aer_held_q;
  assign pending_o = cmd_out_valid;

  for (genvar f = 0; f < NUM_FN; f++) begin : g_aer_checks
    `HAL_ASSERT(aer_no_underflow_a, !(aer_release && cpl_fn_q == fn_t'(f) && aer_held_q[f] == '0))
    `HAL_ASSERT(aer_no_overflow_a, 32'(aer_held_q[f]) <= NUM_TAGS)
  end

  `HAL_ASSERT(cpl_stable_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  `HAL_ASSERT(push_known_a, push_valid_i |-> !$isunknown(push_i.tag))
  `HAL_ASSERT(lookup_one_at_a_time_a, lookup_pending_q |-> !lookup_valid_i)
  `HAL_ASSERT(no_push_during_init_a, init_q |-> !push_ready_o)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(push_ready_known_a, push_ready_o)
  `HAL_COVER(cmd_fifo_full_c, !cmd_in_ready)
  `HAL_COVER(cpl_tag_error_c, cpl_tag_error_o)
  `HAL_ASSERT_KNOWN(hmb_done_valid_known_a, hmb_done_valid_i)
  `HAL_ASSERT(hmb_done_stable_a,
              hmb_done_valid_i && !hmb_done_ready_o |=> hmb_done_valid_i && $stable(hmb_done_i))
  `HAL_COVER(both_completions_c, fw_cpl_valid && exec_cpl_valid_i)
  `HAL_COVER(buffer_meets_command_c, hmb_done_valid_i && exec_cpl_valid_i)

  // completion order
  `HAL_ASSERT_KNOWN(exec_cpl_valid_known_a, exec_cpl_valid_i)
  `HAL_ASSERT(exec_cpl_stable_a,
              exec_cpl_valid_i && !exec_cpl_ready_o |=> exec_cpl_valid_i && $stable(exec_cpl_i))
  `HAL_ASSERT(hmb_before_fw_waits_a, hmb_before_fw_q |-> hmb_done_valid_i)
  `HAL_ASSERT(exec_before_fw_waits_a, exec_before_fw_q |-> exec_cpl_valid_i)
  `HAL_ASSERT(exec_before_hmb_waits_a, exec_before_hmb_q |-> exec_cpl_valid_i)
  `HAL_ASSERT(one_source_taken_a, $onehot0(
              {fw_take, hmb_done_valid_i && hmb_done_ready_o, exec_cpl_valid_i && exec_cpl_ready_o}))
  `HAL_ASSERT(offer_taken_with_room_a,
              cpl_in_ready && (fw_cpl_valid || hmb_done_valid_i || exec_cpl_valid_i) |-> cpl_push)
  `HAL_COVER(command_before_fw_c, fw_cpl_valid && exec_before_fw_q)
  `HAL_COVER(command_before_buffer_c, hmb_done_valid_i && exec_before_hmb_q)
  `HAL_COVER(buffer_before_fw_c, fw_cpl_valid && hmb_before_fw_q)

`ifndef SYNTHESIS
  // cycles each offer has waited, so that every push can be checked to take
  // the oldest offer, firmware first and the sequencer last on a tie
  logic [2:0] offer;
  logic [2:0] take;
  int unsigned age_q[3];

  assign offer = {exec_cpl_valid_i, hmb_done_valid_i, fw_cpl_valid};
  assign take = {exec_cpl_valid_i && exec_cpl_ready_o, hmb_done_valid_i && hmb_done_ready_o,
                 fw_take};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '{default: 0};
    end else begin
      for (int s = 0; s < 3; s++) begin
        age_q[s] <= offer[s] && !take[s] ? age_q[s] + 1 : 0;
      end
    end
  end

  for (genvar s = 0; s < 3; s++) begin : g_order_checks
    for (genvar t = 0; t < 3; t++) begin : g_other
      if (s != t) begin : g_pair
        `HAL_ASSERT(oldest_taken_a,
                    take[s] && offer[t] |-> age_q[s] > age_q[t] || (age_q[s] == age_q[t] && s < t))
      end
    end
  end
`endif

endmodule
