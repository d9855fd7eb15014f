module hal_tb_backend
  import hal_pkg::*;
  import hal_tb_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   cmd_valid_i,
  output logic                   cmd_ready_o,
  input  hal_be_cmd_t            cmd_i,
  output logic                   cpl_valid_o,
  input  logic                   cpl_ready_i,
  output hal_be_cpl_t            cpl_o,
  input  logic                   wr_tvalid_i,
  output logic                   wr_tready_o,
  input  logic [HOST_DATA_W-1:0] wr_tdata_i,
  input  logic [HOST_STRB_W-1:0] wr_tkeep_i,
  input  logic [      TAG_W-1:0] wr_tid_i,
  input  hal_be_wr_user_t        wr_tuser_i,
  input  logic                   wr_tlast_i,
  output logic                   rd_tvalid_o,
  input  logic                   rd_tready_i,
  output logic [HOST_DATA_W-1:0] rd_tdata_o,
  output logic [HOST_STRB_W-1:0] rd_tkeep_o,
  output logic [      TAG_W-1:0] rd_tid_o,
  output hal_be_rd_user_t        rd_tuser_o,
  output logic                   rd_tlast_o,
  output logic                   credit_valid_o,
  output logic [BE_CREDIT_W-1:0] credit_count_o,
  output logic                   ruh_valid_o,
  input  logic                   ruh_ready_i,
  output hal_ruh_update_t        ruh_o,
  input  logic [     NUM_FN-1:0] flr_done_i
);

  typedef enum int {
    TS_FREE,
    TS_WAIT,
    TS_RECEIVE,
    TS_SEND,
    TS_COMPLETE,
    TS_PRESENTED,
    TS_DRAIN,
    TS_TAIL
  } tag_state_e;

  typedef struct {
    tag_state_e state;
    hal_be_cmd_t cmd;
    int ns;
    int lbads;
    u64 byte_base;
    int length;
    int limit;
    int offset;
    bit poisoned;
    hal_status_t status;
    longint unsigned ready_cycle;
    longint unsigned accept_cycle;
    bit aborted;
    int ruh_pending;
    bit early;
    hal_tb_cmd updates[$];
    logic [7:0] update_bytes[int];
    bit meta;
    bit poison_seen;
  } tag_t_;

  typedef struct {
    hal_ruh_update_t update;
    int tag;
  } ruh_item_t;

  hal_tb_media media;

  // knobs
  int unsigned latency_min = 50;
  int unsigned latency_max = 300;
  int unsigned cpl_delay_max = 20;
  int unsigned cmd_ready_pct = 100;
  int unsigned wr_ready_pct = 100;
  int unsigned rd_gap_pct = 0;
  int unsigned cpl_gap_pct = 0;
  int unsigned credit_delay_min = 2;
  int unsigned credit_delay_max = 30;
  int unsigned initial_credits = 16;
  int unsigned max_packet_units = 4;
  int unsigned min_packet_units = 1;
  bit abort_fast = 1;
  // an aborted function's tags are completed no sooner than this after the abort
  int unsigned abort_latency = 0;
  // error injection by (namespace, slba): status and bytes moved before it
  hal_status_t error_status[u64];
  int error_after[u64];
  bit seen_slba[u64];
  // cdw13 of each completion accepted by the block, in order
  logic [31:0] cpl_order[$];
  // with cpl_hold set, completions wait until a test releases them one at a
  // time, by (namespace, slba) as error_key gives it
  bit cpl_hold;
  u64 cpl_release[$];
  // reclaim units: a unit starts with ru_size blocks and an EARUTR of
  // earutr_start, which falls by one every earutr_period cycles
  longint unsigned ru_size = 4096;
  int unsigned earutr_start = 100000;
  int unsigned earutr_period = 1000;
  // gaps in be_ruh_valid, and a report of a random handle every
  // ruh_report_period cycles (0 = none)
  int unsigned ruh_gap_pct = 0;
  int unsigned ruh_report_period = 0;
  // an update that has taken at least this many bytes at a packet end, and
  // has more to come, completes with success at once and takes the rest of
  // its data afterwards (0 = after all its data)
  int unsigned update_early_bytes = 0;

  // metadata of every block written, by hal_tb_pi_model::block_key
  logic [63:0] meta_store[u64];
  // per (namespace, slba) of a write: the first poisoned packet, as offsets
  // [start, end), and whether an unpoisoned packet followed it
  int poison_start[u64];
  int poison_end[u64];
  bit clean_after_poison[u64];
  bit packet_poison;
  int packet_start;
  longint unsigned meta_beats;

  // statistics
  longint unsigned commands;
  longint unsigned completions;
  longint unsigned wr_packets;
  longint unsigned wr_bytes;
  longint unsigned rd_bytes;
  longint unsigned aborts;
  longint unsigned abort_cycle[NUM_FN];
  int abort_count[NUM_FN];
  int unsigned max_tags_busy;
  longint unsigned rd_outstanding[NUM_FN];
  longint unsigned rd_outstanding_max[NUM_FN];

  tag_t_ tags[NUM_TAGS];
  int credits_at_block;
  longint unsigned credit_due[$];
  int packet_tag;
  int packet_cursor;
  int packet_bytes;
  bit packet_open;
  int send_tag;
  int send_start;
  int send_end;
  int busy[$];
  int tags_busy;
  logic [RUAMW_W-1:0] ru_ruamw[FDP_HANDLES];
  logic [EARUTR_W-1:0] ru_earutr[FDP_HANDLES];
  ruh_item_t ruh_queue[$];
  longint unsigned ruh_offered;
  longint unsigned ruh_moves;
  longint unsigned ruh_invalid;
  longint unsigned update_ids;
  longint unsigned early_updates;
  longint unsigned tail_beats;
  int tails_open;

  // an update for a test to inject; queued updates go out back to back in
  // order, and those queued during reset from the first cycle after it, so
  // the first is accepted in the first cycle the block is ready
  function automatic void ruh_inject(int group, int ruhid, logic [RUAMW_W-1:0] ruamw,
                                     logic [EARUTR_W-1:0] earutr);
    ruh_item_t item;
    item.update.group = FDP_GROUP_W'(group);
    item.update.ruhid = RUHID_W'(ruhid);
    item.update.ruamw = ruamw;
    item.update.earutr = earutr;
    item.tag = -1;
    ruh_queue.push_back(item);
  endfunction

  function automatic int ruh_pending_count();
    return ruh_queue.size();
  endfunction

  // the back end's own state of a handle, reported on behalf of a tag
  function automatic void ruh_report(int handle, int tag);
    ruh_item_t item;
    item.update.group = FDP_GROUP_W'(handle / FDP_RUHS);
    item.update.ruhid = RUHID_W'(handle % FDP_RUHS);
    item.update.ruamw = ru_ruamw[handle];
    item.update.earutr = ru_earutr[handle];
    item.tag = tag;
    if (tag >= 0) tags[tag].ruh_pending++;
    ruh_queue.push_back(item);
  endfunction

  function automatic void ru_new_unit(int handle);
    ru_ruamw[handle] = ru_size;
    ru_earutr[handle] = earutr_start;
  endfunction

  // a placed write lowers RUAMW by its blocks, starting new units as they fill
  function automatic void ru_write(int handle, longint unsigned blocks);
    while (blocks >= ru_ruamw[handle]) begin
      blocks -= ru_ruamw[handle];
      ru_new_unit(handle);
    end
    ru_ruamw[handle] -= blocks;
  endfunction

  // the translated identifiers of an update, once all its data is in
  function automatic void update_done(int tag);
    bit invalid = 0;
    for (int lane = 0; 2 * lane + 1 < tags[tag].length; lane++) begin
      hal_ruh_xlate_t value = {tags[tag].update_bytes[2*lane+1], tags[tag].update_bytes[2*lane]};
      update_ids++;
      if (!value.valid) invalid = 1;
      else begin
        int handle = int'(value.group) * FDP_RUHS + int'(value.ruhid);
        ruh_moves++;
        ru_new_unit(handle);
        ruh_report(handle, tags[tag].early ? -1 : tag);
      end
    end
    model.fdp.updates++;
    // the status of an early completion has gone out already
    if (invalid && !tags[tag].early) begin
      ruh_invalid++;
      model.fdp.update_invalid++;
      tags[tag].status = status_generic(SC_INVALID_FIELD);
    end
  endfunction

  function automatic u64 error_key(int ns, u64 slba);
    return (u64'(ns) << 56) ^ slba;
  endfunction

  function automatic logic [63:0] stored_meta(int ns, u64 lba, int lbads);
    u64 index = hal_tb_pi_model::block_key(ns, lba);
    return meta_store.exists(index) ? meta_store[index] : model.pi.fresh(ns, lba, lbads);
  endfunction

  // TUSER metadata of a write beat: valid exactly on the beat that holds a
  // block's last byte on a namespace with metadata, zero elsewhere
  function automatic void meta_beat(int tag, int first, int count, bit live);
    int bs = 1 << tags[tag].lbads;
    bit due = tags[tag].meta && tags[tag].cmd.opcode == OPC_IO_WRITE && (first + count) % bs == 0;
    if (wr_tuser_i.meta_valid != due)
      tb_error($sformatf("back end: tag %0d beat at offset %0d meta_valid %0d, expected %0d", tag,
                         first, wr_tuser_i.meta_valid, due));
    if (!wr_tuser_i.meta_valid && wr_tuser_i.meta != '0)
      tb_error($sformatf("back end: tag %0d beat at offset %0d meta %h without meta_valid", tag, first,
                         wr_tuser_i.meta));
    if (due && wr_tuser_i.meta_valid) begin
      meta_beats++;
      if (live && !wr_tuser_i.poison)
        meta_store[hal_tb_pi_model::block_key(tags[tag].ns, tags[tag].cmd.slba +
                                                u64'((first + count) / bs - 1))] = wr_tuser_i.meta;
    end
  endfunction

  function automatic void start_command(hal_be_cmd_t cmd);
    int tag = cmd.tag;
    if (cmd.kind == BE_CMD_ABORT_FN) begin
      aborts++;
      abort_cycle[cmd.fn] = cycle;
      abort_count[cmd.fn]++;
      tb_debug($sformatf("back end: abort fn %0d", cmd.fn));
      if (abort_fast) begin
        foreach (busy[i]) begin
          int t = busy[i];
          if (tags[t].state inside {TS_WAIT, TS_RECEIVE, TS_SEND} && tags[t].cmd.fn == cmd.fn) begin
            tags[t].aborted = 1;
            if (tags[t].state != TS_SEND || tags[t].offset >= tags[t].length) begin
              tags[t].state = TS_COMPLETE;
              tags[t].ready_cycle = cycle + 1;
              tags[t].status = status_generic(SC_ABORT_REQUESTED);
            end else begin
              tags[t].limit = tags[t].offset;
              tags[t].status = status_generic(SC_ABORT_REQUESTED);
            end
          end
        end
      end
      if (abort_latency > 0)
        foreach (busy[i]) begin
          int t = busy[i];
          if (tags[t].cmd.fn == cmd.fn && t != send_tag &&
              tags[t].state inside {TS_WAIT, TS_RECEIVE, TS_SEND, TS_COMPLETE})
            tags[t].ready_cycle = cycle + 1 + abort_latency;
        end
      return;
    end
    commands++;
    seen_slba[error_key(cmd.nsid - 1, cmd.slba)] = 1;
    tags[tag].updates.delete();
    model.fdp_check_be(cmd, tags[tag].updates);
    tags[tag].update_bytes.delete();
    tags[tag].ruh_pending = 0;
    tags[tag].early = 0;
    if (!(tags[tag].state inside {TS_FREE, TS_DRAIN}))
      tb_error($sformatf("back end: tag %0d reused while busy", tag));
    tags[tag].state = TS_FREE;
    tags[tag].offset = 0;
    tags[tag].poisoned = 0;
    tags[tag].aborted = 0;
    tags[tag].cmd = cmd;
    tags[tag].ns = cmd.nsid - 1;
    tags[tag].accept_cycle = cycle;
    tags[tag].status = STATUS_SUCCESS;
    tags_busy++;
    busy.push_back(tag);
    if (tags_busy > max_tags_busy) max_tags_busy = tags_busy;
    if (cmd.nsid >= 1 && cmd.nsid <= NUM_NS) tags[tag].lbads = model.ns[cmd.nsid-1].lbads;
    else tags[tag].lbads = 9;
    tags[tag].byte_base = cmd.slba << tags[tag].lbads;
    tags[tag].meta = (cmd.nsid >= 1 && cmd.nsid <= NUM_NS) ? model.ns[cmd.nsid-1].meta : 0;
    tags[tag].poison_seen = 0;
    poison_start.delete(error_key(tags[tag].ns, cmd.slba));
    poison_end.delete(error_key(tags[tag].ns, cmd.slba));
    clean_after_poison.delete(error_key(tags[tag].ns, cmd.slba));
    tags[tag].length = cmd.length;
    tags[tag].limit = cmd.length;
    if (error_status.exists(error_key(tags[tag].ns, cmd.slba))) begin
      u64 key = error_key(tags[tag].ns, cmd.slba);
      tags[tag].status = error_status[key];
      tags[tag].limit = error_after[key];
    end
    tags[tag].ready_cycle = cycle + $urandom_range(latency_max, latency_min);
    case (cmd.opcode)
      OPC_IO_READ: begin
        tags[tag].state = TS_SEND;
        rd_outstanding[cmd.fn] += cmd.length;
        if (rd_outstanding[cmd.fn] > rd_outstanding_max[cmd.fn])
          rd_outstanding_max[cmd.fn] = rd_outstanding[cmd.fn];
        if (cmd.length != ((int'(cmd.nlb) + 1) << tags[tag].lbads))
          tb_error($sformatf("back end: read tag %0d length %0d for nlb %0d", tag, cmd.length,
                             cmd.nlb));
      end
      OPC_IO_WRITE, OPC_IO_DSM, OPC_IO_MGMT_SEND: begin
        tags[tag].state = TS_RECEIVE;
        if (tags[tag].limit == 0) begin
          tags[tag].state = TS_COMPLETE;
        end
      end
      default: tags[tag].state = TS_WAIT;
    endcase
    if (cmd.place.valid && cmd.opcode inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) begin
      automatic int handle = int'(cmd.place.group) * FDP_RUHS + int'(cmd.place.ruhid);
      ru_write(handle, longint'(cmd.nlb) + 1);
      ruh_report(handle, tag);
    end
    tb_debug($sformatf("back end: tag %0d fn %0d opc %02h slba %0d length %0d", tag, cmd.fn,
                       cmd.opcode, cmd.slba, cmd.length));
  endfunction

  // bytes of an update beat, checked against the model once all are in
  function automatic void update_beat(int tag, int line_start);
    for (int i = 0; i < 64; i++)
      if (wr_tkeep_i[i]) tags[tag].update_bytes[line_start+i] = wr_tdata_i[8*i+:8];
  endfunction

  // data still due to a tag, also after the early completion of an update
  function automatic bit receiving(int tag);
    return tags[tag].state == TS_RECEIVE || (tags[tag].early && tags[tag].offset < tags[tag].limit);
  endfunction

  function automatic void receive_beat();
    int tag = wr_tid_i;
    int first_lane = -1;
    int count = 0;
    bit live = receiving(tag);
    if (!packet_open) begin
      packet_open = 1;
      packet_tag = tag;
      packet_bytes = 0;
      packet_cursor = wr_tuser_i.offset;
      packet_start = wr_tuser_i.offset;
      packet_poison = 0;
      if (credits_at_block <= 0) tb_error("back end: write packet without a credit");
      credits_at_block--;
      if (tags[tag].state == TS_FREE)
        tb_error($sformatf("back end: write packet for idle tag %0d", tag));
      else if (!(tags[tag].cmd.opcode inside {OPC_IO_WRITE, OPC_IO_DSM, OPC_IO_MGMT_SEND}))
        tb_error($sformatf("back end: write packet for tag %0d opcode %02h", tag,
                           tags[tag].cmd.opcode));
      if (tags[tag].state inside {TS_RECEIVE, TS_COMPLETE} && tags[tag].aborted == 0 &&
          abort_count[tags[tag].cmd.fn] > 0 &&
          abort_cycle[tags[tag].cmd.fn] > tags[tag].accept_cycle)
        tb_error($sformatf("back end: write packet of tag %0d after the abort of its function",
                           tag));
      if (live && wr_tuser_i.offset != tags[tag].offset)
        tb_error($sformatf("back end: tag %0d packet offset %0d, expected %0d", tag,
                           wr_tuser_i.offset, tags[tag].offset));
    end else begin
      if (tag != packet_tag) tb_error("back end: TID changed inside a packet");
    end
    if (wr_tuser_i.offset != (packet_cursor - packet_bytes))
      tb_error($sformatf("back end: TUSER.offset %0d changed inside a packet", wr_tuser_i.offset));
    for (int i = 0; i < 64; i++)
      if (wr_tkeep_i[i]) begin
        if (first_lane < 0) first_lane = i;
        count++;
      end
    if (count == 0) tb_error("back end: write beat with no byte");
    else begin
      if (first_lane != packet_cursor % 64)
        tb_error($sformatf("back end: tag %0d first lane %0d for offset %0d", tag, first_lane,
                           packet_cursor));
      for (int i = first_lane; i < first_lane + count; i++)
        if (i > 63 || !wr_tkeep_i[i]) tb_error("back end: TKEEP not contiguous");
    end
    if (wr_tuser_i.poison) begin
      tags[tag].poisoned = 1;
      packet_poison = 1;
    end
    if (count > 0) meta_beat(tag, packet_cursor, count, live);
    if (live && tags[tag].cmd.opcode == OPC_IO_MGMT_SEND)
      update_beat(tag, packet_cursor - packet_cursor % 64);
    if (live && tags[tag].state != TS_RECEIVE) tail_beats++;
    if (live) begin
      for (int i = 0; i < 64; i++)
        if (wr_tkeep_i[i] && !wr_tuser_i.poison && tags[tag].cmd.opcode == OPC_IO_WRITE)
          media.put_byte(tags[tag].ns, tags[tag].byte_base + u64'(packet_cursor - packet_cursor % 64 + i),
                         wr_tdata_i[8*i+:8]);
      tags[tag].offset += count;
    end
    packet_cursor += count;
    packet_bytes += count;
    wr_bytes += count;
    if (wr_tlast_i) begin
      automatic u64 poison_key = error_key(tags[tag].ns, tags[tag].cmd.slba);
      packet_open = 0;
      wr_packets++;
      if (packet_poison && !tags[tag].poison_seen) begin
        tags[tag].poison_seen = 1;
        poison_start[poison_key] = packet_start;
        poison_end[poison_key] = packet_cursor;
      end else if (!packet_poison && tags[tag].poison_seen) clean_after_poison[poison_key] = 1;
      if (packet_bytes > CHUNK_BYTES)
        tb_error($sformatf("back end: write packet of %0d bytes", packet_bytes));
      credit_due.push_back(cycle + $urandom_range(credit_delay_max, credit_delay_min));
      if (live) begin
        if (tags[tag].offset > tags[tag].length)
          tb_error($sformatf("back end: tag %0d got %0d of %0d bytes", tag, tags[tag].offset,
                             tags[tag].length));
        if (tags[tag].offset >= tags[tag].limit) begin
          if (tags[tag].state == TS_RECEIVE) begin
            tags[tag].state = TS_COMPLETE;
            if (tags[tag].ready_cycle < cycle) tags[tag].ready_cycle = cycle + cpl_delay_max;
          end
          if (tags[tag].cmd.opcode == OPC_IO_MGMT_SEND) begin
            model.fdp_bind_update(tags[tag].updates, tags[tag].update_bytes, tags[tag].length,
                                  !tags[tag].poisoned);
            if (!tags[tag].poisoned && !tags[tag].aborted) update_done(tag);
          end
          if (tags[tag].state == TS_TAIL) begin
            tags[tag].state = TS_FREE;
            tails_open--;
          end
        end else if (tags[tag].state == TS_RECEIVE && tags[tag].cmd.opcode == OPC_IO_MGMT_SEND &&
                     update_early_bytes > 0 && tags[tag].offset >= update_early_bytes) begin
          tags[tag].early = 1;
          tags[tag].state = TS_COMPLETE;
          if (tags[tag].ready_cycle < cycle) tags[tag].ready_cycle = cycle + cpl_delay_max;
          early_updates++;
        end
      end
    end
  endfunction

  // tags of a function that have not completed, and those among them that
  // were accepted at or after a cycle
  function automatic int fn_tags(int fn, longint unsigned since = 0);
    int count = 0;
    foreach (busy[i])
      if (tags[busy[i]].cmd.fn == fn && tags[busy[i]].accept_cycle >= since) count++;
    return count;
  endfunction

  function automatic void finish_tag(int tag);
    if (tags[tag].cmd.opcode == OPC_IO_WRITE_ZEROES && tags[tag].status == STATUS_SUCCESS) begin
      media.zero(tags[tag].ns, tags[tag].byte_base, (u64'(tags[tag].cmd.nlb) + 1) << tags[tag].lbads);
      if (tags[tag].meta)
        for (int k = 0; k <= int'(tags[tag].cmd.nlb); k++)
          meta_store[hal_tb_pi_model::block_key(tags[tag].ns, tags[tag].cmd.slba + u64'(k))] =
              hal_tb_pi_model::zeroes(model.ns[tags[tag].ns].pi_type, tags[tag].cmd.cdw12[29:26],
                                      tags[tag].cmd.cdw14, tags[tag].cmd.cdw15[15:0], k);
    end
    if (tags[tag].cmd.opcode == OPC_IO_READ) rd_outstanding[tags[tag].cmd.fn] -= tags[tag].length;
  endfunction

  initial begin
    cmd_ready_o = 0;
    cpl_valid_o = 0;
    cpl_o = '0;
    wr_tready_o = 0;
    rd_tvalid_o = 0;
    rd_tdata_o = '0;
    rd_tkeep_o = '0;
    rd_tid_o = '0;
    rd_tuser_o = '0;
    rd_tlast_o = 0;
    credit_valid_o = 0;
    credit_count_o = '0;
    ruh_valid_o = 0;
    ruh_o = '0;
    send_tag = -1;
    media = new();
    foreach (ru_ruamw[h]) ru_new_unit(h);
  end

  // be_ruh_*: valid and data held until ready; every accepted update goes
  // to the model as sampled at the port
  bit ruh_in_reset;
  longint unsigned ruh_tick;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ruh_valid_o <= 0;
      if (!ruh_in_reset) begin
        ruh_queue = ruh_queue.find(x) with (x.tag < 0);
        model.fdp.reset_all();
      end
      ruh_in_reset = 1;
    end else begin
      ruh_in_reset = 0;
      if (ruh_valid_o && ruh_ready_i) begin
        automatic ruh_item_t item = ruh_queue.pop_front();
        model.fdp.ruh_accepted(ruh_o);
        if (item.update != ruh_o) tb_error("back end: be_ruh data is not the queued update");
        if (item.tag >= 0 && tags[item.tag].ruh_pending > 0) tags[item.tag].ruh_pending--;
        ruh_valid_o <= 0;
      end
      if ((!ruh_valid_o || ruh_ready_i) && ruh_queue.size() > 0 &&
          (ruh_gap_pct == 0 || $urandom_range(99) >= ruh_gap_pct)) begin
        ruh_valid_o <= 1;
        ruh_o <= ruh_queue[0].update;
        ruh_offered++;
      end

      // reclaim unit time and the optional periodic report
      ruh_tick++;
      if (earutr_period > 0 && ruh_tick % earutr_period == 0)
        foreach (ru_earutr[h]) if (ru_earutr[h] > 0) ru_earutr[h]--;
      if (ruh_report_period > 0 && ruh_tick % ruh_report_period == 0)
        ruh_report($urandom_range(FDP_HANDLES - 1), -1);
    end
  end

  int reset_cycles;
  logic [NUM_FN-1:0] flr_done_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_ready_o <= 0;
      cpl_valid_o <= 0;
      wr_tready_o <= 0;
      rd_tvalid_o <= 0;
      credit_valid_o <= 0;
      foreach (tags[t]) begin
        tags[t].state = TS_FREE;
        tags[t].early = 0;
      end
      credit_due.delete();
      credits_at_block = 0;
      packet_open = 0;
      send_tag = -1;
      tags_busy = 0;
      busy.delete();
      tails_open = 0;
      reset_cycles = 0;
      foreach (rd_outstanding[f]) rd_outstanding[f] = 0;
      flr_done_q = '0;
    end else begin
      reset_cycles++;

      // an FLR is done only when every tag of its function is back
      for (int f = 0; f < NUM_FN; f++)
        if (flr_done_i[f] && !flr_done_q[f] && fn_tags(f) > 0)
          tb_error($sformatf("back end: FLR of fn %0d done with %0d of its tags not completed", f,
                             fn_tags(f)));
      flr_done_q = flr_done_i;

      // commands
      if (cmd_valid_i && cmd_ready_o) start_command(cmd_i);
      cmd_ready_o <= ($urandom_range(99) < cmd_ready_pct);

      // write data
      if (wr_tvalid_i && wr_tready_o) receive_beat();
      wr_tready_o <= ($urandom_range(99) < wr_ready_pct);

      // credits
      begin
        automatic int count = 0;
        if (reset_cycles == 8) count = initial_credits;
        while (credit_due.size() > 0 && credit_due[0] <= cycle && count < 255) begin
          void'(credit_due.pop_front());
          count++;
        end
        credits_at_block += count;
        credit_valid_o <= (count != 0);
        credit_count_o <= BE_CREDIT_W'(count);
      end

      // read data, one packet at a time, tags interleaved at packet ends
      if (rd_tvalid_o && rd_tready_i) begin
        automatic int next = tags[send_tag].offset - tags[send_tag].offset % 64 + 64;
        tags[send_tag].offset = (next > send_end) ? send_end : next;
        rd_bytes += 64;
        rd_tvalid_o <= 0;
        if (rd_tlast_o) begin
          if (tags[send_tag].offset >= tags[send_tag].limit) begin
            tags[send_tag].state = TS_COMPLETE;
            tags[send_tag].ready_cycle = cycle + $urandom_range(cpl_delay_max, 1);
          end
          send_tag = -1;
        end
      end
      if (!rd_tvalid_o || rd_tready_i) begin
        if (send_tag < 0 && $urandom_range(99) >= rd_gap_pct) begin
          automatic int ready[$];
          foreach (busy[i])
            if (tags[busy[i]].state == TS_SEND && tags[busy[i]].ready_cycle <= cycle)
              ready.push_back(busy[i]);
          if (ready.size() > 0) begin
            automatic int tag = ready[$urandom_range(ready.size() - 1)];
            if (tags[tag].offset >= tags[tag].limit) begin
              tags[tag].state = TS_COMPLETE;
              tags[tag].ready_cycle = cycle + 1;
            end else begin
              automatic int units = $urandom_range(max_packet_units, min_packet_units);
              send_tag = tag;
              send_start = tags[tag].offset;
              send_end = send_start + units * CHUNK_BYTES;
              if (send_end > tags[tag].limit) send_end = tags[tag].limit;
            end
          end
        end
        if (send_tag >= 0) begin
          automatic int start = tags[send_tag].offset;
          automatic int line_start = start - start % 64;
          automatic logic [HOST_DATA_W-1:0] data;
          automatic logic [HOST_STRB_W-1:0] keep;
          automatic hal_be_rd_user_t user;
          for (int i = 0; i < 64; i++) begin
            automatic int offset = line_start + i;
            keep[i] = (offset >= start) && (offset < send_end);
            data[8*i+:8] = keep[i] ? media.get_byte(tags[send_tag].ns,
                                                    tags[send_tag].byte_base + u64'(offset)) : 8'h00;
          end
          user = '0;
          user.offset = XFER_OFF_W'(send_start);
          if (tags[send_tag].meta) begin
            automatic int bs = 1 << tags[send_tag].lbads;
            automatic int end_offset = (line_start + 64 > send_end) ? send_end : line_start + 64;
            if (end_offset % bs == 0) begin
              automatic u64 lba = tags[send_tag].cmd.slba + u64'(end_offset / bs - 1);
              user.meta_valid = 1;
              user.meta = model.pi.returned(tags[send_tag].ns, lba, tags[send_tag].lbads,
                                            stored_meta(tags[send_tag].ns, lba, tags[send_tag].lbads));
            end
          end
          rd_tvalid_o <= 1;
          rd_tdata_o <= data;
          rd_tkeep_o <= keep;
          rd_tid_o <= TAG_W'(send_tag);
          rd_tuser_o <= user;
          rd_tlast_o <= (line_start + 64 >= send_end);
        end
      end

      // completions, any order
      if (cpl_valid_o && cpl_ready_i) begin
        automatic int tag = cpl_o.tag;
        automatic int found[$] = busy.find_first_index(x) with (x == tag);
        completions++;
        cpl_order.push_back(tags[tag].cmd.cdw13);
        if (tags[tag].cmd.opcode inside {OPC_IO_FLUSH, OPC_IO_WRITE_ZEROES})
          model.nodata_done(tags[tag].cmd);
        tags_busy--;
        finish_tag(tag);
        if (found.size() > 0) busy.delete(found[0]);
        tags[tag].state = (tags[tag].status != STATUS_SUCCESS) ? TS_DRAIN : TS_FREE;
        if (receiving(tag)) begin
          tags[tag].state = TS_TAIL;
          tails_open++;
        end
        cpl_valid_o <= 0;
      end
      if ((!cpl_valid_o || cpl_ready_i) && $urandom_range(99) >= cpl_gap_pct) begin
        automatic int ready[$];
        foreach (busy[i]) begin
          automatic int t = busy[i];
          if (tags[t].state == TS_WAIT && tags[t].ready_cycle <= cycle) tags[t].state = TS_COMPLETE;
          if (tags[t].state == TS_COMPLETE && tags[t].ready_cycle <= cycle && t != send_tag &&
              tags[t].ruh_pending == 0 &&
              (!cpl_hold || (cpl_release.size() > 0 &&
                             error_key(tags[t].ns, tags[t].cmd.slba) == cpl_release[0])))
            ready.push_back(t);
        end
        if (ready.size() > 0) begin
          automatic int tag = ready[$urandom_range(ready.size() - 1)];
          automatic hal_be_cpl_t cpl;
          if (cpl_hold) void'(cpl_release.pop_front());
          cpl.tag = TAG_W'(tag);
          cpl.status = tags[tag].status;
          cpl.dw0 = be_dw0(tags[tag].cmd.opcode, {tags[tag].cmd.cdw11, tags[tag].cmd.cdw10});
          tags[tag].state = TS_PRESENTED;
          cpl_valid_o <= 1;
          cpl_o <= cpl;
        end
      end
    end
  end

endmodule
