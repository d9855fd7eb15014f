package hal_arb_pkg;
  import hal_pkg::*;

  // pool slots, then the admin SQ of the selected function
  localparam int unsigned ARB_SLOTS = NUM_POOL_QUEUES + 1;
  localparam int unsigned ARB_SLOT_W = $clog2(ARB_SLOTS);
  localparam int unsigned ARB_CLASSES = 4;
  localparam int unsigned ARB_WEIGHTED_CLASSES = 3;
  localparam int unsigned ARB_CREDIT_W = 8;
  localparam int unsigned ARB_CLASS_CREDIT_W = 9;
  localparam int unsigned ARB_PICK_INDEX_W = $clog2(MAX_PICK);

  typedef logic [ARB_SLOT_W-1:0] slot_t;
  typedef logic [PICK_CNT_W-1:0] count_t;
  typedef logic [ARB_CREDIT_W-1:0] credit_t;
  typedef logic [ARB_CLASS_CREDIT_W-1:0] class_credit_t;
  typedef logic [1:0] lane_t;

  localparam slot_t ARB_ADMIN_SLOT = slot_t'(NUM_POOL_QUEUES);
  localparam count_t ARB_MAX_PICK = count_t'(MAX_PICK);

  function automatic credit_t weight_of(logic [7:0] weight);
    return (weight == '0) ? credit_t'(1) : weight;
  endfunction

  // weighted classes are high, medium and low, stored at class minus one
  function automatic class_credit_t class_weight_of(logic [7:0] hpw, logic [7:0] mpw,
                                                    logic [7:0] lpw, int unsigned index);
    case (index)
      0: return class_credit_t'(hpw) + class_credit_t'(1);
      1: return class_credit_t'(mpw) + class_credit_t'(1);
      default: return class_credit_t'(lpw) + class_credit_t'(1);
    endcase
  endfunction

endpackage
