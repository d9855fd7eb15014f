module hal_prp_walk
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NUM_FN-1:0] fn_quiesce_i,

    // walk requests
    input  logic         walk_valid_i,
    output logic         walk_ready_o,
    input  hal_tag_msg_t walk_i,

    // context read, shared with the admin mover
    input  logic          ctx_blocked_i,
    output logic          ctx_rd_valid_o,
    output tag_t          ctx_rd_tag_o,
    input  hal_ctx_walk_t ctx_i,

    // segment slots
    input  logic [        NUM_FN-1:0] alloc_allowed_i,
    output logic                      alloc_valid_o,
    output fn_t                       alloc_fn_o,
    output tag_t                      alloc_tag_o,
    input  logic [    SEG_SLOT_W-1:0] alloc_slot_i,
    output logic                      free_valid_o,
    output logic [    SEG_SLOT_W-1:0] free_slot_o,
    output logic                      reuse_valid_o,
    output tag_t                      reuse_tag_o,
    output logic                      seg_write_valid_o,
    input  logic                      seg_write_ready_i,
    output logic [SEG_RAM_ADDR_W-1:0] seg_write_row_o,
    output seg_t                      seg_write_seg_o,

    // list reads
    output logic             rd_req_valid_o,
    input  logic             rd_req_ready_i,
    output hal_dma_rd_req_t  rd_req_o,
    input  logic             rd_beat_valid_i,
    output logic             rd_beat_ready_o,
    input  hal_dma_rd_beat_t rd_beat_i,

    // results
    output logic         disp_valid_o,
    input  logic         disp_ready_i,
    output hal_disp_t    disp_o,
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output hal_cpl_req_t cpl_o
);

  `include "hal_assert.svh"

  typedef logic [WALK_IDX_W-1:0] walk_idx_t;
  typedef logic [NUM_WALKS-1:0] walk_mask_t;

  typedef struct packed {
    walk_idx_t walk;
    logic [LANE_W-1:0] lane;
    logic [CHUNK_LEN_W-1:0] length;
  } list_read_t;

  localparam int unsigned MetaShift = $clog2(PI_BYTES);
  localparam logic [SEG_NUM_W:0] MaxEntries = (SEG_NUM_W + 1)'(SEGS_PER_SLOT);

  walk_t walk_q[NUM_WALKS];
  walk_t walk_d[NUM_WALKS];

  // A registered copy of the quiesce bits keeps the port off the start and
  // free paths. A walk that starts in the first cycle of a quiesce ends with
  // internal Error at its setup.
  logic [NUM_FN-1:0] quiesce_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_q <= '0;
    end else begin
      quiesce_q <= fn_quiesce_i;
    end
  end

  // walk-pending lists
  logic [NUM_FN-1:0] pending_valid;
  tag_t [NUM_FN-1:0] pending_tag;
  logic start;
  fn_t start_fn;
  logic [NUM_FN-1:0] start_request;
  /* verilator lint_off UNUSEDSIGNAL */
  // the arbiter's index output is used instead of its one-hot grant
  logic [NUM_FN-1:0] start_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_any;
  logic cooldown_q;
  walk_mask_t idle_walks;
  walk_idx_t free_walk;
  logic init_valid_q;
  walk_idx_t init_walk_q;
  logic setup_valid_q;
  walk_idx_t setup_walk_q;
  hal_ctx_walk_t ctx_q;

  assign walk_ready_o  = 1'b1;
  assign reuse_valid_o = walk_valid_i;
  assign reuse_tag_o   = walk_i.tag;

  hal_tag_list #(
      .REGISTER_HEAD(1'b1)
  ) u_pending (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(walk_valid_i),
      .append_tag_i  (walk_i.tag),
      .append_fn_i   (walk_i.fn),
      .pop_valid_i   (start),
      .pop_fn_i      (start_fn),
      .head_valid_o  (pending_valid),
      .head_tag_o    (pending_tag)
  );

  always_comb begin
    free_walk = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      idle_walks[w] = walk_q[w].state == WalkIdle;
      if (walk_q[w].state == WalkIdle) begin
        free_walk = walk_idx_t'(w);
      end
    end
  end

  // start round robin over functions with a pending walk and slot share
  assign start_request = pending_valid & (alloc_allowed_i | quiesce_q);

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_start_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (start_request),
      .advance_i    (start),
      .grant_o      (start_grant),
      .grant_index_o(start_fn),
      .grant_valid_o(start_any)
  );

  assign start = start_any && idle_walks != '0 && !cooldown_q && !ctx_blocked_i;
  assign ctx_rd_valid_o = start;
  assign ctx_rd_tag_o = pending_tag[start_fn];
  assign alloc_valid_o = start && !quiesce_q[start_fn];
  assign alloc_fn_o = start_fn;
  assign alloc_tag_o = pending_tag[start_fn];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cooldown_q    <= 1'b0;
      init_valid_q  <= 1'b0;
      init_walk_q   <= '0;
      setup_valid_q <= 1'b0;
      setup_walk_q  <= '0;
    end else begin
      cooldown_q    <= start;
      init_valid_q  <= start;
      init_walk_q   <= free_walk;
      setup_valid_q <= init_valid_q;
      setup_walk_q  <= init_walk_q;
    end
  end

  // The context is registered before the setup rules, because the read data
  // comes from a macro late in the cycle.
  always_ff @(posedge clk_i) begin
    if (init_valid_q) begin
      ctx_q <= ctx_i;
    end
  end

  // list read issue
  walk_mask_t read_request;
  walk_t [NUM_WALKS-1:0] walk_table;
  logic pick;
  walk_idx_t read_walk;
  logic issue;
  walk_idx_t issue_walk;
  logic issue_meta;
  haddr_t issue_next_addr;
  logic [31:0] issue_next_left;
  logic reads_valid;
  logic reads_pop;
  list_read_t reads_head;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      read_request[w] = walk_q[w].state == WalkRead && !quiesce_q[walk_q[w].fn];
      walk_table[w] = walk_q[w];
    end
  end

  hal_prp_walk_issue u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (read_request),
      .walks_i       (walk_table),
      .pick_o        (pick),
      .pick_walk_o   (read_walk),
      .issue_o       (issue),
      .issue_walk_o  (issue_walk),
      .issue_meta_o  (issue_meta),
      .next_addr_o   (issue_next_addr),
      .next_left_o   (issue_next_left),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .read_valid_o  (reads_valid),
      .read_pop_i    (reads_pop),
      .read_walk_o   (reads_head.walk),
      .read_lane_o   (reads_head.lane),
      .read_length_o (reads_head.length)
  );

  // list data, one entry or descriptor per cycle
  logic entry_valid_q;
  walk_idx_t entry_walk_q;
  logic [LANE_W-1:0] entry_lane_q;
  logic [CHUNK_LEN_W-1:0] entry_left_q;
  walk_t current_q;
  walk_t closed;
  logic wb_valid_q;
  logic sgl;
  logic [4:0] entry_bytes;
  logic skip_beat;
  logic [CHUNK_LEN_W-1:0] consumed;
  logic [LANE_W:0] lane_end;
  logic beat_error;
  logic beat_ready;
  logic port_valid;
  hal_dma_rd_beat_t port_beat;
  logic [1:0] port_count;
  logic beat_valid_q;
  logic beat_error_q;
  logic beat_last_q;
  beat_data_t beat_data_q;
  logic beat_take;
  beat_data_t beat_data_d;
  logic [LANE_W-1:0] entry_lane_d;
  logic [127:0] window_q;
  logic [63:0] prp_entry;
  hal_sgl_desc_t descriptor;
  logic store;
  seg_t store_seg;
  walk_t updated;
  logic advance;
  logic read_end;
  logic beat_end;

  // Two beats are buffered at the port, so that its ready comes from a
  // register and not from the entry rules.
  hal_fifo #(
      .data_t(hal_dma_rd_beat_t),
      .DEPTH (2)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_beat_valid_i),
      .in_ready_o (rd_beat_ready_o),
      .in_data_i  (rd_beat_i),
      .out_valid_o(port_valid),
      .out_ready_i(beat_ready),
      .out_data_o (port_beat),
      .count_o    (port_count)
  );

  assign beat_error = port_beat.resp != DMA_OK;
  assign beat_ready = !beat_valid_q || beat_end;

  // the beat in use, behind the port buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (beat_ready) begin
      beat_valid_q <= port_valid;
    end
  end

  assign beat_take = port_valid && beat_ready;
  assign beat_data_d = beat_take ? port_beat.data : beat_data_q;

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      beat_data_q  <= port_beat.data;
      beat_last_q  <= port_beat.last;
      beat_error_q <= beat_error;
    end
  end

  // The 16 bytes at the entry's lane are selected from the next beat and
  // lane and registered, so that the entry rules start from flops and the
  // lane select is off the path through the rules. The window always holds
  // the bytes at entry_lane_q of beat_data_q.
  always_ff @(posedge clk_i) begin
    logic [HOST_DATA_W/64-1:0][63:0] qwords;
    logic [LANE_W-4:0] index;
    qwords = beat_data_d;
    index = entry_lane_d[LANE_W-1:3];
    window_q <= {qwords[index+(LANE_W-3)'(1)], qwords[index]};
  end

  assign sgl = current_q.form == FORM_SGL_WALK;
  assign entry_bytes = (sgl || current_q.meta_read) ? 5'd16 : 5'd8;
  assign skip_beat = beat_error_q || current_q.error != '0 || current_q.finished ||
      quiesce_q[current_q.fn];
  assign prp_entry = window_q[63:0];
  assign descriptor = window_q;
  assign lane_end = (LANE_W + 1)'(HOST_STRB_W);

  always_comb begin
    logic [LANE_W:0] to_end;
    to_end = lane_end - (LANE_W + 1)'(entry_lane_q);
    if (skip_beat) begin
      consumed = (32'(entry_left_q) < 32'(to_end)) ? entry_left_q : CHUNK_LEN_W'(to_end);
    end else begin
      consumed = CHUNK_LEN_W'(entry_bytes);
    end
  end

  // entry rules
  hal_prp_walk_entry u_entry (
      .walk_i      (current_q),
      .prp_entry_i (prp_entry),
      .descriptor_i(descriptor),
      .error_i     (beat_error_q),
      .skip_i      (skip_beat),
      .walk_o      (updated),
      .store_o     (store),
      .store_seg_o (store_seg)
  );

  assign seg_write_valid_o = entry_valid_q && beat_valid_q && store;
  assign seg_write_row_o = {current_q.slot, current_q.stored[SEG_IDX_W-1:0]};
  assign seg_write_seg_o = store_seg;

  assign advance = entry_valid_q && beat_valid_q && (!store || seg_write_ready_i);
  assign read_end = advance && consumed == entry_left_q;
  assign beat_end = advance &&
      (read_end || (LANE_W + 1)'(entry_lane_q) + (LANE_W + 1)'(consumed) == lane_end);
  assign reads_pop = !entry_valid_q && reads_valid;

  always_comb begin
    entry_lane_d = entry_lane_q;
    if (reads_pop) begin
      entry_lane_d = reads_head.lane;
    end else if (advance) begin
      entry_lane_d = entry_lane_q + LANE_W'(consumed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      entry_walk_q  <= '0;
      entry_lane_q  <= '0;
      entry_left_q  <= '0;
    end else begin
      entry_lane_q <= entry_lane_d;
      if (reads_pop) begin
        entry_valid_q <= 1'b1;
        entry_walk_q  <= reads_head.walk;
        entry_left_q  <= reads_head.length;
      end else if (advance) begin
        entry_valid_q <= !read_end;
        entry_left_q  <= entry_left_q - consumed;
      end
    end
  end

  // The walk being read is worked on in its own register and written back to
  // the table in the cycle after its read ends. No other stage touches a
  // walk in WalkWait, and the earliest next pop takes another walk.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q  <= '0;
      wb_valid_q <= 1'b0;
    end else begin
      if (reads_pop) begin
        current_q <= walk_q[reads_head.walk];
      end else if (advance) begin
        current_q <= updated;
      end
      wb_valid_q <= read_end;
    end
  end

  // walk state after its read, written back
  always_comb begin
    closed = current_q;
    if (quiesce_q[current_q.fn] && current_q.error == '0) begin
      closed.error = SC_INTERNAL_ERROR;
      closed.state = WalkDone;
    end else if (current_q.error != '0 || current_q.finished) begin
      closed.state = WalkDone;
    end else if (current_q.meta_read) begin
      closed.meta_read = 1'b0;
      if (current_q.data_done) begin
        closed.state = WalkDone;
        closed.error = current_q.data_error;
      end else begin
        closed.state = WalkRead;
      end
    end else if (current_q.read_left != '0) begin
      closed.state = WalkRead;
    end else begin
      closed.state = WalkDone;
      closed.error = sgl ? SC_DATA_SGL_LENGTH_INVALID : SC_INTERNAL_ERROR;
    end
  end

  // walk setup from the context
  walk_t initial_walk;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    hal_sgl_desc_t first;
    /* verilator lint_on UNUSEDSIGNAL */
    seg_len_t rest;
    logic [PAGE_W-1:0] page;
    logic [PAGE_W-1:0] list_entries;
    logic [SEG_LEN_W:0] rounded;
    logic [SEG_LEN_W:0] entries;

    first = {ctx_q.data.dptr2, ctx_q.data.dptr1};
    page = page_bytes(ctx_q.data.mps);
    rest = ctx_q.data.length - first_segment(ctx_q.data).length;
    rounded = (SEG_LEN_W + 1)'(rest) + (SEG_LEN_W + 1)'(page) - (SEG_LEN_W + 1)'(1);
    entries = rounded >> (MIN_PAGE_SHIFT + 32'(ctx_q.data.mps));
    list_entries = (page - page_offset(ctx_q.data.dptr2[PAGE_W-1:0], ctx_q.data.mps)) >> 3;

    initial_walk = walk_q[setup_walk_q];
    initial_walk.form = ctx_q.data.form;
    initial_walk.mps = ctx_q.data.mps;
    initial_walk.error = '0;
    initial_walk.finished = 1'b0;
    initial_walk.remaining = ctx_q.data.length;
    initial_walk.stored = '0;
    initial_walk.descriptors = '0;
    initial_walk.read_addr = '0;
    initial_walk.read_left = '0;
    initial_walk.entries_left = '0;
    initial_walk.page_entries_left = list_entries;
    initial_walk.segment_left = '0;
    initial_walk.last_segment = 1'b0;
    initial_walk.has_slot = walk_q[setup_walk_q].has_slot && slot_form(ctx_q.data.form);
    initial_walk.meta_read = 1'b0;
    initial_walk.meta_valid = 1'b0;
    initial_walk.meta_addr = '0;
    initial_walk.meta_length = (ctx_q.data.length >> ctx_q.data.lbads) << MetaShift;
    initial_walk.data_done = 1'b0;
    initial_walk.data_error = '0;
    initial_walk.state = WalkRead;

    if (quiesce_q[initial_walk.fn]) begin
      initial_walk.error = SC_INTERNAL_ERROR;
      initial_walk.state = WalkDone;
    end else if (ctx_q.data.form == FORM_PRP_LIST) begin
      initial_walk.read_addr = ctx_q.data.dptr2;
      initial_walk.entries_left = (SEG_NUM_W + 1)'(entries);
      initial_walk.read_left = (32'(entries) < 32'(list_entries)) ? 32'(entries) << 3 :
          32'(list_entries) << 3;
      if (ctx_q.data.dptr2[2:0] != '0) begin
        initial_walk.error = SC_PRP_OFFSET_INVALID;
        initial_walk.state = WalkDone;
      end else if (entries > (SEG_LEN_W + 1)'(SEGS_PER_SLOT)) begin
        initial_walk.error = SC_INVALID_FIELD;
        initial_walk.state = WalkDone;
      end else if (entries == '0) begin
        initial_walk.state = WalkDone;
      end
    end else if (ctx_q.data.form == FORM_SGL_WALK) begin
      initial_walk.read_addr = first.address;
      initial_walk.read_left = first.length;
      initial_walk.segment_left = first.length;
      initial_walk.last_segment = first.sgl_id[7:4] == SGL_TYPE_LAST_SEGMENT;
      if ((first.sgl_id[7:4] != SGL_TYPE_SEGMENT && first.sgl_id[7:4] != SGL_TYPE_LAST_SEGMENT) ||
          first.sgl_id[3:0] != SGL_SUBTYPE_ADDRESS) begin
        initial_walk.error = SC_SGL_TYPE_INVALID;
        initial_walk.state = WalkDone;
      end else if (first.length == '0 || first.length[3:0] != '0 || first.address[3:0] != '0) begin
        initial_walk.error = SC_INVALID_SGL_SEGMENT;
        initial_walk.state = WalkDone;
      end else if (ctx_q.data.length == '0) begin
        initial_walk.state = WalkDone;
      end
    end else begin
      initial_walk.state = WalkDone;
    end

    // the metadata descriptor is read and checked ahead of the data walk
    if (ctx_q.data.meta_walk && !quiesce_q[initial_walk.fn]) begin
      initial_walk.data_done = initial_walk.state == WalkDone;
      initial_walk.data_error = initial_walk.error;
      initial_walk.error = '0;
      initial_walk.meta_read = 1'b1;
      initial_walk.meta_addr = ctx_q.mptr;
      initial_walk.state = WalkRead;
    end
  end

  // retire finished walks
  walk_mask_t done_walks;
  walk_idx_t retire_walk;
  logic retire_any;
  logic retire_error;
  logic retire;
  logic disp_ready;
  logic cpl_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the identity and result fields of a finished walk are read
  walk_t retiring;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] retire_code;
  logic [1:0] disp_count;
  logic [1:0] cpl_count;

  always_comb begin
    retire_walk = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      done_walks[w] = walk_q[w].state == WalkDone;
      if (walk_q[w].state == WalkDone) begin
        retire_walk = walk_idx_t'(w);
      end
    end
  end

  // A walk that needs no slot (an sgl data block with a metadata descriptor)
  // took one at its start, before its context was read, and returns it at
  // setup. A retirement waits a cycle for the free port.
  logic setup_free;

  assign setup_free = setup_valid_q && walk_q[setup_walk_q].has_slot && !slot_form(ctx_q.data.form);

  assign retiring = walk_q[retire_walk];
  assign retire_any = done_walks != '0 && !setup_free;
  assign retire_code = (retiring.error == '0 && quiesce_q[retiring.fn]) ? SC_INTERNAL_ERROR :
      retiring.error;
  assign retire_error = retire_code != '0;
  assign retire = retire_any && (retire_error ? cpl_ready : disp_ready);
  assign free_valid_o = setup_free ||
      (retire && retiring.has_slot && (retire_error || !slot_form(retiring.form)));
  assign free_slot_o = setup_free ? walk_q[setup_walk_q].slot : retiring.slot;

  hal_fifo #(
      .data_t(hal_disp_t),
      .DEPTH (2)
  ) u_disp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (retire && !retire_error),
      .in_ready_o (disp_ready),
      .in_data_i  ('{
          tag: retiring.tag,
          fn: retiring.fn,
          meta_valid: retiring.meta_valid,
          meta_addr: retiring.meta_addr
      }),
      .out_valid_o(disp_valid_o),
      .out_ready_i(disp_ready_i),
      .out_data_o (disp_o),
      .count_o    (disp_count)
  );

  hal_fifo #(
      .data_t(hal_cpl_req_t),
      .DEPTH (2)
  ) u_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (retire && retire_error),
      .in_ready_o (cpl_ready),
      .in_data_i  ('{tag: retiring.tag, status: status_generic(retire_code), dw0: '0}),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_count)
  );

  // walk table updates
  always_comb begin
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      walk_d[w] = walk_q[w];
    end

    if (start) begin
      walk_d[free_walk].state = WalkInit;
      walk_d[free_walk].tag = pending_tag[start_fn];
      walk_d[free_walk].fn = start_fn;
      walk_d[free_walk].has_slot = !quiesce_q[start_fn];
      walk_d[free_walk].slot = alloc_slot_i;
    end

    if (setup_valid_q) begin
      walk_d[setup_walk_q] = initial_walk;
    end

    if (pick) begin
      walk_d[read_walk].state = WalkIssue;
    end

    if (issue) begin
      walk_d[issue_walk].state = WalkWait;
      if (!issue_meta) begin
        walk_d[issue_walk].read_addr = issue_next_addr;
        walk_d[issue_walk].read_left = issue_next_left;
      end
    end

    // a quiesced walk that waits for no data ends at once
    for (int unsigned w = 0; w < NUM_WALKS; w++) begin
      if (walk_q[w].state == WalkRead && quiesce_q[walk_q[w].fn]) begin
        walk_d[w].state = WalkDone;
        walk_d[w].error = SC_INTERNAL_ERROR;
      end
    end

    if (wb_valid_q) begin
      walk_d[entry_walk_q] = closed;
    end

    if (retire) begin
      walk_d[retire_walk].state = WalkIdle;
    end
  end

  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_walks
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_q[w] <= '0;
      end else begin
        walk_q[w] <= walk_d[w];
      end
    end
  end

  // checks
  `HAL_ASSERT(req_stable_a, rd_req_valid_o && !rd_req_ready_i |=> $stable(rd_req_o))
  `HAL_ASSERT(req_hold_a, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o)
  `HAL_ASSERT_KNOWN(req_valid_known_a, rd_req_valid_o)
  `HAL_ASSERT_KNOWN(disp_valid_known_a, disp_valid_o)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT(
      req_boundary_a,
      rd_req_valid_o |-> 32'(rd_req_o.addr[8:0]) + 32'(rd_req_o.length) <= CHUNK_BYTES && rd_req_o.length != '0)
  `HAL_ASSERT(beat_expected_a, rd_beat_valid_i || port_valid |-> entry_valid_q || reads_valid)
  `HAL_ASSERT(port_count_a, port_count <= 2'd2)
  `HAL_ASSERT(beat_held_a, beat_valid_q |-> entry_valid_q || reads_valid)
  `HAL_ASSERT(beat_last_a, beat_end |-> beat_last_q == read_end)
  `HAL_ASSERT(stored_range_a, seg_write_valid_o |-> current_q.stored < MaxEntries)
  `HAL_ASSERT(start_slot_a, alloc_valid_o |-> alloc_allowed_i[alloc_fn_o])
  `HAL_ASSERT(current_walk_a,
              entry_valid_q || wb_valid_q |-> walk_q[entry_walk_q].state == WalkWait)
  `HAL_ASSERT(pop_other_walk_a, reads_pop && wb_valid_q |-> reads_head.walk != entry_walk_q)
  `HAL_ASSERT(setup_walk_a, setup_valid_q |-> walk_q[setup_walk_q].state == WalkInit)
  `HAL_ASSERT(results_bound_a, disp_count <= 2'd2 && cpl_count <= 2'd2)
  `HAL_ASSERT(window_a, entry_valid_q && beat_valid_q |->
                       window_q[63:0] == beat_data_q[64*entry_lane_q[LANE_W-1:3]+:64])
  `HAL_ASSERT(meta_dispatch_a, disp_valid_o && !disp_o.meta_valid |-> disp_o.meta_addr == '0)
  `HAL_ASSERT(setup_free_slot_a, setup_free |-> !slot_form(ctx_q.data.form) && ctx_q.data.meta_walk)
  `HAL_COVER(all_walks_busy_c, idle_walks == '0)
  `HAL_COVER(meta_block_walk_c, retire && !retire_error && retiring.meta_valid &&
                                retiring.form == FORM_SGL_BLOCK)

endmodule
