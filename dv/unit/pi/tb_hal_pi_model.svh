  // crc-16 t10-dif, bytewise from the polynomial, most significant bit first
  function automatic bit [15:0] crc_byte(bit [15:0] crc, byte unsigned value);
    crc ^= {value, 8'h00};
    for (int i = 0; i < 8; i++) begin
      crc = crc[15] ? ((crc << 1) ^ 16'h8BB7) : (crc << 1);
    end
    return crc;
  endfunction

  typedef byte unsigned bytes_t[];

  // the 8 bytes of a block's protection information, byte 0 first
  function automatic bytes_t pi_bytes(bit [15:0] guard, bit [15:0] app_tag, bit [31:0] ref_tag);
    bytes_t result;
    result = new[8];
    result[0] = guard[15:8];
    result[1] = guard[7:0];
    result[2] = app_tag[15:8];
    result[3] = app_tag[7:0];
    result[4] = ref_tag[31:24];
    result[5] = ref_tag[23:16];
    result[6] = ref_tag[15:8];
    result[7] = ref_tag[7:0];
    return result;
  endfunction

  class pi_command;
    tag_t tag;
    fn_t fn;
    bit write;
    bit meta;
    hal_pi_type_e pi_type;
    bit pract;
    bit check_guard;
    bit check_app;
    bit check_ref;
    int lbads;
    bit [31:0] ilbrt;
    bit [15:0] lbat;
    bit [15:0] lbatm;
    longint meta_addr;
    int blocks;
    byte unsigned data[];
    // metadata of each block as the host or the back end holds it
    byte unsigned meta_bytes[];
    bit [15:0] guard[];
    bit meta_poison[];

    function bit meta_host();
      return meta && !(pi_type != PI_NONE && pract);
    endfunction

    function int block_bytes();
      return 1 << lbads;
    endfunction

    function int length();
      return blocks << lbads;
    endfunction

    function bit [31:0] ref_tag(int block);
      return (pi_type == PI_TYPE3) ? ilbrt : ilbrt + 32'(block);
    endfunction

    function hal_pi_cmd_t row();
      hal_pi_cmd_t value;
      value = '0;
      value.tag = tag;
      value.fn = fn;
      value.meta = meta;
      value.meta_host = meta_host();
      value.pi_type = pi_type;
      value.prinfo = '{pract: pract, check_guard: check_guard, check_app: check_app,
                       check_ref: check_ref};
      value.lbads = 4'(lbads);
      value.ilbrt = ilbrt;
      value.lbat = lbat;
      value.lbatm = lbatm;
      value.meta_addr = meta_addr;
      return value;
    endfunction

    // data, correct protection information, then the faults asked for
    function void fill(int corrupt_percent, int escape_percent);
      data = new[length()];
      meta_bytes = new[8 * blocks];
      guard = new[blocks];
      meta_poison = new[(blocks + 7) / 8];
      foreach (data[i]) data[i] = byte'($urandom);
      for (int k = 0; k < blocks; k++) begin
        bytes_t info;
        bit [15:0] crc;
        bit [15:0] app_tag;
        crc = 16'h0000;
        for (int i = 0; i < block_bytes(); i++) crc = crc_byte(crc, data[k*block_bytes()+i]);
        guard[k] = crc;
        app_tag = (lbat & lbatm) | (16'($urandom) & ~lbatm);
        info = pi_bytes(crc, app_tag, ref_tag(k));
        if (pi_type == PI_NONE) begin
          foreach (info[i]) info[i] = byte'($urandom);
        end
        if (chance(escape_percent)) begin
          info[2] = 8'hFF;
          info[3] = 8'hFF;
          if (pi_type == PI_TYPE3 && chance(70)) for (int i = 4; i < 8; i++) info[i] = 8'hFF;
          info[pick(0, 1)] ^= 8'h10;
        end
        if (chance(corrupt_percent)) corrupt(info);
        for (int i = 0; i < 8; i++) meta_bytes[8*k+i] = info[i];
      end
    endfunction

    function void corrupt(ref bytes_t info);
      int field;
      field = pick(0, 2);
      if (field == 0) info[pick(0, 1)] ^= byte'(1 << pick(0, 7));
      else if (field == 1) info[pick(2, 3)] ^= byte'(1 << pick(0, 7));
      else info[pick(4, 7)] ^= byte'(1 << pick(0, 7));
    endfunction

    function void corrupt_block(int block, int field);
      int at;
      at = 8 * block + ((field == 0) ? 1 : (field == 1) ? 3 : 7);
      meta_bytes[at] ^= 8'h01;
      // the escape of the application tag would hide the fault
      if (meta_bytes[8*block+2] == 8'hFF && meta_bytes[8*block+3] == 8'hFF) begin
        meta_bytes[8*block+2] = 8'h00;
        lbatm = 16'h0000;
      end
    endfunction

    // status of block k by the checks of the rules, 0 when it passes
    function byte unsigned check(int block);
      bit [15:0] meta_guard;
      bit [15:0] app_tag;
      bit [31:0] meta_ref;
      int at;
      at = 8 * block;
      meta_guard = {meta_bytes[at], meta_bytes[at+1]};
      app_tag = {meta_bytes[at+2], meta_bytes[at+3]};
      meta_ref = {meta_bytes[at+4], meta_bytes[at+5], meta_bytes[at+6], meta_bytes[at+7]};
      if (pi_type == PI_NONE) return 0;
      if (app_tag == 16'hFFFF && (pi_type != PI_TYPE3 || meta_ref == 32'hFFFF_FFFF)) return 0;
      if (check_guard && meta_guard != guard[block]) return 8'h82;
      if (check_app && ((app_tag & lbatm) != (lbat & lbatm))) return 8'h83;
      if (check_ref && pi_type != PI_TYPE3 && meta_ref != ilbrt + 32'(block)) return 8'h84;
      return 0;
    endfunction

    function byte unsigned first_status();
      for (int k = 0; k < blocks; k++) begin
        if (check(k) != 0) return check(k);
      end
      return 0;
    endfunction
  endclass
