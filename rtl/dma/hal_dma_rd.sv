module hal_dma_rd
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host read address and data
    output logic                   m_host_arvalid_o,
    input  logic                   m_host_arready_i,
    output logic [  HOST_ID_W-1:0] m_host_arid_o,
    output logic [HOST_ADDR_W-1:0] m_host_araddr_o,
    output logic [            7:0] m_host_arlen_o,
    output logic [            2:0] m_host_arsize_o,
    output logic [            1:0] m_host_arburst_o,
    output logic [            3:0] m_host_arcache_o,
    output logic [            2:0] m_host_arprot_o,
    output logic [HOST_USER_W-1:0] m_host_aruser_o,
    input  logic                   m_host_rvalid_i,
    output logic                   m_host_rready_o,
    input  logic [  HOST_ID_W-1:0] m_host_rid_i,
    input  logic [HOST_DATA_W-1:0] m_host_rdata_i,
    input  logic [            1:0] m_host_rresp_i,
    input  logic                   m_host_rlast_i,

    // read clients
    input  logic             [DMA_RD_CLIENTS-1:0] rd_req_valid_i,
    output logic             [DMA_RD_CLIENTS-1:0] rd_req_ready_o,
    input  hal_dma_rd_req_t  [DMA_RD_CLIENTS-1:0] rd_req_i,
    output logic             [DMA_RD_CLIENTS-1:0] rd_beat_valid_o,
    input  logic             [DMA_RD_CLIENTS-1:0] rd_beat_ready_i,
    output hal_dma_rd_beat_t [DMA_RD_CLIENTS-1:0] rd_beat_o,

    input  logic [NUM_FN-1:0] pcie_bme_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    output logic [NUM_FN-1:0] fn_busy_o
);

  `include "hal_assert.svh"

  localparam int unsigned SlotWidth = $clog2(READ_SLOTS);
  localparam int unsigned SlotCountWidth = $clog2(READ_SLOTS + 1);
  localparam int unsigned BeatWidth = $clog2(BEATS_PER_CHUNK);
  localparam int unsigned RowWidth = SlotWidth + BeatWidth;
  localparam int unsigned ClientWidth = $clog2(DMA_RD_CLIENTS);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned BusyWidth = SlotCountWidth;

  localparam logic [2:0] AxSizeBeat = 3'd6;
  localparam logic [1:0] AxBurstIncr = 2'b01;
  localparam logic [3:0] AxCacheModifiable = 4'b0011;
  localparam logic [2:0] AxProtData = 3'b000;
  localparam logic [1:0] AxiRespSlaveError = 2'b10;
  localparam logic [1:0] AxiRespDecodeError = 2'b11;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [OutCountWidth-1:0] out_count_t;
  typedef logic [BusyWidth-1:0] busy_t;

  typedef struct packed {
    haddr_t addr;
    beat_t  last_beat;
    slot_t  slot;
    fn_t    fn;
  } ar_entry_t;

  typedef struct packed {
    hal_dma_rd_beat_t beat;
    fn_t              fn;
  } out_entry_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // slot allocation
  slot_count_t fresh_q;
  logic fresh_left;
  logic free_push;
  slot_t free_push_slot;
  logic free_push_ready;
  logic free_valid;
  logic free_pop;
  slot_t free_slot;
  slot_t alloc_slot;
  logic slot_available;
  slot_count_t free_count;

  assign fresh_left = fresh_q != slot_count_t'(READ_SLOTS);
  assign slot_available = fresh_left || free_valid;
  assign alloc_slot = fresh_left ? slot_t'(fresh_q) : free_slot;

  hal_fifo #(
      .data_t(slot_t),
      .DEPTH (READ_SLOTS)
  ) u_free_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push),
      .in_ready_o (free_push_ready),
      .in_data_i  (free_push_slot),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_slot),
      .count_o    (free_count)
  );

  // request arbitration
  logic [DMA_RD_CLIENTS-1:0] req_request;
  logic [DMA_RD_CLIENTS-1:0] req_grant;
  logic [DMA_RD_CLIENTS-1:0] client_retire;
  logic req_any;
  logic req_accept;
  hal_dma_rd_req_t req;
  logic req_retire;
  beat_t req_end_beat;
  beat_t req_last_beat;
  logic ar_push_ready;
  logic [DMA_RD_CLIENTS-1:0] order_push_ready;

  assign req_request = active_q ? rd_req_valid_i : '0;

  hal_rr_arb #(
      .N(DMA_RD_CLIENTS)
  ) u_req_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (req_request),
      .advance_i    (req_accept),
      .grant_o      (req_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      // the request is selected by the one-hot grant
      .grant_index_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid_o(req_any)
  );

  // retire lookup, outside the accept decision
  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_retire
    assign client_retire[c] = !pcie_bme_i[rd_req_i[c].fn] || fn_quiesce_i[rd_req_i[c].fn];
  end

  // one-hot selects, because the client count is not a power of two
  always_comb begin
    logic [$bits(hal_dma_rd_req_t)-1:0] picked;
    picked = '0;
    for (int unsigned c = 0; c < DMA_RD_CLIENTS; c++) begin
      picked |= rd_req_i[c] & {$bits(hal_dma_rd_req_t) {req_grant[c]}};
    end
    req = hal_dma_rd_req_t'(picked);
  end

  assign req_retire = |(req_grant & client_retire);
  assign req_end_beat = beat_t'((req.addr[8:0] + 9'(req.length - CHUNK_LEN_W'(1))) >> 6);
  assign req_last_beat = req_end_beat - req.addr[8:6];

  // An order FIFO holds every slot, so it has room whenever a slot is free.
  // A retired read also waits for AR room, which keeps pcie_bme_i and
  // fn_quiesce_i off the accept and its fanout to the slot and order state.
  assign req_accept = req_any && slot_available && ar_push_ready;
  assign rd_req_ready_o = req_accept ? req_grant : '0;
  assign free_pop = req_accept && !fresh_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (req_accept && fresh_left) begin
      fresh_q <= fresh_q + slot_count_t'(1);
    end
  end

  // address channel
  ar_entry_t ar_push_entry;
  ar_entry_t ar_entry;
  logic [1:0] ar_count;

  assign ar_push_entry = '{
          addr: {req.addr[HOST_ADDR_W-1:6], 6'b0},
          last_beat: req_last_beat,
          slot: alloc_slot,
          fn: req.fn
      };

  hal_fifo #(
      .data_t(ar_entry_t),
      .DEPTH (2)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_accept && !req_retire),
      .in_ready_o (ar_push_ready),
      .in_data_i  (ar_push_entry),
      .out_valid_o(m_host_arvalid_o),
      .out_ready_i(m_host_arready_i),
      .out_data_o (ar_entry),
      .count_o    (ar_count)
  );

  assign m_host_arid_o = HOST_ID_W'(ar_entry.slot);
  assign m_host_araddr_o = ar_entry.addr;
  assign m_host_arlen_o = 8'(ar_entry.last_beat);
  assign m_host_arsize_o = AxSizeBeat;
  assign m_host_arburst_o = AxBurstIncr;
  assign m_host_arcache_o = AxCacheModifiable;
  assign m_host_arprot_o = AxProtData;
  assign m_host_aruser_o = ar_entry.fn;

  // slot records
  beat_t slot_last_q[READ_SLOTS];
  fn_t slot_fn_q[READ_SLOTS];
  beat_t slot_count_q[READ_SLOTS];
  logic [READ_SLOTS-1:0] slot_done_q;
  logic [READ_SLOTS-1:0] slot_error_q;
  logic [READ_SLOTS-1:0] slot_retired_q;

  always_ff @(posedge clk_i) begin
    if (req_accept) begin
      slot_last_q[alloc_slot] <= req_last_beat;
      slot_fn_q[alloc_slot]   <= req.fn;
    end
  end

  // landing
  logic land_valid_q;
  slot_t land_slot_q;
  logic [HOST_DATA_W-1:0] land_data_q;
  logic land_error_q;
  logic land_last_q;
  logic [RowWidth-1:0] land_row;

  assign m_host_rready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= m_host_rvalid_i && m_host_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_host_rvalid_i && m_host_rready_o) begin
      land_slot_q  <= slot_t'(m_host_rid_i);
      land_data_q  <= m_host_rdata_i;
      land_error_q <= m_host_rresp_i == AxiRespSlaveError || m_host_rresp_i == AxiRespDecodeError;
      land_last_q  <= m_host_rlast_i;
    end
  end

  assign land_row = {land_slot_q, slot_count_q[land_slot_q]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_done_q <= '0;
      slot_error_q <= '0;
      slot_retired_q <= '0;
      for (int unsigned s = 0; s < READ_SLOTS; s++) begin
        slot_count_q[s] <= '0;
      end
    end else begin
      if (req_accept) begin
        slot_done_q[alloc_slot] <= req_retire;
        slot_error_q[alloc_slot] <= 1'b0;
        slot_retired_q[alloc_slot] <= req_retire;
        slot_count_q[alloc_slot] <= '0;
      end
      if (land_valid_q) begin
        slot_count_q[land_slot_q] <= slot_count_q[land_slot_q] + beat_t'(1);
        if (land_error_q) begin
          slot_error_q[land_slot_q] <= 1'b1;
        end
        if (land_last_q) begin
          slot_done_q[land_slot_q] <= 1'b1;
        end
      end
    end
  end

  // drain
  typedef struct packed {
    slot_t slot;
    beat_t last_beat;
    logic  done;
    logic  retired;
  } head_t;

  typedef logic [1:0] head_count_t;

  logic [DMA_RD_CLIENTS-1:0] order_valid;
  logic [DMA_RD_CLIENTS-1:0] order_pop;
  slot_t [DMA_RD_CLIENTS-1:0] order_slot;
  slot_count_t [DMA_RD_CLIENTS-1:0] order_count;
  head_t [DMA_RD_CLIENTS-1:0][1:0] head_q;
  head_t [DMA_RD_CLIENTS-1:0][1:0] head_d;
  head_count_t [DMA_RD_CLIENTS-1:0] head_count_q;
  head_count_t [DMA_RD_CLIENTS-1:0] head_count_d;
  head_t [DMA_RD_CLIENTS-1:0] head_load;
  logic [DMA_RD_CLIENTS-1:0] head_pop;
  logic [DMA_RD_CLIENTS-1:0] head_at_last;
  beat_t [DMA_RD_CLIENTS-1:0] cursor_q;
  out_count_t [DMA_RD_CLIENTS-1:0] out_count;
  logic [DMA_RD_CLIENTS-1:0] out_space;
  logic [DMA_RD_CLIENTS-1:0] drain_request;
  logic [DMA_RD_CLIENTS-1:0] drain_grant;
  client_t drain_client;
  logic drain_fire;
  logic drain_retired;
  slot_t drain_slot;
  beat_t drain_beat;
  logic drain_last;
  logic land_done;
  hal_dma_resp_e drain_resp;

  logic drain_valid_q;
  client_t drain_client_q;
  logic drain_last_q;
  logic drain_zero_q;
  hal_dma_resp_e drain_resp_q;
  fn_t drain_fn_q;
  logic [HOST_DATA_W-1:0] landing_data;

  assign land_done = land_valid_q && land_last_q;

  // the two oldest slots of each client sit in registers with their own
  // completion flag, so the drain pick reads no FIFO or slot array.
  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_order
    hal_fifo #(
        .data_t(slot_t),
        .DEPTH (READ_SLOTS)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (req_accept && req_grant[c]),
        .in_ready_o (order_push_ready[c]),
        .in_data_i  (alloc_slot),
        .out_valid_o(order_valid[c]),
        .out_ready_i(order_pop[c]),
        .out_data_o (order_slot[c]),
        .count_o    (order_count[c])
    );

    assign head_load[c] = '{
            slot: order_slot[c],
            last_beat: slot_last_q[order_slot[c]],
            done: slot_done_q[order_slot[c]] || (land_done && land_slot_q == order_slot[c]),
            retired: slot_retired_q[order_slot[c]]
        };

    assign head_pop[c] = drain_fire && drain_grant[c] && head_at_last[c];
    assign order_pop[c] = order_valid[c] && (head_count_q[c] != 2'd2 || head_pop[c]);

    always_comb begin
      head_d[c] = head_q[c];
      head_count_d[c] = head_count_q[c];

      for (int unsigned i = 0; i < 2; i++) begin
        if (land_done && head_q[c][i].slot == land_slot_q) begin
          head_d[c][i].done = 1'b1;
        end
      end

      if (head_pop[c]) begin
        head_d[c][0] = head_d[c][1];
        head_count_d[c] = head_count_d[c] - head_count_t'(1);
      end

      if (order_pop[c]) begin
        head_d[c][head_count_d[c][0]] = head_load[c];
        head_count_d[c] = head_count_d[c] + head_count_t'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[c] <= '0;
        head_count_q[c] <= '0;
      end else begin
        head_q[c] <= head_d[c];
        head_count_q[c] <= head_count_d[c];
      end
    end

    assign head_at_last[c] = cursor_q[c] == head_q[c][0].last_beat;

    // one read may still be on its way into the buffer
    assign out_space[c] = 32'(out_count[c]) + 32'(drain_valid_q && drain_client_q == client_t'(c))
        < OutDepth;
    assign drain_request[c] = head_count_q[c] != '0 && head_q[c][0].done && out_space[c];
  end

  hal_rr_arb #(
      .N(DMA_RD_CLIENTS)
  ) u_drain_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (drain_request),
      .advance_i    (drain_fire),
      .grant_o      (drain_grant),
      .grant_index_o(drain_client),
      .grant_valid_o(drain_fire)
  );

  always_comb begin
    drain_slot = '0;
    drain_retired = 1'b0;
    drain_beat = '0;
    for (int unsigned c = 0; c < DMA_RD_CLIENTS; c++) begin
      drain_slot |= head_q[c][0].slot & {SlotWidth{drain_grant[c]}};
      drain_retired |= head_q[c][0].retired && drain_grant[c];
      drain_beat |= cursor_q[c] & {BeatWidth{drain_grant[c]}};
    end
  end
  assign drain_last = |(drain_grant & head_at_last);

  always_comb begin
    drain_resp = DMA_OK;
    if (drain_retired) begin
      drain_resp = DMA_RETIRED;
    end else if (slot_error_q[drain_slot]) begin
      drain_resp = DMA_ERROR;
    end
  end

  assign free_push = drain_fire && drain_last;
  assign free_push_slot = drain_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
    end else if (drain_fire) begin
      cursor_q[drain_client] <= drain_last ? '0 : drain_beat + beat_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
    end else begin
      drain_valid_q <= drain_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_fire) begin
      drain_client_q <= drain_client;
      drain_last_q <= drain_last;
      drain_zero_q <= drain_retired;
      drain_resp_q <= drain_resp;
      drain_fn_q <= slot_fn_q[drain_slot];
    end
  end

  hal_ram_1r1w #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(READ_SLOTS * BEATS_PER_CHUNK)
  ) u_landing (
      .clk_i          (clk_i),
      .read_enable_i  (drain_fire && !drain_retired),
      .read_address_i ({drain_slot, drain_beat}),
      .read_data_o    (landing_data),
      .write_enable_i (land_valid_q),
      .write_address_i(land_row),
      .write_data_i   (land_data_q)
  );

  // client buffers
  out_entry_t out_push_entry;
  out_entry_t [DMA_RD_CLIENTS-1:0] out_entry;
  logic [DMA_RD_CLIENTS-1:0] out_pop_last;
  logic [DMA_RD_CLIENTS-1:0] out_push_ready;

  assign out_push_entry = '{
          beat: '{
              data: drain_zero_q ? '0 : landing_data,
              resp: drain_resp_q,
              last: drain_last_q
          },
          fn: drain_fn_q
      };

  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_out
    hal_fifo #(
        .data_t(out_entry_t),
        .DEPTH (OutDepth)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (drain_valid_q && drain_client_q == client_t'(c)),
        .in_ready_o (out_push_ready[c]),
        .in_data_i  (out_push_entry),
        .out_valid_o(rd_beat_valid_o[c]),
        .out_ready_i(rd_beat_ready_i[c]),
        .out_data_o (out_entry[c]),
        .count_o    (out_count[c])
    );

    assign rd_beat_o[c] = out_entry[c].beat;
    assign out_pop_last[c] = rd_beat_valid_o[c] && rd_beat_ready_i[c] && out_entry[c].beat.last;
  end

  function automatic busy_t plus_one(busy_t value);
    busy_t result;
    for (int unsigned i = 0; i < $bits(busy_t); i++) begin
      result[i] = value[i] ^ (i == 0 || &(value | ~busy_t'((1 << i) - 1)));
    end
    return result;
  endfunction

  // requests of each function not yet answered
  // The answers are taken off first, and an accepted request only selects
  // the count one higher, so the accept decision ends in a select. The
  // increment is written in gates because an adder behind a select is
  // turned into an add of the select by synthesis.
  localparam int unsigned DropWidth = $clog2(DMA_RD_CLIENTS + 1);

  busy_t [NUM_FN-1:0] busy_q;
  busy_t [NUM_FN-1:0] busy_d;
  busy_t [NUM_FN-1:0] busy_less;
  logic [NUM_FN-1:0] busy_raise;
  logic [DMA_RD_CLIENTS-1:0][NUM_FN-1:0] client_fn;

  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_client_fn
    for (genvar f = 0; f < NUM_FN; f++) begin : g_fn
      assign client_fn[c][f] = rd_req_i[c].fn == fn_t'(f);
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      logic [DropWidth-1:0] drop;
      drop = '0;
      for (int unsigned c = 0; c < DMA_RD_CLIENTS; c++) begin
        drop += DropWidth'(out_pop_last[c] && out_entry[c].fn == fn_t'(f));
      end
      busy_less[f]  = busy_q[f] - busy_t'(drop);
      busy_raise[f] = 1'b0;
      for (int unsigned c = 0; c < DMA_RD_CLIENTS; c++) begin
        busy_raise[f] |= req_grant[c] && client_fn[c][f];
      end
      busy_d[f] = (req_accept && busy_raise[f]) ? plus_one(busy_less[f]) : busy_less[f];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_busy
    assign fn_busy_o[f] = busy_q[f] != '0;
  end

  // assertion state: ids on the bus and slots held
  logic [READ_SLOTS-1:0] on_bus_q;
  logic [31:0] slots_held;

  always_comb begin
    slots_held = 32'(free_count);
    for (int unsigned c = 0; c < DMA_RD_CLIENTS; c++) begin
      slots_held += 32'(order_count[c]) + 32'(head_count_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_bus_q <= '0;
    end else begin
      if (m_host_arvalid_o && m_host_arready_i) begin
        on_bus_q[ar_entry.slot] <= 1'b1;
      end
      if (m_host_rvalid_i && m_host_rready_o && m_host_rlast_i) begin
        on_bus_q[slot_t'(m_host_rid_i)] <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < DMA_RD_CLIENTS; c++) begin : g_client_checks
    `HAL_ASSERT(
        req_length_a,
        rd_req_valid_i[c] |-> rd_req_i[c].length != '0 && 32'(rd_req_i[c].length) <= CHUNK_BYTES)
    `HAL_ASSERT(
        req_block_a,
        rd_req_valid_i[c] |-> 32'(rd_req_i[c].addr[8:0]) + 32'(rd_req_i[c].length) <= CHUNK_BYTES)
    `HAL_ASSERT(
        req_stable_a,
        rd_req_valid_i[c] && !rd_req_ready_o[c] |=> rd_req_valid_i[c] && $stable(rd_req_i[c]))
    `HAL_ASSERT(
        beat_stable_a,
        rd_beat_valid_o[c] && !rd_beat_ready_i[c] |=> rd_beat_valid_o[c] && $stable(rd_beat_o[c]))
    `HAL_ASSERT(out_no_overflow_a,
                drain_valid_q && drain_client_q == client_t'(c) |-> out_push_ready[c])
    `HAL_ASSERT(order_no_overflow_a, req_accept && req_grant[c] |-> order_push_ready[c])
    `HAL_ASSERT(head_range_a, head_count_q[c] <= 2'd2)
    `HAL_ASSERT(head_done_a,
                head_count_q[c] != '0 && head_q[c][0].done |-> slot_done_q[head_q[c][0].slot])
    `HAL_ASSERT(head_open_a,
                head_count_q[c] != '0 && !head_q[c][0].done |-> !slot_done_q[head_q[c][0].slot])
    `HAL_ASSERT(order_range_a, 32'(order_count[c]) <= READ_SLOTS)
    `HAL_ASSERT_KNOWN(beat_valid_known_a, rd_beat_valid_o[c])
    `HAL_ASSERT_KNOWN(req_ready_known_a, rd_req_ready_o[c])
  end

  `HAL_ASSERT(ar_stable_a, m_host_arvalid_o && !m_host_arready_i |=> m_host_arvalid_o && $stable
                           ({m_host_arid_o, m_host_araddr_o, m_host_arlen_o, m_host_aruser_o}))
  `HAL_ASSERT(
      ar_no_4k_cross_a,
      m_host_arvalid_o |-> 32'(m_host_araddr_o[11:0]) + ((32'(m_host_arlen_o) + 1) << 6) <= 4096)
  `HAL_ASSERT(ar_within_block_a, m_host_arvalid_o |-> 32'(m_host_arlen_o) < BEATS_PER_CHUNK)
  `HAL_ASSERT(ar_aligned_a, m_host_arvalid_o |-> m_host_araddr_o[5:0] == '0)
  `HAL_ASSERT(ar_id_free_a, m_host_arvalid_o |-> !on_bus_q[ar_entry.slot])
  `HAL_ASSERT(r_id_on_bus_a, m_host_rvalid_i && m_host_rready_o |-> on_bus_q[slot_t'(m_host_rid_i)])
  `HAL_ASSERT(r_id_range_a, m_host_rvalid_i |-> 32'(m_host_rid_i) < READ_SLOTS)
  `HAL_ASSERT(
      rlast_count_a,
      land_valid_q |-> land_last_q == (slot_count_q[land_slot_q] == slot_last_q[land_slot_q]))
  `HAL_ASSERT(land_open_slot_a, land_valid_q |-> !slot_done_q[land_slot_q])
  `HAL_ASSERT(free_no_overflow_a, free_push |-> free_push_ready)
  `HAL_ASSERT(slots_conserved_a, slots_held == 32'(fresh_q))
  `HAL_ASSERT(ar_range_a, ar_count <= 2'd2)
  `HAL_ASSERT(alloc_unique_a, req_accept |-> !on_bus_q[alloc_slot])
  `HAL_ASSERT_KNOWN(arvalid_known_a, m_host_arvalid_o)
  `HAL_ASSERT_KNOWN(rready_known_a, m_host_rready_o)
  `HAL_ASSERT_KNOWN(busy_known_a, fn_busy_o)
  for (genvar f = 0; f < NUM_FN; f++) begin : g_busy_checks
    `HAL_ASSERT(busy_range_a, 32'(busy_q[f]) <= READ_SLOTS)
    `HAL_ASSERT(busy_step_a, plus_one(busy_less[f]) == busy_less[f] + busy_t'(1))
  end
  `HAL_COVER(all_slots_used_c, !fresh_left && !free_valid)
  `HAL_COVER(retire_c, req_accept && req_retire)

endmodule
