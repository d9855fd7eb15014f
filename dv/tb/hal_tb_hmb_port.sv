module hal_tb_hmb_port
  import hal_pkg::*;
  import hal_tb_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  output logic           req_valid_o,
  input  logic           req_ready_i,
  output hal_hmb_req_t   req_o,
  output logic           wdata_valid_o,
  input  logic           wdata_ready_i,
  output hal_hmb_wbeat_t wdata_o,
  input  logic           rdata_valid_i,
  output logic           rdata_ready_o,
  input  hal_hmb_rbeat_t rdata_i,
  input  logic           wrsp_valid_i,
  output logic           wrsp_ready_o,
  input  hal_hmb_wrsp_t  wrsp_i
);

  // knobs
  int unsigned req_gap_pct = 0;
  int unsigned wdata_gap_pct = 0;
  int unsigned rdata_ready_pct = 100;
  int unsigned wrsp_ready_pct = 100;
  // offer a write's data from the cycle it is posted, ahead of its request;
  // change it only while the port is quiet
  bit wdata_early = 0;

  hal_tb_hmb_req queued[$];
  hal_tb_hmb_req reads[$];
  hal_tb_hmb_req writes[$];
  hal_tb_hmb_req to_check[$];
  hal_hmb_wbeat_t wbeats[$];
  hal_tb_hmb_req wbeat_owner[$];
  longint unsigned serial;
  int read_beat;

  // buffer contents by offset as the back end wrote them; unknown bytes
  // were written by a write that did not report success
  logic [7:0] shadow[u64];
  longint unsigned writer[u64];
  bit unknown[u64];
  bit failed[longint unsigned];

  // statistics
  longint unsigned by_status[2][8];
  longint unsigned read_bytes;
  longint unsigned write_bytes;
  longint unsigned lost;
  int unsigned mismatches;
  longint unsigned early_offer_cycles;
  longint unsigned early_beats_taken;

  // requests

  function automatic hal_tb_hmb_req make(bit write, u64 offset, int length, bit admin = 0);
    hal_tb_hmb_req req = new();
    req.write = write;
    req.admin = admin;
    req.offset = offset;
    req.length = length;
    if (write) begin
      req.data = new[length];
      foreach (req.data[i]) req.data[i] = 8'($urandom());
    end
    return req;
  endfunction

  function automatic void post(hal_tb_hmb_req req);
    req.serial = ++serial;
    req.id = int'(req.serial % 256);
    req.post_cycle = cycle;
    queued.push_back(req);
    if (wdata_early && req.write) offer_beats(req);
  endfunction

  // the beats that cover a write's bytes, in request order
  function automatic void offer_beats(hal_tb_hmb_req req);
    int first = int'(req.offset % 64);
    for (int b = 0; b < req.beats(); b++) begin
      hal_hmb_wbeat_t beat;
      beat.data = '0;
      beat.keep = req.keep_of(b);
      beat.last = (b == req.beats() - 1);
      for (int i = 0; i < 64; i++)
        if (beat.keep[i]) beat.data[8*i+:8] = req.data[64 * b + i - first];
      wbeats.push_back(beat);
      wbeat_owner.push_back(req);
    end
    req.beats_offered = 1;
  endfunction

  function automatic hal_tb_hmb_req issue(bit write, u64 offset, int length, bit admin = 0);
    hal_tb_hmb_req req = make(write, offset, length, admin);
    post(req);
    return req;
  endfunction

  // a random access inside one window of the first span bytes
  function automatic hal_tb_hmb_req random_req(u64 span, int write_pct = 50, int admin_pct = 0,
                                               int full_pct = 25);
    u64 windows = (span + HMB_WINDOW_BYTES - 1) / HMB_WINDOW_BYTES;
    u64 window = (windows > 1) ? u64'($urandom_range(int'(windows - 1))) : 0;
    u64 base = window * HMB_WINDOW_BYTES;
    int room = (span - base < HMB_WINDOW_BYTES) ? int'(span - base) : HMB_WINDOW_BYTES;
    int start = 0;
    int length = room;
    if ($urandom_range(99) >= full_pct) begin
      start = $urandom_range(room - 1);
      length = $urandom_range(room - start, 1);
    end
    return make($urandom_range(99) < write_pct, base + u64'(start), length,
                $urandom_range(99) < admin_pct);
  endfunction

  // expected bytes of a read at acceptance
  function automatic void snapshot(hal_tb_hmb_req req);
    req.expected = new[req.length];
    req.expected_known = new[req.length];
    req.expected_writer = new[req.length];
    req.got = new[req.length];
    for (int i = 0; i < req.length; i++) begin
      u64 offset = req.offset + u64'(i);
      u64 address;
      int descriptor;
      req.expected_writer[i] = 0;
      req.expected_known[i] = 1;
      if (unknown.exists(offset)) req.expected_known[i] = 0;
      else if (shadow.exists(offset)) begin
        req.expected[i] = shadow[offset];
        req.expected_writer[i] = writer[offset];
      end else if (model.hmb.translate(offset, address, descriptor))
        req.expected[i] = host_memory.get_byte(address);
      else req.expected_known[i] = 0;
    end
  endfunction

  function automatic void accept(hal_tb_hmb_req req);
    req.accepted = 1;
    req.accept_cycle = cycle;
    req.allowed = model.hmb.allowed(req.admin, req.offset, req.length);
    tb_debug($sformatf("hmb: accepted %s, allowed %s", req.describe(), hmb_mask_text(req.allowed)));
    if (req.write) begin
      if (!req.beats_offered) offer_beats(req);
      for (int i = 0; i < req.length; i++) begin
        u64 offset = req.offset + u64'(i);
        shadow[offset] = req.data[i];
        writer[offset] = req.serial;
        unknown.delete(offset);
      end
      writes.push_back(req);
    end else begin
      snapshot(req);
      reads.push_back(req);
    end
  endfunction

  // widen what outstanding requests may get, as a reset or a clear of bus
  // master enable does to requests not yet issued
  function automatic void widen(hmb_mask_t mask, bit plain_only = 0);
    foreach (reads[i]) if (!plain_only || !reads[i].admin) reads[i].allowed |= mask;
    foreach (writes[i]) if (!plain_only || !writes[i].admin) writes[i].allowed |= mask;
  endfunction

  function automatic void check_status(hal_tb_hmb_req req, hal_hmb_status_e status);
    tb_check(req.allowed[int'(status)],
             $sformatf("%s: status %s, the model allows %s", req.describe(), status.name(),
                       hmb_mask_text(req.allowed)));
  endfunction

  // responses

  function automatic void read_beat_in(hal_hmb_rbeat_t beat);
    hal_tb_hmb_req req;
    logic [63:0] keep;
    u64 line;
    if (reads.size() == 0) begin
      tb_error($sformatf("buffer read beat id %0d with no read outstanding", beat.id));
      return;
    end
    req = reads[0];
    keep = req.keep_of(read_beat);
    line = (req.offset & ~u64'(63)) + u64'(64 * read_beat);
    if (read_beat == 0) req.first_beat_cycle = cycle;
    tb_check(beat.id == HMB_ID_W'(req.id) && beat.keep == keep &&
             beat.last == (read_beat == req.beats() - 1),
             $sformatf("%s beat %0d: id %0d keep %h last %0d, expected id %0d keep %h last %0d",
                       req.describe(), read_beat, beat.id, beat.keep, beat.last, req.id, keep,
                       read_beat == req.beats() - 1));
    check_status(req, beat.status);
    if (req.length == 0)
      tb_check(beat.data == '0, $sformatf("%s: the beat of a read of length 0 carries data", req.describe()));
    req.beat_status.push_back(beat.status);
    by_status[0][int'(beat.status)]++;
    for (int i = 0; i < 64; i++) begin
      int index = int'(line + u64'(i) - req.offset);
      if (!keep[i]) continue;
      req.got[index] = beat.data[8*i+:8];
      if (beat.status inside {HMB_ABORTED, HMB_DISABLED, HMB_OUT_OF_RANGE, HMB_RESTRICTED})
        tb_check(beat.data[8*i+:8] == 0, $sformatf("%s: refused beat with nonzero data",
                                                   req.describe()));
    end
    if (beat.status == HMB_SUCCESS) read_bytes += $countones(keep);
    read_beat++;
    if (read_beat == req.beats() || beat.last) begin
      req.status = req.beat_status[0];
      req.done = 1;
      req.done_cycle = cycle;
      read_beat = 0;
      void'(reads.pop_front());
      to_check.push_back(req);
    end
  endfunction

  function automatic void write_rsp_in(hal_hmb_wrsp_t rsp);
    hal_tb_hmb_req req;
    if (writes.size() == 0 || !writes[0].accepted || writes[0].done) begin
      tb_error($sformatf("buffer write response id %0d with no write outstanding", rsp.id));
      return;
    end
    req = writes.pop_front();
    tb_check(rsp.id == HMB_ID_W'(req.id), $sformatf("%s: response id %0d, expected %0d (order)",
                                                     req.describe(), rsp.id, req.id));
    check_status(req, rsp.status);
    by_status[1][int'(rsp.status)]++;
    req.status = rsp.status;
    req.done = 1;
    req.done_cycle = cycle;
    if (rsp.status == HMB_SUCCESS) write_bytes += u64'(req.length);
    else begin
      failed[req.serial] = 1;
      for (int i = 0; i < req.length; i++) begin
        u64 offset = req.offset + u64'(i);
        if (writer.exists(offset) && writer[offset] == req.serial) begin
          shadow.delete(offset);
          writer.delete(offset);
          unknown[offset] = 1;
        end
      end
    end
  endfunction

  // a read is compared once every write accepted before it has answered
  function automatic void compare(hal_tb_hmb_req req);
    int bad = 0;
    for (int i = 0; i < req.length; i++) begin
      int beat = int'(((req.offset % 64) + u64'(i)) / 64);
      if (req.beat_status[beat] != HMB_SUCCESS || !req.expected_known[i]) continue;
      if (req.expected_writer[i] != 0 && failed.exists(req.expected_writer[i])) continue;
      if (req.got[i] !== req.expected[i]) begin
        if (bad == 0)
          tb_error($sformatf("%s: byte at offset %h is %h, expected %h", req.describe(),
                             req.offset + u64'(i), req.got[i], req.expected[i]));
        bad++;
      end
    end
    check_count++;
    if (bad > 0) mismatches++;
  endfunction

  function automatic void compare_ready();
    longint unsigned oldest = '1;
    foreach (writes[i]) if (writes[i].serial < oldest) oldest = writes[i].serial;
    for (int k = to_check.size() - 1; k >= 0; k--)
      if (to_check[k].serial < oldest) begin
        compare(to_check[k]);
        to_check.delete(k);
      end
  endfunction

  // every written byte lies in host memory where the descriptors put it;
  // run with no write outstanding
  function automatic void check_placement();
    int bad = 0;
    foreach (shadow[offset]) begin
      u64 address;
      int descriptor;
      if (!model.hmb.translate(offset, address, descriptor)) continue;
      if (host_memory.get_byte(address) !== shadow[offset]) begin
        if (bad == 0)
          tb_error($sformatf("offset %h: host memory at %h holds %h, the back end wrote %h", offset,
                             address, host_memory.get_byte(address), shadow[offset]));
        bad++;
      end
    end
    check_count++;
  endfunction

  // a buffer with another layout starts from its host memory
  function automatic void forget_contents();
    shadow.delete();
    writer.delete();
    unknown.delete();
  endfunction

  function automatic int outstanding();
    return queued.size() + reads.size() + writes.size();
  endfunction

  task automatic wait_quiet(int limit = 100000);
    int waited = 0;
    while ((outstanding() != 0 || to_check.size() != 0) && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    tb_check(outstanding() == 0, $sformatf("%0d buffer requests unanswered after %0d cycles (%0d queued)",
                                           outstanding(), limit, queued.size()));
  endtask

  function automatic void report(string what);
    $display("measure: %s: reads %0d %0d %0d %0d %0d %0d, writes %0d %0d %0d %0d %0d %0d (success, disabled, out of range, restricted, host error, aborted)",
             what, by_status[0][0], by_status[0][1], by_status[0][2], by_status[0][3],
             by_status[0][4], by_status[0][5], by_status[1][0], by_status[1][1], by_status[1][2],
             by_status[1][3], by_status[1][4], by_status[1][5]);
  endfunction

  // drivers and monitors

  initial begin
    req_valid_o = 0;
    req_o = '0;
    wdata_valid_o = 0;
    wdata_o = '0;
    rdata_ready_o = 0;
    wrsp_ready_o = 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (reads[i]) reads[i].lost = 1;
      foreach (writes[i]) writes[i].lost = 1;
      lost += reads.size() + writes.size();
      reads.delete();
      writes.delete();
      wbeats.delete();
      wbeat_owner.delete();
      // data offered early goes again for the writes still waiting on the
      // port, since the block forgets any of it taken before the reset
      foreach (queued[i]) if (queued[i].write && queued[i].beats_offered) offer_beats(queued[i]);
      to_check.delete();
      read_beat = 0;
      wdata_valid_o <= 0;
      rdata_ready_o <= 0;
      wrsp_ready_o <= 0;
    end else begin
      if (rdata_valid_i && rdata_ready_o) read_beat_in(rdata_i);
      if (wrsp_valid_i && wrsp_ready_o) write_rsp_in(wrsp_i);
      rdata_ready_o <= ($urandom_range(99) < rdata_ready_pct);
      wrsp_ready_o <= ($urandom_range(99) < wrsp_ready_pct);

      // beats on the port before their request has been taken
      if (wdata_valid_o && wbeat_owner.size() > 0 && !wbeat_owner[0].accepted &&
          !(req_valid_o && req_ready_i && queued.size() > 0 && queued[0] == wbeat_owner[0])) begin
        early_offer_cycles++;
        if (wdata_ready_i) early_beats_taken++;
      end

      if (wdata_valid_o && wdata_ready_i) begin
        void'(wbeats.pop_front());
        void'(wbeat_owner.pop_front());
      end
      if (wbeats.size() > 0 && (wdata_valid_o || $urandom_range(99) >= wdata_gap_pct)) begin
        wdata_valid_o <= 1;
        wdata_o <= wbeats[0];
      end else wdata_valid_o <= 0;
    end

    // a request may wait on the port through a reset
    if (req_valid_o && req_ready_i && rst_ni) accept(queued.pop_front());
    if (queued.size() > 0 && (req_valid_o && !req_ready_i || $urandom_range(99) >= req_gap_pct)) begin
      hal_hmb_req_t word;
      word.write = queued[0].write;
      word.admin = queued[0].admin;
      word.offset = HMB_OFF_W'(queued[0].offset);
      word.length = CHUNK_LEN_W'(queued[0].length);
      word.id = HMB_ID_W'(queued[0].id);
      req_valid_o <= 1;
      req_o <= word;
    end else req_valid_o <= 0;
    if (rst_ni) compare_ready();
  end

endmodule
