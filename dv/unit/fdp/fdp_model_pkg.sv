package fdp_model_pkg;
  import hal_pkg::*;

  localparam int HeaderBytes = 16;
  localparam int DescriptorBytes = 32;
  localparam int NoDescriptor = -1;
  localparam int StatusByte = -1;

  // placement region registers, from the firmware interface tables
  class fdp_reg_model;
    bit enable;
    int nrg;
    int rgif;
    int maxpids;
    int stage_nph;
    bit [31:0] stage_ruhid;
    int nph[NUM_NS];
    bit [31:0] ruhid[NUM_NS];
    longint unsigned lost;

    function new();
      clear();
    endfunction

    function void clear();
      enable = 0;
      nrg = 0;
      rgif = 0;
      maxpids = 0;
      stage_nph = 0;
      stage_ruhid = 0;
      lost = 0;
      foreach (nph[n]) begin
        nph[n]   = 0;
        ruhid[n] = 0;
      end
    endfunction

    function bit config_allowed(bit new_enable, int new_nrg, int new_rgif);
      if (!new_enable) return 1;
      if (new_nrg == 0 || new_nrg > 4 || new_rgif > 13) return 0;
      if (new_nrg > (1 << new_rgif)) return 0;
      foreach (nph[n]) begin
        if (nph[n] == 0) return 0;
      end
      return 1;
    endfunction

    function bit commit_allowed();
      if (stage_nph > 8) return 0;
      if (enable && stage_nph == 0) return 0;
      return 1;
    endfunction

    // returns 1 when the write is rejected
    function bit write(int offset, bit [31:0] data);
      case (offset)
        'h00: begin
          if (!config_allowed(data[0], int'(data[10:8]), int'(data[19:16]))) return 1;
          enable = data[0];
          nrg = int'(data[10:8]);
          rgif = int'(data[19:16]);
        end
        'h04: maxpids = int'(data[15:0]);
        'h08: stage_nph = int'(data[3:0]);
        'h0C: stage_ruhid = data;
        'h10: begin
          if (!commit_allowed()) return 1;
          nph[data[3:0]]   = stage_nph;
          ruhid[data[3:0]] = stage_ruhid;
        end
        'h14: lost = 0;
        default: ;
      endcase
      return 0;
    endfunction

    function bit [31:0] read(int offset);
      if (offset >= 'h80 && offset < 'h100) begin
        int n;
        n = (offset - 'h80) / 8;
        return (offset % 8 == 4) ? ruhid[n] : 32'(nph[n]);
      end
      case (offset)
        'h00: return {12'h000, 4'(rgif), 5'h00, 3'(nrg), 7'h00, enable};
        'h04: return 32'(maxpids);
        'h08: return 32'(stage_nph);
        'h0C: return stage_ruhid;
        'h14: return 32'(lost);
        default: return 0;
      endcase
    endfunction

    function void lose_event();
      if (lost != 64'hFFFF_FFFF) lost++;
    endfunction
  endclass

  function automatic int descriptor_count(hal_fdp_copy_t copy);
    return int'(copy.nrg) * int'(copy.row.nph);
  endfunction

  function automatic int structure_bytes(hal_fdp_copy_t copy);
    return HeaderBytes + DescriptorBytes * descriptor_count(copy);
  endfunction

  function automatic int pid_of(hal_fdp_copy_t copy, int group, int handle);
    longint value;
    value = (longint'(group) << (16 - int'(copy.rgif))) + longint'(handle);
    return int'(value % 65536);
  endfunction

  // byte o of the Reclaim Unit Handle Status data. Returns StatusByte for an
  // EARUTR or RUAMW byte, whose value depends on the handle's status; then
  // descriptor and index name it.
  function automatic int structure_byte(hal_fdp_copy_t copy, int o, output int descriptor,
                                        output int index);
    int count;
    int group;
    int handle;
    int pid;
    count = descriptor_count(copy);
    descriptor = NoDescriptor;
    index = 0;
    if (o < 14) return 0;
    if (o == 14) return count % 256;
    if (o == 15) return count / 256;
    if (o >= structure_bytes(copy)) return 0;
    descriptor = (o - HeaderBytes) / DescriptorBytes;
    index = (o - HeaderBytes) % DescriptorBytes;
    group = descriptor / int'(copy.row.nph);
    handle = descriptor % int'(copy.row.nph);
    pid = pid_of(copy, group, handle);
    case (index)
      0: return pid % 256;
      1: return pid / 256;
      2: return int'(copy.row.ruhid[handle]);
      3: return 0;
      4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15: return StatusByte;
      default: return 0;
    endcase
  endfunction

  // self-checking status values: EARUTR names the handle and a serial
  // number, and RUAMW is derived from both, so a mix of two updates shows
  function automatic logic [EARUTR_W-1:0] check_earutr(int group, int ruhid, int serial);
    return {2'(group), 4'(ruhid), 2'b01, 24'(serial)};
  endfunction

  function automatic logic [RUAMW_W-1:0] check_ruamw(logic [EARUTR_W-1:0] earutr);
    logic [31:0] mixed;
    mixed = earutr * 32'h9E37_79B1;
    return {mixed ^ 32'h5A5A_0F0F, ~earutr ^ 32'h1234_5678};
  endfunction

  function automatic bit status_consistent(int group, int ruhid, logic [EARUTR_W-1:0] earutr,
                                           logic [RUAMW_W-1:0] ruamw);
    if (earutr == '0 && ruamw == '0) return 1;
    if (earutr[31:30] != 2'(group) || earutr[29:26] != 4'(ruhid) || earutr[25:24] != 2'b01) begin
      return 0;
    end
    return ruamw == check_ruamw(earutr);
  endfunction

endpackage
