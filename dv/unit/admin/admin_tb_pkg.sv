package admin_tb_pkg;

  // completion status as {dnr, more, crd, sct, sc}
  function automatic logic [14:0] status(int sct, int sc);
    logic dnr;
    dnr = !(sct == 0 && (sc == 'h00 || sc == 'h04));
    return {dnr, 1'b0, 2'b00, 3'(sct), 8'(sc)};
  endfunction

  localparam logic [14:0] Success = 15'h0;
  localparam logic [14:0] InvalidField = 15'h4002;
  localparam logic [14:0] DataTransferError = 15'h0004;
  localparam logic [14:0] AbortRequested = 15'h4007;
  localparam logic [14:0] PrpOffsetInvalid = 15'h4013;
  localparam logic [14:0] SequenceError = 15'h400C;
  localparam logic [14:0] CqInvalid = 15'h4100;
  localparam logic [14:0] InvalidQueueId = 15'h4101;
  localparam logic [14:0] InvalidQueueSize = 15'h4102;
  localparam logic [14:0] InvalidVector = 15'h4108;
  localparam logic [14:0] InvalidDeletion = 15'h410C;
  localparam logic [14:0] NotSaveable = 15'h410D;
  localparam logic [14:0] NotChangeable = 15'h410E;

  // Get and Set Features semantics for the hardware-owned features, written
  // from the specification: SEL 0 current, 1 default, 2 saved with fallback
  // to default, 3 capabilities (bit 0 saveable, bit 1 namespace specific,
  // bit 2 changeable); SV saves; device-wide features (02h, 0Ch, 10h)
  // belong to function 0.
  class feature_model;
    int unsigned num_fn = 16;
    int unsigned num_vectors = 272;
    logic [31:0] current[int][int];
    logic [31:0] defaults[int][int];
    logic [31:0] saved[int][int];
    bit saved_valid[int][int];
    bit queues_set[16];
    logic [31:0] queues[16];
    bit ivc_current[int];
    bit ivc_saved[int];
    bit ivc_saved_valid[int];
    bit ivc_default[16];
    int sq_count[16];
    int cq_count[16];
    int vec_base[16];
    int vec_count[16];
    bit has_ioq[16];
    bit vwc_present;
    int npss;
    int device_ps;
    bit apst_table_invalid;
    // EHM, MR and HMNARE of the enabled host memory buffer, zero while disabled
    logic [2:0] hmb_flags;
    // expected side effects of the last request
    bit save_event;
    int save_fid;
    int save_fn;
    bit host_ps_request;
    int host_ps;

    function new();
      foreach (queues_set[f]) begin
        queues_set[f] = 0;
        queues[f] = 0;
        ivc_default[f] = 0;
        sq_count[f] = 0;
        cq_count[f] = 0;
        vec_base[f] = 0;
        vec_count[f] = 0;
        has_ioq[f] = 0;
      end
      for (int v = 0; v < 272; v++) begin
        ivc_current[v] = 0;
        ivc_saved[v]   = 0;
        ivc_saved_valid[v] = 0;
      end
      foreach (queues_set[f]) begin
        foreach (fids[i]) begin
          current[f][fids[i]] = 0;
          defaults[f][fids[i]] = 0;
          saved[f][fids[i]] = 0;
          saved_valid[f][fids[i]] = 0;
        end
      end
      vwc_present = 0;
      npss = 0;
      device_ps = 0;
      apst_table_invalid = 0;
      hmb_flags = 0;
    endfunction

    static int fids[7] = '{'h01, 'h02, 'h06, 'h08, 'h09, 'h0C, 'h10};

    static function bit device_wide(int fid);
      return fid == 'h02 || fid == 'h0C || fid == 'h10;
    endfunction

    static function bit known(int fid);
      return fid inside {'h01, 'h02, 'h06, 'h07, 'h08, 'h09, 'h0C, 'h0D, 'h10};
    endfunction

    // Get Features 0Dh: function 0 only, not saveable, changeable; a Set of
    // 0Dh never reaches the features unit
    function void hmb_get(int fn, int sel, output logic [14:0] st, output logic [31:0] dw0);
      st  = Success;
      dw0 = 0;
      if (fn != 0 || sel > 3) st = InvalidField;
      else if (sel == 3) dw0 = 4;
      else if (sel == 0) dw0 = 32'(hmb_flags);
    endfunction

    // the stored form of a value: reserved bits are not kept
    static function logic [31:0] stored(int fid, logic [31:0] value);
      case (fid)
        'h01: return value & 32'hFFFF_FF07;
        'h02: return value & 32'h0000_00FF;
        'h06, 'h0C: return value & 32'h1;
        'h08: return value & 32'h0000_FFFF;
        default: return value;
      endcase
    endfunction

    function int owner(int fn, int fid);
      return device_wide(fid) ? 0 : fn;
    endfunction

    function logic [15:0] granted(logic [15:0] request, int count);
      if (count == 0) return 0;
      if (int'(request) + 1 < count) return request;
      return 16'(count - 1);
    endfunction

    function logic [31:0] queues_default(int fn);
      return {granted(16'hFFFE, cq_count[fn]), granted(16'hFFFE, sq_count[fn])};
    endfunction

    function void firmware_default(int fn, int fid, logic [31:0] value);
      defaults[fn][fid] = stored(fid, value);
    endfunction

    function void firmware_saved(int fn, int fid, logic [31:0] value, bit valid);
      saved[fn][fid] = stored(fid, value);
      saved_valid[fn][fid] = valid;
    endfunction

    // firmware writes of a dword of the per-vector saved CD bits or their
    // saved-valid bitmap; bits past the last vector are not kept
    function void firmware_ivc_saved(int word, logic [31:0] value);
      for (int b = 0; b < 32; b++) begin
        if (32 * word + b < num_vectors) ivc_saved[32*word+b] = value[b];
      end
    endfunction

    function void firmware_ivc_saved_valid(int word, logic [31:0] value);
      for (int b = 0; b < 32; b++) begin
        if (32 * word + b < num_vectors) ivc_saved_valid[32*word+b] = value[b];
      end
    endfunction

    function logic [31:0] ivc_saved_valid_word(int word);
      logic [31:0] value = 0;
      for (int b = 0; b < 32; b++) begin
        if (32 * word + b < num_vectors) value[b] = ivc_saved_valid[32*word+b];
      end
      return value;
    endfunction

    function void request(bit set, int fn, int fid, int sel, bit sv, logic [31:0] cdw11,
                          output logic [14:0] st, output logic [31:0] dw0);
      int own;
      bit changeable;
      bit saveable;
      bit invalid;
      int vector;
      bit iv_ok;
      st = Success;
      dw0 = 0;
      save_event = 0;
      host_ps_request = 0;
      own = owner(fn, fid);
      changeable = !(device_wide(fid) && fn != 0) && !(fid == 'h06 && !vwc_present);
      saveable = fid != 'h07;
      iv_ok = cdw11[15:0] < vec_count[fn];
      vector = vec_base[fn] + cdw11[15:0];
      if (!known(fid)) begin
        st = InvalidField;
        return;
      end
      if (fid == 'h0D) begin
        hmb_get(fn, sel, st, dw0);
        return;
      end
      if (set) begin
        case (fid)
          'h02: invalid = cdw11[4:0] > npss;
          'h06: invalid = !vwc_present;
          'h07: invalid = cdw11[31:16] == 16'hFFFF || cdw11[15:0] == 16'hFFFF;
          'h09: invalid = !iv_ok;
          'h0C: invalid = apst_table_invalid;
          'h10: invalid = cdw11[31:16] != 0 && cdw11[15:0] != 0 && cdw11[15:0] <= cdw11[31:16];
          default: invalid = 0;
        endcase
        if (device_wide(fid) && fn != 0) st = NotChangeable;
        else if (sv && !saveable) st = NotSaveable;
        else if (invalid) st = InvalidField;
        else if (fid == 'h07 && has_ioq[fn]) st = SequenceError;
        if (st != Success) return;
        case (fid)
          'h07: begin
            queues[fn] = {granted(cdw11[31:16], cq_count[fn]), granted(cdw11[15:0], sq_count[fn])};
            queues_set[fn] = 1;
            dw0 = queues[fn];
          end
          'h09: begin
            ivc_current[vector] = cdw11[16];
            if (sv) begin
              ivc_saved[vector] = cdw11[16];
              ivc_saved_valid[vector] = 1;
            end
          end
          default: begin
            current[own][fid] = stored(fid, cdw11);
            if (sv) saved[own][fid] = stored(fid, cdw11);
          end
        endcase
        if (sv) begin
          if (fid != 'h09) saved_valid[own][fid] = 1;
          save_event = 1;
          save_fid = fid;
          save_fn = fn;
        end
        if (fid == 'h02) begin
          host_ps_request = 1;
          host_ps = cdw11[4:0];
        end
        return;
      end
      if (sel == 3) begin
        dw0 = (changeable ? 4 : 0) | (saveable ? 1 : 0);
        return;
      end
      if (sel > 3) begin
        st = InvalidField;
        return;
      end
      if (fid == 'h09 && !iv_ok) begin
        st = InvalidField;
        return;
      end
      case (fid)
        'h07: dw0 = (sel == 0 && queues_set[fn]) ? queues[fn] : queues_default(fn);
        'h09: begin
          bit cd;
          if (sel == 0) cd = ivc_current[vector];
          else if (sel == 2 && ivc_saved_valid[vector]) cd = ivc_saved[vector];
          else cd = ivc_default[fn];
          dw0 = {15'b0, cd, cdw11[15:0]};
        end
        default: begin
          if (sel == 0) dw0 = current[own][fid];
          else if (sel == 2 && saved_valid[own][fid]) dw0 = saved[own][fid];
          else dw0 = defaults[own][fid];
          if (fid == 'h02 && sel == 0) dw0 = {24'b0, dw0[7:5], 5'(device_ps)};
        end
      endcase
    endfunction

    // enable, controller reset or flr: current values come back from saved
    // or default, per vector for Interrupt Vector Configuration; function 0
    // also loads the device-wide values
    function void load(int fn);
      foreach (fids[i]) begin
        int fid = fids[i];
        if (fid == 'h09) continue;
        if (device_wide(fid) && fn != 0) continue;
        current[fn][fid] = saved_valid[fn][fid] ? saved[fn][fid] : defaults[fn][fid];
      end
      for (int v = vec_base[fn]; v < vec_base[fn] + vec_count[fn]; v++) begin
        ivc_current[v] = ivc_saved_valid[v] ? ivc_saved[v] : ivc_default[fn];
      end
    endfunction

    function void enable(int fn);
      load(fn);
    endfunction

    // controller reset or flr: a load, and Number of Queues returns to the grant
    function void clear(int fn);
      load(fn);
      queues_set[fn] = 0;
    endfunction
  endclass

endpackage
