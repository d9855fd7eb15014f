  // host memory buffer: the firmware limits, the buffer's state and kept
  // record, and the outcome of every set, get and access

  typedef struct {
    u64 badd;
    logic [31:0] bsize;
  } hmb_desc_t;

  typedef struct {
    logic [31:0] hsize;
    int mps;
    logic [63:0] list_addr;
    logic [31:0] count;
    hmb_desc_t descs[$];
  } hmb_layout_t;

  typedef enum int {
    HMB_OFF,
    HMB_LOADING,
    HMB_ON,
    HMB_RELEASE_WAIT,
    HMB_RELEASING
  } hmb_phase_e;

  // what decides the status of an access accepted now
  typedef struct {
    bit resetting;
    bit serving;
    bit closed;
  } hmb_gate_t;

  typedef logic [7:0] hmb_mask_t;

  function automatic hmb_mask_t hmb_bit(hal_hmb_status_e status);
    return hmb_mask_t'(1) << int'(status);
  endfunction

  function automatic string hmb_mask_text(hmb_mask_t mask);
    string text = "";
    for (int s = 0; s < 6; s++)
      if (mask[s]) begin
        hal_hmb_status_e status = hal_hmb_status_e'(s);
        text = {text, (text == "") ? "" : "|", status.name()};
      end
    return text;
  endfunction

  class hal_tb_hmb_model;
    // firmware limits
    int unsigned hmmin;
    int unsigned hmminds;
    int unsigned hmmaxd;
    bit hmnar;

    // the buffer
    hmb_phase_e phase = HMB_OFF;
    bit ehm;
    bit mr;
    bit hmnare;
    hmb_layout_t cur;
    bit record_valid;
    hmb_layout_t record;
    bit last_returned;
    // the enable in progress and what it will do
    hmb_layout_t pending;
    bit pending_mr;
    bit pending_hmnare;
    bit pending_ok;
    bit pending_returned;

    // access gate, with the next one while a change is in progress
    hmb_gate_t gate;
    hmb_gate_t next_gate;
    bit changing;
    bit host_error_ok;

    // host memory that belongs to the buffer and to its list
    hal_tb_region buffer_regions[$];
    hal_tb_region list_region;
    int admin_descriptor = -1;

    // events in the order the block must raise them, and those that a
    // reset may have cut off
    hal_event_t expected_events[$];
    hal_event_t optional_events[$];
    int events_seen;
    int enables;
    int returns;
    int disables;

    // limits written through FW_HMB_*; returns 1 when the block must reject
    function bit write_reg(logic [7:0] offset, logic [31:0] data);
      case (offset)
        FW_HMB_MIN: hmmin = data;
        FW_HMB_MINDS: hmminds = data;
        FW_HMB_CONFIG: begin
          if (data[HMB_MAXD_W-1:0] > HMB_DESCS) return 1;
          hmmaxd = data[HMB_MAXD_W-1:0];
          hmnar = data[HMB_CONFIG_HMNAR];
        end
        default: ;
      endcase
      return 0;
    endfunction

    static function u64 page_bytes(int mps);
      return u64'(4096) << mps;
    endfunction

    function u64 buffer_bytes();
      return u64'(cur.hsize) * page_bytes(cur.mps);
    endfunction

    // the list as it lies in host memory now
    static function void read_list(logic [63:0] list_addr, int count, ref hmb_desc_t descs[$]);
      descs.delete();
      for (int i = 0; i < count; i++) begin
        hmb_desc_t d;
        u64 entry = list_addr + u64'(HMB_DESC_BYTES * i);
        d.badd = {host_memory.get_dword(entry + 4), host_memory.get_dword(entry)};
        d.bsize = host_memory.get_dword(entry + 8);
        descs.push_back(d);
      end
    endfunction

    static function bit same_layout(hmb_layout_t a, hmb_layout_t b);
      if (a.hsize != b.hsize || a.mps != b.mps || a.list_addr != b.list_addr || a.count != b.count ||
          a.descs.size() != b.descs.size())
        return 0;
      foreach (a.descs[i])
        if (a.descs[i].badd != b.descs[i].badd || a.descs[i].bsize != b.descs[i].bsize) return 0;
      return 1;
    endfunction

    // set features 0dh: checks 1 to 8 in order, the list taken from host
    // memory and its read error from the planted error lines; bme is the
    // bus master enable that the list read will see
    function hal_status_t set_status(int fn, bit sv, logic [31:0] cdw11, logic [31:0] cdw12,
                                     logic [31:0] cdw13, logic [31:0] cdw14, logic [31:0] cdw15,
                                     int mps, bit bme, output bit list_read);
      u64 page = page_bytes(mps);
      u64 sum = 0;
      list_read = 0;
      if (fn != 0) return status_generic(SC_INVALID_FIELD);
      if (sv) return status_specific(SC_FEATURE_NOT_SAVEABLE);
      if (phase inside {HMB_LOADING, HMB_RELEASE_WAIT, HMB_RELEASING})
        return status_generic(SC_COMMAND_SEQUENCE_ERROR);
      if (!cdw11[0]) return STATUS_SUCCESS;
      if (phase == HMB_ON) return status_generic(SC_COMMAND_SEQUENCE_ERROR);
      if (cdw15 == 0 || cdw15 > hmmaxd || cdw12 == 0 ||
          u64'(cdw12) * page < u64'(hmmin) * 4096 || u64'(cdw12) * page > (u64'(1) << HMB_OFF_W))
        return status_generic(SC_INVALID_FIELD);
      list_read = 1;
      pending.hsize = cdw12;
      pending.mps = mps;
      pending.list_addr = {cdw14, cdw13[31:4], 4'h0};
      pending.count = cdw15;
      read_list(pending.list_addr, cdw15, pending.descs);
      if (!bme || host_memory.read_error_pending(pending.list_addr, u64'(HMB_DESC_BYTES) * cdw15))
        return status_generic(SC_DATA_TRANSFER_ERROR);
      foreach (pending.descs[i]) begin
        if (pending.descs[i].bsize == 0 || pending.descs[i].badd % page != 0)
          return status_generic(SC_INVALID_FIELD);
        sum += u64'(pending.descs[i].bsize);
      end
      if (sum != u64'(cdw12)) return status_generic(SC_INVALID_FIELD);
      return STATUS_SUCCESS;
    endfunction

    // a set of function 0 was submitted with the predicted status
    function void set_submitted(logic [31:0] cdw11, hal_status_t status, bit list_read);
      if (status != STATUS_SUCCESS && !list_read) return;
      if (!cdw11[0]) begin
        if (phase == HMB_ON) begin
          hal_event_t evt = '0;
          evt.kind = EVT_HMB_DISABLE_REQUEST;
          expected_events.push_back(evt);
          phase = HMB_RELEASE_WAIT;
          disables++;
        end
        return;
      end
      phase = HMB_LOADING;
      pending_ok = (status == STATUS_SUCCESS);
      pending_mr = cdw11[1];
      pending_hmnare = cdw11[2] && hmnar;
      list_region_active(1);
      if (pending_ok) begin
        hal_event_t evt = '0;
        pending_returned = pending_mr && record_valid && same_layout(pending, record);
        evt.kind = EVT_HMB_ENABLED;
        evt.reason = pending_returned;
        evt.arg0 = pending.count[15:0];
        evt.arg1 = pending.hsize;
        expected_events.push_back(evt);
        cur = pending;
        activate_buffer(1);
        begin_change('{resetting: 0, serving: 1, closed: 0});
      end
    endfunction

    // the enable or disable completed as predicted
    function void set_completed(logic [31:0] cdw11, hal_status_t status);
      if (status == status_generic(SC_COMMAND_SEQUENCE_ERROR)) return;
      if (cdw11[0] && phase == HMB_LOADING) begin
        list_region_active(0);
        if (pending_ok) begin
          phase = HMB_ON;
          ehm = 1;
          mr = pending_mr;
          hmnare = pending_hmnare;
          record = pending;
          record_valid = 1;
          last_returned = pending_returned;
          enables++;
          if (pending_returned) returns++;
          settle();
        end else begin
          phase = HMB_OFF;
          record_valid = 0;
        end
      end else if (!cdw11[0] && phase == HMB_RELEASING) begin
        phase = HMB_OFF;
        disable_buffer();
        settle();
      end
    endfunction

    // the enable in progress will fail its list read after all
    function void fail_pending();
      if (phase != HMB_LOADING || !pending_ok) return;
      pending_ok = 0;
      void'(expected_events.pop_back());
      activate_buffer(0);
      changing = 0;
    endfunction

    // firmware releases the buffer during a disable
    function void release_begin();
      if (phase != HMB_RELEASE_WAIT) return;
      phase = HMB_RELEASING;
      begin_change('{resetting: 0, serving: 0, closed: 0});
    endfunction

    function void release_done();
      if (phase == HMB_RELEASING) settle();
    endfunction

    function void disable_buffer();
      ehm = 0;
      mr = 0;
      hmnare = 0;
      cur.hsize = 0;
      cur.count = 0;
      cur.list_addr = 0;
      cur.descs.delete();
      activate_buffer(0);
    endfunction

    // controller reset or flr of function 0: from its event until it is
    // reported done; the record survives
    function void reset_begin();
      begin_change('{resetting: 1, serving: 0, closed: 0});
      if (phase != HMB_ON) forget_events();
      phase = HMB_OFF;
      ehm = 0;
      mr = 0;
      hmnare = 0;
    endfunction

    function void reset_done();
      disable_buffer();
      list_region_active(0);
      begin_change('{resetting: 0, serving: 0, closed: 0});
      settle();
    endfunction

    // rst_ni drops everything
    function void power_on();
      phase = HMB_OFF;
      record_valid = 0;
      last_returned = 0;
      hmmin = 0;
      hmminds = 0;
      hmmaxd = 0;
      hmnar = 0;
      disable_buffer();
      list_region_active(0);
      gate = '{resetting: 0, serving: 0, closed: 0};
      changing = 0;
    endfunction

    // access gate
    function void begin_change(hmb_gate_t next);
      if (changing) gate = next_gate;
      next_gate = next;
      changing = 1;
    endfunction

    function void settle();
      if (changing) gate = next_gate;
      changing = 0;
    endfunction

    function void close(bit closed);
      hmb_gate_t next = changing ? next_gate : gate;
      next.closed = closed;
      begin_change(next);
    endfunction

    function hmb_mask_t gate_mask(hmb_gate_t g, bit admin, u64 offset, int length);
      if (g.resetting) return hmb_bit(HMB_ABORTED);
      if (!g.serving) return hmb_bit(HMB_DISABLED);
      if (length == 0 || length > HMB_WINDOW_BYTES ||
          (offset >> HMB_WINDOW_SHIFT) != ((offset + u64'(length) - 1) >> HMB_WINDOW_SHIFT) ||
          offset + u64'(length) > buffer_bytes())
        return hmb_bit(HMB_OUT_OF_RANGE);
      if (g.closed && !admin) return hmb_bit(HMB_RESTRICTED);
      return hmb_bit(HMB_SUCCESS) | (host_error_ok ? hmb_bit(HMB_HOST_ERROR) : 0);
    endfunction

    // statuses that an access accepted now may get
    function hmb_mask_t allowed(bit admin, u64 offset, int length);
      hmb_mask_t mask = gate_mask(gate, admin, offset, length);
      if (changing) mask |= gate_mask(next_gate, admin, offset, length);
      // the end of a reset of function 0 is seen only later through CSTS or
      // FLR done, and the buffer is disabled from then on
      if (changing && next_gate.resetting) mask |= hmb_bit(HMB_DISABLED);
      return mask;
    endfunction

    // host address of a buffer offset, from the descriptors in list order
    function bit translate(u64 offset, output u64 address, output int descriptor);
      u64 start = 0;
      u64 page = page_bytes(cur.mps);
      foreach (cur.descs[i]) begin
        u64 size = u64'(cur.descs[i].bsize) * page;
        if (offset < start + size) begin
          address = cur.descs[i].badd + (offset - start);
          descriptor = i;
          return 1;
        end
        start += size;
      end
      address = 0;
      descriptor = -1;
      return 0;
    endfunction

    // host memory regions of the buffer and of its list
    function void activate_buffer(bit on);
      foreach (buffer_regions[i]) buffer_regions[i].active = on;
    endfunction

    function void list_region_active(bit on);
      if (list_region != null) list_region.active = on;
    endfunction

    // get features 0dh: status, dw0 and the 4 KiB attributes data
    function hal_status_t get_status(int fn, int sel, output logic [31:0] dw0,
                                     output logic [7:0] data[]);
      bit current = (sel == 0 || sel == 3) && ehm;
      data = new[4096];
      foreach (data[i]) data[i] = 0;
      dw0 = 0;
      if (fn != 0 || sel > 3) return status_generic(SC_INVALID_FIELD);
      if (current) begin
        logic [127:0] attributes = {cur.count, cur.list_addr[63:32], cur.list_addr[31:4], 4'h0,
                                    cur.hsize};
        for (int i = 0; i < 16; i++) data[i] = attributes[8*i+:8];
        dw0 = {29'h0, hmnare, mr, ehm};
      end
      if (sel == 3) dw0 = 32'h4;
      return STATUS_SUCCESS;
    endfunction

    // firmware state register as the model has it, for the bits it knows
    function logic [31:0] state_word();
      logic [31:0] value = '0;
      value[HMB_STATE_ENABLED] = (phase inside {HMB_ON, HMB_RELEASE_WAIT});
      value[HMB_STATE_RELEASE_WAIT] = (phase == HMB_RELEASE_WAIT);
      value[HMB_STATE_RECORD] = record_valid;
      value[HMB_STATE_HMNARE] = hmnare;
      value[HMB_STATE_RETURNED] = last_returned;
      return value;
    endfunction

    function void event_seen(hal_event_t evt);
      events_seen++;
      if (expected_events.size() == 0 && optional_events.size() > 0) begin
        hal_event_t maybe = optional_events.pop_front();
        tb_check(evt.kind == maybe.kind, $sformatf("buffer event %s after a reset, expected %s",
                                                   evt.kind.name(), maybe.kind.name()));
        return;
      end
      if (expected_events.size() == 0) begin
        tb_error($sformatf("unexpected buffer event %s reason %0d arg0 %h arg1 %h", evt.kind.name(),
                           evt.reason, evt.arg0, evt.arg1));
        return;
      end
      begin
        hal_event_t want = expected_events.pop_front();
        bit args = (want.kind == EVT_HMB_ENABLED);
        tb_check(evt.kind == want.kind && evt.fn == 0 && (!args || (evt.reason == want.reason &&
                 evt.arg0 == want.arg0 && evt.arg1 == want.arg1)),
                 $sformatf("buffer event %s fn %0d reason %0d arg0 %h arg1 %h, expected %s reason %0d arg0 %h arg1 %h",
                           evt.kind.name(), evt.fn, evt.reason, evt.arg0, evt.arg1, want.kind.name(),
                           want.reason, want.arg0, want.arg1));
      end
    endfunction

    // a reset of function 0 may take an enable or disable with it before
    // its event, or just after it
    function void forget_events();
      foreach (expected_events[i]) optional_events.push_back(expected_events[i]);
      expected_events.delete();
    endfunction

    function void check_events_done();
      tb_check(expected_events.size() == 0,
               $sformatf("%0d buffer events never raised, the first %s", expected_events.size(),
                         (expected_events.size() > 0) ? expected_events[0].kind.name() : ""));
    endfunction
  endclass

  // one access of the back end, with what it may get and what it got
  class hal_tb_hmb_req;
    bit write;
    bit admin;
    u64 offset;
    int length;
    int id;
    logic [7:0] data[];
    hmb_mask_t allowed;
    longint unsigned serial;
    longint unsigned post_cycle;
    longint unsigned accept_cycle;
    longint unsigned first_beat_cycle;
    longint unsigned done_cycle;
    bit accepted;
    bit beats_offered;
    bit done;
    bit lost;
    int beats_seen;
    hal_hmb_status_e status;
    hal_hmb_status_e beat_status[$];
    // read: the bytes expected at acceptance and the write that made each
    logic [7:0] expected[];
    bit expected_known[];
    longint unsigned expected_writer[];
    logic [7:0] got[];

    // a request of length 0 still has one beat, with keep zero
    function int beats();
      if (length == 0) return 1;
      return int'(((offset % 64) + u64'(length) + 63) / 64);
    endfunction

    // lanes of beat b that hold bytes of the range
    function logic [63:0] keep_of(int b);
      logic [63:0] keep = '0;
      u64 line = (offset & ~u64'(63)) + u64'(64 * b);
      for (int i = 0; i < 64; i++)
        if (line + u64'(i) >= offset && line + u64'(i) < offset + u64'(length)) keep[i] = 1;
      return keep;
    endfunction

    function bit any_status(hal_hmb_status_e status_);
      if (write) return done && status == status_;
      foreach (beat_status[i]) if (beat_status[i] == status_) return 1;
      return 0;
    endfunction

    function string describe();
      return $sformatf("buffer %s id %0d offset %h length %0d%s", write ? "write" : "read", id, offset,
                       length, admin ? " admin" : "");
    endfunction
  endclass

  // a descriptor list in host memory and the regions it names
  class hal_tb_hmb_list;
    int mps;
    u64 list_addr;
    hmb_desc_t descs[$];
    hal_tb_region regions[$];

    function logic [31:0] hsize();
      u64 sum = 0;
      foreach (descs[i]) sum += u64'(descs[i].bsize);
      return sum[31:0];
    endfunction

    // the entries as they stand, written to host memory
    function void store();
      foreach (descs[i]) begin
        u64 entry = list_addr + u64'(HMB_DESC_BYTES * i);
        host_memory.put_qword(entry, descs[i].badd);
        host_memory.put_dword(entry + 8, descs[i].bsize);
        host_memory.put_dword(entry + 12, 0);
      end
    endfunction
  endclass
