module hal_tb_host_mem
  import hal_pkg::*;
  import hal_tb_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   awvalid_i,
  output logic                   awready_o,
  input  logic [  HOST_ID_W-1:0] awid_i,
  input  logic [HOST_ADDR_W-1:0] awaddr_i,
  input  logic [            7:0] awlen_i,
  input  logic [            2:0] awsize_i,
  input  logic [            1:0] awburst_i,
  input  logic [            3:0] awcache_i,
  input  logic [            2:0] awprot_i,
  input  logic [HOST_USER_W-1:0] awuser_i,
  input  logic                   wvalid_i,
  output logic                   wready_o,
  input  logic [HOST_DATA_W-1:0] wdata_i,
  input  logic [HOST_STRB_W-1:0] wstrb_i,
  input  logic                   wlast_i,
  output logic                   bvalid_o,
  input  logic                   bready_i,
  output logic [  HOST_ID_W-1:0] bid_o,
  output logic [            1:0] bresp_o,
  input  logic                   arvalid_i,
  output logic                   arready_o,
  input  logic [  HOST_ID_W-1:0] arid_i,
  input  logic [HOST_ADDR_W-1:0] araddr_i,
  input  logic [            7:0] arlen_i,
  input  logic [            2:0] arsize_i,
  input  logic [            1:0] arburst_i,
  input  logic [            3:0] arcache_i,
  input  logic [            2:0] arprot_i,
  input  logic [HOST_USER_W-1:0] aruser_i,
  output logic                   rvalid_o,
  input  logic                   rready_i,
  output logic [  HOST_ID_W-1:0] rid_o,
  output logic [HOST_DATA_W-1:0] rdata_o,
  output logic [            1:0] rresp_o,
  output logic                   rlast_o,
  input  logic [     NUM_FN-1:0] bme_i
);

  typedef struct {
    int id;
    u64 addr;
    int beats;
    int sent;
    int fn;
    longint unsigned ready_cycle;
    bit error;
    longint unsigned serial;
    bit hmb_plain;
  } read_t;

  typedef struct {
    int id;
    u64 addr;
    int beats;
    int fn;
    line_t data[$];
    logic [63:0] strobe[$];
    longint unsigned ready_cycle;
    bit error;
    longint unsigned serial;
    hal_tb_region touched[$];
    int acked_vectors[$];
    bit hmb_plain;
    hal_tb_region meta_region;
    u64 meta_first;
    u64 meta_last;
    int meta_bytes;
  } write_t;

  hal_tb_mem mem;

  // knobs
  int unsigned rd_latency_min = 20;
  int unsigned rd_latency_max = 60;
  int unsigned wr_latency_min = 10;
  int unsigned wr_latency_max = 40;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  bit interleave = 1;
  // extra read latency for chosen 64-byte lines
  int unsigned slow_read_lines[u64];
  // requests of a function that may be raised after its bus master enable
  // falls, per address channel: the DMA's address queue depth
  int unsigned bme_queued = 2;

  // statistics
  longint unsigned reads_accepted;
  longint unsigned writes_accepted;
  longint unsigned read_bytes;
  longint unsigned write_bytes;
  longint unsigned msix_messages;
  int unsigned max_reads_outstanding;
  int unsigned max_writes_outstanding;

  longint unsigned bme_clear_cycle[NUM_FN];
  longint unsigned bme_set_cycle[NUM_FN];
  int bme_late[NUM_FN][2];
  logic [NUM_FN-1:0] bme_q;
  // first cycle of the address request on each channel; AXI does not let a
  // valid request be withdrawn, so one raised before a clear may finish in it
  longint unsigned ar_raised;
  longint unsigned aw_raised;
  bit ar_waiting;
  bit aw_waiting;
  longint unsigned serial;

  read_t reads[$];
  write_t aws[$];
  write_t writes_done[$];
  line_t wbeats[$];
  logic [63:0] wstrbs[$];
  bit wlasts[$];
  int current_read;
  int reads_outstanding;
  bit log_fetches;
  int fetch_log[$];
  int writes_outstanding;

  longint unsigned msix_last_cycle[int];

  // a non-operational stay with HMNARE in effect, during which only
  // admin-flagged buffer accesses may reach the host
  bit hmb_stay;
  longint unsigned hmb_reads;
  longint unsigned hmb_writes;

  function automatic int hmb_plain_outstanding();
    int count = 0;
    foreach (reads[i]) count += reads[i].hmb_plain;
    foreach (aws[i]) count += aws[i].hmb_plain;
    foreach (writes_done[i]) count += writes_done[i].hmb_plain;
    return count;
  endfunction

  function automatic bit hmb_plain_at(u64 addr, int beats);
    hal_tb_region found[$];
    mem.lookup(addr, addr + u64'(beats) * 64 - 1, found);
    foreach (found[i]) if (found[i].kind == RG_HMB && found[i].active && !found[i].hmb_admin) return 1;
    return 0;
  endfunction

  // a buffer access is legal in an open region of function 0; returns 1 when
  // it is not admin-flagged
  function automatic bit hmb_access(hal_tb_region region, string what, u64 address);
    if (region.kind == RG_HMB) begin
      if (hmb_stay && !region.hmb_admin && what == "read")
        mem.violation($sformatf("buffer %s at %h during a non-operational stay with HMNARE", what,
                                address));
      return !region.hmb_admin;
    end
    return 0;
  endfunction

  function automatic void check_address(string channel, u64 addr, int len, int size, int burst,
                                        int cache, int prot, int fn, int id, int id_limit,
                                        longint unsigned raised);
    if (addr % 64 != 0) mem.violation($sformatf("%s address %h not 64-byte aligned", channel, addr));
    if (size != 6) mem.violation($sformatf("%s size %0d", channel, size));
    if (burst != 1) mem.violation($sformatf("%s burst %0d", channel, burst));
    if (len > 7) mem.violation($sformatf("%s len %0d", channel, len));
    if ((addr >> 9) != ((addr + u64'(len) * 64 + 63) >> 9))
      mem.violation($sformatf("%s %h len %0d crosses 512 bytes", channel, addr, len));
    if (cache != 4'b0011 || prot != 0)
      mem.violation($sformatf("%s cache %b prot %b", channel, cache, prot));
    if (id >= id_limit) mem.violation($sformatf("%s id %0d", channel, id));
    if (!bme_q[fn] && raised > bme_clear_cycle[fn]) begin
      bme_late[fn][channel == "AW"]++;
      if (bme_late[fn][channel == "AW"] > bme_queued)
        mem.violation($sformatf("%s %h of fn %0d is request %0d raised with bus master enable clear",
                                channel, addr, fn, bme_late[fn][channel == "AW"]));
    end
  endfunction

  // The read address is rounded down to 64 bytes, so an end beat can hold
  // bytes of a buffer that the request did not ask for. A data buffer that
  // shares such a beat with another buffer counts as read only when the read
  // runs on into it from that beat.
  function automatic bit data_requested(hal_tb_region region, hal_tb_region found[$], u64 first, int beat,
                                        int beats);
    bit shared = 0;
    foreach (found[i]) if (found[i] != region) shared = 1;
    if (!shared || (beat > 0 && beat < beats - 1)) return 1;
    if (region.base <= first && region.base + region.size > first + 63) return 1;
    if (beat == 0 && beats > 1 && region.base + region.size > first + 64) return 1;
    if (beat == beats - 1 && beats > 1 && region.base < first) return 1;
    return 0;
  endfunction

  // A read raised while bus master enable is clear is answered inside the
  // block and never reaches this port, so a command that saw bus master
  // enable clear may lose its metadata read here and still read its data.
  function automatic bit bme_low_since(int fn, hal_tb_cmd cmd);
    if (cmd == null) return 0;
    return !bme_q[fn] || bme_clear_cycle[fn] >= cmd.submit_cycle || bme_set_cycle[fn] > cmd.submit_cycle;
  endfunction

  // every beat of a read must fall on a buffer the host handed out
  function automatic void check_read(u64 addr, int beats, int fn, output bit plain);
    hal_tb_region found[$];
    plain = 0;
    for (int b = 0; b < beats; b++) begin
      u64 first = addr + u64'(b) * 64;
      bit ok = 0;
      mem.lookup(first, first + 63, found);
      foreach (found[i]) begin
        hal_tb_region region = found[i];
        if (region.kind == RG_SQE) begin
          if (region.fn != fn) continue;
          if (!region.doorbelled) begin
            mem.violation($sformatf("fetch of %s before its doorbell", region.name));
          end
          region.fetch_count++;
          if (region.cmd != null && region.fetch_count == 1) region.cmd.fetch_cycle = cycle;
          if (log_fetches && region.cmd != null) fetch_log.push_back(region.cmd.sqid);
          if (region.fetch_count > 1)
            mem.violation($sformatf("%s fetched %0d times", region.name, region.fetch_count));
          ok = 1;
        end else if (region.kind == RG_LIST || region.kind == RG_FROM_HOST ||
                     (region.kind == RG_META && region.cmd != null && region.cmd.dir == DIR_H2D)) begin
          if (region.fn == fn) begin
            ok = 1;
            region.fetch_count++;
            if (region.kind == RG_META ||
                (region.kind == RG_FROM_HOST && data_requested(region, found, first, b, beats) &&
                 !bme_low_since(fn, region.cmd)))
              model.pi.note_read(region, first, first + 63);
          end
        end else if (region.kind == RG_HMB || region.kind == RG_HMB_LIST) begin
          if (region.fn == fn && region.active) begin
            ok = 1;
            region.fetch_count++;
            if (hmb_access(region, "read", first)) plain = 1;
          end
        end
      end
      if (!ok) begin
        mem.violation($sformatf("read of fn %0d at %h outside every readable buffer", fn, first));
        foreach (found[i])
          if (found[i].cmd != null) found[i].cmd.bad_host_accesses++;
      end
    end
  endfunction

  function automatic void note_fetch_landed(u64 addr, int beats);
    hal_tb_region found[$];
    for (int b = 0; b < beats; b++) begin
      u64 first = addr + u64'(b) * 64;
      mem.lookup(first, first + 63, found);
      foreach (found[i]) if (found[i].kind == RG_SQE) found[i].landed = 1;
    end
  endfunction

  // a cq entry must go to the queue's next slot, with its phase, after every
  // data write of its command has been acknowledged
  function automatic void check_cq_entry(hal_tb_region region, u64 addr, logic [127:0] entry);
    hal_tb_cq cq = region.cq;
    hal_cqe_t cqe = entry;
    int slot;
    int ahead;
    bit phase;
    slot = int'((addr - cq.base) / 16);
    ahead = (slot - cq.ctrl_tail + cq.entries) % cq.entries;
    phase = (slot >= cq.ctrl_tail) == (ahead < cq.entries / 2) ? cq.ctrl_phase : !cq.ctrl_phase;
    if (slot != cq.ctrl_tail)
      mem.violation($sformatf("fn %0d cq %0d entry at slot %0d, expected slot %0d", cq.fn, cq.qid,
                              slot, cq.ctrl_tail));
    if (cq.slot_state[slot] != 0)
      mem.violation($sformatf("fn %0d cq %0d slot %0d written while the host owns it (full queue)",
                              cq.fn, cq.qid, slot));
    if (cqe.phase != phase)
      mem.violation($sformatf("fn %0d cq %0d slot %0d phase %0d, expected %0d", cq.fn, cq.qid, slot,
                              cqe.phase, phase));
    cq.slot_state[slot] = 1;
    cq.entries_posted++;
    model.nodata_posted(cq.fn, cq.qid, int'(cqe.sqid), cqe.cid);
    if (ahead != 0) begin
      if (ahead < cq.entries / 2) cq.written_ahead[slot] = 1;
      return;
    end
    do begin
      cq.written_ahead.delete(cq.ctrl_tail);
      cq.ctrl_tail++;
      if (cq.ctrl_tail == cq.entries) begin
        cq.ctrl_tail = 0;
        cq.ctrl_phase = !cq.ctrl_phase;
      end
    end while (cq.written_ahead.exists(cq.ctrl_tail));
  endfunction

  function automatic void check_write(ref write_t w);
    hal_tb_region found[$];
    for (int b = 0; b < w.beats; b++) begin
      u64 line_addr = w.addr + u64'(b) * 64;
      int i = 0;
      while (i < 64) begin
        if (!w.strobe[b][i]) begin
          i++;
          continue;
        end
        begin
          u64 first = line_addr + u64'(i);
          hal_tb_region region = null;
          int run = 0;
          mem.lookup(first, first, found);
          foreach (found[k])
            if ((found[k].kind == RG_CQ || found[k].kind == RG_TO_HOST || found[k].kind == RG_MSIX ||
                 (found[k].kind == RG_HMB && found[k].active) ||
                 (found[k].kind == RG_META && found[k].cmd != null && found[k].cmd.dir == DIR_D2H)) &&
                found[k].fn == w.fn)
              region = found[k];
          while (i + run < 64 && w.strobe[b][i+run] && (region == null ||
                 line_addr + u64'(i + run) < region.base + region.size))
            run++;
          if (region == null) begin
            mem.violation($sformatf("write of fn %0d at %h (%0d bytes) outside every writable buffer",
                                    w.fn, first, run));
          end else begin
            bit seen = 0;
            foreach (w.touched[k]) if (w.touched[k] == region) seen = 1;
            if (!seen) begin
              w.touched.push_back(region);
              region.writes_pending++;
            end
            if (region.kind == RG_HMB) begin
              if (hmb_access(region, "write", first)) w.hmb_plain = 1;
              region.bytes_written += u64'(run);
            end else if (region.kind == RG_CQ) begin
              for (int e = 0; e < run; e += 16) begin
                u64 entry_addr = first + u64'(e);
                if ((entry_addr - region.base) % 16 != 0 || run - e < 16)
                  mem.violation($sformatf("partial cq entry write at %h", entry_addr));
                else begin
                  check_cq_entry(region, entry_addr, w.data[b][8*(i+e)+:128]);
                  if (region.cq.ien) w.acked_vectors.push_back(vector_key(region.fn, region.cq.vector));
                end
              end
            end else if (region.kind == RG_MSIX) begin
              if (first != region.base || run != 4)
                mem.violation($sformatf("msi-x write at %h of %0d bytes", first, run));
              else check_message(region, w.data[b][8*i+:32]);
            end else if (region.kind == RG_META) begin
              region.bytes_written += u64'(run);
              if (w.meta_bytes == 0) w.meta_first = first;
              w.meta_last = first + u64'(run) - 1;
              w.meta_bytes += run;
              w.meta_region = region;
            end else if (region.cmd != null) begin
              region.bytes_written += u64'(run);
              if (region.cmd.sqe.cdw0.opc == OPC_IO_MGMT_RECV && !region.cmd.admin)
                region.line_cycle[line_addr >> 6] = cycle;
            end
          end
          i += run;
        end
      end
    end
    if (w.meta_bytes > 0) check_meta_write(w);
  endfunction

  // a gathered metadata write holds whole blocks' metadata, at most 64 bytes
  // in one run inside a 512-byte host window; an entry that straddles a
  // window is split at the window's edge, so an end there may fall mid-entry
  function automatic void check_meta_write(ref write_t w);
    u64 start = w.meta_first - w.meta_region.base;
    u64 stop = w.meta_last + 1 - w.meta_region.base;
    bit start_ok = start % 8 == 0 || w.meta_first % 512 == 0;
    bit stop_ok = stop % 8 == 0 || (w.meta_last + 1) % 512 == 0;
    if (w.meta_bytes > 64 || !start_ok || !stop_ok ||
        w.meta_last - w.meta_first + 1 != u64'(w.meta_bytes) || (w.meta_first >> 9) != (w.meta_last >> 9))
      mem.violation($sformatf("metadata write of %0d bytes at %h to %h in %s", w.meta_bytes,
                              w.meta_first, w.meta_last, w.meta_region.name));
  endfunction

  function automatic void check_message(hal_tb_region region, logic [31:0] data);
    int key = vector_key(region.fn, region.vector);
    logic [31:0] expected = 32'hC0DE_0000 | (region.fn << 12) | region.vector;
    tb_check(data == expected, $sformatf("msi-x data %h, expected %h", data, expected));
    mem.cq_acked_at_message[key]++;
    if (mem.cq_acked_at_message[key] > mem.cq_acked_by_vector[key])
      mem.violation($sformatf("msi-x message %0d of fn %0d vector %0d with %0d acknowledged cq entries",
                              mem.cq_acked_at_message[key], region.fn, region.vector,
                              mem.cq_acked_by_vector[key]));
  endfunction

  // applied when the response goes out, so the host sees acknowledged data only
  longint unsigned last_entry_cycle[int];

  function automatic void apply_write(ref write_t w);
    if (!w.error)
      foreach (w.acked_vectors[k]) begin
        int key = w.acked_vectors[k];
        mem.cq_acked_by_vector[key] += 1;
        last_entry_cycle[key] = cycle;
      end
    if (!w.error) begin
      for (int b = 0; b < w.beats; b++) mem.put_line(w.addr + u64'(b) * 64, w.data[b], w.strobe[b]);
    end
    foreach (w.touched[k]) begin
      hal_tb_region region = w.touched[k];
      region.writes_pending--;
      if (region.kind == RG_MSIX && !w.error) begin
        int key = vector_key(region.fn, region.vector);
        mem.msix_count[key]++;
        msix_last_cycle[key] = cycle;
        msix_messages++;
      end
    end
  endfunction

  function automatic bit line_error(ref int table_[u64], u64 addr, int beats);
    bit hit = 0;
    for (int b = 0; b < beats; b++) begin
      u64 key = (addr >> 6) + u64'(b);
      if (table_.exists(key) && table_[key] > 0) begin
        hit = 1;
        table_[key]--;
      end
    end
    return hit;
  endfunction

  initial begin
    awready_o = 0;
    wready_o = 0;
    arready_o = 0;
    bvalid_o = 0;
    rvalid_o = 0;
    bid_o = '0;
    bresp_o = '0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 0;
    current_read = -1;
    bme_q = '0;
  end

  always @(posedge clk_i) begin
    for (int f = 0; f < NUM_FN; f++)
      if (bme_q[f] && !bme_i[f]) begin
        bme_clear_cycle[f] = cycle;
        bme_late[f] = '{0, 0};
      end else if (!bme_q[f] && bme_i[f]) begin
        bme_set_cycle[f] = cycle;
      end
    bme_q = bme_i;

    if (!rst_ni) begin
      awready_o <= 0;
      wready_o <= 0;
      arready_o <= 0;
      bvalid_o <= 0;
      rvalid_o <= 0;
      reads.delete();
      aws.delete();
      writes_done.delete();
      wbeats.delete();
      wstrbs.delete();
      wlasts.delete();
      current_read = -1;
      reads_outstanding = 0;
      writes_outstanding = 0;
      ar_waiting = 0;
      aw_waiting = 0;
    end else begin
      if (arvalid_i && !ar_waiting) ar_raised = cycle;
      if (awvalid_i && !aw_waiting) aw_raised = cycle;
      ar_waiting = arvalid_i && !arready_o;
      aw_waiting = awvalid_i && !awready_o;

      // read address
      if (arvalid_i && arready_o) begin
        automatic read_t r;
        r.id = arid_i;
        r.addr = araddr_i;
        r.beats = arlen_i + 1;
        r.sent = 0;
        r.fn = aruser_i;
        r.ready_cycle = cycle + $urandom_range(rd_latency_max, rd_latency_min);
        for (int b = 0; b < r.beats; b++)
          if (slow_read_lines.exists((r.addr >> 6) + u64'(b)))
            r.ready_cycle += slow_read_lines[(r.addr >> 6) + u64'(b)];
        r.serial = serial++;
        check_address("AR", r.addr, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i, r.fn, r.id,
                      READ_SLOTS, ar_raised);
        foreach (reads[i])
          if (reads[i].id == r.id)
            mem.violation($sformatf("ARID %0d reused while outstanding", r.id));
        check_read(r.addr, r.beats, r.fn, r.hmb_plain);
        if (r.hmb_plain) hmb_reads++;
        r.error = line_error(mem.read_error_lines, r.addr, r.beats);
        reads.push_back(r);
        reads_accepted++;
        reads_outstanding++;
        if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
      end
      arready_o <= ($urandom_range(99) < ar_ready_pct);

      // read data
      if (rvalid_o && rready_i) begin
        automatic int index = -1;
        foreach (reads[i]) if (reads[i].serial == longint'(current_read)) index = i;
        reads[index].sent++;
        read_bytes += 64;
        if (reads[index].sent == reads[index].beats) begin
          if (!reads[index].error) note_fetch_landed(reads[index].addr, reads[index].beats);
          reads.delete(index);
          reads_outstanding--;
          current_read = -1;
        end else if (interleave) begin
          current_read = -1;
        end
        rvalid_o <= 0;
      end
      if (!rvalid_o || rready_i) begin
        automatic int choice = -1;
        if (current_read >= 0) begin
          foreach (reads[i]) if (reads[i].serial == longint'(current_read)) choice = i;
        end else if ($urandom_range(99) >= r_gap_pct) begin
          automatic int eligible[$];
          foreach (reads[i]) begin
            automatic bit older = 0;
            if (reads[i].ready_cycle > cycle) continue;
            for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
            if (!older) eligible.push_back(i);
          end
          if (eligible.size() > 0) choice = eligible[$urandom_range(eligible.size() - 1)];
        end
        if (choice >= 0) begin
          automatic read_t r = reads[choice];
          current_read = int'(r.serial);
          rvalid_o <= 1;
          rid_o <= HOST_ID_W'(r.id);
          rdata_o <= mem.get_line(r.addr + u64'(r.sent) * 64);
          rresp_o <= r.error ? 2'b10 : 2'b00;
          rlast_o <= (r.sent + 1 == r.beats);
        end
      end

      // write address and data
      if (awvalid_i && awready_o) begin
        automatic write_t w;
        w.id = awid_i;
        w.addr = awaddr_i;
        w.beats = awlen_i + 1;
        w.fn = awuser_i;
        w.serial = serial++;
        check_address("AW", w.addr, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i, w.fn, w.id,
                      WRITE_IDS, aw_raised);
        w.hmb_plain = hmb_plain_at(w.addr, w.beats);
        if (w.hmb_plain && hmb_stay)
          mem.violation($sformatf("buffer write at %h during a non-operational stay with HMNARE",
                                  w.addr));
        aws.push_back(w);
        writes_accepted++;
        writes_outstanding++;
        if (writes_outstanding > max_writes_outstanding)
          max_writes_outstanding = writes_outstanding;
      end
      awready_o <= ($urandom_range(99) < aw_ready_pct);
      if (wvalid_i && wready_o) begin
        wbeats.push_back(wdata_i);
        wstrbs.push_back(wstrb_i);
        wlasts.push_back(wlast_i);
        write_bytes += $countones(wstrb_i);
      end
      wready_o <= ($urandom_range(99) < w_ready_pct);

      // match beats to bursts in address order
      while (aws.size() > 0 && wbeats.size() >= aws[0].beats) begin
        automatic write_t w = aws.pop_front();
        for (int b = 0; b < w.beats; b++) begin
          automatic bit last = wlasts.pop_front();
          w.data.push_back(wbeats.pop_front());
          w.strobe.push_back(wstrbs.pop_front());
          if (last != (b == w.beats - 1))
            mem.violation($sformatf("WLAST on beat %0d of %0d at %h", b, w.beats, w.addr));
        end
        w.error = line_error(mem.write_error_lines, w.addr, w.beats);
        check_write(w);
        if (w.hmb_plain) hmb_writes++;
        w.ready_cycle = cycle + $urandom_range(wr_latency_max, wr_latency_min);
        writes_done.push_back(w);
      end

      // write response, any order across ids
      if (bvalid_o && bready_i) bvalid_o <= 0;
      if ((!bvalid_o || bready_i) && $urandom_range(99) >= b_gap_pct) begin
        automatic int eligible[$];
        foreach (writes_done[i]) begin
          automatic bit older = 0;
          if (writes_done[i].ready_cycle > cycle) continue;
          for (int j = 0; j < i; j++) if (writes_done[j].id == writes_done[i].id) older = 1;
          if (!older) eligible.push_back(i);
        end
        if (eligible.size() > 0) begin
          automatic int choice = eligible[$urandom_range(eligible.size() - 1)];
          automatic write_t w = writes_done[choice];
          apply_write(w);
          writes_done.delete(choice);
          writes_outstanding--;
          bvalid_o <= 1;
          bid_o <= HOST_ID_W'(w.id);
          bresp_o <= w.error ? 2'b10 : 2'b00;
        end
      end
    end
  end

endmodule
