module hal_decode_pi
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [ 1:0] psdt_i,
    input haddr_t              mptr_i,
    input logic         [31:0] cdw10_i,
    input logic                pract_i,
    input logic                check_ref_i,
    input logic         [31:0] cdw14_i,
    input logic                ns_meta_i,
    input hal_pi_type_e        ns_pi_type_i,
    input logic         [ 3:0] ns_lbads_i,
    input logic                read_i,
    input logic                write_i,
    input logic                write_zeroes_i,

    output hal_ctx_pi_t pi_o,
    output logic        meta_walk_o,
    output logic        fail_o,
    output hal_status_t status_o
);

  `include "hal_assert.svh"

  localparam logic [1:0] PsdtSglMeta = 2'b10;

  logic checked;
  logic moves_data;
  logic meta_host;
  logic meta_sgl;
  logic mptr_unaligned;
  logic ref_tag_bad;

  assign checked = read_i || write_i || write_zeroes_i;
  assign moves_data = read_i || write_i;

  // metadata moves unless the block inserts or strips the protection
  assign meta_host = moves_data && ns_meta_i && !(ns_pi_type_i != PI_NONE && pract_i);
  assign meta_sgl = psdt_i == PsdtSglMeta;

  // a contiguous buffer is dword aligned, an sgl descriptor 16-byte aligned
  assign mptr_unaligned = meta_sgl ? mptr_i[3:0] != 4'h0 : mptr_i[1:0] != 2'b00;
  assign ref_tag_bad = checked && ns_pi_type_i == PI_TYPE1 && check_ref_i && cdw14_i != cdw10_i;

  always_comb begin
    pi_o = '0;
    if (checked) begin
      pi_o.meta = ns_meta_i;
      pi_o.meta_host = meta_host;
      pi_o.pi_type = ns_pi_type_i;
      pi_o.lbads = ns_lbads_i;
      pi_o.mptr = meta_host ? mptr_i : '0;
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

  `HAL_ASSERT(fail_status_a, fail_o |-> status_o.sc inside {SC_INVALID_FIELD, SC_INVALID_PI})
  `HAL_ASSERT(meta_walk_host_a, meta_walk_o |-> pi_o.meta_host && pi_o.mptr[3:0] == 4'h0 || fail_o)

endmodule
