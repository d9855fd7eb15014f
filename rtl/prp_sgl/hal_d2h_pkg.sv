package hal_d2h_pkg;

  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;

  localparam int unsigned D2H_PACKETS = 4;
  localparam int unsigned D2H_PACKET_W = 2;
  localparam int unsigned D2H_BEATS = 8;

  // a segment in transfer-offset terms: host address = offset + delta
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
  } d2h_beat_t;

  // a closed chunk or a packet end without data
  typedef struct packed {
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

  function automatic d2h_seg_t offset_segment(seg_t seg, seg_len_t start);
    d2h_seg_t result;
    result.delta = seg.addr - haddr_t'(start);
    result.limit = start + seg.length;
    return result;
  endfunction

  // a chunk ends at a 512-byte host boundary, the segment end or the transfer end
  function automatic seg_len_t chunk_limit(seg_len_t start, d2h_seg_t seg, seg_len_t length);
    logic [8:0] host_lane;
    seg_len_t boundary;
    host_lane = start[8:0] + seg.delta[8:0];
    boundary  = start + seg_len_t'(CHUNK_BYTES) - seg_len_t'(host_lane);
    return min_len(min_len(seg.limit, length), boundary);
  endfunction

endpackage
