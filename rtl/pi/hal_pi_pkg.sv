package hal_pi_pkg;
  import hal_pkg::*;

  // a transfer offset in 64-byte beats
  localparam int unsigned PI_BEAT_W = XFER_OFF_W - 6;
  // a block index, at most 255 for 512-byte blocks
  localparam int unsigned PI_BLOCK_W = XFER_OFF_W - LBADS_512;

  typedef logic [GUARD_W-1:0] guard_t;
  typedef logic [PI_BEAT_W-1:0] pi_beat_t;
  typedef logic [PI_BLOCK_W-1:0] pi_block_t;

  // table rows, one copy per engine
  typedef struct packed {
    fn_t fn;
    logic meta;
    logic meta_host;
    hal_pi_type_e pi_type;
    hal_prinfo_t prinfo;
    logic block_4k;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
  } pi_h2d_row_t;

  typedef struct packed {
    logic meta;
    logic meta_host;
    hal_pi_type_e pi_type;
    hal_prinfo_t prinfo;
    logic block_4k;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    haddr_t meta_addr;
  } pi_d2h_row_t;

  // prinfo fields that the checks read
  typedef struct packed {
    hal_pi_type_e pi_type;
    logic check_guard;
    logic check_app;
    logic check_ref;
    logic [15:0] lbat;
    logic [15:0] lbatm;
  } pi_rule_t;

  // the 16b guard format, big endian in metadata bytes 0 to 7
  function automatic logic [PI_W-1:0] pi_generate(guard_t guard, logic [15:0] app_tag,
                                                  logic [31:0] ref_tag);
    return {
      ref_tag[7:0],
      ref_tag[15:8],
      ref_tag[23:16],
      ref_tag[31:24],
      app_tag[7:0],
      app_tag[15:8],
      guard[7:0],
      guard[15:8]
    };
  endfunction

  // status of one block's checks, 0 when it passes or is not checked
  function automatic logic [7:0] pi_check(pi_rule_t rule, logic [PI_W-1:0] meta, guard_t guard,
                                          logic [31:0] ref_tag);
    guard_t meta_guard;
    logic [15:0] meta_app_tag;
    logic [31:0] meta_ref_tag;
    logic escape;
    meta_guard = {meta[7:0], meta[15:8]};
    meta_app_tag = {meta[23:16], meta[31:24]};
    meta_ref_tag = {meta[39:32], meta[47:40], meta[55:48], meta[63:56]};
    escape = meta_app_tag == 16'hFFFF &&
        (rule.pi_type != PI_TYPE3 || meta_ref_tag == 32'hFFFF_FFFF);
    if (rule.pi_type == PI_NONE || escape) begin
      return 8'h00;
    end else if (rule.check_guard && meta_guard != guard) begin
      return SC_GUARD_CHECK;
    end else if (rule.check_app && (meta_app_tag & rule.lbatm) != (rule.lbat & rule.lbatm)) begin
      return SC_APP_TAG_CHECK;
    end else if (rule.check_ref && rule.pi_type != PI_TYPE3 && meta_ref_tag != ref_tag) begin
      return SC_REF_TAG_CHECK;
    end
    return 8'h00;
  endfunction

endpackage
