module hal_decode
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entries
    input  logic         sqe_valid_i,
    output logic         sqe_ready_o,
    input  hal_sqe_msg_t sqe_i,

    // configuration
    input hal_ns_t      [NUM_NS-1:0]             ns_i,
    input logic         [NUM_FN-1:0][NUM_NS-1:0] ns_attach_i,
    input logic         [NUM_FN-1:0][       3:0] cc_mps_i,
    input hal_fdp_cfg_t                          fdp_cfg_i,
    input hal_fdp_row_t [NUM_NS-1:0]             fdp_rows_i,

    // free tags
    input  logic tag_valid_i,
    output logic tag_ready_o,
    input  tag_t tag_i,

    // context write
    output logic     ctx_wr_valid_o,
    output tag_t     ctx_wr_tag_o,
    output hal_ctx_t ctx_wr_o,

    // routes
    output logic           cpl_valid_o,
    input  logic           cpl_ready_i,
    output hal_cpl_req_t   cpl_o,
    output logic           disp_valid_o,
    input  logic           disp_ready_i,
    output hal_tag_msg_t   disp_o,
    output logic           walk_valid_o,
    input  logic           walk_ready_i,
    output hal_tag_msg_t   walk_o,
    output logic           admin_valid_o,
    input  logic           admin_ready_i,
    output hal_admin_cmd_t admin_o,

    // invalid placement identifiers
    output logic           fdp_evt_valid_o,
    output hal_fdp_event_t fdp_evt_o
);

  `include "hal_assert.svh"

  // slba + nlb - nsze needs two bits above the 64-bit operands
  localparam int unsigned LbaWidth = HOST_ADDR_W + 2;
  localparam int unsigned LbaLowWidth = 33;
  localparam int unsigned LbaHighWidth = LbaWidth - LbaLowWidth;
  // 4096 << 15 is the largest page a 4-bit CC.MPS can name
  localparam int unsigned PageWidth = MIN_PAGE_SHIFT + 16;
  localparam int unsigned FullLengthWidth = 32;
  localparam int unsigned BlockCountWidth = 17;

  // entry fields
  localparam int unsigned NlbWidth = 16;
  localparam int unsigned NrWidth = 8;
  localparam int unsigned MoWidth = 8;
  localparam int unsigned NpidLsb = 16;
  localparam int unsigned NpidWidth = 16;
  localparam int unsigned NumdWidth = 32;
  localparam int unsigned DtypeLsb = 20;
  localparam int unsigned DtypeWidth = 4;
  localparam int unsigned DspecLsb = 16;
  localparam int unsigned DspecWidth = PID_W;

  // bytes per unit of each count, as shifts
  localparam int unsigned RangeShift = 4;
  localparam int unsigned DwordShift = 2;
  localparam int unsigned PidShift = 1;

  // a NUMD of 2^15 or more is past MDTS, so its length saturates instead of wrapping
  localparam int unsigned NumdLengthWidth = $clog2(MDTS_BYTES) - DwordShift;

  typedef logic [LbaWidth-1:0] lba_t;
  typedef logic [PageWidth-1:0] page_t;
  typedef logic [FullLengthWidth-1:0] full_length_t;

  typedef enum logic [1:0] {
    ROUTE_CPL,
    ROUTE_DISP,
    ROUTE_WALK,
    ROUTE_ADMIN
  } route_e;

  typedef struct packed {
    logic fuse_bad;
    logic admin;
    logic aer;
    logic [1:0] psdt;
    logic opcode_ok;
    logic lba_checked;
    logic ns_ok;
    logic flush_all;
    logic has_data;
    hal_dir_e dir;
    logic mgmt_none;
    logic placement_field_bad;
    logic placement_disabled;
    logic too_many_pids;
    logic update;
    logic update_odd;
    logic prp1_unaligned;
    logic prp2_page_offset;
    logic prp2_list_unaligned;
  } checks_t;

  logic active_q;

  // stage registers
  logic s1_valid_q;
  hal_sqe_msg_t s1_msg_q;
  tag_t s1_tag_q;

  logic s2_valid_q;
  hal_sqe_msg_t s2_msg_q;
  tag_t s2_tag_q;
  checks_t s2_checks_q;
  logic [3:0] s2_mps_q;
  logic [LbaHighWidth-1:0] s2_lba_sum_q;
  logic [LbaHighWidth-1:0] s2_lba_carry_q;
  logic s2_lba_low_carry_q;
  full_length_t s2_length_q;
  page_t s2_page_q;
  page_t s2_seg0_q;
  hal_ctx_pi_t s2_pi_q;
  logic s2_meta_walk_q;
  logic s2_pi_fail_q;
  hal_status_t s2_pi_status_q;

  logic s3_valid_q;
  logic s3_routing_q;
  logic s3_pid_event_q;
  hal_fdp_event_t s3_event_q;
  tag_t s3_tag_q;
  route_e s3_route_q;
  hal_status_t s3_status_q;
  hal_ctx_t s3_ctx_q;
  hal_sqe_t s3_sqe_q;

  logic accept;
  logic s1_move;
  logic s2_move;
  logic s2_free;
  logic s3_free;
  logic route_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // intake, one entry and one tag together
  assign sqe_ready_o = active_q && !s1_valid_q && tag_valid_i;
  assign tag_ready_o = active_q && !s1_valid_q && sqe_valid_i;
  assign accept = sqe_valid_i && sqe_ready_o;

  // pipeline flow
  assign s3_free = !s3_valid_q || route_fire;
  assign s2_move = s2_valid_q && s3_free;
  assign s2_free = !s2_valid_q || s2_move;
  assign s1_move = s1_valid_q && s2_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      s3_routing_q <= 1'b0;
    end else begin
      if (accept) begin
        s1_valid_q <= 1'b1;
      end else if (s1_move) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_move) begin
        s2_valid_q <= 1'b1;
      end else if (s2_move) begin
        s2_valid_q <= 1'b0;
      end
      if (s2_move) begin
        s3_valid_q   <= 1'b1;
        s3_routing_q <= 1'b0;
      end else begin
        if (route_fire) begin
          s3_valid_q <= 1'b0;
        end
        s3_routing_q <= s3_valid_q && !route_fire;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_msg_q <= sqe_i;
      s1_tag_q <= tag_i;
    end
  end

  // stage 1: field checks, namespace lookup, low half of the range sum
  /* verilator lint_off UNUSEDSIGNAL */
  // the entry passes whole to the next stage, only some fields are checked here
  hal_sqe_t s1_sqe;
  /* verilator lint_on UNUSEDSIGNAL */
  fn_t s1_fn;
  logic [7:0] s1_opcode;
  logic [63:0] s1_slba;
  logic [NlbWidth-1:0] s1_nlb;
  logic [NS_IDX_W-1:0] s1_ns_index;
  hal_ns_t s1_ns;
  logic [3:0] s1_mps;
  checks_t s1_checks;
  logic s1_read;
  logic s1_write;
  logic s1_write_zeroes;
  logic s1_dsm;
  logic s1_flush;
  logic s1_mgmt_recv;
  logic s1_mgmt_send;
  logic s1_mgmt;
  logic [MoWidth-1:0] s1_mo;
  logic s1_mo_none;
  logic s1_mo_ruh;
  logic s1_ruh_status;
  logic s1_ruh_update;
  logic s1_placed_opcode;
  logic [DtypeWidth-1:0] s1_dtype;
  logic [NpidWidth-1:0] s1_npid;
  logic [NumdWidth-1:0] s1_numd;
  logic [DspecWidth-1:0] s1_dspec;
  lba_t lba_a;
  lba_t lba_b;
  lba_t lba_c;
  lba_t lba_sum;
  lba_t lba_carry;
  logic [LbaLowWidth:0] lba_low;
  logic [BlockCountWidth-1:0] s1_blocks;
  full_length_t s1_rw_length;
  full_length_t s1_dsm_length;
  full_length_t s1_status_length;
  full_length_t s1_update_length;
  full_length_t s1_length;
  page_t s1_page;
  page_t s1_page_mask;
  page_t s1_prp1_offset;

  assign s1_sqe = s1_msg_q.sqe;
  assign s1_fn = s1_msg_q.fn;
  assign s1_opcode = s1_sqe.cdw0.opc;
  assign s1_slba = {s1_sqe.cdw11, s1_sqe.cdw10};
  assign s1_nlb = s1_sqe.cdw12[NlbWidth-1:0];
  assign s1_ns_index = NS_IDX_W'(s1_sqe.nsid - 32'd1);
  assign s1_ns = ns_i[s1_ns_index];
  assign s1_mps = cc_mps_i[s1_fn];

  assign s1_read = s1_opcode == OPC_IO_READ;
  assign s1_write = s1_opcode == OPC_IO_WRITE;
  assign s1_write_zeroes = s1_opcode == OPC_IO_WRITE_ZEROES;
  assign s1_dsm = s1_opcode == OPC_IO_DSM;
  assign s1_flush = s1_opcode == OPC_IO_FLUSH;
  assign s1_mgmt_recv = s1_opcode == OPC_IO_MGMT_RECV;
  assign s1_mgmt_send = s1_opcode == OPC_IO_MGMT_SEND;
  assign s1_mgmt = s1_mgmt_recv || s1_mgmt_send;
  assign s1_placed_opcode = s1_write || s1_write_zeroes;

  // placement fields
  assign s1_mo = s1_sqe.cdw10[MoWidth-1:0];
  assign s1_mo_none = s1_mo == IO_MGMT_MO_NONE;
  assign s1_mo_ruh = s1_mo == IO_MGMT_MO_RUH;
  assign s1_ruh_status = s1_mgmt_recv && s1_mo_ruh;
  assign s1_ruh_update = s1_mgmt_send && s1_mo_ruh;
  assign s1_dtype = s1_sqe.cdw12[DtypeLsb+:DtypeWidth];
  assign s1_dspec = s1_sqe.cdw13[DspecLsb+:DspecWidth];
  assign s1_npid = s1_sqe.cdw10[NpidLsb+:NpidWidth];
  assign s1_numd = s1_sqe.cdw11[NumdWidth-1:0];

  // transfer length
  assign s1_blocks = BlockCountWidth'(s1_nlb) + BlockCountWidth'(1);
  assign s1_rw_length = full_length_t'(s1_blocks) << s1_ns.lbads;
  assign s1_dsm_length = (full_length_t'(s1_sqe.cdw10[NrWidth-1:0]) + full_length_t'(1)) <<
      RangeShift;
  assign s1_status_length = (s1_numd[NumdWidth-1:NumdLengthWidth] != '0) ? '1 :
      (full_length_t'(s1_numd[NumdLengthWidth-1:0]) + full_length_t'(1)) << DwordShift;
  assign s1_update_length = (full_length_t'(s1_npid) + full_length_t'(1)) << PidShift;

  always_comb begin
    s1_length = '0;
    if (s1_read || s1_write) begin
      s1_length = s1_rw_length;
    end else if (s1_dsm) begin
      s1_length = s1_dsm_length;
    end else if (s1_ruh_status) begin
      s1_length = s1_status_length;
    end else if (s1_ruh_update) begin
      s1_length = s1_update_length;
    end
  end

  // page geometry
  assign s1_page = page_t'(1) << (MIN_PAGE_SHIFT + 32'(s1_mps));
  assign s1_page_mask = s1_page - page_t'(1);
  assign s1_prp1_offset = page_t'(s1_sqe.dptr1) & s1_page_mask;

  always_comb begin
    s1_checks.fuse_bad = s1_sqe.cdw0.fuse != 2'b00;
    s1_checks.admin = s1_msg_q.sq >= qidx_t'(ADMIN_QIDX_BASE);
    s1_checks.aer = s1_checks.admin && s1_opcode == OPC_ADM_ASYNC_EVENT;
    s1_checks.psdt = s1_sqe.cdw0.psdt;
    s1_checks.opcode_ok = s1_read || s1_write || s1_write_zeroes || s1_dsm || s1_flush || s1_mgmt;
    s1_checks.lba_checked = s1_read || s1_write || s1_write_zeroes;
    s1_checks.ns_ok = s1_sqe.nsid != 32'd0 && s1_sqe.nsid <= 32'(NUM_NS) &&
        s1_ns.valid && ns_attach_i[s1_fn][s1_ns_index];
    s1_checks.flush_all = s1_flush && s1_sqe.nsid == 32'hFFFF_FFFF;
    s1_checks.has_data = s1_read || s1_write || s1_dsm || s1_ruh_status || s1_ruh_update;
    s1_checks.dir = (s1_read || s1_ruh_status) ? DIR_D2H :
        (s1_write || s1_dsm || s1_ruh_update) ? DIR_H2D : DIR_NONE;
    s1_checks.mgmt_none = s1_mgmt && s1_mo_none;
    s1_checks.placement_field_bad = (s1_placed_opcode && !(s1_dtype == DTYPE_NONE ||
        (s1_dtype == DTYPE_PLACEMENT && fdp_cfg_i.enable))) ||
        (s1_mgmt && !s1_mo_none && !s1_mo_ruh);
    s1_checks.placement_disabled = (s1_ruh_status || s1_ruh_update) && !fdp_cfg_i.enable;
    s1_checks.too_many_pids = s1_ruh_update && s1_npid >= fdp_cfg_i.maxpids;
    // an sgl walk or an odd block could end a write packet inside an update identifier
    s1_checks.update = s1_ruh_update;
    s1_checks.update_odd = s1_ruh_update && s1_sqe.dptr1[0];
    s1_checks.prp1_unaligned = s1_sqe.dptr1[1:0] != 2'b00;
    s1_checks.prp2_page_offset = (page_t'(s1_sqe.dptr2) & s1_page_mask) != '0;
    s1_checks.prp2_list_unaligned = s1_sqe.dptr2[2:0] != 3'b000;
  end

  // slba + nlb - nsze, reduced to two rows and added in two halves
  assign lba_a = lba_t'(s1_slba);
  assign lba_b = lba_t'(s1_nlb);
  assign lba_c = ~lba_t'(s1_ns.nsze);
  assign lba_sum = lba_a ^ lba_b ^ lba_c;
  assign lba_carry = ((lba_a & lba_b) | (lba_a & lba_c) | (lba_b & lba_c)) << 1;

  assign lba_low = {1'b0, lba_sum[LbaLowWidth-1:0]} + {1'b0, lba_carry[LbaLowWidth-1:0]} +
      (LbaLowWidth + 1)'(1);

  // metadata and protection fields, checks 17 to 19
  localparam int unsigned PrinfoLsb = 26;

  logic s1_io;
  /* verilator lint_off UNUSEDSIGNAL */
  // the guard and application tag checks act in hal_pi
  hal_prinfo_t s1_prinfo;
  /* verilator lint_on UNUSEDSIGNAL */
  hal_ctx_pi_t s1_pi;
  logic s1_meta_walk;
  logic s1_pi_fail;
  hal_status_t s1_pi_status;

  assign s1_io = !s1_checks.admin;
  assign s1_prinfo = hal_prinfo_t'(s1_sqe.cdw12[PrinfoLsb+:$bits(hal_prinfo_t)]);

  hal_decode_pi u_pi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psdt_i        (s1_sqe.cdw0.psdt),
      .mptr_i        (s1_sqe.mptr),
      .cdw10_i       (s1_sqe.cdw10),
      .pract_i       (s1_prinfo.pract),
      .check_ref_i   (s1_prinfo.check_ref),
      .cdw14_i       (s1_sqe.cdw14),
      .ns_meta_i     (s1_ns.meta),
      .ns_pi_type_i  (s1_ns.pi_type),
      .ns_lbads_i    (s1_ns.lbads),
      .read_i        (s1_io && s1_read),
      .write_i       (s1_io && s1_write),
      .write_zeroes_i(s1_io && s1_write_zeroes),
      .pi_o          (s1_pi),
      .meta_walk_o   (s1_meta_walk),
      .fail_o        (s1_pi_fail),
      .status_o      (s1_pi_status)
  );

  // placement lookup, configuration read once here for the whole command
  hal_fdp_copy_t s2_fdp_copy;
  hal_place_t s2_place_lookup;
  logic s2_pid_invalid;

  hal_decode_place u_place (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (s1_move),
      .write_i      (s1_placed_opcode && !s1_checks.admin),
      .dtype_i      (s1_dtype),
      .pid_i        (s1_dspec),
      .ns_i         (s1_ns_index),
      .cfg_i        (fdp_cfg_i),
      .rows_i       (fdp_rows_i),
      .copy_o       (s2_fdp_copy),
      .place_o      (s2_place_lookup),
      .pid_invalid_o(s2_pid_invalid)
  );

  always_ff @(posedge clk_i) begin
    if (s1_move) begin
      s2_msg_q <= s1_msg_q;
      s2_tag_q <= s1_tag_q;
      s2_checks_q <= s1_checks;
      s2_mps_q <= s1_mps;
      s2_lba_sum_q <= lba_sum[LbaWidth-1:LbaLowWidth];
      s2_lba_carry_q <= lba_carry[LbaWidth-1:LbaLowWidth];
      s2_lba_low_carry_q <= lba_low[LbaLowWidth];
      s2_length_q <= s1_length;
      s2_page_q <= s1_page;
      s2_seg0_q <= s1_page - s1_prp1_offset;
      s2_pi_q <= s1_pi;
      s2_meta_walk_q <= s1_meta_walk;
      s2_pi_fail_q <= s1_pi_fail;
      s2_pi_status_q <= s1_pi_status;
    end
  end

  // stage 2: range result, size and data pointer form, first failure wins
  hal_sqe_t s2_sqe;
  logic [LbaHighWidth-1:0] lba_high;
  logic lba_out_of_range;
  logic too_long;
  logic [XFER_LEN_W-1:0] s2_length;
  /* verilator lint_off UNUSEDSIGNAL */
  // the address goes to the context as dptr1
  hal_sgl_desc_t sgl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] sgl_type;
  logic [3:0] sgl_subtype;
  logic fits_prp1;
  logic fits_prp2_page;
  hal_status_t s2_base_status;
  hal_form_e s2_base_form;
  hal_status_t s2_status;
  hal_form_e s2_form;
  route_e s2_route;
  hal_ctx_t s2_ctx;

  assign s2_sqe = s2_msg_q.sqe;
  assign lba_high = s2_lba_sum_q + s2_lba_carry_q + LbaHighWidth'(s2_lba_low_carry_q);
  assign lba_out_of_range = !lba_high[LbaHighWidth-1];
  assign too_long = s2_length_q > full_length_t'(MDTS_BYTES);
  assign s2_length = XFER_LEN_W'(s2_length_q);
  assign sgl = hal_sgl_desc_t'({s2_sqe.dptr2, s2_sqe.dptr1});
  assign sgl_type = sgl.sgl_id[7:4];
  assign sgl_subtype = sgl.sgl_id[3:0];
  assign fits_prp1 = page_t'(s2_length) <= s2_seg0_q;
  assign fits_prp2_page = (PageWidth + 1)'(s2_length) <=
      (PageWidth + 1)'(s2_seg0_q) + (PageWidth + 1)'(s2_page_q);

  always_comb begin
    s2_base_status = STATUS_SUCCESS;
    s2_base_form   = FORM_NONE;
    // Admin commands take their FUSE and PSDT checks in hal_admin, so that
    // every completion of an admin CQ leaves hal_admin in completion order.
    if (s2_checks_q.admin) begin
      s2_base_form = FORM_PRP1;
    end else if (s2_checks_q.fuse_bad) begin
      s2_base_status = status_generic(SC_INVALID_FIELD);
    end else if (!s2_checks_q.opcode_ok) begin
      s2_base_status = status_generic(SC_INVALID_OPCODE);
    end else if (!s2_checks_q.ns_ok && !s2_checks_q.flush_all) begin
      s2_base_status = status_generic(SC_INVALID_NAMESPACE);
    end else if (s2_checks_q.lba_checked && lba_out_of_range) begin
      s2_base_status = status_generic(SC_LBA_OUT_OF_RANGE);
    end else if (too_long) begin
      s2_base_status = status_generic(SC_INVALID_FIELD);
    end else if (s2_checks_q.placement_field_bad) begin
      s2_base_status = status_generic(SC_INVALID_FIELD);
    end else if (s2_checks_q.placement_disabled) begin
      s2_base_status = status_generic(SC_FDP_DISABLED);
    end else if (s2_checks_q.too_many_pids) begin
      s2_base_status = status_generic(SC_INVALID_FIELD);
    end else if (s2_checks_q.psdt == 2'b11) begin
      s2_base_status = status_generic(SC_INVALID_FIELD);
    end else if (s2_checks_q.has_data) begin
      if (s2_checks_q.psdt != 2'b00) begin
        if (sgl_type == SGL_TYPE_DATA_BLOCK && sgl_subtype == SGL_SUBTYPE_ADDRESS) begin
          if (sgl.length < s2_length_q) begin
            s2_base_status = status_generic(SC_DATA_SGL_LENGTH_INVALID);
          end else if (s2_checks_q.update_odd) begin
            s2_base_status = status_generic(SC_INVALID_FIELD);
          end else begin
            s2_base_form = FORM_SGL_BLOCK;
          end
        end else if ((sgl_type == SGL_TYPE_SEGMENT || sgl_type == SGL_TYPE_LAST_SEGMENT) &&
                     sgl_subtype == SGL_SUBTYPE_ADDRESS) begin
          if (s2_checks_q.update) begin
            s2_base_status = status_generic(SC_INVALID_FIELD);
          end else begin
            s2_base_form = FORM_SGL_WALK;
          end
        end else begin
          s2_base_status = status_generic(SC_SGL_TYPE_INVALID);
        end
      end else if (s2_checks_q.prp1_unaligned) begin
        s2_base_status = status_generic(SC_PRP_OFFSET_INVALID);
      end else if (fits_prp1) begin
        s2_base_form = FORM_PRP1;
      end else if (fits_prp2_page) begin
        if (s2_checks_q.prp2_page_offset) begin
          s2_base_status = status_generic(SC_PRP_OFFSET_INVALID);
        end else begin
          s2_base_form = FORM_PRP2_PAGE;
        end
      end else if (s2_checks_q.prp2_list_unaligned) begin
        s2_base_status = status_generic(SC_PRP_OFFSET_INVALID);
      end else begin
        s2_base_form = FORM_PRP_LIST;
      end
    end
  end

  // the metadata and protection checks come last
  always_comb begin
    s2_status = s2_base_status;
    s2_form   = s2_base_form;
    if (s2_base_status == STATUS_SUCCESS && s2_pi_fail_q) begin
      s2_status = s2_pi_status_q;
      s2_form   = FORM_NONE;
    end
  end

  always_comb begin
    if (s2_status != STATUS_SUCCESS) begin
      s2_route = ROUTE_CPL;
    end else if (s2_checks_q.admin) begin
      s2_route = ROUTE_ADMIN;
    end else if (s2_checks_q.mgmt_none) begin
      s2_route = ROUTE_CPL;
    end else if (s2_form == FORM_PRP_LIST || s2_form == FORM_SGL_WALK || s2_meta_walk_q) begin
      s2_route = ROUTE_WALK;
    end else begin
      s2_route = ROUTE_DISP;
    end
  end

  // context: failed commands and admin commands carry no transfer and no placement
  logic s2_passed;
  logic s2_transfer;
  logic s2_pid_event;
  hal_fdp_event_t s2_event;

  assign s2_passed = s2_status == STATUS_SUCCESS;
  assign s2_transfer = s2_passed && !s2_checks_q.admin && s2_checks_q.has_data;
  assign s2_pid_event = s2_passed && s2_pid_invalid;
  assign s2_event.fn = s2_msg_q.fn;
  assign s2_event.ns = s2_sqe.nsid[NS_IDX_W-1:0] - NS_IDX_W'(1);
  assign s2_event.pid = s2_sqe.cdw13[DspecLsb+:DspecWidth];

  always_comb begin
    s2_ctx.cpl.fn = s2_msg_q.fn;
    s2_ctx.cpl.sq = s2_msg_q.sq;
    s2_ctx.cpl.host_qid = s2_msg_q.host_qid;
    s2_ctx.cpl.cqidx = s2_msg_q.cqidx;
    s2_ctx.cpl.cid = s2_sqe.cdw0.cid;
    s2_ctx.cpl.admin = s2_checks_q.admin;
    s2_ctx.cpl.aer = s2_checks_q.aer;

    s2_ctx.be.fn = s2_msg_q.fn;
    s2_ctx.be.opcode = s2_sqe.cdw0.opc;
    s2_ctx.be.nsid = s2_sqe.nsid;
    s2_ctx.be.cdw10 = s2_sqe.cdw10;
    s2_ctx.be.cdw11 = s2_sqe.cdw11;
    s2_ctx.be.cdw12 = s2_sqe.cdw12;
    s2_ctx.be.cdw13 = s2_sqe.cdw13;
    s2_ctx.be.cdw14 = s2_sqe.cdw14;
    s2_ctx.be.cdw15 = s2_sqe.cdw15;
    s2_ctx.be.dir = s2_transfer ? s2_checks_q.dir : DIR_NONE;
    s2_ctx.be.length = s2_transfer ? s2_length : '0;
    s2_ctx.be.place = s2_passed ? s2_place_lookup : '0;
    s2_ctx.be.fdp = s2_fdp_copy;
    s2_ctx.be.pi = s2_passed ? s2_pi_q : '0;

    s2_ctx.data.fn = s2_msg_q.fn;
    s2_ctx.data.dir = s2_ctx.be.dir;
    s2_ctx.data.form = s2_form;
    s2_ctx.data.mps = s2_mps_q;
    s2_ctx.data.length = s2_ctx.be.length;
    s2_ctx.data.dptr1 = s2_sqe.dptr1;
    s2_ctx.data.dptr2 = s2_sqe.dptr2;
    s2_ctx.data.meta = s2_ctx.be.pi.meta_host;
    s2_ctx.data.meta_walk = s2_passed && s2_meta_walk_q;
    s2_ctx.data.lbads = s2_ctx.be.pi.lbads;
  end

  always_ff @(posedge clk_i) begin
    if (s2_move) begin
      s3_tag_q <= s2_tag_q;
      s3_route_q <= s2_route;
      s3_status_q <= s2_status;
      s3_ctx_q <= s2_ctx;
      s3_sqe_q <= s2_sqe;
      s3_event_q <= s2_event;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_pid_event_q <= 1'b0;
    end else if (s2_move) begin
      s3_pid_event_q <= s2_pid_event;
    end
  end

  // stage 3: context write, then the route one cycle later
  assign ctx_wr_valid_o = s3_valid_q && !s3_routing_q;
  assign ctx_wr_tag_o = s3_tag_q;
  assign ctx_wr_o = s3_ctx_q;

  assign cpl_valid_o = s3_routing_q && s3_route_q == ROUTE_CPL;
  assign disp_valid_o = s3_routing_q && s3_route_q == ROUTE_DISP;
  assign walk_valid_o = s3_routing_q && s3_route_q == ROUTE_WALK;
  assign admin_valid_o = s3_routing_q && s3_route_q == ROUTE_ADMIN;

  assign route_fire = (cpl_valid_o && cpl_ready_i) || (disp_valid_o && disp_ready_i) ||
      (walk_valid_o && walk_ready_i) || (admin_valid_o && admin_ready_i);

  assign cpl_o = '{tag: s3_tag_q, status: s3_status_q, dw0: '0};
  assign disp_o = '{tag: s3_tag_q, fn: s3_ctx_q.cpl.fn};
  assign walk_o = '{tag: s3_tag_q, fn: s3_ctx_q.cpl.fn};
  assign admin_o = '{tag: s3_tag_q, fn: s3_ctx_q.cpl.fn, sqe: s3_sqe_q};

  // one event per command, with its context write
  assign fdp_evt_valid_o = ctx_wr_valid_o && s3_pid_event_q;
  assign fdp_evt_o = s3_event_q;

  // handshakes
  `HAL_ASSERT_KNOWN(sqe_ready_known_a, sqe_ready_o)
  `HAL_ASSERT_KNOWN(tag_ready_known_a, tag_ready_o)
  `HAL_ASSERT_KNOWN(ctx_wr_valid_known_a, ctx_wr_valid_o)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(disp_valid_known_a, disp_valid_o)
  `HAL_ASSERT_KNOWN(walk_valid_known_a, walk_valid_o)
  `HAL_ASSERT_KNOWN(admin_valid_known_a, admin_valid_o)
  `HAL_ASSERT(cpl_stable_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  `HAL_ASSERT(disp_stable_a, disp_valid_o && !disp_ready_i |=> disp_valid_o && $stable(disp_o))
  `HAL_ASSERT(walk_stable_a, walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(walk_o))
  `HAL_ASSERT(admin_stable_a, admin_valid_o && !admin_ready_i |=> admin_valid_o && $stable(admin_o))
  `HAL_ASSERT(ctx_wr_known_a, ctx_wr_valid_o |-> !$isunknown({ctx_wr_tag_o, ctx_wr_o}))

  // invariants
  `HAL_ASSERT(tag_with_entry_a, (sqe_valid_i && sqe_ready_o) == (tag_valid_i && tag_ready_o))
  `HAL_ASSERT(one_route_a, $onehot0({cpl_valid_o, disp_valid_o, walk_valid_o, admin_valid_o}))
  `HAL_ASSERT(ctx_before_route_a, ctx_wr_valid_o |=> $onehot
                                  ({cpl_valid_o, disp_valid_o, walk_valid_o, admin_valid_o})
                                  && s3_tag_q == $past(ctx_wr_tag_o))
  `HAL_ASSERT(route_after_ctx_a, s3_routing_q |-> s3_valid_q)
  `HAL_ASSERT(error_has_no_transfer_a,
              cpl_valid_o |-> s3_ctx_q.data.form == FORM_NONE && s3_ctx_q.data.length == '0)
  `HAL_ASSERT(walk_form_a,
              walk_valid_o |-> s3_ctx_q.data.form inside {FORM_PRP_LIST, FORM_SGL_WALK} ||
                               (s3_ctx_q.data.form == FORM_SGL_BLOCK && s3_ctx_q.data.meta_walk))
  `HAL_ASSERT(meta_walk_sgl_a, ctx_wr_valid_o && s3_ctx_q.data.meta_walk |->
                               s3_ctx_q.data.meta && s3_ctx_q.data.form inside
                               {FORM_SGL_BLOCK, FORM_SGL_WALK})
  `HAL_ASSERT(meta_mptr_aligned_a, ctx_wr_valid_o && s3_ctx_q.data.meta |->
                                   s3_ctx_q.be.pi.mptr[1:0] == 2'b00 &&
                                   (!s3_ctx_q.data.meta_walk || s3_ctx_q.be.pi.mptr[3:0] == 4'h0))
  `HAL_ASSERT(length_limit_a,
              disp_valid_o || walk_valid_o |-> 32'(s3_ctx_q.data.length) <= MDTS_BYTES)

  // placement
  hal_place_t s3_place;
  logic s3_placed_write;
  logic s3_default_place;
  logic s3_mgmt_none;

  assign s3_place = s3_ctx_q.be.place;
  assign s3_placed_write = !s3_ctx_q.cpl.admin && s3_status_q == STATUS_SUCCESS &&
      s3_ctx_q.be.opcode inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES};
  assign s3_default_place = s3_place.valid && !s3_place.host_pid && s3_place.group == '0;
  assign s3_mgmt_none = !s3_ctx_q.cpl.admin && s3_ctx_q.be.cdw10[MoWidth-1:0] == IO_MGMT_MO_NONE &&
      s3_ctx_q.be.opcode inside {OPC_IO_MGMT_RECV, OPC_IO_MGMT_SEND};

  `HAL_ASSERT_KNOWN(fdp_evt_valid_known_a, fdp_evt_valid_o)
  `HAL_ASSERT(fdp_evt_known_a, fdp_evt_valid_o |-> !$isunknown(fdp_evt_o))
  `HAL_ASSERT(fdp_evt_once_a, fdp_evt_valid_o |=> !fdp_evt_valid_o)
  `HAL_ASSERT(fdp_evt_placed_a, fdp_evt_valid_o |-> s3_placed_write && s3_default_place)
  `HAL_ASSERT(place_only_writes_a, ctx_wr_valid_o && !s3_placed_write |-> s3_place == '0)
  `HAL_ASSERT(place_host_pid_a, ctx_wr_valid_o && s3_place.host_pid |-> s3_place.valid)
  `HAL_ASSERT(cpl_success_a, cpl_valid_o && s3_status_q == STATUS_SUCCESS |-> s3_mgmt_none)
  `HAL_COVER(back_to_back_c, accept && s3_valid_q && route_fire)
  `HAL_COVER(pid_event_back_to_back_c, fdp_evt_valid_o && $past(fdp_evt_valid_o, 2))

endmodule
