  // flexible data placement: the configuration firmware has written, the
  // handle status the back end has reported, and the expectations of the
  // commands that read them

  typedef logic [PID_W-1:0] pid_q_t[$];

  typedef struct {
    longint unsigned cycle;
    logic [RUAMW_W-1:0] ruamw;
    logic [EARUTR_W-1:0] earutr;
  } ruh_sample_t;

  typedef struct {
    int fn;
    logic [PID_W-1:0] pid;
    logic [31:0] nsid;
    bit must;
    bit seen;
  } fdp_event_t;

  localparam int FDP_HANDLES = FDP_GROUPS * FDP_RUHS;

  // one state of the placement registers, in effect from the cycle its
  // write was issued (start) or at the latest from its response (resp)
  class hal_tb_fdp_ver;
    int index;
    bit enable;
    int nrg;
    int rgif;
    int maxpids;
    int nph[NUM_NS];
    logic [FDP_NS_HANDLES-1:0][RUHID_W-1:0] ruhid[NUM_NS];
    longint unsigned start_cycle;
    longint unsigned resp_cycle;

    function new();
      foreach (ruhid[n]) ruhid[n] = '0;
    endfunction

    function hal_tb_fdp_ver clone();
      hal_tb_fdp_ver copy = new();
      copy.enable = enable;
      copy.nrg = nrg;
      copy.rgif = rgif;
      copy.maxpids = maxpids;
      copy.nph = nph;
      copy.ruhid = ruhid;
      return copy;
    endfunction

    function hal_fdp_copy_t copy(int ns);
      hal_fdp_copy_t value;
      value.nrg = NRG_W'(nrg);
      value.rgif = RGIF_W'(rgif);
      value.row.nph = NPH_W'(nph[ns]);
      value.row.ruhid = ruhid[ns];
      return value;
    endfunction

    function logic [31:0] config_word();
      return {12'h0, 4'(rgif), 5'h0, 3'(nrg), 7'h0, enable};
    endfunction

    function string describe();
      return $sformatf("placement state %0d (enable %0d nrg %0d rgif %0d maxpids %0d)", index,
                       enable, nrg, rgif, maxpids);
    endfunction
  endclass

  class hal_tb_fdp_model;
    hal_tb_fdp_ver versions[$];
    int epoch;
    int staged_nph;
    logic [31:0] staged_ruhid;
    // a write is open from write_reg until write_done
    bit write_open;

    // handle status accepted on be_ruh_*, by group * 16 + ruhid
    ruh_sample_t ruh_hist[FDP_HANDLES][$];

    // commands that the back end or the event check matches
    hal_tb_cmd issued[NUM_FN][$];
    hal_tb_cmd placed[$];
    hal_event_t seen[$];
    bit no_loss;

    // statistics, also read by the cover points
    longint unsigned placed_by_group[FDP_GROUPS];
    longint unsigned invalid_pids;
    longint unsigned status_reads;
    longint unsigned status_longer;
    longint unsigned updates;
    longint unsigned update_invalid;
    longint unsigned lost_total;
    longint unsigned events_total;
    longint unsigned ruh_accepted_count;
    longint unsigned rejected_writes;

    function new();
      reset_all();
    endfunction

    // rst_ni: zero configuration, tables, lost count and handle status
    function void reset_all();
      hal_tb_fdp_ver zero = new();
      epoch++;
      versions.delete();
      zero.index = 0;
      zero.start_cycle = cycle;
      zero.resp_cycle = cycle;
      versions.push_back(zero);
      staged_nph = 0;
      staged_ruhid = '0;
      write_open = 0;
      foreach (ruh_hist[k]) begin
        ruh_sample_t sample;
        sample.cycle = cycle;
        sample.ruamw = '0;
        sample.earutr = '0;
        ruh_hist[k].delete();
        ruh_hist[k].push_back(sample);
      end
      foreach (issued[f]) issued[f].delete();
      placed.delete();
      seen.delete();
    endfunction

    function hal_tb_fdp_ver current();
      return versions[$];
    endfunction

    // a firmware write of the placement region at offset; returns 1 when
    // the specification rejects it. A write that changes the state opens a
    // new version until write_done.
    function bit write_reg(logic [7:0] offset, logic [31:0] data);
      hal_tb_fdp_ver next = current().clone();
      bit rejected = 0;
      bit changed = 0;
      case (offset)
        FW_FDP_CONFIG: begin
          next.enable = data[0];
          next.nrg = int'(data[10:8]);
          next.rgif = int'(data[19:16]);
          rejected = !enabled_ok(next);
          changed = 1;
        end
        FW_FDP_MAXPIDS: begin
          next.maxpids = int'(data[15:0]);
          changed = 1;
        end
        FW_FDP_STAGE_NPH: staged_nph = int'(data[3:0]);
        FW_FDP_STAGE_RUHID: staged_ruhid = data;
        FW_FDP_COMMIT: begin
          int ns = int'(data[3:0]);
          next.nph[ns] = staged_nph;
          next.ruhid[ns] = staged_ruhid;
          rejected = (staged_nph > FDP_NS_HANDLES) || !enabled_ok(next);
          changed = 1;
        end
        FW_FDP_LOST_EVENTS: events_cleared();
        default: ;
      endcase
      if (rejected) rejected_writes++;
      if (changed && !rejected) begin
        next.index = versions.size();
        next.start_cycle = cycle;
        next.resp_cycle = '1;
        versions.push_back(next);
        write_open = 1;
      end
      return rejected;
    endfunction

    function void write_done();
      if (write_open) versions[$].resp_cycle = cycle;
      write_open = 0;
    endfunction

    static function bit enabled_ok(hal_tb_fdp_ver ver);
      if (!ver.enable) return 1;
      if (ver.nrg == 0 || ver.nrg > FDP_GROUPS || ver.rgif > 13 || ver.nrg > (1 << ver.rgif))
        return 0;
      foreach (ver.nph[n]) if (ver.nph[n] == 0) return 0;
      return 1;
    endfunction

    // the version a command submitted at cycle t sees at the earliest
    function int version_at(longint unsigned t);
      for (int v = versions.size() - 1; v > 0; v--) if (versions[v].resp_cycle <= t) return v;
      return 0;
    endfunction

    // versions a tracked command may have read at decode, given what it
    // has been seen to do up to cycle upto
    function void candidates(hal_tb_cmd cmd, longint unsigned upto, ref hal_tb_fdp_ver list[$]);
      list.delete();
      if (cmd.fdp_epoch != epoch) return;
      for (int v = cmd.fdp_first; v < versions.size(); v++)
        if ((v == cmd.fdp_first || versions[v].start_cycle <= upto) && !cmd.fdp_excluded.exists(v))
          list.push_back(versions[v]);
    endfunction

    function void exclude_others(hal_tb_cmd cmd, hal_tb_fdp_ver list[$], bit keep[int]);
      foreach (list[i]) if (!keep.exists(list[i].index)) cmd.fdp_excluded[list[i].index] = 1;
    endfunction

    // pid resolution for a namespace copy
    static function bit pid_valid(hal_fdp_copy_t copy, logic [PID_W-1:0] pid,
                                  output logic [FDP_GROUP_W-1:0] group,
                                  output logic [RUHID_W-1:0] ruhid);
      int handle_bits = PID_W - int'(copy.rgif);
      int g = (copy.rgif == 0) ? 0 : int'(pid >> handle_bits);
      int h = int'(pid & PID_W'((1 << handle_bits) - 1));
      group = '0;
      ruhid = '0;
      if (g >= int'(copy.nrg) || h >= int'(copy.row.nph) || h >= FDP_NS_HANDLES) return 0;
      group = FDP_GROUP_W'(g);
      ruhid = copy.row.ruhid[h];
      return 1;
    endfunction

    static function logic [15:0] xlate(hal_fdp_copy_t copy, logic [PID_W-1:0] pid);
      hal_ruh_xlate_t value = '0;
      value.valid = pid_valid(copy, pid, value.group, value.ruhid);
      return value;
    endfunction

    // back-end place of a command under a version; invalid is set for a
    // placed write whose identifier is not valid
    static function hal_place_t place_of(hal_tb_fdp_ver ver, hal_sqe_t s, output bit invalid);
      hal_place_t place = '0;
      hal_fdp_copy_t copy;
      logic [3:0] dtype = s.cdw12[23:20];
      invalid = 0;
      if (!(s.cdw0.opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) || !ver.enable) return place;
      if (s.nsid == 0 || s.nsid > NUM_NS) return place;
      copy = ver.copy(int'(s.nsid) - 1);
      place.valid = 1;
      place.ruhid = copy.row.ruhid[0];
      if (dtype == DTYPE_PLACEMENT) begin
        logic [FDP_GROUP_W-1:0] group;
        logic [RUHID_W-1:0] ruhid;
        if (pid_valid(copy, s.cdw13[31:16], group, ruhid)) begin
          place.host_pid = 1;
          place.group = group;
          place.ruhid = ruhid;
        end else invalid = 1;
      end
      return place;
    endfunction

    // the reclaim unit handle status data of a namespace, with the handle
    // values last accepted; length L bytes
    function byte_q_t status_expected(hal_tb_fdp_ver ver, int ns, int length);
      byte_q_t bytes;
      hal_fdp_copy_t copy = ver.copy(ns);
      for (int i = 0; i < length; i++) begin
        int handle;
        logic [7:0] value = static_byte(copy, i, handle);
        if (handle >= 0) value = dynamic_byte(ruh_hist[handle][$], i);
        bytes.push_back(value);
      end
      return bytes;
    endfunction

    // byte i of the status data that does not depend on handle status;
    // handle is the handle of an EARUTR or RUAMW byte, else -1
    static function logic [7:0] static_byte(hal_fdp_copy_t copy, int i, output int handle);
      int count = int'(copy.nrg) * int'(copy.row.nph);
      int k;
      int at;
      int g;
      int h;
      logic [15:0] pid;
      handle = -1;
      if (i < 14) return 8'h00;
      if (i < 16) return (i == 14) ? count[7:0] : count[15:8];
      k = (i - 16) / FDP_DESC_BYTES;
      at = (i - 16) % FDP_DESC_BYTES;
      if (k >= count) return 8'h00;
      g = k / int'(copy.row.nph);
      h = k % int'(copy.row.nph);
      pid = (16'(g) << (PID_W - int'(copy.rgif))) | 16'(h);
      case (at)
        0: return pid[7:0];
        1: return pid[15:8];
        2: return {4'h0, copy.row.ruhid[h]};
        3: return 8'h00;
        default:
        if (at < 16) begin
          handle = g * FDP_RUHS + int'(copy.row.ruhid[h]);
          return 8'h00;
        end
      endcase
      return 8'h00;
    endfunction

    static function logic [7:0] dynamic_byte(ruh_sample_t sample, int i);
      int at = (i - 16) % FDP_DESC_BYTES;
      if (at < 8) return sample.earutr[8*(at-4)+:8];
      return sample.ruamw[8*(at-8)+:8];
    endfunction

    // values of a handle held at some time in [from, upto]: the last one
    // accepted at or before from, and every one accepted after it
    function void ruh_allowed(int handle, longint unsigned from, longint unsigned upto,
                              ref ruh_sample_t list[$]);
      int i = ruh_hist[handle].size() - 1;
      list.delete();
      while (i > 0 && ruh_hist[handle][i].cycle > from) begin
        if (ruh_hist[handle][i].cycle <= upto) list.push_front(ruh_hist[handle][i]);
        i--;
      end
      list.push_front(ruh_hist[handle][i]);
    endfunction

    // an update as sampled on the accepting edge of be_ruh_*
    function void ruh_accepted(hal_ruh_update_t update);
      ruh_sample_t sample;
      sample.cycle = cycle;
      sample.ruamw = update.ruamw;
      sample.earutr = update.earutr;
      ruh_hist[int'(update.group) * FDP_RUHS + int'(update.ruhid)].push_back(sample);
      ruh_accepted_count++;
    endfunction

    function ruh_sample_t ruh_last(int group, int ruhid);
      return ruh_hist[group * FDP_RUHS + ruhid][$];
    endfunction

    // events

    function void event_seen(hal_event_t evt);
      seen.push_back(evt);
      events_total++;
    endfunction

    function void events_cleared();
      placed.delete();
      seen.delete();
    endfunction

    // the command registry that the back end matches its commands against
    function void register(hal_tb_cmd cmd);
      logic [7:0] opc = cmd.sqe.cdw0.opc;
      if (cmd.admin || !(opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES, OPC_IO_MGMT_RECV,
                                     OPC_IO_MGMT_SEND}))
        return;
      cmd.fdp_track = 1;
      cmd.fdp_epoch = epoch;
      cmd.fdp_first = version_at(cycle);
      cmd.fdp_excluded.delete();
      cmd.fdp_be_seen = 0;
      if (opc != OPC_IO_MGMT_RECV) issued[cmd.fn].push_back(cmd);
      if (opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES} && cmd.sqe.cdw12[23:20] == DTYPE_PLACEMENT)
        placed.push_back(cmd);
    endfunction

    function void unregister(hal_tb_cmd cmd);
      int found[$];
      if (!cmd.fdp_track) return;
      found = issued[cmd.fn].find_first_index(x) with (x == cmd);
      if (found.size() > 0) issued[cmd.fn].delete(found[0]);
    endfunction
  endclass
