module hal_hmb_issue
  import hal_pkg::*;
  import hal_hmb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // translated requests
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  hmb_access_t in_i,

    // write data from the back end
    input  logic           wdata_valid_i,
    output logic           wdata_ready_o,
    // the dma forms the strobes from the range, so keep is not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  hal_hmb_wbeat_t wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // buffer state
    input  logic reset_i,
    input  logic enabled_i,
    input  logic released_i,
    input  logic epoch_i,
    input  logic hmnare_i,
    input  logic list_busy_i,
    input  logic close_i,
    output logic closed_o,
    output logic closing_o,

    // dma read requests
    output logic            rd_req_valid_o,
    input  logic            rd_req_ready_i,
    output hal_dma_rd_req_t rd_req_o,

    // dma writes
    output logic             wr_req_valid_o,
    input  logic             wr_req_ready_i,
    output hal_dma_wr_req_t  wr_req_o,
    output logic             wr_beat_valid_o,
    input  logic             wr_beat_ready_i,
    output hal_dma_wr_beat_t wr_beat_o,
    input  logic             wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hal_dma_wr_rsp_t  wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // answer queues
    output logic             read_push_valid_o,
    input  logic             read_push_ready_i,
    output hmb_read_entry_t  read_push_o,
    output logic             write_push_valid_o,
    input  logic             write_push_ready_i,
    output hmb_write_entry_t write_push_o,
    input  logic             read_done_i,
    input  logic             slot_release_i,
    input  hmb_write_idx_t   slot_release_index_i,

    output logic busy_o,
    output logic reads_idle_o,
    output logic host_idle_o
);

  `include "hal_assert.svh"

  localparam int unsigned ReadCountWidth = $clog2(HMB_READS + 1);
  localparam int unsigned NonAdminWidth = $clog2(HMB_TAGS + 1);
  localparam int unsigned DataDepth = 2 * BEATS_PER_CHUNK;
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);
  localparam int unsigned WriteCountWidth = $clog2(DataDepth + 1);

  typedef logic [ReadCountWidth-1:0] read_count_t;
  typedef logic [NonAdminWidth-1:0] non_admin_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;

  // issue register with its window hits
  logic issue_valid_q;
  hmb_access_t issue_q;
  logic [HMB_READS-1:0] read_hit_q;
  logic [HMB_WRITES-1:0] write_hit_q;
  logic issue_go;
  logic issue_space;

  assign issue_space = !issue_valid_q || issue_go;
  assign in_ready_o  = issue_space;

  // window tags of accesses on the host
  hmb_window_t read_window_q[HMB_READS];
  logic [HMB_READS-1:0] read_admin_q;
  logic [HMB_READS-1:0] read_on_host_q;
  hmb_read_idx_t read_alloc_q;
  hmb_read_idx_t read_free_q;
  read_count_t reads_q;
  hmb_window_t write_window_q[HMB_WRITES];
  logic [HMB_WRITES-1:0] write_admin_q;
  logic [HMB_WRITES-1:0] write_on_host_q;
  logic [HMB_WRITES-1:0] write_slot_busy_q;

  logic [HMB_READS-1:0] read_free;
  logic [HMB_WRITES-1:0] write_free;
  logic [HMB_READS-1:0] read_alloc;
  logic [HMB_WRITES-1:0] write_alloc;
  hmb_window_t in_window;
  hmb_window_t issue_window;
  logic same_window;

  assign in_window = in_i.offset[HMB_OFF_W-1:HMB_WINDOW_SHIFT];
  assign issue_window = issue_q.offset[HMB_OFF_W-1:HMB_WINDOW_SHIFT];
  assign same_window = in_window == issue_window;

  for (genvar r = 0; r < HMB_READS; r++) begin : g_read_free
    assign read_free[r] = read_done_i && read_free_q == hmb_read_idx_t'(r);
  end

  for (genvar w = 0; w < HMB_WRITES; w++) begin : g_write_free
    assign write_free[w] = wr_rsp_valid_i && wr_rsp_i.cookie == DMA_COOKIE_W'(w);
  end

  // the request behind also waits for the access issued beside it
  logic [ HMB_READS-1:0] read_hit_d;
  logic [HMB_WRITES-1:0] write_hit_d;

  always_comb begin
    for (int unsigned r = 0; r < HMB_READS; r++) begin
      read_hit_d[r] = read_on_host_q[r] && !read_free[r] && read_window_q[r] == in_window;
      read_hit_d[r] |= read_alloc[r] && same_window;
    end
    for (int unsigned w = 0; w < HMB_WRITES; w++) begin
      write_hit_d[w] = write_on_host_q[w] && !write_free[w] && write_window_q[w] == in_window;
      write_hit_d[w] |= write_alloc[w] && same_window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      read_hit_q <= '0;
      write_hit_q <= '0;
    end else if (issue_space) begin
      issue_valid_q <= in_valid_i;
      read_hit_q <= in_valid_i ? read_hit_d : '0;
      write_hit_q <= in_valid_i ? write_hit_d : '0;
    end else begin
      read_hit_q  <= read_hit_q & ~read_free;
      write_hit_q <= write_hit_q & ~write_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_space && in_valid_i) begin
      issue_q <= in_i;
    end
  end

  // status, in the order of the specification
  logic close_q;
  hal_hmb_status_e refuse_status;
  logic refuse;

  always_comb begin
    refuse = 1'b1;
    refuse_status = HMB_SUCCESS;
    if (reset_i) begin
      refuse_status = HMB_ABORTED;
    end else if (issue_q.disabled || !enabled_i || released_i || issue_q.epoch != epoch_i) begin
      refuse_status = HMB_DISABLED;
    end else if (issue_q.out_of_range) begin
      refuse_status = HMB_OUT_OF_RANGE;
    end else if (close_q && hmnare_i && !issue_q.admin) begin
      refuse_status = HMB_RESTRICTED;
    end else begin
      refuse = 1'b0;
    end
  end

  // write data buffer
  logic data_valid;
  logic data_pop;
  hmb_wbeat_t data_head;
  logic [DataCountWidth-1:0] data_count;
  logic data_push;
  write_count_t whole_q;
  logic feed_active_q;
  logic feed_discard_q;
  logic feed_take;
  logic feed_end;
  logic whole_ready;

  hal_fifo #(
      .data_t(hmb_wbeat_t),
      .DEPTH (DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wdata_valid_i),
      .in_ready_o (wdata_ready_o),
      .in_data_i  ('{data: wdata_i.data, last: wdata_i.last}),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      .count_o    (data_count)
  );

  assign data_push = wdata_valid_i && wdata_ready_o;
  assign feed_take = feed_active_q && data_valid && (feed_discard_q || wr_beat_ready_i);
  assign data_pop  = feed_take;
  assign feed_end  = feed_take && data_head.last;

  // writes whose every beat is buffered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= '0;
    end else begin
      whole_q <= whole_q + write_count_t'(data_push && wdata_i.last) - write_count_t'(feed_end);
    end
  end

  assign whole_ready = whole_q != write_count_t'(feed_end);

  // free write slot, lowest first
  logic slot_found;
  hmb_write_idx_t slot_index;

  always_comb begin
    slot_found = 1'b0;
    slot_index = '0;
    for (int w = HMB_WRITES - 1; w >= 0; w--) begin
      if (!write_slot_busy_q[w]) begin
        slot_found = 1'b1;
        slot_index = hmb_write_idx_t'(w);
      end
    end
  end

  // issue decision
  logic rd_req_valid_q;
  logic wr_req_valid_q;
  logic rd_req_free;
  logic wr_req_free;
  logic feed_free;
  logic hazard;
  logic read_room;
  logic go_read;
  logic go_write;
  logic serve;

  assign rd_req_free = !rd_req_valid_q || rd_req_ready_i;
  assign wr_req_free = !wr_req_valid_q || wr_req_ready_i;
  assign feed_free = !feed_active_q || feed_end;
  assign hazard = read_hit_q != '0 || write_hit_q != '0;
  assign read_room = reads_q != read_count_t'(HMB_READS);

  assign go_read = issue_valid_q && !issue_q.write && read_push_ready_i &&
      (refuse || (!hazard && read_room && rd_req_free && !list_busy_i));
  assign go_write = issue_valid_q && issue_q.write && write_push_ready_i && whole_ready &&
      feed_free && (refuse || (!hazard && slot_found && wr_req_free));
  assign issue_go = go_read || go_write;
  assign serve = issue_go && !refuse;

  for (genvar r = 0; r < HMB_READS; r++) begin : g_read_alloc
    assign read_alloc[r] = go_read && !refuse && read_alloc_q == hmb_read_idx_t'(r);
  end

  for (genvar w = 0; w < HMB_WRITES; w++) begin : g_write_alloc
    assign write_alloc[w] = go_write && !refuse && slot_index == hmb_write_idx_t'(w);
  end

  assign read_push_valid_o = go_read;
  assign read_push_o = '{
          id: issue_q.id,
          first_lane: issue_q.offset[HMB_LANE_W-1:0],
          last_lane: issue_q.last_lane,
          last_beat: issue_q.last_beat,
          empty: issue_q.empty,
          served: !refuse,
          status: refuse_status
      };
  assign write_push_valid_o = go_write;
  assign write_push_o = '{
          id: issue_q.id,
          served: !refuse,
          slot: slot_index,
          status: refuse_status
      };

  // dma requests
  hal_dma_rd_req_t rd_req_q;
  hal_dma_wr_req_t wr_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      wr_req_valid_q <= 1'b0;
    end else begin
      if (|read_alloc) begin
        rd_req_valid_q <= 1'b1;
      end else if (rd_req_ready_i) begin
        rd_req_valid_q <= 1'b0;
      end
      if (|write_alloc) begin
        wr_req_valid_q <= 1'b1;
      end else if (wr_req_ready_i) begin
        wr_req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|read_alloc) begin
      rd_req_q <= '{addr: issue_q.addr, length: issue_q.length, fn: '0};
    end
    if (|write_alloc) begin
      wr_req_q <= '{
          addr: issue_q.addr,
          length: issue_q.length,
          fn: '0,
          cookie: DMA_COOKIE_W'(slot_index)
      };
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o = rd_req_q;
  assign wr_req_valid_o = wr_req_valid_q;
  assign wr_req_o = wr_req_q;

  // beats of the write at the head, to the dma or dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_active_q  <= 1'b0;
      feed_discard_q <= 1'b0;
    end else if (go_write) begin
      feed_active_q  <= 1'b1;
      feed_discard_q <= refuse;
    end else if (feed_end) begin
      feed_active_q <= 1'b0;
    end
  end

  assign wr_beat_valid_o = feed_active_q && !feed_discard_q && data_valid;
  assign wr_beat_o = '{data: data_head.data, last: data_head.last};

  // window tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_on_host_q <= '0;
      read_admin_q <= '0;
      read_alloc_q <= '0;
      read_free_q <= '0;
      reads_q <= '0;
      write_on_host_q <= '0;
      write_admin_q <= '0;
      write_slot_busy_q <= '0;
    end else begin
      read_on_host_q  <= (read_on_host_q & ~read_free) | read_alloc;
      write_on_host_q <= (write_on_host_q & ~write_free) | write_alloc;
      if (|read_alloc) begin
        read_admin_q[read_alloc_q] <= issue_q.admin;
        read_alloc_q <= read_alloc_q + hmb_read_idx_t'(1);
      end
      if (read_done_i) begin
        read_free_q <= read_free_q + hmb_read_idx_t'(1);
      end
      reads_q <= reads_q + read_count_t'(|read_alloc) - read_count_t'(read_done_i);
      if (|write_alloc) begin
        write_admin_q[slot_index] <= issue_q.admin;
        write_slot_busy_q[slot_index] <= 1'b1;
      end
      if (slot_release_i) begin
        write_slot_busy_q[slot_release_index_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|read_alloc) begin
      read_window_q[read_alloc_q] <= issue_window;
    end
    if (|write_alloc) begin
      write_window_q[slot_index] <= issue_window;
    end
  end

  // closure for non-operational states
  non_admin_t non_admin_q;
  logic non_admin_up;
  logic read_non_admin_down;
  logic write_non_admin_down;

  assign non_admin_up = serve && !issue_q.admin;
  assign read_non_admin_down = read_done_i && !read_admin_q[read_free_q];
  assign write_non_admin_down = wr_rsp_valid_i && !write_admin_q[hmb_write_idx_t'(wr_rsp_i.cookie)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
      non_admin_q <= '0;
    end else begin
      close_q <= close_i;
      non_admin_q <= non_admin_q + non_admin_t'(non_admin_up) -
          non_admin_t'(read_non_admin_down) - non_admin_t'(write_non_admin_down);
    end
  end

  assign closed_o = !hmnare_i || (close_q && non_admin_q == '0);
  assign closing_o = close_q && hmnare_i;

  assign reads_idle_o = reads_q == '0;
  assign host_idle_o = reads_q == '0 && write_on_host_q == '0;
  assign busy_o = issue_valid_q || feed_active_q;

  // a served write of the back end carries exactly its beats
  hmb_beat_t feed_beat_q;
  hmb_beat_t feed_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_beat_q <= '0;
      feed_last_q <= '0;
    end else if (go_write) begin
      feed_beat_q <= '0;
      feed_last_q <= issue_q.last_beat;
    end else if (feed_take) begin
      feed_beat_q <= feed_beat_q + hmb_beat_t'(1);
    end
  end

  `HAL_ASSERT_INIT(cookie_fits_a, DMA_COOKIE_W >= HMB_WRITE_IDX_W)
  `HAL_ASSERT(served_write_beats_a,
              feed_take && !feed_discard_q |-> data_head.last == (feed_beat_q == feed_last_q))
  `HAL_ASSERT(rd_req_stable_a, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                               (rd_req_o))
  `HAL_ASSERT(wr_req_stable_a, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable
                               (wr_req_o))
  `HAL_ASSERT(wdata_stable_a, wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable
                              (wr_beat_o))
  `HAL_ASSERT(
      read_window_a,
      rd_req_valid_o |-> 32'(rd_req_o.addr[HMB_WINDOW_SHIFT-1:0]) + 32'(rd_req_o.length) <= CHUNK_BYTES && rd_req_o.length != '0)
  `HAL_ASSERT(
      write_window_a,
      wr_req_valid_o |-> 32'(wr_req_o.addr[HMB_WINDOW_SHIFT-1:0]) + 32'(wr_req_o.length) <= CHUNK_BYTES && wr_req_o.length != '0)
  `HAL_ASSERT(reads_bounded_a, 32'(reads_q) <= HMB_READS)
  `HAL_ASSERT(reads_match_a, 32'(reads_q) == 32'($countones(read_on_host_q)))
  `HAL_ASSERT(read_done_owned_a, read_done_i |-> read_on_host_q[read_free_q])
  `HAL_ASSERT(
      write_rsp_owned_a,
      wr_rsp_valid_i |-> write_on_host_q[hmb_write_idx_t'(wr_rsp_i.cookie)] && 32'(wr_rsp_i.cookie) < HMB_WRITES)
  `HAL_ASSERT(on_host_has_slot_a, (write_on_host_q & ~write_slot_busy_q) == '0)
  `HAL_ASSERT(
      release_busy_a,
      slot_release_i |-> write_slot_busy_q[slot_release_index_i] && !write_on_host_q[slot_release_index_i])
  `HAL_ASSERT(non_admin_bounded_a, 32'(non_admin_q) <= HMB_TAGS)
  `HAL_ASSERT(no_read_in_list_a, list_busy_i |-> !rd_req_valid_o)
  `HAL_ASSERT(whole_bounded_a, 32'(whole_q) <= 32'(data_count))
  `HAL_ASSERT_KNOWN(rd_req_valid_known_a, rd_req_valid_o)
  `HAL_ASSERT_KNOWN(wr_req_valid_known_a, wr_req_valid_o)
  `HAL_ASSERT_KNOWN(wr_beat_valid_known_a, wr_beat_valid_o)
  `HAL_COVER(hazard_wait_c, issue_valid_q && !refuse && hazard)
  `HAL_COVER(reads_full_c, reads_q == read_count_t'(HMB_READS))
  `HAL_COVER(slots_full_c, !slot_found)
  `HAL_COVER(refused_write_c, go_write && refuse)

endmodule
