package hal_hmb_pkg;
  import hal_pkg::*;

  // the table works in 4 KiB granules, the smallest memory page
  localparam int unsigned HMB_GRANULE_W = HMB_OFF_W - MIN_PAGE_SHIFT;
  localparam int unsigned HMB_HOST_PAGE_W = HOST_ADDR_W - MIN_PAGE_SHIFT;
  localparam int unsigned HMB_BSIZE_W = 32;
  localparam int unsigned HMB_HSIZE_W = 32;
  localparam int unsigned HMB_MPS_W = 4;

  // 32 entries of up to 2^32 - 1 pages of up to 64 KiB, in granules
  localparam int unsigned HMB_SUM_W = 42;

  // an out-of-range length of up to 1,023 bytes covers up to 17 beats
  localparam int unsigned HMB_BEAT_W = 5;
  localparam int unsigned HMB_LANE_W = 6;
  localparam int unsigned HMB_WINDOW_W = HMB_OFF_W - HMB_WINDOW_SHIFT;

  // window tags: reads first, then writes
  localparam int unsigned HMB_TAGS = HMB_READS + HMB_WRITES;
  localparam int unsigned HMB_READ_IDX_W = $clog2(HMB_READS);
  localparam int unsigned HMB_WRITE_IDX_W = $clog2(HMB_WRITES);

  typedef logic [HMB_GRANULE_W-1:0] hmb_granule_t;
  typedef logic [HMB_HOST_PAGE_W-1:0] hmb_host_page_t;
  typedef logic [HMB_SUM_W-1:0] hmb_sum_t;
  typedef logic [HMB_BEAT_W-1:0] hmb_beat_t;
  typedef logic [HMB_LANE_W-1:0] hmb_lane_t;
  typedef logic [HMB_WINDOW_W-1:0] hmb_window_t;
  typedef logic [HMB_WRITE_IDX_W-1:0] hmb_write_idx_t;
  typedef logic [HMB_READ_IDX_W-1:0] hmb_read_idx_t;

  // one list entry as the record keeps it
  typedef struct packed {
    hmb_host_page_t page;
    logic [HMB_BSIZE_W-1:0] size;
  } hmb_desc_t;

  // a request leaving translation
  typedef struct packed {
    logic write;
    logic admin;
    logic [HMB_ID_W-1:0] id;
    logic [HMB_OFF_W-1:0] offset;
    logic [CHUNK_LEN_W-1:0] length;
    hmb_lane_t last_lane;
    hmb_beat_t last_beat;
    logic empty;
    haddr_t addr;
    logic epoch;
    logic disabled;
    logic out_of_range;
  } hmb_access_t;

  // read return queue entry
  typedef struct packed {
    logic [HMB_ID_W-1:0] id;
    hmb_lane_t first_lane;
    hmb_lane_t last_lane;
    hmb_beat_t last_beat;
    logic empty;
    logic served;
    hal_hmb_status_e status;
  } hmb_read_entry_t;

  // write response queue entry
  typedef struct packed {
    logic [HMB_ID_W-1:0] id;
    logic served;
    hmb_write_idx_t slot;
    hal_hmb_status_e status;
  } hmb_write_entry_t;

  // buffered write data
  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic last;
  } hmb_wbeat_t;

  typedef enum logic [3:0] {
    SET_IDLE = 4'd0,
    SET_CHECK = 4'd1,
    SET_LIST_REQ = 4'd2,
    SET_LIST_WAIT = 4'd3,
    SET_DECIDE = 4'd4,
    SET_ENABLE_EVENT = 4'd5,
    SET_DISABLE_EVENT = 4'd6,
    SET_RELEASE_WAIT = 4'd7,
    SET_DRAIN = 4'd8,
    SET_FINISH = 4'd9
  } hmb_set_state_e;

  // granules of one memory page of CC.MPS
  function automatic hmb_sum_t page_granules(logic [HMB_MPS_W-1:0] mps);
    return hmb_sum_t'(1) << mps;
  endfunction

endpackage
