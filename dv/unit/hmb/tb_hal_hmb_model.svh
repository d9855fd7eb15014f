  // reference model of the buffer, written from the specification

  typedef struct {
    longint badd;
    longint bsize;
  } desc_t;

  // firmware limits as written
  longint m_hmmin;
  int m_hmmaxd;
  bit m_hmnar;

  // enabled buffer and kept record
  bit m_enabled;
  bit m_released;
  bit m_hmnare;
  bit m_closed;
  desc_t m_desc[$];
  longint m_page;
  longint m_hsize;
  longint m_list;
  bit m_record;
  desc_t r_desc[$];
  longint r_hsize;
  int r_mps;
  longint r_list;

  // what the back end wrote, by offset
  byte unsigned shadow[longint];
  bit unknown[longint];

  // answers expected in request order
  typedef struct {
    logic [HMB_ID_W-1:0] id;
    longint offset;
    int length;
    int allowed;
    bit check_data;
    byte unsigned data[$];
  } expect_t;

  expect_t exp_reads[$];
  expect_t exp_writes[$];
  int racy_mask;
  int status_seen[8];

  function automatic int bit_of(hal_hmb_status_e status);
    return 1 << int'(status);
  endfunction

  function automatic longint page_bytes(int mps);
    return longint'(4096) << mps;
  endfunction

  function automatic longint translate(longint offset);
    longint start;
    start = 0;
    foreach (m_desc[d]) begin
      if (offset < start + m_desc[d].bsize * m_page) return m_desc[d].badd + offset - start;
      start += m_desc[d].bsize * m_page;
    end
    return -1;
  endfunction

  // buffer accesses stay inside the regions of the descriptors; lists lie below them
  function automatic void check_region(longint addr, int length);
    bit found;
    if (addr < HostBase) return;
    found = 1'b0;
    foreach (m_desc[d]) begin
      if (addr >= m_desc[d].badd && addr + length <= m_desc[d].badd + m_desc[d].bsize * m_page) begin
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("host access at %0h outside the descriptors", addr));
  endfunction

  function automatic hal_hmb_status_e predict(hal_hmb_req_t req);
    longint host;
    if (fn_reset) return HMB_ABORTED;
    if (!m_enabled || m_released) return HMB_DISABLED;
    if (req.length == 0 || req.length > 512 || (req.offset % 512) + req.length > 512 ||
        req.offset + req.length > m_hsize) begin
      return HMB_OUT_OF_RANGE;
    end
    if (m_closed && m_hmnare && !req.admin) return HMB_RESTRICTED;
    host = translate(req.offset);
    if (!bme || in_error(host)) return HMB_HOST_ERROR;
    return HMB_SUCCESS;
  endfunction

  function automatic int beats_of_request(longint offset, int length);
    if (length == 0) return 1;
    return int'(((offset % 64) + length + 63) / 64);
  endfunction

  // a write is taken into the shadow in request order, as the window order requires
  function automatic void accept(hal_hmb_req_t req, byte unsigned bytes[$]);
    expect_t entry;
    hal_hmb_status_e status;
    status = predict(req);
    entry.id = req.id;
    entry.offset = req.offset;
    entry.length = int'(req.length);
    entry.allowed = bit_of(status) | racy_mask;
    entry.check_data = racy_mask == 0 && status == HMB_SUCCESS;
    if (req.write) begin
      for (int i = 0; i < int'(req.length); i++) begin
        if (racy_mask != 0) begin
          unknown[req.offset+i] = 1'b1;
        end else if (status == HMB_SUCCESS) begin
          shadow[req.offset+i] = bytes[i];
        end
      end
      exp_writes.push_back(entry);
    end else begin
      for (int i = 0; i < int'(req.length) && entry.check_data; i++) begin
        longint off;
        off = req.offset + i;
        if (unknown.exists(off)) entry.data.push_back(8'h00);
        else if (shadow.exists(off)) entry.data.push_back(shadow[off]);
        else entry.data.push_back(host_byte(translate(off)));
      end
      exp_reads.push_back(entry);
    end
  endfunction

  // back-end requests and write data
  hal_hmb_req_t req_queue[$];
  byte unsigned req_bytes[$][$];
  hal_hmb_wbeat_t wbeat_queue[$];
  int rdata_beat;
  longint last_accept;
  longint last_rdata_first;
  int accepted;

  // handshakes are taken at the clock edge, the next offer is made at the falling edge
  bit req_taken;
  bit wdata_taken;

  always @(posedge clk) begin
    req_taken = rst_n && hmb_req_valid && hmb_req_ready;
    wdata_taken = rst_n && hmb_wdata_valid && hmb_wdata_ready;
    if (req_taken) begin
      accept(req_queue[0], req_bytes[0]);
      void'(req_queue.pop_front());
      void'(req_bytes.pop_front());
      last_accept = cycle;
      accepted++;
    end
    if (rst_n && hmb_rdata_valid && hmb_rdata_ready) take_rdata(hmb_rdata);
    if (rst_n && hmb_wrsp_valid && hmb_wrsp_ready) take_wrsp(hmb_wrsp);
  end

  always @(negedge clk) begin
    if (!rst_n && cycle < 2) begin
      hmb_req_valid <= 1'b0;
      hmb_wdata_valid <= 1'b0;
    end else if (!hmb_req_valid || req_taken) begin
      hmb_req_valid <= 1'b0;
      if (req_queue.size() != 0 && chance(req_percent)) begin
        hmb_req_valid <= 1'b1;
        hmb_req <= req_queue[0];
      end
    end
    if (!rst_n && cycle < 2) begin
      hmb_wdata <= '0;
    end else if (!hmb_wdata_valid || wdata_taken) begin
      hmb_wdata_valid <= 1'b0;
      if (wbeat_queue.size() != 0 && chance(req_percent)) begin
        hmb_wdata_valid <= 1'b1;
        hmb_wdata <= wbeat_queue.pop_front();
      end
    end
    hmb_rdata_ready <= chance(rdata_ready_percent);
    hmb_wrsp_ready  <= chance(wrsp_ready_percent);
  end

  function automatic void take_rdata(hal_hmb_rbeat_t beat);
    expect_t entry;
    int beats;
    longint first;
    if (exp_reads.size() == 0) begin
      fail("read beat without a request");
      return;
    end
    entry = exp_reads[0];
    beats = beats_of_request(entry.offset, entry.length);
    first = (entry.offset & ~longint'(63)) + 64 * rdata_beat;
    if (rdata_beat == 0) last_rdata_first = cycle;
    check("read id", beat.id, entry.id);
    if (((entry.allowed >> int'(beat.status)) & 1) == 0) begin
      check($sformatf("read status %0d of id %0h allowed", beat.status, beat.id), entry.allowed, 0);
    end
    status_seen[int'(beat.status)]++;
    check("read last", beat.last, rdata_beat == beats - 1);
    for (int i = 0; i < 64; i++) begin
      longint off;
      bit want;
      int index;
      off  = first + i;
      want = entry.length != 0 && off >= entry.offset && off < entry.offset + entry.length;
      if (beat.keep[i] != want) begin
        check($sformatf("read keep lane %0d", i), beat.keep[i], want);
        break;
      end
      if (want && beat.status == HMB_SUCCESS && entry.check_data && !unknown.exists(off)) begin
        index = int'(off - entry.offset);
        check($sformatf("read data at %0h", off), beat.data[8*i+:8], entry.data[index]);
      end
      if (beat.status inside {HMB_DISABLED, HMB_OUT_OF_RANGE, HMB_RESTRICTED, HMB_ABORTED}) begin
        if (beat.data[8*i+:8] != 0) check("refused read data zero", beat.data[8*i+:8], 0);
      end
    end
    if (rdata_beat == beats - 1 || beat.last) begin
      rdata_beat = 0;
      void'(exp_reads.pop_front());
    end else begin
      rdata_beat++;
    end
  endfunction

  function automatic void take_wrsp(hal_hmb_wrsp_t rsp);
    if (exp_writes.size() == 0) begin
      fail("write response without a request");
      return;
    end
    check("write id", rsp.id, exp_writes[0].id);
    if (((exp_writes[0].allowed >> int'(rsp.status)) & 1) == 0) begin
      check($sformatf("write status %0d of id %0h allowed", rsp.status, rsp.id), exp_writes[0].allowed,
            0);
    end
    status_seen[int'(rsp.status)]++;
    void'(exp_writes.pop_front());
  endfunction

  // firmware side
  hal_event_t events[$];
  int release_delay;
  tag_t next_tag;

  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_ready) events.push_back(evt);
  end

  function automatic hal_hmb_set_t make_set(bit ehm, bit mr, bit hmnare, longint hsize,
                                            longint list, longint count);
    next_tag++;
    return '{tag: next_tag, ehm: ehm, mr: mr, hmnare: hmnare, hsize: 32'(hsize),
             list_addr: 64'(list), list_count: 32'(count)};
  endfunction

  // writes a descriptor list into host memory
  function automatic void write_list(longint list, desc_t descs[$]);
    foreach (descs[d]) begin
      for (int i = 0; i < 8; i++) host_mem[list+16*d+i] = 8'(descs[d].badd >> (8 * i));
      for (int i = 0; i < 4; i++) host_mem[list+16*d+8+i] = 8'(descs[d].bsize >> (8 * i));
      for (int i = 12; i < 16; i++) host_mem[list+16*d+i] = 8'($urandom);
    end
  endfunction

  function automatic void make_descs(int count, int mps, output desc_t descs[$]);
    descs = {};
    for (int d = 0; d < count; d++) begin
      desc_t desc;
      desc.badd = HostBase + HostStride * d + page_bytes(mps) * pick(0, 7);
      desc.bsize = pick(1, 3);
      descs.push_back(desc);
    end
  endfunction

  function automatic longint total_pages(desc_t descs[$]);
    longint sum;
    sum = 0;
    foreach (descs[d]) sum += descs[d].bsize;
    return sum;
  endfunction

  function automatic bit same_record(desc_t descs[$], longint hsize, int mps, longint list);
    if (!m_record || hsize != r_hsize || mps != r_mps || (list & ~longint'(15)) != r_list ||
        descs.size() != r_desc.size()) begin
      return 1'b0;
    end
    foreach (descs[d]) begin
      if (descs[d].badd != r_desc[d].badd || descs[d].bsize != r_desc[d].bsize) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_enable_event(hal_event_t event_seen, bit returned, int count,
                                    longint hsize);
    check("event kind", event_seen.kind, EVT_HMB_ENABLED);
    check("event returned", event_seen.reason[0], returned);
    check("event arg0", event_seen.arg0, count);
    check("event arg1", event_seen.arg1, hsize);
    check("event fn", event_seen.fn, 0);
  endfunction

  function automatic void adopt(desc_t descs[$], longint hsize, longint list, bit hmnare);
    m_enabled = 1'b1;
    m_released = 1'b0;
    m_desc = descs;
    m_page = page_bytes(int'(cc_mps));
    m_hsize = hsize * m_page;
    m_list = list & ~longint'(15);
    m_hmnare = hmnare && m_hmnar;
    m_record = 1'b1;
    r_desc = descs;
    r_hsize = hsize;
    r_mps = int'(cc_mps);
    r_list = m_list;
    shadow.delete();
    unknown.delete();
  endfunction

