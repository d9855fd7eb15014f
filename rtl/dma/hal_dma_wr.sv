module hal_dma_wr
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host write address, data and response
    output logic                   m_host_awvalid_o,
    input  logic                   m_host_awready_i,
    output logic [  HOST_ID_W-1:0] m_host_awid_o,
    output logic [HOST_ADDR_W-1:0] m_host_awaddr_o,
    output logic [            7:0] m_host_awlen_o,
    output logic [            2:0] m_host_awsize_o,
    output logic [            1:0] m_host_awburst_o,
    output logic [            3:0] m_host_awcache_o,
    output logic [            2:0] m_host_awprot_o,
    output logic [HOST_USER_W-1:0] m_host_awuser_o,
    output logic                   m_host_wvalid_o,
    input  logic                   m_host_wready_i,
    output logic [HOST_DATA_W-1:0] m_host_wdata_o,
    output logic [HOST_STRB_W-1:0] m_host_wstrb_o,
    output logic                   m_host_wlast_o,
    input  logic                   m_host_bvalid_i,
    output logic                   m_host_bready_o,
    input  logic [  HOST_ID_W-1:0] m_host_bid_i,
    input  logic [            1:0] m_host_bresp_i,

    // write clients
    input  logic             [DMA_WR_CLIENTS-1:0] wr_req_valid_i,
    output logic             [DMA_WR_CLIENTS-1:0] wr_req_ready_o,
    input  hal_dma_wr_req_t  [DMA_WR_CLIENTS-1:0] wr_req_i,
    input  logic             [DMA_WR_CLIENTS-1:0] wr_beat_valid_i,
    output logic             [DMA_WR_CLIENTS-1:0] wr_beat_ready_o,
    input  hal_dma_wr_beat_t [DMA_WR_CLIENTS-1:0] wr_beat_i,
    output logic             [DMA_WR_CLIENTS-1:0] wr_rsp_valid_o,
    output hal_dma_wr_rsp_t  [DMA_WR_CLIENTS-1:0] wr_rsp_o,

    input  logic [NUM_FN-1:0] pcie_bme_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,
    output logic [NUM_FN-1:0] fn_busy_o
);

  `include "hal_assert.svh"

  localparam int unsigned IdWidth = $clog2(WRITE_IDS);
  localparam int unsigned IdCountWidth = $clog2(WRITE_IDS + 1);
  localparam int unsigned BeatWidth = $clog2(BEATS_PER_CHUNK);
  localparam int unsigned ClientWidth = $clog2(DMA_WR_CLIENTS);
  localparam int unsigned DataDepth = 2 * BEATS_PER_CHUNK;
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);
  // bus writes plus a retired write in progress and one being answered
  localparam int unsigned BusyWidth = IdCountWidth + 1;

  // cq entries and msi-x messages go ahead of bulk data
  localparam logic [DMA_WR_CLIENTS-1:0] Urgent =
      (DMA_WR_CLIENTS'(1) << DMA_WR_CQ) | (DMA_WR_CLIENTS'(1) << DMA_WR_MSIX);
  // urgent writes accepted while bulk data waits, before bulk takes a turn
  localparam int unsigned UrgentRun = 2;
  localparam int unsigned RunWidth = $clog2(UrgentRun + 1);

  localparam logic [2:0] AxSizeBeat = 3'd6;
  localparam logic [1:0] AxBurstIncr = 2'b01;
  localparam logic [3:0] AxCacheModifiable = 4'b0011;
  localparam logic [2:0] AxProtData = 3'b000;
  localparam logic [1:0] AxiRespSlaveError = 2'b10;
  localparam logic [1:0] AxiRespDecodeError = 2'b11;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [IdCountWidth-1:0] id_count_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [DataCountWidth-1:0] data_count_t;
  typedef logic [BusyWidth-1:0] busy_t;
  typedef logic [RunWidth-1:0] run_t;

  typedef struct packed {
    haddr_t addr;
    beat_t  last_beat;
    id_t    id;
    fn_t    fn;
  } aw_entry_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] strb;
    logic                   last;
  } w_entry_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // write ids
  id_count_t fresh_q;
  logic fresh_left;
  logic free_push;
  id_t free_push_id;
  logic free_push_ready;
  logic free_valid;
  logic free_pop;
  id_t free_id;
  id_t alloc_id;
  logic id_available;
  id_count_t free_count;

  assign fresh_left = fresh_q != id_count_t'(WRITE_IDS);
  assign id_available = fresh_left || free_valid;
  assign alloc_id = fresh_left ? id_t'(fresh_q) : free_id;

  hal_fifo #(
      .data_t(id_t),
      .DEPTH (WRITE_IDS)
  ) u_free_ids (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push),
      .in_ready_o (free_push_ready),
      .in_data_i  (free_push_id),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_id),
      .count_o    (free_count)
  );

  // burst in progress
  logic burst_active_q;
  client_t burst_client_q;
  logic [DMA_WR_CLIENTS-1:0] burst_grant_q;
  logic burst_retire_q;
  beat_t burst_beat_q;
  beat_t burst_last_q;
  logic [5:0] burst_first_byte_q;
  logic [5:0] burst_end_byte_q;
  logic [DMA_COOKIE_W-1:0] burst_cookie_q;
  fn_t burst_fn_q;
  logic burst_beat_fire;
  logic burst_ending;
  logic w_push_ready;

  assign burst_beat_fire = burst_active_q && |(wr_beat_valid_i & burst_grant_q) &&
      (burst_retire_q || w_push_ready);
  assign burst_ending = burst_beat_fire && burst_beat_q == burst_last_q;

  assign wr_beat_ready_o = burst_grant_q &
      {DMA_WR_CLIENTS{burst_active_q && (burst_retire_q || w_push_ready)}};

  // request arbitration
  logic [DMA_WR_CLIENTS-1:0] req_request;
  logic [DMA_WR_CLIENTS-1:0] urgent_grant;
  logic [DMA_WR_CLIENTS-1:0] bulk_grant;
  client_t urgent_client;
  client_t bulk_client;
  logic urgent_any;
  logic bulk_any;
  run_t urgent_run_q;
  logic bulk_due;
  logic urgent_turn;
  logic [DMA_WR_CLIENTS-1:0] req_grant;
  client_t req_client;
  logic req_any;
  logic req_accept;
  /* verilator lint_off UNUSEDSIGNAL */
  // the length is read per client, ahead of the select
  hal_dma_wr_req_t req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic req_retire;
  logic [5:0] req_end_byte;
  beat_t req_last_beat;
  logic aw_push_ready;
  data_count_t data_count;
  logic [BeatWidth:0] data_pending;
  logic [DMA_WR_CLIENTS-1:0][8:0] client_end;
  beat_t [DMA_WR_CLIENTS-1:0] client_last_beat;
  logic [DMA_WR_CLIENTS-1:0] client_retire;
  logic [DMA_WR_CLIENTS-1:0] client_space;

  assign req_request = running_q ? wr_req_valid_i : '0;

  hal_rr_arb #(
      .N(DMA_WR_CLIENTS)
  ) u_urgent_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (req_request & Urgent),
      .advance_i    (req_accept && urgent_turn),
      .grant_o      (urgent_grant),
      .grant_index_o(urgent_client),
      .grant_valid_o(urgent_any)
  );

  hal_rr_arb #(
      .N(DMA_WR_CLIENTS)
  ) u_bulk_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (req_request & ~Urgent),
      .advance_i    (req_accept && !urgent_turn),
      .grant_o      (bulk_grant),
      .grant_index_o(bulk_client),
      .grant_valid_o(bulk_any)
  );

  // class turn
  // Urgent requests win until UrgentRun of them have been accepted while bulk
  // data waited, and then one bulk request goes first.
  assign bulk_due = urgent_run_q == run_t'(UrgentRun);
  assign urgent_turn = urgent_any && !(bulk_any && bulk_due);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_run_q <= '0;
    end else if (req_accept && !urgent_turn) begin
      urgent_run_q <= '0;
    end else if (req_accept && bulk_any) begin
      urgent_run_q <= urgent_run_q + run_t'(1);
    end
  end

  assign req_grant = urgent_turn ? urgent_grant : bulk_grant;
  assign req_client = urgent_turn ? urgent_client : bulk_client;
  assign req_any = urgent_any || bulk_any;

  // every beat of a request must fit in the data buffer when it is accepted
  assign data_pending = (burst_active_q && !burst_retire_q) ?
      {1'b0, burst_last_q - burst_beat_q} + (BeatWidth + 1)'(1) : '0;

  // the burst end, function lookup and room check run beside the arbiters
  // to keep accept short
  for (genvar c = 0; c < DMA_WR_CLIENTS; c++) begin : g_client
    assign client_end[c] = wr_req_i[c].addr[8:0] + 9'(wr_req_i[c].length - CHUNK_LEN_W'(1));
    assign client_last_beat[c] = client_end[c][8:6] - wr_req_i[c].addr[8:6];
    assign client_retire[c] = !pcie_bme_i[wr_req_i[c].fn] || fn_quiesce_i[wr_req_i[c].fn];
    assign client_space[c] = 32'(data_count) + 32'(data_pending) + 32'(client_last_beat[c]) + 1 <=
        DataDepth;
  end

  // one-hot selects, because the client count is not a power of two
  // Each class picks its own request, and the class turn comes last, because
  // the turn depends on the valids of both classes and arrives late.
  logic [1:0][$bits(hal_dma_wr_req_t)-1:0] class_picked;
  logic [1:0][5:0] class_end_byte;
  beat_t [1:0] class_last_beat;
  logic [1:0] class_retire;
  logic [1:0] class_space;
  logic [1:0][DMA_WR_CLIENTS-1:0] class_grant;

  assign class_grant[0] = bulk_grant;
  assign class_grant[1] = urgent_grant;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      class_picked[k] = '0;
      class_end_byte[k] = '0;
      class_last_beat[k] = '0;
      for (int unsigned c = 0; c < DMA_WR_CLIENTS; c++) begin
        class_picked[k] |= wr_req_i[c] & {$bits(hal_dma_wr_req_t) {class_grant[k][c]}};
        class_end_byte[k] |= client_end[c][5:0] & {6{class_grant[k][c]}};
        class_last_beat[k] |= client_last_beat[c] & {BeatWidth{class_grant[k][c]}};
      end
      class_retire[k] = |(class_grant[k] & client_retire);
      class_space[k]  = |(class_grant[k] & client_space);
    end
  end

  assign req = hal_dma_wr_req_t'(class_picked[urgent_turn]);
  assign req_end_byte = class_end_byte[urgent_turn];
  assign req_last_beat = class_last_beat[urgent_turn];
  assign req_retire = class_retire[urgent_turn];

  logic [1:0] class_ready;

  assign class_ready = class_retire | (class_space & {2{id_available && aw_push_ready}});
  assign req_accept = req_any && (!burst_active_q || burst_ending) && class_ready[urgent_turn];
  assign wr_req_ready_o = req_accept ? req_grant : '0;
  assign free_pop = req_accept && !req_retire && !fresh_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (req_accept && !req_retire && fresh_left) begin
      fresh_q <= fresh_q + id_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_active_q <= 1'b0;
      burst_client_q <= '0;
      burst_grant_q  <= '0;
      burst_retire_q <= 1'b0;
      burst_beat_q   <= '0;
      burst_last_q   <= '0;
    end else if (req_accept) begin
      burst_active_q <= 1'b1;
      burst_client_q <= req_client;
      burst_grant_q  <= req_grant;
      burst_retire_q <= req_retire;
      burst_beat_q   <= '0;
      burst_last_q   <= req_last_beat;
    end else if (burst_ending) begin
      burst_active_q <= 1'b0;
    end else if (burst_beat_fire) begin
      burst_beat_q <= burst_beat_q + beat_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_accept) begin
      burst_first_byte_q <= req.addr[5:0];
      burst_end_byte_q <= req_end_byte;
      burst_cookie_q <= req.cookie;
      burst_fn_q <= req.fn;
    end
  end

  // address channel
  aw_entry_t aw_push_entry;
  aw_entry_t aw_entry;
  logic [1:0] aw_count;

  assign aw_push_entry = '{
          addr: {req.addr[HOST_ADDR_W-1:6], 6'b0},
          last_beat: req_last_beat,
          id: alloc_id,
          fn: req.fn
      };

  hal_fifo #(
      .data_t(aw_entry_t),
      .DEPTH (2)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_accept && !req_retire),
      .in_ready_o (aw_push_ready),
      .in_data_i  (aw_push_entry),
      .out_valid_o(m_host_awvalid_o),
      .out_ready_i(m_host_awready_i),
      .out_data_o (aw_entry),
      .count_o    (aw_count)
  );

  assign m_host_awid_o = HOST_ID_W'(aw_entry.id);
  assign m_host_awaddr_o = aw_entry.addr;
  assign m_host_awlen_o = 8'(aw_entry.last_beat);
  assign m_host_awsize_o = AxSizeBeat;
  assign m_host_awburst_o = AxBurstIncr;
  assign m_host_awcache_o = AxCacheModifiable;
  assign m_host_awprot_o = AxProtData;
  assign m_host_awuser_o = aw_entry.fn;

  // data channel
  logic [5:0] strobe_low;
  logic [5:0] strobe_high;
  w_entry_t w_push_entry;
  w_entry_t w_entry;

  assign strobe_low  = burst_beat_q == '0 ? burst_first_byte_q : '0;
  assign strobe_high = burst_beat_q == burst_last_q ? burst_end_byte_q : 6'd63;

  always_comb begin
    w_push_entry.data = '0;
    for (int unsigned c = 0; c < DMA_WR_CLIENTS; c++) begin
      w_push_entry.data |= wr_beat_i[c].data & {HOST_DATA_W{burst_grant_q[c]}};
    end
    w_push_entry.last = burst_beat_q == burst_last_q;
    for (int unsigned i = 0; i < HOST_STRB_W; i++) begin
      w_push_entry.strb[i] = 6'(i) >= strobe_low && 6'(i) <= strobe_high;
    end
  end

  logic w_push;
  logic w_bypass;
  logic w_buffer_valid;
  logic w_buffer_pop;
  w_entry_t w_buffer_entry;

  assign w_push = burst_beat_fire && !burst_retire_q;

  hal_fifo #(
      .data_t(w_entry_t),
      .DEPTH (DataDepth)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_push && !w_bypass),
      .in_ready_o (w_push_ready),
      .in_data_i  (w_push_entry),
      .out_valid_o(w_buffer_valid),
      .out_ready_i(w_buffer_pop),
      .out_data_o (w_buffer_entry),
      .count_o    (data_count)
  );

  // port stage
  // the two entries are filled and sent in turn, so the host ready drives only
  // the send side and the buffer pops on registered state
  w_entry_t [1:0] w_port_q;
  logic [1:0] w_port_valid_q;
  logic w_port_fill_q;
  logic w_port_send_q;
  logic w_port_fill;
  logic w_port_pop;

  // a beat skips the buffer while it is empty and a port entry is free
  assign w_bypass = data_count == '0 && !w_port_valid_q[w_port_fill_q];
  assign w_buffer_pop = w_buffer_valid && !w_port_valid_q[w_port_fill_q];
  assign w_port_fill = w_buffer_pop || (w_push && w_bypass);
  assign w_port_pop = m_host_wvalid_o && m_host_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_port_valid_q <= '0;
      w_port_fill_q  <= 1'b0;
      w_port_send_q  <= 1'b0;
    end else begin
      if (w_port_fill) begin
        w_port_valid_q[w_port_fill_q] <= 1'b1;
        w_port_fill_q <= !w_port_fill_q;
      end
      if (w_port_pop) begin
        w_port_valid_q[w_port_send_q] <= 1'b0;
        w_port_send_q <= !w_port_send_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_port_fill) begin
      w_port_q[w_port_fill_q] <= w_buffer_valid ? w_buffer_entry : w_push_entry;
    end
  end

  assign m_host_wvalid_o = w_port_valid_q[w_port_send_q];
  assign w_entry = w_port_q[w_port_send_q];

  assign m_host_wdata_o = w_entry.data;
  assign m_host_wstrb_o = w_entry.strb;
  assign m_host_wlast_o = w_entry.last;

  // id records
  client_t id_client_q[WRITE_IDS];
  logic [DMA_COOKIE_W-1:0] id_cookie_q[WRITE_IDS];
  fn_t id_fn_q[WRITE_IDS];

  always_ff @(posedge clk_i) begin
    if (req_accept && !req_retire) begin
      id_client_q[alloc_id] <= req_client;
      id_cookie_q[alloc_id] <= req.cookie;
      id_fn_q[alloc_id] <= req.fn;
    end
  end

  // responses
  logic b_valid_q;
  id_t b_id_q;
  logic b_error_q;
  logic retire_rsp_q;
  client_t retire_client_q;
  logic [DMA_COOKIE_W-1:0] retire_cookie_q;
  fn_t retire_fn_q;
  client_t b_client;

  // a retired write answers in the cycle after its last beat, so no bus
  // response is taken in that cycle to keep one answer per client
  logic retire_last;
  logic retire_last_d;
  logic b_ready_q;

  assign retire_last = burst_active_q && burst_retire_q && burst_beat_q == burst_last_q;

  // the same condition for the next cycle, so that bready leaves a register
  always_comb begin
    retire_last_d = retire_last;
    if (req_accept) begin
      retire_last_d = req_retire && req_last_beat == '0;
    end else if (burst_ending) begin
      retire_last_d = 1'b0;
    end else if (burst_beat_fire) begin
      retire_last_d = burst_retire_q && burst_beat_q + beat_t'(1) == burst_last_q;
    end
  end

  assign m_host_bready_o = b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      retire_rsp_q <= 1'b0;
    end else begin
      b_ready_q <= !retire_last_d;
      b_valid_q <= m_host_bvalid_i && m_host_bready_o;
      retire_rsp_q <= burst_ending && burst_retire_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_host_bvalid_i && m_host_bready_o) begin
      b_id_q <= id_t'(m_host_bid_i);
      b_error_q <= m_host_bresp_i == AxiRespSlaveError || m_host_bresp_i == AxiRespDecodeError;
    end
    if (burst_ending && burst_retire_q) begin
      retire_client_q <= burst_client_q;
      retire_cookie_q <= burst_cookie_q;
      retire_fn_q <= burst_fn_q;
    end
  end

  assign b_client = id_client_q[b_id_q];
  assign free_push = b_valid_q;
  assign free_push_id = b_id_q;

  always_comb begin
    wr_rsp_valid_o = '0;
    wr_rsp_o = '0;
    if (b_valid_q) begin
      wr_rsp_valid_o[b_client] = 1'b1;
      wr_rsp_o[b_client] = '{cookie: id_cookie_q[b_id_q], resp: b_error_q ? DMA_ERROR : DMA_OK};
    end
    if (retire_rsp_q) begin
      wr_rsp_valid_o[retire_client_q] = 1'b1;
      wr_rsp_o[retire_client_q] = '{cookie: retire_cookie_q, resp: DMA_RETIRED};
    end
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
  busy_t [NUM_FN-1:0] busy_q;
  busy_t [NUM_FN-1:0] busy_less;
  logic [NUM_FN-1:0] busy_raise;
  logic [DMA_WR_CLIENTS-1:0][NUM_FN-1:0] client_fn;

  for (genvar c = 0; c < DMA_WR_CLIENTS; c++) begin : g_client_fn
    for (genvar f = 0; f < NUM_FN; f++) begin : g_fn
      assign client_fn[c][f] = wr_req_i[c].fn == fn_t'(f);
    end
  end

  logic [1:0][NUM_FN-1:0] class_fn;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      busy_less[f] = busy_q[f] - busy_t'(b_valid_q && id_fn_q[b_id_q] == fn_t'(f)) -
          busy_t'(retire_rsp_q && retire_fn_q == fn_t'(f));
      for (int unsigned k = 0; k < 2; k++) begin
        class_fn[k][f] = 1'b0;
        for (int unsigned c = 0; c < DMA_WR_CLIENTS; c++) begin
          class_fn[k][f] |= class_grant[k][c] && client_fn[c][f];
        end
      end
    end
  end

  assign busy_raise = class_fn[urgent_turn];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        busy_q[f] <= (req_accept && busy_raise[f]) ? plus_one(busy_less[f]) : busy_less[f];
      end
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_busy
    assign fn_busy_o[f] = busy_q[f] != '0;
  end

  // assertion state: ids on the bus, beats of the open burst and last flags
  logic [WRITE_IDS-1:0] on_bus_q;
  beat_t w_count_q;
  logic [DMA_WR_CLIENTS-1:0] beat_lasts;

  for (genvar c = 0; c < DMA_WR_CLIENTS; c++) begin : g_beat_last
    assign beat_lasts[c] = wr_beat_i[c].last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_bus_q  <= '0;
      w_count_q <= '0;
    end else begin
      if (m_host_awvalid_o && m_host_awready_i) begin
        on_bus_q[aw_entry.id] <= 1'b1;
      end
      if (b_valid_q) begin
        on_bus_q[b_id_q] <= 1'b0;
      end
      if (m_host_wvalid_o && m_host_wready_i) begin
        w_count_q <= m_host_wlast_o ? '0 : w_count_q + beat_t'(1);
      end
    end
  end

  for (genvar c = 0; c < DMA_WR_CLIENTS; c++) begin : g_client_checks
    `HAL_ASSERT(
        req_length_a,
        wr_req_valid_i[c] |-> wr_req_i[c].length != '0 && 32'(wr_req_i[c].length) <= CHUNK_BYTES)
    `HAL_ASSERT(
        req_block_a,
        wr_req_valid_i[c] |-> 32'(wr_req_i[c].addr[8:0]) + 32'(wr_req_i[c].length) <= CHUNK_BYTES)
    `HAL_ASSERT(
        req_stable_a,
        wr_req_valid_i[c] && !wr_req_ready_o[c] |=> wr_req_valid_i[c] && $stable(wr_req_i[c]))
    `HAL_ASSERT_KNOWN(req_ready_known_a, wr_req_ready_o[c])
    `HAL_ASSERT_KNOWN(beat_ready_known_a, wr_beat_ready_o[c])
    `HAL_ASSERT_KNOWN(rsp_valid_known_a, wr_rsp_valid_o[c])
  end

  `HAL_ASSERT(beat_last_a,
              burst_beat_fire |-> |(burst_grant_q & beat_lasts) == (burst_beat_q == burst_last_q))
  `HAL_ASSERT(burst_grant_a,
              burst_active_q |-> burst_grant_q == DMA_WR_CLIENTS'(1) << burst_client_q)
  `HAL_ASSERT(aw_stable_a, m_host_awvalid_o && !m_host_awready_i |=> m_host_awvalid_o && $stable
                           ({m_host_awid_o, m_host_awaddr_o, m_host_awlen_o, m_host_awuser_o}))
  `HAL_ASSERT(w_stable_a, m_host_wvalid_o && !m_host_wready_i |=> m_host_wvalid_o && $stable
                          ({m_host_wdata_o, m_host_wstrb_o, m_host_wlast_o}))
  `HAL_ASSERT(
      aw_no_4k_cross_a,
      m_host_awvalid_o |-> 32'(m_host_awaddr_o[11:0]) + ((32'(m_host_awlen_o) + 1) << 6) <= 4096)
  `HAL_ASSERT(aw_within_block_a, m_host_awvalid_o |-> 32'(m_host_awlen_o) < BEATS_PER_CHUNK)
  `HAL_ASSERT(aw_aligned_a, m_host_awvalid_o |-> m_host_awaddr_o[5:0] == '0)
  `HAL_ASSERT(aw_id_free_a, m_host_awvalid_o |-> !on_bus_q[aw_entry.id])
  `HAL_ASSERT(
      b_id_on_bus_a,
      m_host_bvalid_i && m_host_bready_o |-> 32'(m_host_bid_i) < WRITE_IDS && on_bus_q[id_t'(m_host_bid_i)])
  `HAL_ASSERT(w_burst_length_a, m_host_wvalid_o && !m_host_wlast_o |-> w_count_q != beat_t'('1))
  `HAL_ASSERT(w_no_overflow_a, burst_beat_fire && !burst_retire_q |-> w_push_ready)
  `HAL_ASSERT(free_no_overflow_a, free_push |-> free_push_ready)
  `HAL_ASSERT(b_ready_a, m_host_bready_o == (running_q && !retire_last))
  `HAL_ASSERT(w_bypass_order_a, w_buffer_valid |-> !w_bypass)
  `HAL_ASSERT(w_port_order_a,
              w_port_fill_q == w_port_send_q |-> w_port_valid_q[0] == w_port_valid_q[1])
  `HAL_ASSERT(
      w_port_fill_a,
      w_port_fill_q != w_port_send_q |-> w_port_valid_q[w_port_send_q] && !w_port_valid_q[w_port_fill_q])
  `HAL_ASSERT(free_range_a, 32'(free_count) <= 32'(fresh_q))
  `HAL_ASSERT(aw_range_a, aw_count <= 2'd2)
  `HAL_ASSERT(alloc_unique_a, req_accept && !req_retire |-> !on_bus_q[alloc_id])
  `HAL_ASSERT(one_answer_a, !(b_valid_q && retire_rsp_q && b_client == retire_client_q))
  `HAL_ASSERT_KNOWN(awvalid_known_a, m_host_awvalid_o)
  `HAL_ASSERT_KNOWN(wvalid_known_a, m_host_wvalid_o)
  `HAL_ASSERT_KNOWN(bready_known_a, m_host_bready_o)
  for (genvar f = 0; f < NUM_FN; f++) begin : g_busy_checks
    `HAL_ASSERT(busy_range_a, 32'(busy_q[f]) <= WRITE_IDS + 2)
    `HAL_ASSERT(busy_step_a, plus_one(busy_less[f]) == busy_less[f] + busy_t'(1))
  end
  `HAL_ASSERT(urgent_run_range_a, urgent_run_q <= run_t'(UrgentRun))
  `HAL_ASSERT(urgent_run_bound_a, req_accept && urgent_turn && bulk_any |-> !bulk_due)
  `HAL_ASSERT(urgent_first_a, req_accept && !urgent_turn && urgent_any |-> bulk_due)
  `HAL_COVER(bulk_turn_c, req_accept && !urgent_turn && urgent_any)
  `HAL_COVER(all_ids_used_c, !fresh_left && !free_valid)
  `HAL_COVER(retire_c, req_accept && req_retire)
  `HAL_COVER(back_to_back_c, req_accept && burst_ending)
  `HAL_COVER(w_port_full_c, &w_port_valid_q)

endmodule
