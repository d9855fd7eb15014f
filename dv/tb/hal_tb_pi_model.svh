  // protection information: the guard, the 16b Guard layout of a block's 8
  // metadata bytes, the checks and the metadata of every block

  typedef enum int {
    PI_FIELD_GUARD,
    PI_FIELD_APP,
    PI_FIELD_REF
  } pi_field_e;

  class hal_tb_pi_model;
    logic [15:0] crc_table[256];
    // metadata of blocks written since reset, by block_key
    logic [63:0] stored[u64];
    bit unknown[u64];
    // bits flipped in the metadata that the back end returns for a block
    logic [63:0] fault[u64];
    logic [63:0] fresh_cache[u64];

    // the table is built bit by bit from the polynomial, MSB first
    function new();
      for (int b = 0; b < 256; b++) begin
        logic [15:0] crc = 16'(b) << 8;
        for (int i = 0; i < 8; i++) crc = crc[15] ? ((crc << 1) ^ GUARD_POLY) : (crc << 1);
        crc_table[b] = crc;
      end
    endfunction

    static function u64 block_key(int ns, u64 lba);
      return (u64'(ns) << 56) | (lba & 64'h00FF_FFFF_FFFF_FFFF);
    endfunction

    function logic [15:0] crc_byte(logic [15:0] crc, logic [7:0] value);
      return (crc << 8) ^ crc_table[crc[15:8] ^ value];
    endfunction

    function logic [15:0] crc_bytes(byte_q_t bytes);
      logic [15:0] crc = '0;
      foreach (bytes[i]) crc = crc_byte(crc, bytes[i]);
      return crc;
    endfunction

    // metadata byte i sits in bits 8i + 7:8i; guard, application tag and
    // reference tag are big endian in bytes 0-1, 2-3 and 4-7
    static function logic [63:0] pack(logic [15:0] guard, logic [15:0] app, logic [31:0] ref_tag);
      logic [63:0] value;
      value[7:0] = guard[15:8];
      value[15:8] = guard[7:0];
      value[23:16] = app[15:8];
      value[31:24] = app[7:0];
      value[39:32] = ref_tag[31:24];
      value[47:40] = ref_tag[23:16];
      value[55:48] = ref_tag[15:8];
      value[63:56] = ref_tag[7:0];
      return value;
    endfunction

    static function logic [15:0] guard_of(logic [63:0] value);
      return {value[7:0], value[15:8]};
    endfunction

    static function logic [15:0] app_of(logic [63:0] value);
      return {value[23:16], value[31:24]};
    endfunction

    static function logic [31:0] ref_of(logic [63:0] value);
      return {value[39:32], value[47:40], value[55:48], value[63:56]};
    endfunction

    // bits of a field in the packed metadata
    static function logic [63:0] field_mask(pi_field_e field);
      case (field)
        PI_FIELD_GUARD: return 64'h0000_0000_0000_FFFF;
        PI_FIELD_APP: return 64'h0000_0000_FFFF_0000;
        default: return 64'hFFFF_FFFF_0000_0000;
      endcase
    endfunction

    static function logic [31:0] ref_for(int pi_type, logic [31:0] ilbrt, int k);
      return (pi_type == 3) ? ilbrt : ilbrt + 32'(k);
    endfunction

    // status code of one block's checks, 0 when it passes or is not checked
    static function logic [7:0] check_block(int pi_type, hal_prinfo_t prinfo, logic [63:0] value,
                                            logic [15:0] crc, logic [31:0] ilbrt, int k,
                                            logic [15:0] lbat, logic [15:0] lbatm);
      logic [15:0] app = app_of(value);
      logic [31:0] ref_tag = ref_of(value);
      if (pi_type == 0) return 8'h00;
      if (pi_type != 3 && app == 16'hFFFF) return 8'h00;
      if (pi_type == 3 && app == 16'hFFFF && ref_tag == 32'hFFFF_FFFF) return 8'h00;
      if (prinfo.check_guard && guard_of(value) != crc) return SC_GUARD_CHECK;
      if (prinfo.check_app && (app & lbatm) != (lbat & lbatm)) return SC_APP_TAG_CHECK;
      if (prinfo.check_ref && pi_type != 3 && ref_tag != ilbrt + 32'(k)) return SC_REF_TAG_CHECK;
      return 8'h00;
    endfunction

    // a never-written block holds the data pattern of hal_tb_media and
    // formatted PI: application tag 0000h and its LBA as reference tag
    function logic [63:0] fresh(int ns, u64 lba, int lbads);
      u64 index = block_key(ns, lba);
      byte_q_t bytes;
      if (fresh_cache.exists(index)) return fresh_cache[index];
      for (u64 a = lba << lbads; a < (lba + 1) << lbads; a += 64) begin
        line_t line_value = hal_tb_media::fresh_line(hal_tb_media::key(ns, a));
        for (int i = 0; i < 64; i++) bytes.push_back(line_value[8*i+:8]);
      end
      fresh_cache[index] = pack(crc_bytes(bytes), 16'h0000, lba[31:0]);
      return fresh_cache[index];
    endfunction

    // metadata that the testbench back end stores for a block of Write
    // Zeroes: formed PI with PRACT set, the escape value with PRACT clear,
    // zeros without PI
    static function logic [63:0] zeroes(int pi_type, hal_prinfo_t prinfo, logic [31:0] ilbrt,
                                        logic [15:0] lbat, int k);
      if (pi_type == 0) return '0;
      if (!prinfo.pract) return '1;
      return pack(16'h0000, lbat, ref_for(pi_type, ilbrt, k));
    endfunction

    function logic [63:0] golden(int ns, u64 lba, int lbads);
      u64 index = block_key(ns, lba);
      return stored.exists(index) ? stored[index] : fresh(ns, lba, lbads);
    endfunction

    // what the back end returns for a block, with a requested fault
    function logic [63:0] returned(int ns, u64 lba, int lbads, logic [63:0] value);
      u64 index = block_key(ns, lba);
      return fault.exists(index) ? value ^ fault[index] : value;
    endfunction

    function void put(int ns, u64 lba, logic [63:0] value);
      stored[block_key(ns, lba)] = value;
      unknown.delete(block_key(ns, lba));
    endfunction

    function void corrupt(int ns, u64 lba, pi_field_e field, logic [63:0] bits = '1);
      fault[block_key(ns, lba)] = bits & field_mask(field);
    endfunction

    // a Write reads the metadata of blocks 8j to 8j + 7 before any data of
    // block 8j; called for every host read beat that touches a buffer
    function void note_read(hal_tb_region region, u64 first, u64 last);
      hal_tb_cmd cmd = region.cmd;
      u64 low = (first > region.base) ? first : region.base;
      u64 high = (last < region.base + region.size - 1) ? last : region.base + region.size - 1;
      int offset = 0;
      if (cmd == null || !cmd.meta_host || cmd.dir != DIR_H2D || cmd.meta_region == null || low > high)
        return;
      if (region.kind == RG_META) begin
        for (u64 a = low; a <= high; a++) cmd.meta_read[int'((a - cmd.meta_addr) / META_GROUP_BYTES)]++;
        return;
      end
      foreach (cmd.data_regions[i]) begin
        if (cmd.data_regions[i] == region) break;
        offset += int'(cmd.data_regions[i].size);
      end
      offset += int'(low - region.base);
      for (int b = offset >> cmd.meta_lbads; b <= (offset + int'(high - low)) >> cmd.meta_lbads; b++) begin
        int group = b / META_GROUP_BLOCKS;
        int left = cmd.meta_blocks - META_GROUP_BLOCKS * group;
        int need = PI_BYTES * ((left < META_GROUP_BLOCKS) ? left : META_GROUP_BLOCKS);
        if (!cmd.meta_read.exists(group) || cmd.meta_read[group] < need) begin
          tb_error($sformatf("%s: data of block %0d read at %h before the metadata of its group (%0d of %0d bytes)",
                             cmd.describe(), b, low, cmd.meta_read.exists(group) ? cmd.meta_read[group] : 0,
                             need));
          cmd.meta_read[group] = need;
        end
      end
    endfunction

    function void heal(int ns, u64 lba);
      fault.delete(block_key(ns, lba));
    endfunction
  endclass
