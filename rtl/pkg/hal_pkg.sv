package hal_pkg;

  // functions, queues, tags, vectors
  localparam int unsigned NUM_FN = 16;
  localparam int unsigned FN_W = 4;
  localparam int unsigned NUM_POOL_QUEUES = 256;
  localparam int unsigned NUM_QUEUES = 272;
  localparam int unsigned ADMIN_QIDX_BASE = 256;
  localparam int unsigned QIDX_W = 9;
  localparam int unsigned QPTR_W = 12;
  localparam int unsigned HOST_QID_W = 9;
  localparam int unsigned POOL_IDX_W = 8;
  localparam int unsigned POOL_CNT_W = 9;
  localparam int unsigned NUM_TAGS = 1024;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned TAG_CNT_W = 11;
  localparam int unsigned NUM_VECTORS = 272;
  localparam int unsigned VEC_W = 9;
  localparam int unsigned VEC_CNT_W = 9;
  localparam int unsigned NUM_NS = 16;
  localparam int unsigned NS_IDX_W = 4;

  // fetch and prefetch
  localparam int unsigned PF_BLOCKS = 32;
  localparam int unsigned PF_BLOCK_W = 5;
  localparam int unsigned PF_BLOCK_ENTRIES = 8;
  localparam int unsigned PF_ENTRIES = 256;
  localparam int unsigned PF_IDX_W = 8;
  localparam int unsigned MAX_PICK = 8;
  localparam int unsigned PICK_CNT_W = 4;
  localparam int unsigned SQE_BYTES = 64;
  localparam int unsigned CQE_BYTES = 16;

  // walker segment slots
  localparam int unsigned NUM_SEG_SLOTS = 64;
  localparam int unsigned SEG_SLOT_W = 6;
  localparam int unsigned SEG_SLOT_CNT_W = 7;
  localparam int unsigned SEGS_PER_SLOT = 32;
  localparam int unsigned SEG_IDX_W = 5;

  // transfers
  localparam int unsigned MDTS = 5;
  localparam int unsigned MDTS_BYTES = 131072;
  localparam int unsigned XFER_LEN_W = 18;
  localparam int unsigned XFER_OFF_W = 17;
  localparam int unsigned CHUNK_BYTES = 512;
  localparam int unsigned CHUNK_LEN_W = 10;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEATS_PER_CHUNK = 8;
  localparam int unsigned MIN_PAGE_SHIFT = 12;
  localparam int unsigned MPSMAX = 4;

  // host axi master
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned HOST_DATA_W = 512;
  localparam int unsigned HOST_STRB_W = 64;
  localparam int unsigned HOST_ID_W = 7;
  localparam int unsigned HOST_USER_W = 4;
  localparam int unsigned READ_SLOTS = 128;
  localparam int unsigned WRITE_IDS = 64;
  localparam int unsigned LANDING_BYTES = 65536;

  // axi4-lite slaves
  localparam int unsigned BAR_ADDR_W = 18;
  localparam int unsigned BAR_OFF_W = 14;
  localparam int unsigned FW_ADDR_W = 16;
  localparam int unsigned LITE_DATA_W = 32;

  // back end
  localparam int unsigned BE_CREDIT_W = 8;
  localparam int unsigned BE_RD_LIMIT_W = 12;

  // power and thermal
  localparam int unsigned NUM_PS = 32;
  localparam int unsigned PS_W = 5;
  localparam int unsigned TEMP_W = 16;
  localparam int unsigned PRESCALE_W = 16;

  // flexible data placement
  localparam int unsigned FDP_GROUPS = 4;
  localparam int unsigned FDP_GROUP_W = 2;
  localparam int unsigned FDP_RUHS = 16;
  localparam int unsigned RUHID_W = 4;
  localparam int unsigned FDP_NS_HANDLES = 8;
  localparam int unsigned PH_W = 3;
  localparam int unsigned NPH_W = 4;
  localparam int unsigned NRG_W = 3;
  localparam int unsigned RGIF_W = 4;
  localparam int unsigned PID_W = 16;
  localparam int unsigned RUAMW_W = 64;
  localparam int unsigned EARUTR_W = 32;
  localparam int unsigned FDP_HEADER_BYTES = 16;
  localparam int unsigned FDP_DESC_BYTES = 32;
  localparam int unsigned FDP_UPDATE_ROWS = 16;

  // host memory buffer
  localparam int unsigned HMB_DESCS = 32;
  localparam int unsigned HMB_DESC_W = 5;
  localparam int unsigned HMB_DESC_CNT_W = 6;
  localparam int unsigned HMB_DESC_BYTES = 16;
  localparam int unsigned HMB_LIST_BYTES = HMB_DESCS * HMB_DESC_BYTES;
  localparam int unsigned HMB_OFF_W = 40;
  localparam int unsigned HMB_WINDOW_BYTES = 512;
  localparam int unsigned HMB_WINDOW_SHIFT = 9;
  localparam int unsigned HMB_ID_W = 8;
  localparam int unsigned HMB_READS = 32;
  localparam int unsigned HMB_WRITES = 16;
  localparam int unsigned HMB_MAXD_W = 6;

  // protection information and metadata
  localparam int unsigned PI_BYTES = 8;
  localparam int unsigned PI_W = 64;
  localparam int unsigned GUARD_W = 16;
  localparam logic [GUARD_W-1:0] GUARD_POLY = 16'h8BB7;
  localparam int unsigned LBADS_512 = 9;
  localparam int unsigned LBADS_4K = 12;
  localparam int unsigned META_GROUP_BLOCKS = 8;
  localparam int unsigned META_GROUP_BYTES = META_GROUP_BLOCKS * PI_BYTES;
  localparam int unsigned META_LEN_W = 7;

  // dma clients
  localparam int unsigned DMA_RD_CLIENTS = 5;
  localparam int unsigned DMA_RD_FETCH = 0;
  localparam int unsigned DMA_RD_WALK = 1;
  localparam int unsigned DMA_RD_H2D = 2;
  localparam int unsigned DMA_RD_ADMIN = 3;
  localparam int unsigned DMA_RD_HMB = 4;
  localparam int unsigned DMA_WR_CLIENTS = 5;
  localparam int unsigned DMA_WR_CQ = 0;
  localparam int unsigned DMA_WR_MSIX = 1;
  localparam int unsigned DMA_WR_D2H = 2;
  localparam int unsigned DMA_WR_ADMIN = 3;
  localparam int unsigned DMA_WR_HMB = 4;
  localparam int unsigned DMA_COOKIE_W = 16;

  // firmware event sources
  localparam int unsigned EVT_SOURCES = 7;
  localparam int unsigned EVT_SRC_CTRL = 0;
  localparam int unsigned EVT_SRC_QSTATE = 1;
  localparam int unsigned EVT_SRC_FEATURES = 2;
  localparam int unsigned EVT_SRC_MSIX = 3;
  localparam int unsigned EVT_SRC_POWER = 4;
  localparam int unsigned EVT_SRC_FDP = 5;
  localparam int unsigned EVT_SRC_HMB = 6;

  typedef logic [FN_W-1:0] fn_t;
  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [VEC_W-1:0] vec_t;
  typedef logic [HOST_ADDR_W-1:0] haddr_t;
  typedef logic [HOST_ADDR_W-1:MIN_PAGE_SHIFT] page_addr_t;

  // controller registers (offsets in a function's bar0 window)

  localparam logic [BAR_OFF_W-1:0] REG_CAP_LO = 14'h0000;
  localparam logic [BAR_OFF_W-1:0] REG_CAP_HI = 14'h0004;
  localparam logic [BAR_OFF_W-1:0] REG_VS = 14'h0008;
  localparam logic [BAR_OFF_W-1:0] REG_INTMS = 14'h000C;
  localparam logic [BAR_OFF_W-1:0] REG_INTMC = 14'h0010;
  localparam logic [BAR_OFF_W-1:0] REG_CC = 14'h0014;
  localparam logic [BAR_OFF_W-1:0] REG_CSTS = 14'h001C;
  localparam logic [BAR_OFF_W-1:0] REG_NSSR = 14'h0020;
  localparam logic [BAR_OFF_W-1:0] REG_AQA = 14'h0024;
  localparam logic [BAR_OFF_W-1:0] REG_ASQ_LO = 14'h0028;
  localparam logic [BAR_OFF_W-1:0] REG_ASQ_HI = 14'h002C;
  localparam logic [BAR_OFF_W-1:0] REG_ACQ_LO = 14'h0030;
  localparam logic [BAR_OFF_W-1:0] REG_ACQ_HI = 14'h0034;
  localparam logic [BAR_OFF_W-1:0] REG_DOORBELL_BASE = 14'h1000;
  localparam logic [BAR_OFF_W-1:0] REG_DOORBELL_END = 14'h1FFF;
  localparam logic [BAR_OFF_W-1:0] REG_MSIX_TABLE_BASE = 14'h2000;
  localparam logic [BAR_OFF_W-1:0] REG_MSIX_TABLE_END = 14'h37FF;
  localparam logic [BAR_OFF_W-1:0] REG_MSIX_PBA_BASE = 14'h3800;
  localparam logic [BAR_OFF_W-1:0] REG_MSIX_PBA_END = 14'h3FFF;

  // cap fields
  localparam logic [15:0] CAP_MQES = 16'd4095;
  localparam logic CAP_CQR = 1'b1;
  localparam logic [1:0] CAP_AMS = 2'b01;
  localparam logic [7:0] CAP_TO = 8'd20;
  localparam logic [3:0] CAP_DSTRD = 4'd0;
  localparam logic [7:0] CAP_CSS = 8'h01;
  localparam logic [3:0] CAP_MPSMIN = 4'd0;
  localparam logic [3:0] CAP_MPSMAX = 4'(MPSMAX);
  localparam logic [63:0] CAP_VALUE = {
    8'h00,  // crms, nsss, cmbs, pmrs
    CAP_MPSMAX,
    CAP_MPSMIN,
    2'b00,  // cps
    1'b0,  // bps
    CAP_CSS,
    1'b0,  // nssrs
    CAP_DSTRD,
    CAP_TO,
    5'b00000,
    CAP_AMS,
    CAP_CQR,
    CAP_MQES
  };
  localparam logic [31:0] VS_VALUE = 32'h0002_0000;

  typedef struct packed {
    logic [7:0] reserved_31_24;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] reserved_3_1;
    logic en;
  } hal_cc_t;

  typedef struct packed {
    logic [25:0] reserved_31_6;
    logic pp;
    logic nssro;
    logic [1:0] shst;
    logic cfs;
    logic rdy;
  } hal_csts_t;

  typedef enum logic [1:0] {
    SHN_NONE = 2'b00,
    SHN_NORMAL = 2'b01,
    SHN_ABRUPT = 2'b10
  } hal_shn_e;

  typedef enum logic [1:0] {
    SHST_NORMAL = 2'b00,
    SHST_OCCURRING = 2'b01,
    SHST_COMPLETE = 2'b10
  } hal_shst_e;

  typedef enum logic [2:0] {
    AMS_RR = 3'b000,
    AMS_WRR_URGENT = 3'b001
  } hal_ams_e;

  // queue entries

  typedef struct packed {
    logic [15:0] cid;
    logic [1:0] psdt;
    logic [3:0] reserved;
    logic [1:0] fuse;
    logic [7:0] opc;
  } hal_cdw0_t;

  typedef struct packed {
    logic [31:0] cdw15;
    logic [31:0] cdw14;
    logic [31:0] cdw13;
    logic [31:0] cdw12;
    logic [31:0] cdw11;
    logic [31:0] cdw10;
    logic [63:0] dptr2;
    logic [63:0] dptr1;
    logic [63:0] mptr;
    logic [31:0] cdw3;
    logic [31:0] cdw2;
    logic [31:0] nsid;
    hal_cdw0_t cdw0;
  } hal_sqe_t;

  typedef struct packed {
    logic dnr;
    logic more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } hal_status_t;

  typedef struct packed {
    hal_status_t status;
    logic phase;
    logic [15:0] cid;
    logic [15:0] sqid;
    logic [15:0] sqhd;
    logic [31:0] dw1;
    logic [31:0] dw0;
  } hal_cqe_t;

  typedef struct packed {
    logic [7:0] sgl_id;
    logic [23:0] reserved;
    logic [31:0] length;
    logic [63:0] address;
  } hal_sgl_desc_t;

  localparam logic [3:0] SGL_TYPE_DATA_BLOCK = 4'h0;
  localparam logic [3:0] SGL_TYPE_BIT_BUCKET = 4'h1;
  localparam logic [3:0] SGL_TYPE_SEGMENT = 4'h2;
  localparam logic [3:0] SGL_TYPE_LAST_SEGMENT = 4'h3;
  localparam logic [3:0] SGL_SUBTYPE_ADDRESS = 4'h0;

  // opcodes
  localparam logic [7:0] OPC_ADM_DELETE_SQ = 8'h00;
  localparam logic [7:0] OPC_ADM_CREATE_SQ = 8'h01;
  localparam logic [7:0] OPC_ADM_GET_LOG_PAGE = 8'h02;
  localparam logic [7:0] OPC_ADM_DELETE_CQ = 8'h04;
  localparam logic [7:0] OPC_ADM_CREATE_CQ = 8'h05;
  localparam logic [7:0] OPC_ADM_IDENTIFY = 8'h06;
  localparam logic [7:0] OPC_ADM_ABORT = 8'h08;
  localparam logic [7:0] OPC_ADM_SET_FEATURES = 8'h09;
  localparam logic [7:0] OPC_ADM_GET_FEATURES = 8'h0A;
  localparam logic [7:0] OPC_ADM_ASYNC_EVENT = 8'h0C;
  localparam logic [7:0] OPC_IO_FLUSH = 8'h00;
  localparam logic [7:0] OPC_IO_WRITE = 8'h01;
  localparam logic [7:0] OPC_IO_READ = 8'h02;
  localparam logic [7:0] OPC_IO_WRITE_ZEROES = 8'h08;
  localparam logic [7:0] OPC_IO_DSM = 8'h09;
  localparam logic [7:0] OPC_IO_MGMT_RECV = 8'h12;
  localparam logic [7:0] OPC_IO_MGMT_SEND = 8'h1D;

  // i/o management operations (cdw10 bits 7:0) and directive types (cdw12
  // bits 23:20 of write and write zeroes)
  localparam logic [7:0] IO_MGMT_MO_NONE = 8'h00;
  localparam logic [7:0] IO_MGMT_MO_RUH = 8'h01;
  localparam logic [3:0] DTYPE_NONE = 4'h0;
  localparam logic [3:0] DTYPE_PLACEMENT = 4'h2;

  // feature identifiers
  localparam logic [7:0] FID_ARBITRATION = 8'h01;
  localparam logic [7:0] FID_POWER_MGMT = 8'h02;
  localparam logic [7:0] FID_VWC = 8'h06;
  localparam logic [7:0] FID_NUM_QUEUES = 8'h07;
  localparam logic [7:0] FID_INT_COALESCING = 8'h08;
  localparam logic [7:0] FID_INT_VECTOR_CFG = 8'h09;
  localparam logic [7:0] FID_APST = 8'h0C;
  localparam logic [7:0] FID_HMB = 8'h0D;
  localparam logic [7:0] FID_HCTM = 8'h10;

  typedef enum logic [2:0] {
    SEL_CURRENT = 3'd0,
    SEL_DEFAULT = 3'd1,
    SEL_SAVED = 3'd2,
    SEL_CAPABILITIES = 3'd3
  } hal_sel_e;

  // status codes (sct, sc); the controller sets dnr on every error it
  // generates except data transfer error

  localparam logic [2:0] SCT_GENERIC = 3'd0;
  localparam logic [2:0] SCT_CMD_SPECIFIC = 3'd1;
  localparam logic [2:0] SCT_MEDIA = 3'd2;

  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_TRANSFER_ERROR = 8'h04;
  localparam logic [7:0] SC_INTERNAL_ERROR = 8'h06;
  localparam logic [7:0] SC_ABORT_REQUESTED = 8'h07;
  localparam logic [7:0] SC_ABORTED_SQ_DELETION = 8'h08;
  localparam logic [7:0] SC_INVALID_NAMESPACE = 8'h0B;
  localparam logic [7:0] SC_COMMAND_SEQUENCE_ERROR = 8'h0C;
  localparam logic [7:0] SC_INVALID_SGL_SEGMENT = 8'h0D;
  localparam logic [7:0] SC_INVALID_SGL_COUNT = 8'h0E;
  localparam logic [7:0] SC_DATA_SGL_LENGTH_INVALID = 8'h0F;
  localparam logic [7:0] SC_SGL_TYPE_INVALID = 8'h11;
  localparam logic [7:0] SC_PRP_OFFSET_INVALID = 8'h13;
  localparam logic [7:0] SC_SGL_OFFSET_INVALID = 8'h16;
  localparam logic [7:0] SC_METADATA_SGL_LENGTH_INVALID = 8'h10;
  localparam logic [7:0] SC_FDP_DISABLED = 8'h29;
  localparam logic [7:0] SC_LBA_OUT_OF_RANGE = 8'h80;

  localparam logic [7:0] SC_CQ_INVALID = 8'h00;
  localparam logic [7:0] SC_INVALID_QUEUE_ID = 8'h01;
  localparam logic [7:0] SC_INVALID_QUEUE_SIZE = 8'h02;
  localparam logic [7:0] SC_AER_LIMIT_EXCEEDED = 8'h05;
  localparam logic [7:0] SC_INVALID_INT_VECTOR = 8'h08;
  localparam logic [7:0] SC_INVALID_QUEUE_DELETION = 8'h0C;
  localparam logic [7:0] SC_FEATURE_NOT_SAVEABLE = 8'h0D;
  localparam logic [7:0] SC_FEATURE_NOT_CHANGEABLE = 8'h0E;
  localparam logic [7:0] SC_INVALID_PI = 8'h81;

  // media and data integrity errors
  localparam logic [7:0] SC_GUARD_CHECK = 8'h82;
  localparam logic [7:0] SC_APP_TAG_CHECK = 8'h83;
  localparam logic [7:0] SC_REF_TAG_CHECK = 8'h84;

  function automatic hal_status_t status_generic(logic [7:0] sc);
    return '{dnr: (sc != SC_SUCCESS) && (sc != SC_DATA_TRANSFER_ERROR),
             more: 1'b0, crd: 2'b00, sct: SCT_GENERIC, sc: sc};
  endfunction

  function automatic hal_status_t status_specific(logic [7:0] sc);
    return '{dnr: 1'b1, more: 1'b0, crd: 2'b00, sct: SCT_CMD_SPECIFIC, sc: sc};
  endfunction

  function automatic hal_status_t status_media(logic [7:0] sc);
    return '{dnr: 1'b1, more: 1'b0, crd: 2'b00, sct: SCT_MEDIA, sc: sc};
  endfunction

  localparam hal_status_t STATUS_SUCCESS = '0;

  // firmware configuration (hal_admin register file exports)

  typedef struct packed {
    logic [POOL_CNT_W-1:0] sq_count;
    logic [POOL_IDX_W-1:0] sq_base;
    logic [POOL_CNT_W-1:0] cq_count;
    logic [POOL_IDX_W-1:0] cq_base;
    logic [VEC_CNT_W-1:0] vec_count;
    logic [VEC_W-1:0] vec_base;
  } hal_grant_t;

  typedef struct packed {
    logic [TAG_CNT_W-1:0] tag_max;
    logic [TAG_CNT_W-1:0] tag_min;
    logic [SEG_SLOT_CNT_W-1:0] seg_max;
    logic [SEG_SLOT_CNT_W-1:0] seg_min;
  } hal_quota_t;

  typedef enum logic [1:0] {
    PI_NONE  = 2'd0,
    PI_TYPE1 = 2'd1,
    PI_TYPE2 = 2'd2,
    PI_TYPE3 = 2'd3
  } hal_pi_type_e;

  // meta: 8 bytes of metadata with every block
  typedef struct packed {
    logic valid;
    hal_pi_type_e pi_type;
    logic meta;
    logic [3:0] lbads;
    logic [63:0] nsze;
  } hal_ns_t;

  // firmware register map (byte offsets on the firmware slave)

  localparam logic [FW_ADDR_W-1:0] FW_ID = 16'h0000;
  localparam logic [FW_ADDR_W-1:0] FW_IRQ_ENABLE = 16'h0004;
  localparam logic [FW_ADDR_W-1:0] FW_IRQ_STATUS = 16'h0008;
  localparam logic [FW_ADDR_W-1:0] FW_CFG_ERROR = 16'h000C;
  localparam logic [FW_ADDR_W-1:0] FW_US_PRESCALE = 16'h0010;
  localparam logic [FW_ADDR_W-1:0] FW_VWC_PRESENT = 16'h0014;
  localparam logic [FW_ADDR_W-1:0] FW_THROTTLE = 16'h0018;
  localparam logic [FW_ADDR_W-1:0] FW_NPSS = 16'h001C;
  localparam logic [FW_ADDR_W-1:0] FW_TAGS_READY = 16'h0020;

  localparam logic [FW_ADDR_W-1:0] FW_FN_BASE = 16'h0100;
  localparam int unsigned FW_FN_STRIDE = 'h40;
  localparam logic [7:0] FW_FN_SQ_GRANT = 8'h00;
  localparam logic [7:0] FW_FN_CQ_GRANT = 8'h04;
  localparam logic [7:0] FW_FN_VEC_GRANT = 8'h08;
  localparam logic [7:0] FW_FN_TAG_QUOTA = 8'h0C;
  localparam logic [7:0] FW_FN_SEG_QUOTA = 8'h10;
  localparam logic [7:0] FW_FN_WEIGHT = 8'h14;
  localparam logic [7:0] FW_FN_NS_ATTACH = 8'h18;
  localparam logic [7:0] FW_FN_RD_LIMIT = 8'h1C;
  localparam logic [7:0] FW_FN_SHN_ACK = 8'h20;
  localparam logic [7:0] FW_FN_STATUS = 8'h24;

  localparam logic [FW_ADDR_W-1:0] FW_NS_BASE = 16'h0600;
  localparam int unsigned FW_NS_STRIDE = 'h10;
  localparam logic [7:0] FW_NS_NSZE_LO = 8'h00;
  localparam logic [7:0] FW_NS_NSZE_HI = 8'h04;
  localparam logic [7:0] FW_NS_FORMAT = 8'h08;

  // FW_NS_FORMAT fields
  localparam int unsigned NS_FORMAT_LBADS = 0;
  localparam int unsigned NS_FORMAT_META = 4;
  localparam int unsigned NS_FORMAT_PI = 8;
  localparam int unsigned NS_FORMAT_VALID = 31;

  // FW_CFG_ERROR bit of a rejected namespace format write
  localparam int unsigned CFG_ERROR_NS_FORMAT = 10;

  localparam logic [FW_ADDR_W-1:0] FW_PS_BASE = 16'h0700;

  // features region, forwarded to hal_features
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_BASE = 16'h0800;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_END = 16'h0FFF;
  localparam int unsigned FW_FEAT_FN_STRIDE = 'h40;
  localparam logic [5:0] FW_FEAT_ARB_DEFAULT = 6'h00;
  localparam logic [5:0] FW_FEAT_ARB_SAVED = 6'h04;
  localparam logic [5:0] FW_FEAT_PM_DEFAULT = 6'h08;
  localparam logic [5:0] FW_FEAT_PM_SAVED = 6'h0C;
  localparam logic [5:0] FW_FEAT_VWC_DEFAULT = 6'h10;
  localparam logic [5:0] FW_FEAT_VWC_SAVED = 6'h14;
  localparam logic [5:0] FW_FEAT_IC_DEFAULT = 6'h18;
  localparam logic [5:0] FW_FEAT_IC_SAVED = 6'h1C;
  localparam logic [5:0] FW_FEAT_IVC_DEFAULT = 6'h20;
  localparam logic [5:0] FW_FEAT_APST_DEFAULT = 6'h24;
  localparam logic [5:0] FW_FEAT_APST_SAVED = 6'h28;
  localparam logic [5:0] FW_FEAT_HCTM_DEFAULT = 6'h2C;
  localparam logic [5:0] FW_FEAT_HCTM_SAVED = 6'h30;
  localparam logic [5:0] FW_FEAT_SAVED_VALID = 6'h34;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_IVC_SAVED_BASE = 16'h0C00;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_IVC_SAVED_VALID_BASE = 16'h0C40;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_APST_TABLE_DEFAULT = 16'h0D00;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_APST_TABLE_SAVED = 16'h0E00;
  localparam logic [FW_ADDR_W-1:0] FW_FEAT_APST_TABLE_CURRENT = 16'h0F00;

  // power and smart region, forwarded to hal_power
  localparam logic [FW_ADDR_W-1:0] FW_PWR_BASE = 16'h1000;
  localparam logic [FW_ADDR_W-1:0] FW_PWR_END = 16'h10FF;
  localparam logic [7:0] FW_PWR_STATE = 8'h00;
  localparam logic [7:0] FW_PWR_THERMAL_STAGE = 8'h04;
  localparam logic [7:0] FW_PWR_TMT1_COUNT = 8'h10;
  localparam logic [7:0] FW_PWR_TMT2_COUNT = 8'h14;
  localparam logic [7:0] FW_PWR_TMT1_TIME = 8'h18;
  localparam logic [7:0] FW_PWR_TMT2_TIME = 8'h1C;
  localparam logic [7:0] FW_PWR_LAST_TEMP = 8'h20;

  // placement region, forwarded to hal_fdp
  localparam logic [FW_ADDR_W-1:0] FW_FDP_BASE = 16'h1100;
  localparam logic [FW_ADDR_W-1:0] FW_FDP_END = 16'h11FF;
  localparam logic [7:0] FW_FDP_CONFIG = 8'h00;
  localparam logic [7:0] FW_FDP_MAXPIDS = 8'h04;
  localparam logic [7:0] FW_FDP_STAGE_NPH = 8'h08;
  localparam logic [7:0] FW_FDP_STAGE_RUHID = 8'h0C;
  localparam logic [7:0] FW_FDP_COMMIT = 8'h10;
  localparam logic [7:0] FW_FDP_LOST_EVENTS = 8'h14;
  localparam logic [7:0] FW_FDP_ROW_BASE = 8'h80;
  localparam int unsigned FW_FDP_ROW_STRIDE = 'h8;
  localparam logic [7:0] FW_FDP_ROW_NPH = 8'h00;
  localparam logic [7:0] FW_FDP_ROW_RUHID = 8'h04;

  // FW_CFG_ERROR bit of a rejected placement write
  localparam int unsigned CFG_ERROR_FDP = 8;

  // host memory buffer region, forwarded to hal_hmb
  localparam logic [FW_ADDR_W-1:0] FW_HMB_BASE = 16'h1200;
  localparam logic [FW_ADDR_W-1:0] FW_HMB_END = 16'h12FF;
  localparam logic [7:0] FW_HMB_MIN = 8'h00;
  localparam logic [7:0] FW_HMB_MINDS = 8'h04;
  localparam logic [7:0] FW_HMB_CONFIG = 8'h08;
  localparam logic [7:0] FW_HMB_RELEASE = 8'h0C;
  localparam logic [7:0] FW_HMB_STATE = 8'h10;
  localparam logic [7:0] FW_HMB_HSIZE = 8'h14;
  localparam logic [7:0] FW_HMB_LIST_LO = 8'h18;
  localparam logic [7:0] FW_HMB_LIST_HI = 8'h1C;
  localparam logic [7:0] FW_HMB_LIST_COUNT = 8'h20;

  // FW_HMB_CONFIG fields
  localparam int unsigned HMB_CONFIG_HMNAR = 8;

  // FW_HMB_STATE bits
  localparam int unsigned HMB_STATE_ENABLED = 0;
  localparam int unsigned HMB_STATE_LOADING = 1;
  localparam int unsigned HMB_STATE_RELEASE_WAIT = 2;
  localparam int unsigned HMB_STATE_DRAINING = 3;
  localparam int unsigned HMB_STATE_RECORD = 4;
  localparam int unsigned HMB_STATE_HMNARE = 5;
  localparam int unsigned HMB_STATE_CLOSED = 6;
  localparam int unsigned HMB_STATE_RETURNED = 7;

  // FW_CFG_ERROR bit of a rejected buffer limit write
  localparam int unsigned CFG_ERROR_HMB = 9;

  // mailbox and event fifo
  localparam logic [FW_ADDR_W-1:0] FW_MBX_STATUS = 16'h2000;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_CMD_POP = 16'h2004;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_CMD_TAG = 16'h2008;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_CMD_ENTRY = 16'h2040;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_CPL_TAG = 16'h2080;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_CPL_DW0 = 16'h2084;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_CPL_STATUS = 16'h2088;
  localparam logic [FW_ADDR_W-1:0] FW_MOVE_TAG = 16'h20C0;
  localparam logic [FW_ADDR_W-1:0] FW_MOVE_CMD_OFFSET = 16'h20C4;
  localparam logic [FW_ADDR_W-1:0] FW_MOVE_CONTROL = 16'h20C8;
  localparam logic [FW_ADDR_W-1:0] FW_MOVE_STATUS = 16'h20CC;
  localparam logic [FW_ADDR_W-1:0] FW_MOVE_TOTAL = 16'h20D0;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_STATUS = 16'h2100;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_DW0 = 16'h2104;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_DW1 = 16'h2108;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_POP = 16'h210C;
  localparam logic [FW_ADDR_W-1:0] FW_EVT_ARG0 = 16'h2110;
  localparam logic [FW_ADDR_W-1:0] FW_MBX_BUFFER = 16'h3000;
  localparam int unsigned MBX_BUFFER_ROWS = 64;

  // sub-block register bus (firmware accesses forwarded by hal_admin)
  typedef struct packed {
    logic valid;
    logic write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } hal_regbus_req_t;

  typedef logic [31:0] hal_regbus_rdata_t;

  // firmware events

  typedef enum logic [7:0] {
    EVT_NONE = 8'h00,
    EVT_BAD_DOORBELL = 8'h01,
    EVT_CTRL_ENABLE = 8'h02,
    EVT_CTRL_RESET = 8'h03,
    EVT_FLR = 8'h04,
    EVT_SHUTDOWN = 8'h05,
    EVT_FATAL_FETCH = 8'h06,
    EVT_FATAL_CQ_WRITE = 8'h07,
    EVT_MSIX_WRITE_ERROR = 8'h08,
    EVT_FEATURE_SAVE = 8'h09,
    EVT_THERMAL_STAGE = 8'h0A,
    EVT_POWER_STATE = 8'h0B,
    EVT_FDP_INVALID_PID = 8'h0C,
    EVT_HMB_ENABLED = 8'h0D,
    EVT_HMB_DISABLE_REQUEST = 8'h0E
  } hal_event_e;

  typedef enum logic [7:0] {
    DB_OK = 8'h00,
    DB_NO_QUEUE = 8'h01,
    DB_TAIL_RANGE = 8'h02,
    DB_TAIL_LAPS = 8'h03,
    DB_HEAD_RANGE = 8'h04,
    DB_HEAD_BEYOND_TAIL = 8'h05
  } hal_db_reason_e;

  // firmware reads kind, reason and fn in one dword, arg1 and arg0 in two more
  typedef struct packed {
    logic [31:0] arg1;
    logic [15:0] arg0;
    logic [3:0] reserved;
    fn_t fn;
    logic [7:0] reason;
    hal_event_e kind;
  } hal_event_t;

  // bar paths

  typedef struct packed {
    fn_t fn;
    logic [9:0] index;
    logic [15:0] value;
  } hal_doorbell_t;

  typedef struct packed {
    logic write;
    fn_t fn;
    logic [BAR_OFF_W-1:0] offset;
    logic [31:0] wdata;
    logic [3:0] wstrb;
  } hal_msix_bar_req_t;

  typedef struct packed {
    fn_t fn;
    page_addr_t asq_base;
    page_addr_t acq_base;
    qptr_t asqs;
    qptr_t acqs;
  } hal_aq_cfg_t;

  // queue state

  typedef enum logic [1:0] {
    PRIO_URGENT = 2'd0,
    PRIO_HIGH = 2'd1,
    PRIO_MEDIUM = 2'd2,
    PRIO_LOW = 2'd3
  } hal_prio_e;

  typedef struct packed {
    page_addr_t base;
    qptr_t size;
    qptr_t fptr;
    qptr_t tail;
    qptr_t head;
    qidx_t cqidx;
    logic [HOST_QID_W-1:0] host_qid;
    fn_t fn;
    hal_prio_e prio;
    logic valid;
  } hal_sq_state_t;

  typedef struct packed {
    page_addr_t base;
    qptr_t size;
    qptr_t tail;
    qptr_t head;
    logic phase;
    logic ien;
    vec_t vector;
    fn_t fn;
    logic valid;
  } hal_cq_state_t;

  typedef enum logic [2:0] {
    QOP_CREATE_SQ = 3'd0,
    QOP_CREATE_CQ = 3'd1,
    QOP_STOP_SQ = 3'd2,
    QOP_DELETE_SQ = 3'd3,
    QOP_DELETE_CQ = 3'd4
  } hal_qop_e;

  typedef struct packed {
    hal_qop_e op;
    qidx_t qidx;
    fn_t fn;
    logic [HOST_QID_W-1:0] host_qid;
    page_addr_t base;
    qptr_t size;
    qidx_t cqidx;
    hal_prio_e prio;
    logic ien;
    vec_t vector;
  } hal_qop_t;

  // arbitration and fetch

  typedef struct packed {
    logic [2:0] ab;
    logic [7:0] lpw;
    logic [7:0] mpw;
    logic [7:0] hpw;
  } hal_arb_feat_t;

  typedef struct packed {
    qidx_t sq;
    fn_t fn;
    logic [HOST_QID_W-1:0] host_qid;
    qidx_t cqidx;
    page_addr_t base;
    qptr_t size;
    qptr_t start;
    logic [PICK_CNT_W-1:0] count;
  } hal_pick_t;

  typedef struct packed {
    qidx_t sq;
    fn_t fn;
    logic [PICK_CNT_W-1:0] count;
  } hal_reserve_t;

  typedef struct packed {
    hal_sqe_t sqe;
    qidx_t sq;
    fn_t fn;
    logic [HOST_QID_W-1:0] host_qid;
    qidx_t cqidx;
  } hal_sqe_msg_t;

  // flexible data placement

  typedef struct packed {
    logic enable;
    logic [NRG_W-1:0] nrg;
    logic [RGIF_W-1:0] rgif;
    logic [15:0] maxpids;
  } hal_fdp_cfg_t;

  // one namespace's placement handles
  typedef struct packed {
    logic [NPH_W-1:0] nph;
    logic [FDP_NS_HANDLES-1:0][RUHID_W-1:0] ruhid;
  } hal_fdp_row_t;

  // namespace row with nrg and rgif, copied by a command at decode
  typedef struct packed {
    logic [NRG_W-1:0] nrg;
    logic [RGIF_W-1:0] rgif;
    hal_fdp_row_t row;
  } hal_fdp_copy_t;

  // resolved placement of a write
  typedef struct packed {
    logic valid;
    logic host_pid;
    logic [FDP_GROUP_W-1:0] group;
    logic [RUHID_W-1:0] ruhid;
  } hal_place_t;

  // placement identifier of ruh update data as the back end receives it
  typedef struct packed {
    logic valid;
    logic [8:0] reserved;
    logic [FDP_GROUP_W-1:0] group;
    logic [RUHID_W-1:0] ruhid;
  } hal_ruh_xlate_t;

  // reclaim unit handle status reported by the back end
  typedef struct packed {
    logic [FDP_GROUP_W-1:0] group;
    logic [RUHID_W-1:0] ruhid;
    logic [RUAMW_W-1:0] ruamw;
    logic [EARUTR_W-1:0] earutr;
  } hal_ruh_update_t;

  // invalid placement identifier found at decode
  typedef struct packed {
    fn_t fn;
    logic [NS_IDX_W-1:0] ns;
    logic [PID_W-1:0] pid;
  } hal_fdp_event_t;

  // ruh status command handed to hal_fdp at dispatch
  typedef struct packed {
    tag_t tag;
    fn_t fn;
    logic [XFER_LEN_W-1:0] length;
    hal_fdp_copy_t copy;
  } hal_fdp_job_t;

  // ruh update command whose data is translated on the write stream
  typedef struct packed {
    tag_t tag;
    hal_fdp_copy_t copy;
  } hal_fdp_xlate_row_t;

  // command context, split by reader

  typedef enum logic [1:0] {
    DIR_NONE = 2'd0,
    DIR_H2D = 2'd1,
    DIR_D2H = 2'd2
  } hal_dir_e;

  typedef enum logic [2:0] {
    FORM_NONE = 3'd0,
    FORM_PRP1 = 3'd1,
    FORM_PRP2_PAGE = 3'd2,
    FORM_PRP_LIST = 3'd3,
    FORM_SGL_BLOCK = 3'd4,
    FORM_SGL_WALK = 3'd5
  } hal_form_e;

  typedef struct packed {
    fn_t fn;
    qidx_t sq;
    logic [HOST_QID_W-1:0] host_qid;
    qidx_t cqidx;
    logic [15:0] cid;
    logic admin;
    logic aer;
  } hal_ctx_cpl_t;

  // protection information of a command, taken at decode; meta_host: the
  // metadata moves between the host and the block
  typedef struct packed {
    logic meta;
    logic meta_host;
    hal_pi_type_e pi_type;
    logic [3:0] lbads;
    haddr_t mptr;
  } hal_ctx_pi_t;

  typedef struct packed {
    fn_t fn;
    logic [7:0] opcode;
    logic [31:0] nsid;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [31:0] cdw12;
    logic [31:0] cdw13;
    logic [31:0] cdw14;
    logic [31:0] cdw15;
    hal_dir_e dir;
    logic [XFER_LEN_W-1:0] length;
    hal_place_t place;
    hal_fdp_copy_t fdp;
    hal_ctx_pi_t pi;
  } hal_ctx_be_t;

  // meta: metadata moves between the host and the block; meta_walk: its
  // address is read from the sgl descriptor at mptr
  typedef struct packed {
    fn_t fn;
    hal_dir_e dir;
    hal_form_e form;
    logic [3:0] mps;
    logic [XFER_LEN_W-1:0] length;
    logic [63:0] dptr1;
    logic [63:0] dptr2;
    logic meta;
    logic meta_walk;
    logic [3:0] lbads;
  } hal_ctx_data_t;

  typedef struct packed {
    hal_ctx_data_t data;
    haddr_t mptr;
  } hal_ctx_walk_t;

  typedef struct packed {
    hal_ctx_cpl_t cpl;
    hal_ctx_be_t be;
    hal_ctx_data_t data;
  } hal_ctx_t;

  typedef struct packed {
    tag_t tag;
    fn_t fn;
  } hal_tag_msg_t;

  typedef struct packed {
    tag_t tag;
    fn_t fn;
    hal_sqe_t sqe;
  } hal_admin_cmd_t;

  typedef struct packed {
    tag_t tag;
    hal_status_t status;
    logic [31:0] dw0;
  } hal_cpl_req_t;

  // first failing protection check of a command
  typedef struct packed {
    tag_t tag;
    logic [7:0] sc;
  } hal_pi_err_t;

  // a walked command ready for the back end, with the metadata buffer
  // address that the walker read from the descriptor at mptr
  typedef struct packed {
    tag_t tag;
    fn_t fn;
    logic meta_valid;
    haddr_t meta_addr;
  } hal_disp_t;

  // a host-to-device command joining its function's write-data list
  typedef struct packed {
    tag_t tag;
    fn_t fn;
    haddr_t meta_addr;
  } hal_h2d_start_t;

  // completion and interrupts

  typedef struct packed {
    fn_t fn;
    qidx_t cqidx;
    vec_t vector;
    logic ien;
    logic admin;
  } hal_irq_event_t;

  typedef struct packed {
    logic [7:0] time_100us;
    logic [7:0] threshold;
  } hal_coalesce_t;

  // host dma

  typedef enum logic [1:0] {
    DMA_OK = 2'd0,
    DMA_ERROR = 2'd1,
    DMA_RETIRED = 2'd2
  } hal_dma_resp_e;

  // a request never crosses a 512-byte host address boundary
  typedef struct packed {
    haddr_t addr;
    logic [CHUNK_LEN_W-1:0] length;
    fn_t fn;
  } hal_dma_rd_req_t;

  // beats are host aligned: beat k covers host bytes (addr & ~63) + 64k
  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    hal_dma_resp_e resp;
    logic last;
  } hal_dma_rd_beat_t;

  typedef struct packed {
    haddr_t addr;
    logic [CHUNK_LEN_W-1:0] length;
    fn_t fn;
    logic [DMA_COOKIE_W-1:0] cookie;
  } hal_dma_wr_req_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic last;
  } hal_dma_wr_beat_t;

  typedef struct packed {
    logic [DMA_COOKIE_W-1:0] cookie;
    hal_dma_resp_e resp;
  } hal_dma_wr_rsp_t;

  // back end

  typedef enum logic [1:0] {
    BE_CMD_IO = 2'd0,
    BE_CMD_ABORT_FN = 2'd1
  } hal_be_kind_e;

  typedef struct packed {
    hal_be_kind_e kind;
    tag_t tag;
    fn_t fn;
    logic [7:0] opcode;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [15:0] nlb;
    logic [XFER_LEN_W-1:0] length;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [31:0] cdw12;
    logic [31:0] cdw13;
    logic [31:0] cdw14;
    logic [31:0] cdw15;
    hal_place_t place;
  } hal_be_cmd_t;

  typedef struct packed {
    tag_t tag;
    hal_status_t status;
    logic [31:0] dw0;
  } hal_be_cpl_t;

  // meta_valid marks the beat that holds a block's last data byte, and meta
  // then carries that block's 8 bytes of metadata, byte 0 in bits 7:0
  typedef struct packed {
    logic meta_valid;
    logic [PI_W-1:0] meta;
    logic poison;
    logic [XFER_OFF_W-1:0] offset;
  } hal_be_wr_user_t;

  typedef struct packed {
    logic meta_valid;
    logic [PI_W-1:0] meta;
    logic [XFER_OFF_W-1:0] offset;
  } hal_be_rd_user_t;

  // one beat of a back-end data packet inside the block. meta_chunk: a
  // host-to-device beat of metadata read from the host, lane i holding
  // metadata byte (offset & ~63) + i; no_write: a device-to-host beat whose
  // bytes are not written to the host
  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] keep;
    tag_t tag;
    logic [XFER_OFF_W-1:0] offset;
    logic poison;
    logic last;
    logic meta_valid;
    logic [PI_W-1:0] meta;
    logic meta_chunk;
    logic no_write;
  } hal_be_beat_t;

  // prinfo, cdw12 bits 29:26 of read, write and write zeroes
  typedef struct packed {
    logic pract;
    logic check_guard;
    logic check_app;
    logic check_ref;
  } hal_prinfo_t;

  // command fields of the protection checks, written at dispatch
  typedef struct packed {
    tag_t tag;
    fn_t fn;
    logic meta;
    logic meta_host;
    hal_pi_type_e pi_type;
    hal_prinfo_t prinfo;
    logic [3:0] lbads;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    haddr_t meta_addr;
  } hal_pi_cmd_t;

  // gathered device-to-host metadata write of up to eight blocks, which
  // never crosses a 512-byte host boundary; data[k] is host beat k of the
  // write, host aligned
  typedef struct packed {
    tag_t tag;
    haddr_t addr;
    logic [META_LEN_W-1:0] length;
    logic [1:0][HOST_DATA_W-1:0] data;
  } hal_pi_meta_wr_t;

  // admin data moves between a buffer and a command's data

  typedef enum logic {
    MOVE_TO_HOST = 1'b0,
    MOVE_FROM_HOST = 1'b1
  } hal_move_dir_e;

  typedef enum logic [1:0] {
    MOVE_BUF_MAILBOX = 2'd0,
    MOVE_BUF_APST = 2'd1,
    MOVE_BUF_HMB = 2'd2
  } hal_move_buf_e;

  typedef struct packed {
    tag_t tag;
    hal_move_dir_e dir;
    hal_move_buf_e buffer;
    logic [XFER_LEN_W-1:0] total;
    logic [XFER_OFF_W-1:0] cmd_offset;
    logic [12:0] length;
    logic [5:0] buf_row;
  } hal_move_req_t;

  // features to consumers

  typedef struct packed {
    logic [15:0] tmt1;
    logic [15:0] tmt2;
  } hal_hctm_t;

  typedef struct packed {
    logic set;
    fn_t fn;
    logic [7:0] fid;
    hal_sel_e sel;
    logic sv;
    logic [31:0] cdw11;
  } hal_feat_req_t;

  typedef struct packed {
    hal_status_t status;
    logic [31:0] dw0;
  } hal_feat_rsp_t;

  // host memory buffer

  typedef enum logic [2:0] {
    HMB_SUCCESS = 3'd0,
    HMB_DISABLED = 3'd1,
    HMB_OUT_OF_RANGE = 3'd2,
    HMB_RESTRICTED = 3'd3,
    HMB_HOST_ERROR = 3'd4,
    HMB_ABORTED = 3'd5
  } hal_hmb_status_e;

  // length is 1 to 512 bytes inside one 512-byte window of the offset space
  typedef struct packed {
    logic write;
    logic admin;
    logic [HMB_OFF_W-1:0] offset;
    logic [CHUNK_LEN_W-1:0] length;
    logic [HMB_ID_W-1:0] id;
  } hal_hmb_req_t;

  // lane i holds the byte whose offset is i modulo 64
  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] keep;
    logic last;
  } hal_hmb_wbeat_t;

  typedef struct packed {
    logic [HMB_ID_W-1:0] id;
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] keep;
    hal_hmb_status_e status;
    logic last;
  } hal_hmb_rbeat_t;

  typedef struct packed {
    logic [HMB_ID_W-1:0] id;
    hal_hmb_status_e status;
  } hal_hmb_wrsp_t;

  // set features 0dh of function 0, after the function and save checks
  typedef struct packed {
    tag_t tag;
    logic ehm;
    logic mr;
    logic hmnare;
    logic [31:0] hsize;
    logic [63:0] list_addr;
    logic [31:0] list_count;
  } hal_hmb_set_t;

  // drop: function 0 entered reset, free the tag without a completion
  typedef struct packed {
    tag_t tag;
    logic drop;
    hal_status_t status;
  } hal_hmb_done_t;

  // the enabled buffer as get features reports it, zero while disabled
  typedef struct packed {
    logic ehm;
    logic mr;
    logic hmnare;
    logic [31:0] hsize;
    logic [63:0] list_addr;
    logic [31:0] list_count;
  } hal_hmb_attr_t;

  localparam int unsigned APST_ENTRIES = 32;
  localparam int unsigned APST_ROWS = 4;

  typedef struct packed {
    logic [1:0] reserved;
    logic quiesce;
    logic [1:0] shst;
    logic cfs;
    logic rdy;
    logic en;
  } hal_fn_status_t;

endpackage
