module hal_admin_cfg
  import hal_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               access_valid_i,
    input  logic                                               access_write_i,
    input  logic           [ FW_ADDR_W-1:0]                    access_addr_i,
    input  logic           [          31:0]                    access_wdata_i,
    output logic                                               access_done_o,
    output logic           [          31:0]                    access_rdata_o,
    input  hal_fn_status_t [    NUM_FN-1:0]                    fn_status_i,
    input  logic                                               tags_ready_i,
    input  logic                                               mbx_pending_i,
    input  logic                                               evt_pending_i,
    input  logic                                               cpl_tag_error_i,
    input  logic                                               fdp_cfg_error_i,
    input  logic                                               hmb_cfg_error_i,
    output logic                                               fw_irq_o,
    output hal_grant_t     [    NUM_FN-1:0]                    grant_o,
    output hal_quota_t     [    NUM_FN-1:0]                    quota_o,
    output logic           [    NUM_FN-1:0][              7:0] fn_weight_o,
    output hal_ns_t        [    NUM_NS-1:0]                    ns_o,
    output logic           [    NUM_FN-1:0][       NUM_NS-1:0] ns_attach_o,
    output logic           [    NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit_o,
    output logic           [PRESCALE_W-1:0]                    us_prescale_o,
    output logic           [           7:0]                    throttle_rate1_o,
    output logic           [           7:0]                    throttle_rate2_o,
    output logic           [      PS_W-1:0]                    npss_o,
    output logic           [    NUM_PS-1:0]                    ps_nonop_o,
    output logic                                               vwc_present_o,
    output logic                                               shn_ack_valid_o,
    output fn_t                                                shn_ack_fn_o
);

  `include "hal_assert.svh"

  localparam logic [31:0] BlockId = 32'h4841_4C01;
  localparam logic [PRESCALE_W-1:0] PrescaleReset = PRESCALE_W'(359);
  localparam logic [7:0] WeightReset = 8'd1;

  // FW_CFG_ERROR bits
  localparam int unsigned ErrOverlap = 0;
  localparam int unsigned ErrPool = 1;
  localparam int unsigned ErrEnabled = 2;
  localparam int unsigned ErrTagSum = 3;
  localparam int unsigned ErrTagOrder = 4;
  localparam int unsigned ErrSegSum = 5;
  localparam int unsigned ErrSegOrder = 6;
  localparam int unsigned ErrCplTag = 7;
  localparam int unsigned ErrFdp = CFG_ERROR_FDP;
  localparam int unsigned ErrHmb = CFG_ERROR_HMB;
  localparam int unsigned ErrNsFormat = CFG_ERROR_NS_FORMAT;
  localparam int unsigned ErrBits = ErrNsFormat + 1;

  localparam int unsigned FnBlockEnd = 32'(FW_FN_BASE) + NUM_FN * FW_FN_STRIDE;
  localparam int unsigned NsBlockEnd = 32'(FW_NS_BASE) + NUM_NS * FW_NS_STRIDE;
  localparam int unsigned PsBlockEnd = 32'(FW_PS_BASE) + NUM_PS * 4;
  localparam int unsigned RangeWidth = 11;

  typedef enum logic [1:0] {
    StIdle,
    StCheck,
    StCommit
  } state_e;

  typedef logic [RangeWidth-1:0] range_t;

  // a range [base, base + count) meets another, empty ranges meet nothing
  function automatic logic ranges_meet(range_t base_a, range_t count_a, range_t base_b,
                                       range_t count_b);
    return count_a != '0 && count_b != '0 && base_a < base_b + count_b && base_b < base_a + count_a;
  endfunction

  // configuration
  hal_grant_t [NUM_FN-1:0] grant_q;
  hal_quota_t [NUM_FN-1:0] quota_q;
  logic [NUM_FN-1:0][7:0] weight_q;
  hal_ns_t [NUM_NS-1:0] ns_q;
  logic [NUM_FN-1:0][NUM_NS-1:0] attach_q;
  logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit_q;
  logic [PRESCALE_W-1:0] prescale_q;
  logic [7:0] rate1_q;
  logic [7:0] rate2_q;
  logic [PS_W-1:0] npss_q;
  logic [NUM_PS-1:0] nonop_q;
  logic vwc_present_q;
  logic [1:0] irq_enable_q;
  logic [ErrBits-1:0] error_q;
  logic [TAG_CNT_W+4:0] tag_min_sum_q;
  logic [SEG_SLOT_CNT_W+4:0] seg_min_sum_q;

  // access decode
  logic [FW_ADDR_W-1:0] addr;
  logic [31:0] wdata;
  logic fn_access;
  logic [9:0] fn_offset;
  fn_t fn;
  logic [7:0] fn_reg;
  logic ns_access;
  logic [NS_IDX_W-1:0] ns;
  logic [7:0] ns_reg;
  logic ps_access;
  logic [PS_W-1:0] ps;

  assign addr = access_addr_i;
  assign wdata = access_wdata_i;
  assign fn_access = 32'(addr) >= FW_FN_BASE && 32'(addr) < FnBlockEnd;
  assign fn_offset = addr[9:0] - FW_FN_BASE[9:0];
  assign fn = fn_offset[9:6];
  assign fn_reg = {2'b00, fn_offset[5:0]};
  assign ns_access = 32'(addr) >= FW_NS_BASE && 32'(addr) < NsBlockEnd;
  assign ns = addr[7:4];
  assign ns_reg = {4'b0000, addr[3:0]};
  assign ps_access = 32'(addr) >= FW_PS_BASE && 32'(addr) < PsBlockEnd;
  assign ps = addr[6:2];

  // checks of a grant or quota write
  logic grant_write;
  logic sq_write;
  logic cq_write;
  logic vec_write;
  logic tag_write;
  logic seg_write;
  logic format_write;
  range_t new_base;
  range_t new_count;
  range_t pool_size;
  logic overlap;
  logic [ErrBits-1:0] check_errors;
  logic [ErrBits-1:0] check_errors_q;

  assign sq_write = fn_access && fn_reg == FW_FN_SQ_GRANT;
  assign cq_write = fn_access && fn_reg == FW_FN_CQ_GRANT;
  assign vec_write = fn_access && fn_reg == FW_FN_VEC_GRANT;
  assign tag_write = fn_access && fn_reg == FW_FN_TAG_QUOTA;
  assign seg_write = fn_access && fn_reg == FW_FN_SEG_QUOTA;
  assign grant_write = sq_write || cq_write || vec_write;
  assign format_write = ns_access && ns_reg == FW_NS_FORMAT;
  assign new_count = range_t'(wdata[24:16]);
  assign new_base = vec_write ? range_t'(wdata[VEC_W-1:0]) : range_t'(wdata[POOL_IDX_W-1:0]);
  assign pool_size = vec_write ? range_t'(NUM_VECTORS) : range_t'(NUM_POOL_QUEUES);

  always_comb begin
    overlap = 1'b0;
    for (int unsigned g = 0; g < NUM_FN; g++) begin
      if (fn_t'(g) != fn) begin
        if (sq_write) begin
          overlap |= ranges_meet(new_base, new_count, range_t'(grant_q[g].sq_base),
                                 range_t'(grant_q[g].sq_count));
        end
        if (cq_write) begin
          overlap |= ranges_meet(new_base, new_count, range_t'(grant_q[g].cq_base),
                                 range_t'(grant_q[g].cq_count));
        end
        if (vec_write) begin
          overlap |= ranges_meet(new_base, new_count, range_t'(grant_q[g].vec_base),
                                 range_t'(grant_q[g].vec_count));
        end
      end
    end
  end

  logic [TAG_CNT_W-1:0] new_tag_min;
  logic [TAG_CNT_W-1:0] new_tag_max;
  logic [SEG_SLOT_CNT_W-1:0] new_seg_min;
  logic [SEG_SLOT_CNT_W-1:0] new_seg_max;
  logic [TAG_CNT_W+4:0] tag_sum_after;
  logic [SEG_SLOT_CNT_W+4:0] seg_sum_after;

  assign new_tag_min = wdata[TAG_CNT_W-1:0];
  assign new_tag_max = wdata[16+:TAG_CNT_W];
  assign new_seg_min = wdata[SEG_SLOT_CNT_W-1:0];
  assign new_seg_max = wdata[16+:SEG_SLOT_CNT_W];
  assign tag_sum_after = tag_min_sum_q - (TAG_CNT_W + 5)'(quota_q[fn].tag_min) +
                         (TAG_CNT_W + 5)'(new_tag_min);
  assign seg_sum_after = seg_min_sum_q - (SEG_SLOT_CNT_W + 5)'(quota_q[fn].seg_min) +
                         (SEG_SLOT_CNT_W + 5)'(new_seg_min);

  always_comb begin
    check_errors = '0;
    if (access_write_i) begin
      if (grant_write) begin
        check_errors[ErrOverlap] = overlap;
        check_errors[ErrPool] = new_base + new_count > pool_size;
        check_errors[ErrEnabled] = fn_status_i[fn].en || fn_status_i[fn].rdy;
      end
      if (tag_write) begin
        check_errors[ErrTagOrder] = new_tag_min > new_tag_max;
        check_errors[ErrPool] = 32'(new_tag_max) > NUM_TAGS;
        check_errors[ErrTagSum] = 32'(tag_sum_after) > NUM_TAGS;
      end
      if (seg_write) begin
        check_errors[ErrSegOrder] = new_seg_min > new_seg_max;
        check_errors[ErrPool] = 32'(new_seg_max) > NUM_SEG_SLOTS;
        check_errors[ErrSegSum] = 32'(seg_sum_after) > NUM_SEG_SLOTS;
      end
      // protection information needs the 8 metadata bytes of each block
      if (format_write) begin
        check_errors[ErrNsFormat] = wdata[NS_FORMAT_PI+:2] != 2'b00 && !wdata[NS_FORMAT_META];
      end
    end
  end

  // access sequence: check, then commit and answer
  state_e state_q;
  logic [31:0] rdata_q;
  logic [31:0] read_value;
  logic commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      check_errors_q <= '0;
      rdata_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (access_valid_i) begin
            state_q <= StCheck;
          end
        end
        StCheck: begin
          check_errors_q <= check_errors;
          rdata_q <= read_value;
          state_q <= StCommit;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  assign commit = state_q == StCommit && access_write_i && check_errors_q == '0;
  assign access_done_o = state_q == StCommit;
  assign access_rdata_o = rdata_q;

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        quota_q[f] <= '{
            tag_max: TAG_CNT_W'(NUM_TAGS),
            tag_min: '0,
            seg_max: SEG_SLOT_CNT_W'(NUM_SEG_SLOTS),
            seg_min: '0
        };
      end
      weight_q <= {NUM_FN{WeightReset}};
      ns_q <= '0;
      attach_q <= '0;
      rd_limit_q <= '0;
      prescale_q <= PrescaleReset;
      rate1_q <= '0;
      rate2_q <= '0;
      npss_q <= '0;
      nonop_q <= '0;
      vwc_present_q <= 1'b0;
      irq_enable_q <= '0;
      tag_min_sum_q <= '0;
      seg_min_sum_q <= '0;
    end else if (commit) begin
      if (fn_access) begin
        unique case (fn_reg)
          FW_FN_SQ_GRANT: begin
            grant_q[fn].sq_base  <= wdata[POOL_IDX_W-1:0];
            grant_q[fn].sq_count <= wdata[16+:POOL_CNT_W];
          end
          FW_FN_CQ_GRANT: begin
            grant_q[fn].cq_base  <= wdata[POOL_IDX_W-1:0];
            grant_q[fn].cq_count <= wdata[16+:POOL_CNT_W];
          end
          FW_FN_VEC_GRANT: begin
            grant_q[fn].vec_base  <= wdata[VEC_W-1:0];
            grant_q[fn].vec_count <= wdata[16+:VEC_CNT_W];
          end
          FW_FN_TAG_QUOTA: begin
            quota_q[fn].tag_min <= new_tag_min;
            quota_q[fn].tag_max <= new_tag_max;
            tag_min_sum_q <= tag_sum_after;
          end
          FW_FN_SEG_QUOTA: begin
            quota_q[fn].seg_min <= new_seg_min;
            quota_q[fn].seg_max <= new_seg_max;
            seg_min_sum_q <= seg_sum_after;
          end
          FW_FN_WEIGHT: weight_q[fn] <= wdata[7:0];
          FW_FN_NS_ATTACH: attach_q[fn] <= wdata[NUM_NS-1:0];
          FW_FN_RD_LIMIT: rd_limit_q[fn] <= wdata[BE_RD_LIMIT_W-1:0];
          default: ;
        endcase
      end else if (ns_access) begin
        unique case (ns_reg)
          FW_NS_NSZE_LO: ns_q[ns].nsze[31:0] <= wdata;
          FW_NS_NSZE_HI: ns_q[ns].nsze[63:32] <= wdata;
          FW_NS_FORMAT: begin
            ns_q[ns].valid <= wdata[NS_FORMAT_VALID];
            ns_q[ns].pi_type <= hal_pi_type_e'(wdata[NS_FORMAT_PI+:2]);
            ns_q[ns].meta <= wdata[NS_FORMAT_META];
            ns_q[ns].lbads <= wdata[NS_FORMAT_LBADS+:4];
          end
          default: ;
        endcase
      end else if (ps_access) begin
        nonop_q[ps] <= wdata[0];
      end else begin
        unique case (addr)
          FW_IRQ_ENABLE: irq_enable_q <= wdata[1:0];
          FW_US_PRESCALE: prescale_q <= wdata[PRESCALE_W-1:0];
          FW_VWC_PRESENT: vwc_present_q <= wdata[0];
          FW_THROTTLE: begin
            rate1_q <= wdata[7:0];
            rate2_q <= wdata[15:8];
          end
          FW_NPSS: npss_q <= wdata[PS_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // error bits, write one to clear
  logic [ErrBits-1:0] error_clear;
  assign error_clear = access_write_i && addr == FW_CFG_ERROR ? wdata[ErrBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      if (state_q == StCommit) begin
        error_q <= (error_q & ~error_clear) | check_errors_q;
      end
      if (cpl_tag_error_i) begin
        error_q[ErrCplTag] <= 1'b1;
      end
      if (fdp_cfg_error_i) begin
        error_q[ErrFdp] <= 1'b1;
      end
      if (hmb_cfg_error_i) begin
        error_q[ErrHmb] <= 1'b1;
      end
    end
  end

  // shutdown acknowledge pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shn_ack_valid_o <= 1'b0;
      shn_ack_fn_o <= '0;
    end else begin
      shn_ack_valid_o <= commit && fn_access && fn_reg == FW_FN_SHN_ACK;
      shn_ack_fn_o <= fn;
    end
  end

  // register reads
  always_comb begin
    read_value = '0;
    if (fn_access) begin
      unique case (fn_reg)
        FW_FN_SQ_GRANT: read_value = {7'b0, grant_q[fn].sq_count, 8'b0, grant_q[fn].sq_base};
        FW_FN_CQ_GRANT: read_value = {7'b0, grant_q[fn].cq_count, 8'b0, grant_q[fn].cq_base};
        FW_FN_VEC_GRANT: read_value = {7'b0, grant_q[fn].vec_count, 7'b0, grant_q[fn].vec_base};
        FW_FN_TAG_QUOTA: read_value = {5'b0, quota_q[fn].tag_max, 5'b0, quota_q[fn].tag_min};
        FW_FN_SEG_QUOTA: read_value = {9'b0, quota_q[fn].seg_max, 9'b0, quota_q[fn].seg_min};
        FW_FN_WEIGHT: read_value = 32'(weight_q[fn]);
        FW_FN_NS_ATTACH: read_value = 32'(attach_q[fn]);
        FW_FN_RD_LIMIT: read_value = 32'(rd_limit_q[fn]);
        FW_FN_STATUS: read_value = 32'(fn_status_i[fn]);
        default: read_value = '0;
      endcase
    end else if (ns_access) begin
      unique case (ns_reg)
        FW_NS_NSZE_LO: read_value = ns_q[ns].nsze[31:0];
        FW_NS_NSZE_HI: read_value = ns_q[ns].nsze[63:32];
        FW_NS_FORMAT: begin
          read_value[NS_FORMAT_VALID] = ns_q[ns].valid;
          read_value[NS_FORMAT_PI+:2] = ns_q[ns].pi_type;
          read_value[NS_FORMAT_META] = ns_q[ns].meta;
          read_value[NS_FORMAT_LBADS+:4] = ns_q[ns].lbads;
        end
        default: read_value = '0;
      endcase
    end else if (ps_access) begin
      read_value = 32'(nonop_q[ps]);
    end else begin
      unique case (addr)
        FW_ID: read_value = BlockId;
        FW_IRQ_ENABLE: read_value = 32'(irq_enable_q);
        FW_IRQ_STATUS: read_value = {30'b0, evt_pending_i, mbx_pending_i};
        FW_CFG_ERROR: read_value = 32'(error_q);
        FW_US_PRESCALE: read_value = 32'(prescale_q);
        FW_VWC_PRESENT: read_value = 32'(vwc_present_q);
        FW_THROTTLE: read_value = {16'b0, rate2_q, rate1_q};
        FW_NPSS: read_value = 32'(npss_q);
        FW_TAGS_READY: read_value = 32'(tags_ready_i);
        default: read_value = '0;
      endcase
    end
  end

  // firmware interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_irq_o <= 1'b0;
    end else begin
      fw_irq_o <= (mbx_pending_i && irq_enable_q[0]) || (evt_pending_i && irq_enable_q[1]);
    end
  end

  assign grant_o = grant_q;
  assign quota_o = quota_q;
  assign fn_weight_o = weight_q;
  assign ns_o = ns_q;
  assign ns_attach_o = attach_q;
  assign rd_limit_o = rd_limit_q;
  assign us_prescale_o = prescale_q;
  assign throttle_rate1_o = rate1_q;
  assign throttle_rate2_o = rate2_q;
  assign npss_o = npss_q;
  assign ps_nonop_o = nonop_q;
  assign vwc_present_o = vwc_present_q;

  // configuration invariants
  logic [TAG_CNT_W+4:0] tag_min_total;
  logic [SEG_SLOT_CNT_W+4:0] seg_min_total;
  logic grants_disjoint;
  logic ns_pi_meta;

  always_comb begin
    ns_pi_meta = 1'b1;
    for (int unsigned n = 0; n < NUM_NS; n++) begin
      ns_pi_meta &= ns_q[n].pi_type == PI_NONE || ns_q[n].meta;
    end
  end

  always_comb begin
    tag_min_total   = '0;
    seg_min_total   = '0;
    grants_disjoint = 1'b1;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      tag_min_total += (TAG_CNT_W + 5)'(quota_q[f].tag_min);
      seg_min_total += (SEG_SLOT_CNT_W + 5)'(quota_q[f].seg_min);
      for (int unsigned g = f + 1; g < NUM_FN; g++) begin
        grants_disjoint &= !ranges_meet(
            range_t'(grant_q[f].sq_base),
            range_t'(grant_q[f].sq_count),
            range_t'(grant_q[g].sq_base),
            range_t'(grant_q[g].sq_count)
        );
        grants_disjoint &= !ranges_meet(
            range_t'(grant_q[f].cq_base),
            range_t'(grant_q[f].cq_count),
            range_t'(grant_q[g].cq_base),
            range_t'(grant_q[g].cq_count)
        );
        grants_disjoint &= !ranges_meet(
            range_t'(grant_q[f].vec_base),
            range_t'(grant_q[f].vec_count),
            range_t'(grant_q[g].vec_base),
            range_t'(grant_q[g].vec_count)
        );
      end
    end
  end

  `HAL_ASSERT(tag_sum_tracked_a, tag_min_sum_q == tag_min_total)
  `HAL_ASSERT(seg_sum_tracked_a, seg_min_sum_q == seg_min_total)
  `HAL_ASSERT(tag_sum_limit_a, 32'(tag_min_sum_q) <= NUM_TAGS)
  `HAL_ASSERT(seg_sum_limit_a, 32'(seg_min_sum_q) <= NUM_SEG_SLOTS)
  `HAL_ASSERT(grants_disjoint_a, grants_disjoint)
  `HAL_ASSERT(access_held_a, state_q != StIdle |-> access_valid_i)
  `HAL_ASSERT_KNOWN(irq_known_a, fw_irq_o)
  `HAL_ASSERT_KNOWN(shn_ack_known_a, shn_ack_valid_o)
  `HAL_ASSERT_KNOWN(fdp_cfg_error_known_a, fdp_cfg_error_i)
  `HAL_ASSERT(fdp_error_kept_a, fdp_cfg_error_i |=> error_q[ErrFdp])
  `HAL_ASSERT_KNOWN(hmb_cfg_error_known_a, hmb_cfg_error_i)
  `HAL_ASSERT(hmb_error_kept_a, hmb_cfg_error_i |=> error_q[ErrHmb])
  `HAL_ASSERT(ns_pi_meta_a, ns_pi_meta)
  `HAL_COVER(rejected_c, state_q == StCommit && check_errors_q != '0)

endmodule
