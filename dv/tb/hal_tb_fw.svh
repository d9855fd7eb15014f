  class hal_tb_fw;

    typedef struct {
      hal_event_t evt;
      longint unsigned cycle;
    } event_record_t;

    typedef struct {
      int tag;
      int fn;
      hal_sqe_t sqe;
      longint unsigned cycle;
    } mailbox_command_t;

    event_record_t events[$];
    mailbox_command_t held[$];
    mailbox_command_t received[$];
    bit service_on = 1;
    bit auto_shutdown_ack = 1;
    bit allowed_event[int];
    hal_status_t status_by_opcode[int];
    logic [31:0] dw0_by_opcode[int];
    bit buffer_filled;
    int moves_refused;
    hal_tb_lite_knobs bus;

    function new();
      bus = fw_bus.knobs;
    endfunction

    function logic [31:0] identify_dword(int index);
      return hash32(64'h1D00_0000 + u64'(index));
    endfunction

    task write(logic [FW_ADDR_W-1:0] addr, logic [31:0] data);
      fw_bus.write(addr, data);
    endtask

    task read(logic [FW_ADDR_W-1:0] addr, output logic [31:0] data);
      fw_bus.read(addr, data);
    endtask

    task fn_write(int fn, logic [7:0] offset, logic [31:0] data);
      fw_bus.write(FW_FN_BASE + FW_ADDR_W'(fn * FW_FN_STRIDE) + FW_ADDR_W'(offset), data);
    endtask

    task fn_read(int fn, logic [7:0] offset, output logic [31:0] data);
      fw_bus.read(FW_FN_BASE + FW_ADDR_W'(fn * FW_FN_STRIDE) + FW_ADDR_W'(offset), data);
    endtask

    task grant(int fn, int sq_base, int sq_count, int cq_base, int cq_count, int vec_base,
                         int vec_count);
      fn_write(fn, FW_FN_SQ_GRANT, (sq_count << 16) | sq_base);
      fn_write(fn, FW_FN_CQ_GRANT, (cq_count << 16) | cq_base);
      fn_write(fn, FW_FN_VEC_GRANT, (vec_count << 16) | vec_base);
      model.fc[fn].sq_base = sq_base;
      model.fc[fn].sq_count = sq_count;
      model.fc[fn].cq_base = cq_base;
      model.fc[fn].cq_count = cq_count;
      model.fc[fn].vec_base = vec_base;
      model.fc[fn].vec_count = vec_count;
    endtask

    task quota(int fn, int tag_min, int tag_max, int seg_min, int seg_max);
      fn_write(fn, FW_FN_TAG_QUOTA, (tag_max << 16) | tag_min);
      fn_write(fn, FW_FN_SEG_QUOTA, (seg_max << 16) | seg_min);
      model.fc[fn].tag_min = tag_min;
      model.fc[fn].tag_max = tag_max;
      model.fc[fn].seg_min = seg_min;
      model.fc[fn].seg_max = seg_max;
    endtask

    task weight(int fn, int value);
      fn_write(fn, FW_FN_WEIGHT, value);
      model.fc[fn].weight = value;
    endtask

    task rd_limit(int fn, int units);
      fn_write(fn, FW_FN_RD_LIMIT, units);
      model.fc[fn].rd_limit = units;
    endtask

    task attach(int fn, logic [15:0] mask);
      fn_write(fn, FW_FN_NS_ATTACH, mask);
      model.fc[fn].ns_attach = mask;
    endtask

    task namespace(int index, u64 nsze, int lbads, bit valid = 1, bit meta = 0, int pi_type = 0);
      logic [FW_ADDR_W-1:0] base = FW_NS_BASE + FW_ADDR_W'(index * FW_NS_STRIDE);
      write(base + FW_NS_NSZE_LO, nsze[31:0]);
      write(base + FW_NS_NSZE_HI, nsze[63:32]);
      write(base + FW_NS_FORMAT, (valid << NS_FORMAT_VALID) | (pi_type << NS_FORMAT_PI) |
                                 (meta << NS_FORMAT_META) | (lbads << NS_FORMAT_LBADS));
      model.ns[index].valid = valid;
      model.ns[index].nsze = nsze;
      model.ns[index].lbads = lbads;
      model.ns[index].meta = meta;
      model.ns[index].pi_type = pi_type;
    endtask

    task feature_default(int fn, logic [5:0] offset, logic [7:0] fid, logic [31:0] value);
      write(FW_FEAT_BASE + FW_ADDR_W'(fn * FW_FEAT_FN_STRIDE) + FW_ADDR_W'(offset), value);
      model.feat[fn].dflt[fid] = value;
    endtask

    task wait_tags_ready(int limit = 4000);
      logic [31:0] value = 0;
      repeat (limit) begin
        read(FW_TAGS_READY, value);
        if (value[0]) break;
        repeat (8) @(posedge clk);
      end
      tb_check(value[0] == 1'b1, "FW_TAGS_READY never rose");
    endtask

    task read_status(int fn, output hal_fn_status_t status);
      logic [31:0] value;
      fn_read(fn, FW_FN_STATUS, value);
      status = value[7:0];
    endtask

    // placement region

    // a write at offset from FW_FDP_BASE, predicted by the model; check reads
    // FW_CFG_ERROR, compares bit 8 with the prediction and clears it
    task fdp_reg_write(logic [7:0] offset, logic [31:0] data, bit check = 1);
      bit rejected = model.fdp.write_reg(offset, data);
      fw_bus.write_wait(FW_FDP_BASE + FW_ADDR_W'(offset), data);
      model.fdp.write_done();
      if (check) fdp_check_cfg_error(rejected, $sformatf("placement write %h at %02h", data, offset));
    endtask

    task fdp_check_cfg_error(bit expected, string what);
      logic [31:0] value;
      read(FW_CFG_ERROR, value);
      tb_check(value[CFG_ERROR_FDP] == expected,
               $sformatf("%s: FW_CFG_ERROR %h, the model %s it", what, value,
                         expected ? "rejects" : "accepts"));
      if (value[CFG_ERROR_FDP]) write(FW_CFG_ERROR, 32'h1 << CFG_ERROR_FDP);
    endtask

    task fdp_configure(bit enable, int nrg, int rgif, int maxpids = 16'hFFFF, bit check = 1);
      fdp_reg_write(FW_FDP_MAXPIDS, maxpids, check);
      fdp_reg_write(FW_FDP_CONFIG, (rgif << 16) | (nrg << 8) | enable, check);
    endtask

    // handle h of the row in ruhids bits 4h + 3 to 4h
    task fdp_stage(int nph, logic [31:0] ruhids, bit check = 1);
      fdp_reg_write(FW_FDP_STAGE_NPH, nph, check);
      fdp_reg_write(FW_FDP_STAGE_RUHID, ruhids, check);
    endtask

    // ns is the namespace index (NSID - 1)
    task fdp_commit_staged(int ns, bit check = 1);
      fdp_reg_write(FW_FDP_COMMIT, ns, check);
    endtask

    task fdp_commit(int ns, int nph, logic [31:0] ruhids, bit check = 1);
      fdp_stage(nph, ruhids, check);
      fdp_commit_staged(ns, check);
    endtask

    // every row committed with NPH 1 + ns % 8 and RUHID (ns + 3h) % 16 of
    // handle h, then placement enabled
    task fdp_standard(int nrg = FDP_GROUPS, int rgif = 4, int maxpids = 64);
      for (int ns = 0; ns < NUM_NS; ns++) fdp_commit(ns, 1 + ns % 8, standard_ruhids(ns));
      fdp_configure(1, nrg, rgif, maxpids);
    endtask

    static function logic [31:0] standard_ruhids(int ns);
      logic [31:0] value;
      for (int h = 0; h < FDP_NS_HANDLES; h++) value[4*h+:4] = 4'((ns + 3 * h) % FDP_RUHS);
      return value;
    endfunction

    task fdp_lost_events(output logic [31:0] value);
      read(FW_FDP_BASE + FW_ADDR_W'(FW_FDP_LOST_EVENTS), value);
    endtask

    task fdp_read_row(int ns, output logic [3:0] nph, output logic [31:0] ruhids);
      logic [FW_ADDR_W-1:0] base = FW_FDP_BASE + FW_ADDR_W'(FW_FDP_ROW_BASE) +
          FW_ADDR_W'(ns * FW_FDP_ROW_STRIDE);
      logic [31:0] value;
      read(base + FW_ADDR_W'(FW_FDP_ROW_NPH), value);
      nph = value[3:0];
      read(base + FW_ADDR_W'(FW_FDP_ROW_RUHID), ruhids);
    endtask

    // configuration, staging and every row read back as the model has them
    task fdp_check_readback();
      hal_tb_fdp_ver ver = model.fdp.current();
      logic [31:0] value;
      logic [3:0] nph;
      read(FW_FDP_BASE + FW_ADDR_W'(FW_FDP_CONFIG), value);
      tb_check(value == ver.config_word(), $sformatf("FW_FDP_CONFIG reads %h, expected %h", value,
                                                      ver.config_word()));
      read(FW_FDP_BASE + FW_ADDR_W'(FW_FDP_MAXPIDS), value);
      tb_check(value == ver.maxpids, $sformatf("FW_FDP_MAXPIDS reads %h, expected %h", value,
                                               ver.maxpids));
      read(FW_FDP_BASE + FW_ADDR_W'(FW_FDP_STAGE_NPH), value);
      tb_check(value == model.fdp.staged_nph, $sformatf("FW_FDP_STAGE_NPH reads %h, expected %h",
                                                        value, model.fdp.staged_nph));
      read(FW_FDP_BASE + FW_ADDR_W'(FW_FDP_STAGE_RUHID), value);
      tb_check(value == model.fdp.staged_ruhid, $sformatf("FW_FDP_STAGE_RUHID reads %h, expected %h",
                                                          value, model.fdp.staged_ruhid));
      for (int ns = 0; ns < NUM_NS; ns++) begin
        fdp_read_row(ns, nph, value);
        tb_check(nph == ver.nph[ns] && value == ver.ruhid[ns],
                 $sformatf("row %0d reads nph %0d ruhids %h, expected %0d %h", ns, nph, value,
                           ver.nph[ns], ver.ruhid[ns]));
      end
    endtask

    // invalid identifier events against the placed writes since the last
    // check, then FW_FDP_LOST_EVENTS is cleared; the event fifo must have
    // been served, so the check runs only with service on
    task fdp_check_events(bit no_loss = 0, int limit = 20000);
      logic [31:0] value;
      int waited = 0;
      if (!service_on) begin
        tb_error("placement event check with the firmware service off");
        return;
      end
      repeat (200) @(posedge clk);
      do begin
        read(FW_EVT_STATUS, value);
        if (value[5:0] != 0) repeat (50) @(posedge clk);
        waited += 50;
      end while (value[5:0] != 0 && waited < limit);
      tb_check(value[5:0] == 0, "event fifo not empty at the placement event check");
      fdp_lost_events(value);
      model.fdp_check_events(value, no_loss || model.fdp.no_loss);
      write(FW_FDP_BASE + FW_ADDR_W'(FW_FDP_LOST_EVENTS), 0);
    endtask

    // host memory buffer region

    // disable requests are released after this many cycles, or held while
    // the delay is negative
    int hmb_release_delay = 50;
    int hmb_releases;

    task hmb_reg_write(logic [7:0] offset, logic [31:0] data);
      bit rejected = model.hmb.write_reg(offset, data);
      logic [31:0] value;
      fw_bus.write_wait(FW_HMB_BASE + FW_ADDR_W'(offset), data);
      read(FW_CFG_ERROR, value);
      tb_check(value[CFG_ERROR_HMB] == rejected,
               $sformatf("buffer write %h at %02h: FW_CFG_ERROR %h, the model %s it", data, offset,
                         value, rejected ? "rejects" : "accepts"));
      if (value[CFG_ERROR_HMB]) write(FW_CFG_ERROR, 32'h1 << CFG_ERROR_HMB);
    endtask

    task hmb_limits(int hmmin, int hmminds, int hmmaxd, bit hmnar = 0);
      hmb_reg_write(FW_HMB_MIN, hmmin);
      hmb_reg_write(FW_HMB_MINDS, hmminds);
      hmb_reg_write(FW_HMB_CONFIG, (hmnar << HMB_CONFIG_HMNAR) | hmmaxd);
    endtask

    task hmb_read(logic [7:0] offset, output logic [31:0] value);
      read(FW_HMB_BASE + FW_ADDR_W'(offset), value);
    endtask

    task hmb_release();
      tb_debug("firmware: buffer release written");
      model.hmb.release_begin();
      fw_bus.write_wait(FW_HMB_BASE + FW_ADDR_W'(FW_HMB_RELEASE), 1);
      model.hmb.release_done();
      tb_debug("firmware: buffer release answered");
      hmb_releases++;
    endtask

    // the registers that show the enabled buffer, against the model
    task hmb_check_registers();
      logic [31:0] value;
      logic [31:0] want = model.hmb.state_word();
      logic [31:0] known = (1 << HMB_STATE_ENABLED) | (1 << HMB_STATE_RELEASE_WAIT) |
          (1 << HMB_STATE_RECORD) | (1 << HMB_STATE_HMNARE) | (1 << HMB_STATE_RETURNED);
      hmb_read(FW_HMB_STATE, value);
      tb_check((value & known) == want, $sformatf("FW_HMB_STATE %h, the model has %h in mask %h",
                                                  value, want, known));
      hmb_read(FW_HMB_HSIZE, value);
      tb_check(value == model.hmb.cur.hsize, $sformatf("FW_HMB_HSIZE %h, expected %h", value,
                                                       model.hmb.cur.hsize));
      hmb_read(FW_HMB_LIST_LO, value);
      tb_check(value == model.hmb.cur.list_addr[31:0],
               $sformatf("FW_HMB_LIST_LO %h, expected %h", value, model.hmb.cur.list_addr[31:0]));
      hmb_read(FW_HMB_LIST_HI, value);
      tb_check(value == model.hmb.cur.list_addr[63:32],
               $sformatf("FW_HMB_LIST_HI %h, expected %h", value, model.hmb.cur.list_addr[63:32]));
      hmb_read(FW_HMB_LIST_COUNT, value);
      tb_check(value == model.hmb.cur.count, $sformatf("FW_HMB_LIST_COUNT %h, expected %h", value,
                                                       model.hmb.cur.count));
    endtask

    task hmb_release_later();
      fork
        begin
          repeat (hmb_release_delay) @(posedge clk);
          hmb_release();
        end
      join_none
    endtask

    // mailbox

    task complete(int tag, logic [31:0] dw0, hal_status_t status);
      write(FW_MBX_CPL_TAG, tag);
      write(FW_MBX_CPL_DW0, dw0);
      write(FW_MBX_CPL_STATUS, status);
    endtask

    task fill_identify_buffer();
      for (int i = 0; i < 1024; i++) write(FW_MBX_BUFFER + FW_ADDR_W'(4 * i), identify_dword(i));
      buffer_filled = 1;
    endtask

    task move(int tag, int offset, int total, int length, int row, bit from_host,
                        output logic [31:0] status);
      write(FW_MOVE_TAG, tag);
      write(FW_MOVE_CMD_OFFSET, offset);
      write(FW_MOVE_TOTAL, total);
      write(FW_MOVE_CONTROL, (from_host << 31) | (row << 16) | length);
      status = 0;
      for (int i = 0; i < 20000; i++) begin
        read(FW_MOVE_STATUS, status);
        if (status[1] || status[2]) break;
      end
      tb_check(status[1] || status[2], $sformatf("mailbox move of tag %0d never finished", tag));
    endtask

    task serve_command(mailbox_command_t command);
      logic [7:0] opcode = command.sqe.cdw0.opc;
      logic [31:0] status;
      received.push_back(command);
      tb_debug($sformatf("firmware: mailbox tag %0d fn %0d opcode %02h", command.tag, command.fn,
                         opcode));
      if (opcode == OPC_ADM_ASYNC_EVENT) begin
        held.push_back(command);
        return;
      end
      if (opcode == OPC_ADM_IDENTIFY) begin
        if (!buffer_filled) fill_identify_buffer();
        move(command.tag, 0, 4096, 4096, 0, 0, status);
        if (status[2]) begin
          moves_refused++;
          complete(command.tag, 0, status_generic(SC_INTERNAL_ERROR));
        end else complete(command.tag, 0, STATUS_SUCCESS);
        return;
      end
      complete(command.tag, dw0_by_opcode.exists(opcode) ? dw0_by_opcode[opcode] : 0,
               status_by_opcode.exists(opcode) ? status_by_opcode[opcode] : STATUS_SUCCESS);
    endtask

    task release_held(int fn, hal_status_t status);
      mailbox_command_t keep[$];
      mailbox_command_t done[$];
      foreach (held[i]) begin
        if (held[i].fn == fn) done.push_back(held[i]);
        else keep.push_back(held[i]);
      end
      held = keep;
      foreach (done[i]) complete(done[i].tag, 0, status);
    endtask

    task serve_event(hal_event_t evt);
      event_record_t record;
      record.evt = evt;
      record.cycle = cycle;
      events.push_back(record);
      tb_debug($sformatf("firmware: event %s fn %0d reason %0d arg0 %h arg1 %h", evt.kind.name(),
                         evt.fn, evt.reason, evt.arg0, evt.arg1));
      case (evt.kind)
        EVT_FDP_INVALID_PID: model.fdp.event_seen(evt);
        EVT_HMB_ENABLED: model.hmb.event_seen(evt);
        EVT_HMB_DISABLE_REQUEST: begin
          model.hmb.event_seen(evt);
          if (hmb_release_delay >= 0) hmb_release_later();
        end
        EVT_SHUTDOWN: if (auto_shutdown_ack) fn_write(evt.fn, FW_FN_SHN_ACK, 1);
        EVT_CTRL_RESET, EVT_FLR: release_held(evt.fn, status_generic(SC_ABORT_REQUESTED));
        EVT_BAD_DOORBELL, EVT_FATAL_FETCH, EVT_FATAL_CQ_WRITE, EVT_MSIX_WRITE_ERROR:
        if (!allowed_event.exists(int'(evt.kind)))
          tb_error($sformatf("unexpected firmware event %s fn %0d reason %0d arg0 %h arg1 %h",
                             evt.kind.name(), evt.fn, evt.reason, evt.arg0, evt.arg1));
        default: ;
      endcase
    endtask

    task service();
      logic [31:0] value;
      read(FW_EVT_STATUS, value);
      if (value[31]) tb_error("firmware event fifo overflow");
      repeat (value[5:0]) begin
        logic [31:0] dw0;
        logic [31:0] dw1;
        logic [31:0] arg0;
        hal_event_t evt;
        read(FW_EVT_DW0, dw0);
        read(FW_EVT_DW1, dw1);
        read(FW_EVT_ARG0, arg0);
        write(FW_EVT_POP, 1);
        evt = '0;
        evt.kind = hal_event_e'(dw0[7:0]);
        evt.reason = dw0[15:8];
        evt.fn = dw0[19:16];
        evt.arg0 = arg0[15:0];
        evt.arg1 = dw1;
        serve_event(evt);
      end
      read(FW_MBX_STATUS, value);
      repeat (value[4:0]) begin
        mailbox_command_t command;
        logic [31:0] tag_word;
        logic [511:0] entry;
        read(FW_MBX_CMD_TAG, tag_word);
        for (int i = 0; i < 16; i++) begin
          logic [31:0] dword;
          read(FW_MBX_CMD_ENTRY + FW_ADDR_W'(4 * i), dword);
          entry[32*i+:32] = dword;
        end
        write(FW_MBX_CMD_POP, 1);
        command.tag = tag_word[9:0];
        command.fn = tag_word[19:16];
        command.sqe = entry;
        command.cycle = cycle;
        serve_command(command);
      end
    endtask

    function int count_events(hal_event_e kind, int fn = -1);
      int count = 0;
      foreach (events[i])
        if (events[i].evt.kind == kind && (fn < 0 || int'(events[i].evt.fn) == fn)) count++;
      return count;
    endfunction

    task wait_event(hal_event_e kind, int fn, int count = 1, int limit = 100000);
      int waited = 0;
      while (count_events(kind, fn) < count && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      tb_check(count_events(kind, fn) >= count,
               $sformatf("firmware event %s of fn %0d not seen", kind.name(), fn));
    endtask

    task start();
      fork
        serve_loop();
      join_none
    endtask

    task serve_loop();
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          buffer_filled = 0;
          held.delete();
          continue;
        end
        if (service_on && fw_irq) service();
      end
    endtask

  endclass
