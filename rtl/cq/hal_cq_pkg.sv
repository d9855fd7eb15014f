package hal_cq_pkg;
  import hal_pkg::*;

  // place of an entry in its function's write order
  typedef logic [TAG_W-1:0] cq_seq_t;

  // what a rewrite of a retired entry needs again
  typedef struct packed {
    qptr_t   slot;
    logic    phase;
    qptr_t   sqhd;
    cq_seq_t seq;
  } cq_slot_t;

  // what the write response needs
  typedef struct packed {
    fn_t   fn;
    qidx_t cq;
    vec_t  vector;
    logic  ien;
  } cq_notice_t;

  typedef struct packed {
    hal_dma_wr_req_t req;
    hal_cqe_t        cqe;
  } cq_entry_t;

endpackage
