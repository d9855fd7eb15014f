module hal_decode_pi
  import hal_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields of the checks are read
    input hal_sqe_t sqe_i,
    input hal_ns_t  ns_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     read_i,
    input logic     write_i,
    input logic     write_zeroes_i,

    output hal_ctx_pi_t pi_o,
    output logic        meta_walk_o,
    output logic        fail_o,
    output hal_status_t status_o
);

  `include "hal_assert.svh"

  localparam int unsigned PrinfoLsb = 26;
  localparam int unsigned PrinfoWidth = $bits(hal_prinfo_t);
  localparam logic [1:0] PsdtSglMeta = 2'b10;

  /* verilator lint_off UNUSEDSIGNAL */
  // only pract and the reference tag check are read here
  hal_prinfo_t prinfo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checked;
  logic moves_data;
  logic meta_host;
  logic meta_sgl;
  logic mptr_unaligned;
  logic ref_tag_bad;

  assign prinfo = hal_prinfo_t'(sqe_i.cdw12[PrinfoLsb+:PrinfoWidth]);
  assign checked = read_i || write_i || write_zeroes_i;
  assign moves_data = read_i || write_i;

  // metadata moves unless the block inserts or strips the protection
  assign meta_host = moves_data && ns_i.meta && !(ns_i.pi_type != PI_NONE && prinfo.pract);
  assign meta_sgl = sqe_i.cdw0.psdt == PsdtSglMeta;

  // a contiguous buffer is dword aligned, an sgl descriptor 16-byte aligned
  assign mptr_unaligned = meta_sgl ? sqe_i.mptr[3:0] != 4'h0 : sqe_i.mptr[1:0] != 2'b00;
  assign ref_tag_bad = checked && ns_i.pi_type == PI_TYPE1 && prinfo.check_ref &&
      sqe_i.cdw14 != sqe_i.cdw10;

  always_comb begin
    pi_o = '0;
    if (checked) begin
      pi_o.meta = ns_i.meta;
      pi_o.meta_host = meta_host;
      pi_o.pi_type = ns_i.pi_type;
      pi_o.lbads = ns_i.lbads;
      pi_o.mptr = meta_host ? sqe_i.mptr : '0;
    end
  end

  assign meta_walk_o = meta_host && meta_sgl;

  always_comb begin
    fail_o   = 1'b1;
    status_o = status_generic(SC_INVALID_FIELD);
    if (meta_host && mptr_unaligned) begin
      status_o = status_generic(SC_INVALID_FIELD);
    end else if (ref_tag_bad) begin
      status_o = status_specific(SC_INVALID_PI);
    end else begin
      fail_o   = 1'b0;
      status_o = STATUS_SUCCESS;
    end
  end

  `HAL_ASSERT_INIT(prinfo_fits_a, PrinfoLsb + PrinfoWidth <= 30)

endmodule
