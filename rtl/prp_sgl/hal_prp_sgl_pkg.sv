package hal_prp_sgl_pkg;

  import hal_pkg::*;

  localparam int unsigned NUM_WALKS = 8;
  localparam int unsigned WALK_IDX_W = 3;
  localparam int unsigned SEG_RAM_DEPTH = NUM_SEG_SLOTS * SEGS_PER_SLOT;
  localparam int unsigned SEG_RAM_ADDR_W = SEG_SLOT_W + SEG_IDX_W;
  localparam int unsigned SEG_RAM_W = 128;
  localparam int unsigned SEG_LEN_W = XFER_LEN_W;
  localparam int unsigned SEG_NUM_W = 6;
  localparam int unsigned PAGE_W = MIN_PAGE_SHIFT + MPSMAX + 1;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned CHUNK_BUFFERS = 4;
  localparam int unsigned CHUNK_BUF_W = 2;
  localparam int unsigned H2D_CHUNKS = 64;
  localparam int unsigned CREDIT_CNT_W = 12;

  typedef logic [HOST_DATA_W-1:0] beat_data_t;
  typedef logic [HOST_STRB_W-1:0] lane_mask_t;
  typedef logic [SEG_LEN_W-1:0] seg_len_t;

  // one normalized segment, as stored in a slot row
  typedef struct packed {
    haddr_t   addr;
    seg_len_t length;
  } seg_t;

  typedef struct packed {
    logic [SEG_RAM_W-$bits(seg_t)-1:0] pad;
    seg_t seg;
  } seg_row_t;

  // One list walk of the walker, from its setup to its retirement. With
  // meta_read set the next list read is the metadata descriptor at meta_addr,
  // and data_done and data_error hold the outcome of the data walk's setup
  // until that descriptor has been checked.
  typedef enum logic [2:0] {
    WalkIdle,
    WalkInit,
    WalkRead,
    WalkIssue,
    WalkWait,
    WalkDone
  } walk_state_e;

  typedef struct packed {
    walk_state_e state;
    tag_t tag;
    fn_t fn;
    hal_form_e form;
    logic [3:0] mps;
    logic has_slot;
    logic [SEG_SLOT_W-1:0] slot;
    logic [7:0] error;
    logic finished;
    haddr_t read_addr;
    logic [31:0] read_left;
    seg_len_t remaining;
    logic [SEG_NUM_W:0] entries_left;
    logic [PAGE_W-1:0] page_entries_left;
    logic [SEG_NUM_W:0] stored;
    logic [31:0] segment_left;
    logic last_segment;
    logic [7:0] descriptors;
    logic meta_read;
    logic meta_valid;
    haddr_t meta_addr;
    seg_len_t meta_length;
    logic data_done;
    logic [7:0] data_error;
  } walk_t;

  function automatic logic [PAGE_W-1:0] page_bytes(logic [3:0] mps);
    return PAGE_W'(1) << (MIN_PAGE_SHIFT + 32'(mps));
  endfunction

  function automatic logic [PAGE_W-1:0] page_offset(logic [PAGE_W-1:0] addr, logic [3:0] mps);
    return addr & (page_bytes(mps) - PAGE_W'(1));
  endfunction

  function automatic seg_len_t min_len(seg_len_t a, seg_len_t b);
    return (a < b) ? a : b;
  endfunction

  // first segment, from PRP1 or the one SGL data block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seg_t first_segment(hal_ctx_data_t ctx);
    seg_t seg;
    seg_len_t to_page_end;
    to_page_end = seg_len_t'(page_bytes(ctx.mps) - page_offset(ctx.dptr1[PAGE_W-1:0], ctx.mps));
    seg.addr = ctx.dptr1;
    if (ctx.form == FORM_PRP2_PAGE || ctx.form == FORM_PRP_LIST) begin
      seg.length = min_len(ctx.length, to_page_end);
    end else begin
      seg.length = ctx.length;
    end
    return seg;
  endfunction

  // second segment of FORM_PRP2_PAGE
  function automatic seg_t second_segment(hal_ctx_data_t ctx);
    seg_t seg;
    seg.addr   = ctx.dptr2;
    seg.length = ctx.length - first_segment(ctx).length;
    return seg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // segment k comes from the context rather than from the slot
  function automatic logic segment_in_context(hal_form_e form, logic [SEG_NUM_W-1:0] index);
    return (index == '0 && form != FORM_SGL_WALK) || (index == SEG_NUM_W'(1) && form == FORM_PRP2_PAGE);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // the function and direction fields of the context are not needed here
  function automatic seg_t context_segment(hal_ctx_data_t ctx, logic [SEG_NUM_W-1:0] index);
    return (index == '0) ? first_segment(ctx) : second_segment(ctx);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slot row of segment k, list entries follow the context segment of PRP1
  function automatic logic [SEG_RAM_ADDR_W-1:0] slot_row(
      logic [SEG_SLOT_W-1:0] slot, hal_form_e form, logic [SEG_NUM_W-1:0] index);
    logic [SEG_IDX_W-1:0] entry;
    entry = SEG_IDX_W'((form == FORM_SGL_WALK) ? index : index - SEG_NUM_W'(1));
    return {slot, entry};
  endfunction

  function automatic logic slot_form(hal_form_e form);
    return form == FORM_PRP_LIST || form == FORM_SGL_WALK;
  endfunction

  // lane l of the input moves to lane (l + amount) mod 64
  function automatic beat_data_t rotate_bytes(beat_data_t data, logic [LANE_W-1:0] amount);
    return (data << (32'(amount) * 8)) | (data >> ((HOST_STRB_W - 32'(amount)) * 8));
  endfunction

  function automatic lane_mask_t rotate_lanes(lane_mask_t mask, logic [LANE_W-1:0] amount);
    return (mask << amount) | (mask >> (HOST_STRB_W - 32'(amount)));
  endfunction

  // lanes first to last, inclusive
  function automatic lane_mask_t lane_range(logic [LANE_W:0] first, logic [LANE_W:0] last);
    lane_mask_t mask;
    for (int unsigned l = 0; l < HOST_STRB_W; l++) begin
      mask[l] = (7'(l) >= first) && (7'(l) <= last);
    end
    return mask;
  endfunction

  // lane of the last byte, wrapping within a beat
  function automatic logic [LANE_W:0] final_lane(logic [LANE_W-1:0] lane,
                                                 logic [LANE_W-1:0] length);
    logic [LANE_W-1:0] last;
    last = lane + length - LANE_W'(1);
    return {1'b0, last};
  endfunction

  // beats of a host-aligned request
  function automatic logic [ROW_W:0] beat_count(logic [LANE_W-1:0] lane,
                                                logic [CHUNK_LEN_W-1:0] length);
    logic [CHUNK_LEN_W:0] span;
    span = (CHUNK_LEN_W + 1)'(lane) + (CHUNK_LEN_W + 1)'(length) + (CHUNK_LEN_W + 1)'(HOST_STRB_W - 1);
    return (ROW_W + 1)'(span >> LANE_W);
  endfunction

endpackage
