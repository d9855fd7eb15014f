package hal_d2h_pkg;

  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;

  localparam int unsigned D2H_PACKETS = 4;
  localparam int unsigned D2H_PACKET_W = 2;
  localparam int unsigned D2H_BEATS = 8;

  // a segment in transfer-offset terms: host address = offset + delta, and
  // the limit is the offset after its last byte within the transfer
  typedef struct packed {
    haddr_t   delta;
    seg_len_t limit;
  } d2h_seg_t;

  // saved per tag: the segment that holds the next byte
  typedef struct packed {
    logic [SEG_NUM_W-1:0] index;
    seg_len_t start;
  } d2h_cursor_t;

  // packet setup, one per packet that does not follow its own tag
  typedef struct packed {
    tag_t tag;
    fn_t fn;
    hal_form_e form;
    seg_len_t length;
    logic drop;
    logic has_slot;
    logic [SEG_SLOT_W-1:0] slot;
    d2h_cursor_t cursor;
    d2h_seg_t current;
    d2h_seg_t next;
    seg_len_t next_chunk_end;
    logic next_valid;
    seg_len_t chunk_end;
  } d2h_setup_t;

  // one beat waiting at the stream input
  typedef struct packed {
    beat_data_t data;
    logic [LANE_W:0] lanes;
    tag_t tag;
    logic [XFER_OFF_W-1:0] offset;
    logic first;
    logic follow;
    logic last;
    logic no_write;
  } d2h_beat_t;

  // a closed chunk, a packet end without data, or a metadata write whose
  // beats wait in the metadata queue
  typedef struct packed {
    logic meta;
    logic marker;
    logic [CHUNK_BUF_W-1:0] buffer;
    haddr_t addr;
    logic [CHUNK_LEN_W-1:0] length;
    tag_t tag;
    fn_t fn;
    logic decrement;
    logic release_slot;
    logic [SEG_SLOT_W-1:0] slot;
  } d2h_staged_t;

  // the upper address bits take their borrow through a mux, so their long
  // chain runs beside the low subtract rather than after it. The limit
  // is cut to the transfer length, so a chunk end needs one compare less.
  function automatic d2h_seg_t offset_segment(seg_t seg, seg_len_t start, seg_len_t length);
    d2h_seg_t result;
    logic [SEG_LEN_W:0] low;
    logic [HOST_ADDR_W-SEG_LEN_W-1:0] high;
    low = {1'b0, seg.addr[SEG_LEN_W-1:0]} - {1'b0, start};
    high = seg.addr[HOST_ADDR_W-1:SEG_LEN_W];
    result.delta = {low[SEG_LEN_W] ? high - 1'b1 : high, low[SEG_LEN_W-1:0]};
    result.limit = min_len(start + seg.length, length);
    return result;
  endfunction

  // host address of an offset, with the same carry select as above
  function automatic haddr_t host_address(haddr_t delta, seg_len_t offset);
    logic [SEG_LEN_W:0] low;
    logic [HOST_ADDR_W-SEG_LEN_W-1:0] high;
    low  = {1'b0, delta[SEG_LEN_W-1:0]} + {1'b0, offset};
    high = delta[HOST_ADDR_W-1:SEG_LEN_W];
    return {low[SEG_LEN_W] ? high + 1'b1 : high, low[SEG_LEN_W-1:0]};
  endfunction

  // a chunk ends at a 512-byte host boundary or at the segment's limit
  function automatic seg_len_t chunk_limit(seg_len_t start, d2h_seg_t seg);
    logic [8:0] host_lane;
    seg_len_t boundary;
    host_lane = start[8:0] + seg.delta[8:0];
    boundary  = start + seg_len_t'(CHUNK_BYTES) - seg_len_t'(host_lane);
    return min_len(seg.limit, boundary);
  endfunction

  // end of the first chunk of a segment that starts at offset start. The
  // three compares run side by side because the segment comes straight from
  // the slot memory.
  function automatic seg_len_t first_chunk_end(seg_t seg, seg_len_t start, seg_len_t length);
    seg_len_t segment_end;
    seg_len_t boundary;
    logic end_first;
    logic boundary_first;
    segment_end = start + seg.length;
    boundary = start + seg_len_t'(CHUNK_BYTES) - seg_len_t'(seg.addr[8:0]);
    end_first = segment_end <= boundary && segment_end <= length;
    boundary_first = boundary <= length;
    return end_first ? segment_end : (boundary_first ? boundary : length);
  endfunction

endpackage
