  // placement tests share a log of back-end commands and of update data, and
  // the status data as the specification lays it out
  virtual class fdp_test extends hal_test;
    hal_be_cmd_t be_log[$];
    logic [7:0] update_bytes[longint];
    int tag_entry[int];
    bit be_watching;
    u64 next_lba = 64;
    logic [RUAMW_W-1:0] want_ruamw[FDP_HANDLES];
    logic [EARUTR_W-1:0] want_earutr[FDP_HANDLES];

    // function 0 with four sqs and every namespace attached
    task fdp_start();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      for (int ns = 2; ns < NUM_NS; ns++) fw.namespace(ns, 64'h4_0000, 9);
      fw.attach(0, 16'hFFFF);
      bring_up(0, 4, 2);
      foreach (want_ruamw[k]) begin
        want_ruamw[k] = '0;
        want_earutr[k] = '0;
      end
      be.earutr_period = 0;
      start_be_watch();
    endtask

    task start_be_watch();
      if (be_watching) return;
      be_watching = 1;
      fork
        watch_be();
      join_none
      #0;
    endtask

    task watch_be();
      int cursor = 0;
      bit open = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          open = 0;
          continue;
        end
        if (be_cmd_valid && be_cmd_ready) begin
          be_log.push_back(be_cmd);
          if (be_cmd.kind == BE_CMD_IO) tag_entry[int'(be_cmd.tag)] = be_log.size() - 1;
        end
        if (be_wr_tvalid && be_wr_tready) begin
          if (!open) cursor = int'(be_wr_tuser.offset);
          record_beat(cursor - cursor % 64);
          cursor = cursor - cursor % 64 + 64;
          open = !be_wr_tlast;
        end
      end
    endtask

    // bytes of update commands by log entry and transfer offset
    function void record_beat(int line);
      int index = tag_entry.exists(int'(be_wr_tid)) ? tag_entry[int'(be_wr_tid)] : -1;
      if (index < 0 || be_log[index].opcode != OPC_IO_MGMT_SEND) return;
      for (int i = 0; i < 64; i++)
        if (be_wr_tkeep[i])
          update_bytes[(longint'(index) << 20) | longint'(line + i)] = be_wr_tdata[8*i+:8];
    endfunction

    function logic [15:0] update_lane(int index, int lane);
      longint key = (longint'(index) << 20) | longint'(2 * lane);
      if (!update_bytes.exists(key) || !update_bytes.exists(key + 1)) return 16'hxxxx;
      return {update_bytes[key+1], update_bytes[key]};
    endfunction

    // log entry of a command, searched from entry from on
    function int be_match(hal_tb_cmd cmd, int from = 0);
      for (int i = from; i < be_log.size(); i++)
        if (be_log[i].kind == BE_CMD_IO && be_log[i].fn == cmd.fn &&
            be_log[i].opcode == cmd.sqe.cdw0.opc && be_log[i].nsid == cmd.sqe.nsid &&
            be_log[i].cdw10 == cmd.sqe.cdw10 && be_log[i].cdw11 == cmd.sqe.cdw11 &&
            be_log[i].cdw12 == cmd.sqe.cdw12 && be_log[i].cdw13 == cmd.sqe.cdw13)
          return i;
      return -1;
    endfunction

    function u64 fresh_lba();
      next_lba += 16;
      return next_lba;
    endfunction

    static function hal_place_t place_value(bit valid, bit host_pid, int group, int ruhid);
      hal_place_t place;
      place.valid = valid;
      place.host_pid = host_pid;
      place.group = FDP_GROUP_W'(group);
      place.ruhid = RUHID_W'(ruhid);
      return place;
    endfunction

    static function logic [15:0] pid_of(int group, int handle, int rgif);
      return 16'((group << (16 - rgif)) | handle);
    endfunction

    function void check_status(hal_tb_cmd cmd, hal_status_t want, string what = "");
      tb_check(cmd.cqe.status == want, $sformatf("%s %s: status %s, expected %s", what,
                                                 cmd.describe(), status_text(cmd.cqe.status),
                                                 status_text(want)));
    endfunction

    function void check_place(hal_tb_cmd cmd, hal_place_t want, int from = 0);
      int index = be_match(cmd, from);
      tb_check(index >= 0, $sformatf("%s: no back-end command", cmd.describe()));
      if (index >= 0)
        tb_check(be_log[index].place == want, $sformatf("%s: back-end place %h, expected %h",
                                                        cmd.describe(), be_log[index].place, want));
    endfunction

    function void check_no_be(hal_tb_cmd cmd, int from);
      tb_check(be_match(cmd, from) < 0, $sformatf("%s: reached the back end", cmd.describe()));
    endfunction

    // reads is cleared where a list segment may share a line with a buffer
    function void check_untouched(hal_tb_cmd cmd, bit reads = 1);
      foreach (cmd.data_regions[i])
        tb_check((!reads || cmd.data_regions[i].fetch_count == 0) &&
                 cmd.data_regions[i].bytes_written == 0,
                 $sformatf("%s: host buffer %s read %0d times, %0d bytes written", cmd.describe(),
                           cmd.data_regions[i].name, cmd.data_regions[i].fetch_count,
                           cmd.data_regions[i].bytes_written));
    endfunction

    // handle status

    task inject(int group, int ruhid, logic [RUAMW_W-1:0] ruamw, logic [EARUTR_W-1:0] earutr);
      be.ruh_inject(group, ruhid, ruamw, earutr);
      want_ruamw[group*FDP_RUHS+ruhid] = ruamw;
      want_earutr[group*FDP_RUHS+ruhid] = earutr;
    endtask

    task inject_all();
      for (int k = 0; k < FDP_HANDLES; k++)
        inject(k / FDP_RUHS, k % FDP_RUHS, {32'h0000_0A00 + 32'(k), 32'h1357_0000 + 32'(3 * k)},
               32'h00C0_0000 + 32'(k));
      wait_ruh();
    endtask

    task wait_ruh();
      for (int i = 0; i < 20000 && be.ruh_pending_count() > 0; i++) @(posedge clk);
      tb_check(be.ruh_pending_count() == 0, $sformatf("%0d be_ruh updates never accepted",
                                                      be.ruh_pending_count()));
    endtask

    // byte i of the status data of a namespace row
    function logic [7:0] status_byte(int i, int nrg, int rgif, int nph, logic [31:0] ruhids);
      int count = nrg * nph;
      int k = (i - 16) / 32;
      int at = (i - 16) % 32;
      int ruhid;
      int handle;
      logic [127:0] head;
      if (i < 14) return 8'h00;
      if (i < 16) return (i == 14) ? count[7:0] : count[15:8];
      if (k >= count || at >= 16) return 8'h00;
      ruhid = int'(ruhids[4*(k%nph)+:4]);
      handle = (k / nph) * FDP_RUHS + ruhid;
      head = {want_ruamw[handle], want_earutr[handle], 16'(ruhid), pid_of(k / nph, k % nph, rgif)};
      return head[8*at+:8];
    endfunction

    function void check_status_data(hal_tb_cmd cmd);
      hal_tb_fdp_ver ver = model.fdp.current();
      int ns = int'(cmd.sqe.nsid) - 1;
      int bad = 0;
      int first = 0;
      tb_check(cmd.data.size() == cmd.length, $sformatf("%s: %0d bytes for a transfer of %0d",
                                                        cmd.describe(), cmd.data.size(), cmd.length));
      foreach (cmd.data[i])
        if (cmd.data[i] !== status_byte(i, ver.nrg, ver.rgif, ver.nph[ns], ver.ruhid[ns])) begin
          if (bad == 0) first = i;
          bad++;
        end
      tb_check(bad == 0, $sformatf("%s: %0d of %0d status bytes differ, byte %0d is %h, expected %h",
                                   cmd.describe(), bad, cmd.data.size(), first, cmd.data[first],
                                   status_byte(first, ver.nrg, ver.rgif, ver.nph[ns], ver.ruhid[ns])));
    endfunction

    task status_run(hal_tb_cmd cmd);
      host.run(cmd);
      check_status(cmd, STATUS_SUCCESS);
      tb_check(cmd.cqe.dw0 == 0, $sformatf("%s: dw0 %h", cmd.describe(), cmd.cqe.dw0));
      if (cmd.cqe.status == STATUS_SUCCESS) check_status_data(cmd);
    endtask

    task status_read(int nsid, int length, int offset = 0, int list_offset = 0);
      status_run(host.ruh_status_cmd(0, 1, nsid, length / 4 - 1, IO_MGMT_MO_RUH, FORM_AUTO_PRP,
                                     offset, list_offset));
    endtask

    task commit_standard_rows();
      for (int ns = 0; ns < NUM_NS; ns++) fw.fdp_commit(ns, 1 + ns % 8, fw.standard_ruhids(ns));
    endtask

  endclass

  // placement registers: reset values, staging and commit, and each rule
  // that rejects a write
  class test_fdp_cfg_rules extends fdp_test;
    logic [31:0] earlier[$];
    logic [31:0] later[$];

    static function logic [7:0] region_offset(int i);
      if (i < 5) return (i == 4) ? FW_FDP_LOST_EVENTS : 8'(4 * i);
      return FW_FDP_ROW_BASE + 8'(4 * (i - 5));
    endfunction

    task read_region(bit first);
      logic [31:0] value;
      logic [31:0] values[$];
      for (int i = 0; i < 5 + 2 * NUM_NS; i++) begin
        fw.read(FW_FDP_BASE + FW_ADDR_W'(region_offset(i)), value);
        values.push_back(value);
      end
      if (first) earlier = values;
      else later = values;
    endtask

    // a write with the outcome the specification gives; same asks that
    // no register changes
    task cfg_write(string what, logic [7:0] offset, logic [31:0] data, bit reject,
                   bit same = 0);
      logic [31:0] error;
      if (reject || same) read_region(1);
      fw.fdp_reg_write(offset, data, 0);
      fw.read(FW_CFG_ERROR, error);
      tb_check(error == (reject ? 32'h100 : 32'h0),
               $sformatf("%s: FW_CFG_ERROR %h after a write the specification %s", what, error,
                         reject ? "rejects" : "accepts"));
      if (error != 0) begin
        fw.write(FW_CFG_ERROR, error);
        fw.read(FW_CFG_ERROR, error);
        tb_check(error == 0, $sformatf("%s: FW_CFG_ERROR %h after writing its bits", what, error));
      end
      if (reject || same) begin
        read_region(0);
        foreach (earlier[i])
          tb_check(later[i] == earlier[i], $sformatf("%s: register %02h went from %h to %h", what,
                                                    region_offset(i), earlier[i], later[i]));
      end
      fw.fdp_check_readback();
    endtask

    task config_write(string what, bit enable, int nrg, int rgif, bit reject);
      cfg_write(what, FW_FDP_CONFIG, (rgif << 16) | (nrg << 8) | enable, reject);
    endtask

    task stage_commit(string what, int ns, int nph, logic [31:0] ruhids, bit reject);
      cfg_write({what, " staged NPH"}, FW_FDP_STAGE_NPH, nph, 0);
      cfg_write({what, " staged RUHIDs"}, FW_FDP_STAGE_RUHID, ruhids, 0);
      cfg_write({what, " commit"}, FW_FDP_COMMIT, ns, reject);
    endtask

    task expect_reg(string what, logic [7:0] offset, logic [31:0] want);
      logic [31:0] value;
      fw.read(FW_FDP_BASE + FW_ADDR_W'(offset), value);
      tb_check(value == want, $sformatf("%s: register %02h reads %h, expected %h", what, offset,
                                        value, want));
    endtask

    task expect_zero(string what);
      read_region(1);
      foreach (earlier[i])
        tb_check(earlier[i] == 0, $sformatf("%s: register %02h reads %h, expected 0", what,
                                           region_offset(i), earlier[i]));
      fw.fdp_check_readback();
    endtask

    task fields_and_staging();
      cfg_write("CONFIG every bit but enable", FW_FDP_CONFIG, 32'hFFFF_FFFE, 0);
      expect_reg("CONFIG fields", FW_FDP_CONFIG, 32'h000F_0700);
      cfg_write("MAXPIDS", FW_FDP_MAXPIDS, 32'hABCD_1234, 0);
      expect_reg("MAXPIDS field", FW_FDP_MAXPIDS, 32'h0000_1234);
      cfg_write("staged NPH", FW_FDP_STAGE_NPH, 32'hFFFF_FFF5, 0);
      expect_reg("staged NPH field", FW_FDP_STAGE_NPH, 32'h5);
      cfg_write("staged RUHIDs", FW_FDP_STAGE_RUHID, 32'hFEDC_BA98, 0);
      cfg_write("commit to index 3", FW_FDP_COMMIT, 32'hFFFF_FFF3, 0);
      expect_reg("row 3 NPH", FW_FDP_ROW_BASE + 8'(3 * FW_FDP_ROW_STRIDE), 32'h5);
      expect_reg("row 3 RUHIDs", FW_FDP_ROW_BASE + 8'(3 * FW_FDP_ROW_STRIDE) + FW_FDP_ROW_RUHID,
                 32'hFEDC_BA98);
      expect_reg("staged NPH after commit", FW_FDP_STAGE_NPH, 32'h5);
      expect_reg("staged RUHIDs after commit", FW_FDP_STAGE_RUHID, 32'hFEDC_BA98);
      cfg_write("commit of the same staging to index 12", FW_FDP_COMMIT, 12, 0);
      cfg_write("write of a read-only row", FW_FDP_ROW_BASE + 8'(2 * FW_FDP_ROW_STRIDE), 7, 0, 1);
      cfg_write("write of read-only RUHIDs",
                FW_FDP_ROW_BASE + 8'(2 * FW_FDP_ROW_STRIDE) + FW_FDP_ROW_RUHID, 32'h1234_5678, 0, 1);
      cfg_write("lost events", FW_FDP_LOST_EVENTS, 32'h0000_1234, 0);
      expect_reg("lost events after a write", FW_FDP_LOST_EVENTS, 0);
    endtask

    task disabled_rules();
      stage_commit("NPH 0 while disabled", 3, 0, 32'h0, 0);
      stage_commit("NPH 8 while disabled", 15, 8, 32'h0123_4567, 0);
      stage_commit("NPH 9 while disabled", 15, 9, 32'h7654_3210, 1);
      stage_commit("NPH 15 while disabled", 0, 15, 32'hFFFF_FFFF, 1);
      config_write("enable with rows of NPH 0", 1, 1, 0, 1);
      for (int ns = 0; ns < NUM_NS - 1; ns++)
        stage_commit($sformatf("row %0d", ns), ns, 1 + ns % 8, fw.standard_ruhids(ns), 0);
      stage_commit("row 14 with NPH 0", 14, 0, 32'h0, 0);
      config_write("enable with row 14 of NPH 0", 1, 4, 4, 1);
      stage_commit("row 14", 14, 7, fw.standard_ruhids(14), 0);
    endtask

    task enabled_rules();
      config_write("enable, NRG 1, RGIF 0", 1, 1, 0, 0);
      config_write("NRG 0", 1, 0, 4, 1);
      config_write("NRG 5", 1, 5, 4, 1);
      config_write("NRG 7, RGIF 13", 1, 7, 13, 1);
      config_write("NRG 2, RGIF 0", 1, 2, 0, 1);
      config_write("NRG 3, RGIF 1", 1, 3, 1, 1);
      config_write("NRG 4, RGIF 1", 1, 4, 1, 1);
      config_write("NRG 1, RGIF 14", 1, 1, 14, 1);
      config_write("NRG 4, RGIF 15", 1, 4, 15, 1);
      config_write("NRG 2, RGIF 1", 1, 2, 1, 0);
      config_write("NRG 3, RGIF 2", 1, 3, 2, 0);
      config_write("NRG 4, RGIF 13", 1, 4, 13, 0);
      config_write("NRG 4, RGIF 2", 1, 4, 2, 0);
      stage_commit("NPH 0 while enabled", 6, 0, 32'h0, 1);
      stage_commit("NPH 9 while enabled", 6, 9, 32'h0, 1);
      stage_commit("NPH 8 while enabled", 6, 8, 32'hA5A5_5A5A, 0);
      stage_commit("NPH 1 while enabled", 6, 1, 32'h0000_000E, 0);
      cfg_write("MAXPIDS while enabled", FW_FDP_MAXPIDS, 32'h0000_0000, 0);
      config_write("disable with NRG 0, RGIF 15", 0, 0, 15, 0);
      stage_commit("NPH 0 after disable", 9, 0, 32'h0, 0);
      config_write("enable with row 9 of NPH 0", 1, 4, 4, 1);
    endtask

    virtual task run();
      logic [31:0] value;
      boot();
      expect_zero("after reset");
      fields_and_staging();
      disabled_rules();
      enabled_rules();
      apply_reset();
      repeat (20) @(posedge clk);
      expect_zero("after rst_ni");
      fw.read(FW_CFG_ERROR, value);
      tb_check(value == 0, $sformatf("FW_CFG_ERROR %h after rst_ni", value));
    endtask

  endclass

  // placed writes under every NRG and RGIF the specification allows
  class test_fdp_place_rgif_nrg extends fdp_test;
    int setting;
    hal_tb_cmd batch[$];
    hal_place_t batch_place[$];

    static function int smallest_rgif(int nrg);
      int rgif = 0;
      while ((1 << rgif) < nrg) rgif++;
      return rgif;
    endfunction

    task place_one(logic [7:0] opcode, int nsid, int group, int handle, int rgif,
                   logic [31:0] ruhids);
      hal_tb_cmd cmd = host.placed_cmd(0, 1 + batch.size() % 4, opcode, fresh_lba(),
                                       $urandom_range(3), DTYPE_PLACEMENT,
                                       pid_of(group, handle, rgif), nsid);
      host.submit(cmd);
      batch.push_back(cmd);
      batch_place.push_back(place_value(1, 1, group, int'(ruhids[4*handle+:4])));
    endtask

    // every group and handle of NSID 8 under a fresh row, and the first and
    // last handle of one other namespace
    task sweep(int nrg, int rgif);
      logic [31:0] row = $urandom();
      int other = setting % (NUM_NS - 1);
      int nph;
      if (other >= 7) other++;
      nph = 1 + other % 8;
      fw.fdp_commit(7, 8, row);
      fw.fdp_configure(1, nrg, rgif, 64);
      batch.delete();
      batch_place.delete();
      for (int g = 0; g < nrg; g++) begin
        for (int h = 0; h < 8; h++) begin
          place_one(OPC_IO_WRITE, 8, g, h, rgif, row);
          place_one(OPC_IO_WRITE_ZEROES, 8, g, h, rgif, row);
        end
        place_one(OPC_IO_WRITE, other + 1, g, 0, rgif, fw.standard_ruhids(other));
        place_one(OPC_IO_WRITE_ZEROES, other + 1, g, nph - 1, rgif, fw.standard_ruhids(other));
      end
      foreach (batch[i]) host.wait_done(batch[i]);
      foreach (batch[i]) begin
        check_status(batch[i], STATUS_SUCCESS, $sformatf("NRG %0d RGIF %0d", nrg, rgif));
        check_place(batch[i], batch_place[i]);
      end
      setting++;
    endtask

    virtual task run();
      fdp_start();
      commit_standard_rows();
      for (int nrg = 1; nrg <= FDP_GROUPS; nrg++)
        for (int rgif = smallest_rgif(nrg); rgif <= 13; rgif++) sweep(nrg, rgif);
      tb_note($sformatf("%0d placement settings", setting));
      fw.fdp_check_events(1);
    endtask

  endclass

  // invalid identifiers fall back to handle 0 of group 0 and raise one event each
  class test_fdp_place_invalid extends fdp_test;

    function int count_invalid(int fn, logic [15:0] pid, int nsid);
      int count = 0;
      foreach (fw.events[i])
        if (fw.events[i].evt.kind == EVT_FDP_INVALID_PID && int'(fw.events[i].evt.fn) == fn &&
            fw.events[i].evt.arg0 == pid && fw.events[i].evt.arg1 == nsid)
          count++;
      return count;
    endfunction

    task placed(int fn, logic [7:0] opcode, int nsid, logic [15:0] pid, bit valid, int group = 0,
                int handle = 0);
      logic [31:0] row = fw.standard_ruhids(nsid - 1);
      int all_before = fw.count_events(EVT_FDP_INVALID_PID, fn);
      int earlier = count_invalid(fn, pid, nsid);
      hal_tb_cmd cmd = host.placed_cmd(fn, 1, opcode, fresh_lba(), 1, DTYPE_PLACEMENT, pid, nsid);
      host.run(cmd);
      check_status(cmd, STATUS_SUCCESS);
      if (valid) check_place(cmd, place_value(1, 1, group, int'(row[4*handle+:4])));
      else begin
        check_place(cmd, place_value(1, 0, 0, int'(row[3:0])));
        fw.wait_event(EVT_FDP_INVALID_PID, fn, all_before + 1, 20000);
      end
      repeat (300) @(posedge clk);
      tb_check(count_invalid(fn, pid, nsid) == earlier + !valid,
               $sformatf("%s: %0d events with fn %0d PID %h NSID %0d, expected %0d", cmd.describe(),
                         count_invalid(fn, pid, nsid) - earlier, fn, pid, nsid, !valid));
      tb_check(fw.count_events(EVT_FDP_INVALID_PID, fn) == all_before + !valid,
               $sformatf("%s: %0d invalid identifier events of fn %0d, expected %0d", cmd.describe(),
                         fw.count_events(EVT_FDP_INVALID_PID, fn) - all_before, fn, !valid));
    endtask

    virtual task run();
      logic [31:0] lost;
      fdp_start();
      setup_function(1, 8, 2, 4, 2, 5, 2);
      fw.attach(1, 16'hFFFF);
      bring_up(1, 2, 2);
      commit_standard_rows();

      // NRG 3 in a two-bit group field
      fw.fdp_configure(1, 3, 2, 64);
      placed(0, OPC_IO_WRITE, 3, 16'h4003, 0);
      placed(1, OPC_IO_WRITE_ZEROES, 3, 16'h3FFF, 0);
      placed(0, OPC_IO_WRITE_ZEROES, 3, 16'hC000, 0);
      placed(1, OPC_IO_WRITE, 6, 16'hC005, 0);
      placed(0, OPC_IO_WRITE, 3, 16'h8002, 1, 2, 2);

      // NRG 4 in a four-bit group field
      fw.fdp_configure(1, 4, 4, 64);
      placed(0, OPC_IO_WRITE, 1, 16'h0001, 0);
      placed(0, OPC_IO_WRITE, 1, 16'h4000, 0);
      placed(1, OPC_IO_WRITE_ZEROES, 8, 16'hF007, 0);
      placed(0, OPC_IO_WRITE, 8, 16'h0008, 0);
      placed(1, OPC_IO_WRITE, 16, 16'h3010, 0);
      placed(1, OPC_IO_WRITE, 16, 16'h3007, 1, 3, 7);

      // no group field
      fw.fdp_configure(1, 1, 0, 64);
      placed(0, OPC_IO_WRITE, 8, 16'h8000, 0);
      placed(1, OPC_IO_WRITE_ZEROES, 2, 16'h0002, 0);
      placed(0, OPC_IO_WRITE, 2, 16'h0001, 1, 0, 1);

      fw.fdp_lost_events(lost);
      tb_check(lost == 0, $sformatf("FW_FDP_LOST_EVENTS %0d with one write in flight at a time", lost));
      fw.fdp_check_events(1);
    endtask

  endclass

  // DTYPE 0 never reads DSPEC
  class test_fdp_place_dtype0_dspec extends fdp_test;
    hal_tb_cmd batch[$];

    task unplaced_batch(int round);
      logic [15:0] dspecs[4] = '{16'h1001, 16'hFFFF, 16'h0007, 16'h4000};
      int nsids[5] = '{1, 2, 4, 8, 13};
      batch.delete();
      foreach (nsids[n])
        foreach (dspecs[d]) begin
          hal_tb_cmd cmd = host.placed_cmd(0, 1 + batch.size() % 4,
                                           (batch.size() % 2) ? OPC_IO_WRITE_ZEROES : OPC_IO_WRITE,
                                           fresh_lba(), $urandom_range(7), DTYPE_NONE,
                                           dspecs[d] ^ 16'(round), nsids[n]);
          host.submit(cmd);
          batch.push_back(cmd);
        end
      foreach (batch[i]) host.wait_done(batch[i]);
      foreach (batch[i]) begin
        hal_tb_fdp_ver ver = model.fdp.current();
        logic [31:0] row = ver.ruhid[batch[i].nsid-1];
        check_status(batch[i], STATUS_SUCCESS);
        check_place(batch[i], place_value(1, 0, 0, int'(row[3:0])));
      end
    endtask

    virtual task run();
      fdp_start();
      fw.fdp_standard(4, 4, 64);
      unplaced_batch(0);
      fw.fdp_configure(1, 1, 0, 64);
      unplaced_batch(1);
      fw.fdp_commit(7, 8, 32'h89AB_CDEF);
      fw.fdp_configure(1, 2, 13, 64);
      unplaced_batch(2);
      repeat (2000) @(posedge clk);
      tb_check(fw.count_events(EVT_FDP_INVALID_PID) == 0,
               $sformatf("%0d invalid identifier events for writes of DTYPE 0",
                         fw.count_events(EVT_FDP_INVALID_PID)));
      fw.fdp_check_events(1);
    endtask

  endclass

  // DTYPE other than 0 and 2, and DTYPE 2 with placement disabled
  class test_fdp_place_dtype_errors extends fdp_test;

    task rejected(logic [7:0] opcode, logic [3:0] dtype, logic [15:0] dspec);
      int from = be_log.size();
      hal_tb_cmd cmd = host.placed_cmd(0, 1, opcode, fresh_lba(), 3, dtype, dspec, 2);
      host.run(cmd);
      check_status(cmd, status_generic(SC_INVALID_FIELD));
      check_no_be(cmd, from);
      check_untouched(cmd);
    endtask

    task accepted(logic [7:0] opcode, logic [3:0] dtype, logic [15:0] dspec, hal_place_t want);
      hal_tb_cmd cmd = host.placed_cmd(0, 2, opcode, fresh_lba(), 3, dtype, dspec, 2);
      host.run(cmd);
      check_status(cmd, STATUS_SUCCESS);
      check_place(cmd, want);
    endtask

    // a read ignores cdw12 bits 23:20 and goes out with a zero place
    task read_with_field();
      hal_tb_cmd cmd = host.io_cmd(0, 3, OPC_IO_READ, fresh_lba(), 3, 2);
      cmd.sqe.cdw12[23:20] = DTYPE_PLACEMENT;
      cmd.sqe.cdw13[31:16] = 16'h1001;
      host.expect_io(cmd);
      host.run(cmd);
      check_status(cmd, STATUS_SUCCESS);
      check_place(cmd, '0);
    endtask

    virtual task run();
      logic [3:0] dtypes[6] = '{4'h1, 4'h3, 4'h4, 4'h7, 4'h8, 4'hF};
      logic [31:0] row = fw.standard_ruhids(1);
      fdp_start();

      // disabled since reset
      rejected(OPC_IO_WRITE, DTYPE_PLACEMENT, 16'h0000);
      rejected(OPC_IO_WRITE_ZEROES, DTYPE_PLACEMENT, 16'h0001);
      rejected(OPC_IO_WRITE, 4'h1, 16'h0000);
      rejected(OPC_IO_WRITE_ZEROES, 4'hF, 16'h0000);
      accepted(OPC_IO_WRITE, DTYPE_NONE, 16'h1234, '0);
      accepted(OPC_IO_WRITE_ZEROES, DTYPE_NONE, 16'hFFFF, '0);
      read_with_field();

      // enabled
      fw.fdp_standard(4, 4, 64);
      foreach (dtypes[i])
        rejected((i % 2) ? OPC_IO_WRITE_ZEROES : OPC_IO_WRITE, dtypes[i], 16'h1001);
      accepted(OPC_IO_WRITE, DTYPE_NONE, 16'h0000, place_value(1, 0, 0, int'(row[3:0])));
      accepted(OPC_IO_WRITE, DTYPE_PLACEMENT, 16'h1001, place_value(1, 1, 1, int'(row[7:4])));
      read_with_field();

      // disabled again
      fw.fdp_configure(0, 4, 4, 64);
      rejected(OPC_IO_WRITE, DTYPE_PLACEMENT, 16'h1001);
      rejected(OPC_IO_WRITE_ZEROES, DTYPE_PLACEMENT, 16'h0000);
      rejected(OPC_IO_WRITE, 4'h5, 16'h0000);
      accepted(OPC_IO_WRITE, DTYPE_NONE, 16'h1001, '0);
      accepted(OPC_IO_WRITE_ZEROES, DTYPE_NONE, 16'h0001, '0);

      repeat (1000) @(posedge clk);
      tb_check(fw.count_events(EVT_FDP_INVALID_PID) == 0,
               $sformatf("%0d invalid identifier events", fw.count_events(EVT_FDP_INVALID_PID)));
      fw.fdp_check_events(1);
    endtask

  endclass

  // operations, limits and the order of checks of I/O Management Receive and Send
  class test_fdp_io_mgmt_mo extends fdp_test;

    // failures and MO 0h reach neither the back end nor the host buffer;
    // to_be marks a command the back end must see
    task mgmt(string what, hal_tb_cmd cmd, hal_status_t want, bit to_be = 0);
      int from = be_log.size();
      host.run(cmd);
      check_status(cmd, want, what);
      if (to_be) tb_check(be_match(cmd, from) >= 0, $sformatf("%s: no back-end command", what));
      else check_no_be(cmd, from);
      if (want != STATUS_SUCCESS || cmd.sqe.cdw10[7:0] == IO_MGMT_MO_NONE) check_untouched(cmd);
    endtask

    // a receive, given a buffer when its transfer length is zero
    function hal_tb_cmd recv(int nsid, logic [7:0] mo, logic [31:0] numd = 63);
      hal_tb_cmd cmd = host.ruh_status_cmd(0, 1, nsid, numd, mo);
      if (cmd.data_regions.size() == 0 && numd < 1024) begin
        host.build_data(cmd, 4 * (int'(numd) + 1), DIR_D2H);
        host.expect_io(cmd);
      end
      return cmd;
    endfunction

    function hal_tb_cmd send(int nsid, logic [7:0] mo, int count, int npid = -1);
      pid_q_t pids;
      hal_tb_cmd cmd;
      for (int i = 0; i < count; i++) pids.push_back(16'(i));
      if (npid < 0) npid = (count > 0) ? count - 1 : 0;
      cmd = host.ruh_update_cmd(0, 1, nsid, pids, mo, npid);
      if (cmd.data_regions.size() == 0) begin
        host.build_data(cmd, 64, DIR_H2D);
        host.expect_io(cmd);
      end
      return cmd;
    endfunction

    // an update of four identifiers over one SGL data block at offset, its
    // length cut to length bytes
    function hal_tb_cmd block_send(int offset, int length = 8);
      pid_q_t pids;
      hal_tb_cmd cmd;
      hal_sgl_desc_t desc;
      for (int i = 0; i < 4; i++) pids.push_back(16'(i));
      cmd = host.ruh_update_cmd(0, 1, 8, pids, IO_MGMT_MO_RUH, -1, FORM_SGL_DATA, offset);
      desc = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      desc.length = length;
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = desc;
      host.expect_io(cmd);
      return cmd;
    endfunction

    // an update of four identifiers whose first SGL descriptor is a segment
    function hal_tb_cmd segment_send();
      hal_tb_sgl_pkg::hal_tb_sgl_shape shape = new();
      hal_tb_cmd cmd = host.new_cmd(0, 1, OPC_IO_MGMT_SEND, "ruh update over an sgl segment");
      cmd.sqe.nsid = 8;
      cmd.nsid = 8;
      cmd.sqe.cdw10 = {16'd3, 8'h00, IO_MGMT_MO_RUH};
      shape.blocks.push_back(8);
      shape.per_segment.push_back(1);
      hal_tb_sgl_pkg::sgl.build(cmd, 8, DIR_H2D, shape, 1);
      cmd.data.delete();
      for (int i = 0; i < 8; i++) begin
        host_memory.put_byte(cmd.data_regions[0].base + u64'(i), (i % 2) ? 8'h00 : 8'(i / 2));
        cmd.data.push_back((i % 2) ? 8'h00 : 8'(i / 2));
      end
      host.expect_io(cmd);
      return cmd;
    endfunction

    task sgl_cases();
      hal_status_t field = status_generic(SC_INVALID_FIELD);
      mgmt("send over a data block at an even address", block_send('h2), STATUS_SUCCESS, 1);
      mgmt("send over a data block at an odd address", block_send('h3), field);
      mgmt("send over an SGL segment", segment_send(), field);
      mgmt("send over a short data block at an odd address", block_send('h5, 6),
           status_generic(SC_DATA_SGL_LENGTH_INVALID));
    endtask

    task disabled_cases();
      hal_status_t field = status_generic(SC_INVALID_FIELD);
      hal_status_t ns = status_generic(SC_INVALID_NAMESPACE);
      hal_status_t fdp_off = status_generic(SC_FDP_DISABLED);
      hal_tb_cmd cmd;
      mgmt("receive MO 0h, disabled", recv(1, IO_MGMT_MO_NONE), STATUS_SUCCESS);
      mgmt("send MO 0h, disabled", send(1, IO_MGMT_MO_NONE, 0), STATUS_SUCCESS);
      mgmt("receive MO 1h, disabled", recv(1, IO_MGMT_MO_RUH), fdp_off);
      mgmt("send MO 1h, disabled", send(1, IO_MGMT_MO_RUH, 1), fdp_off);
      mgmt("receive MO 2h, disabled", recv(1, 8'h02), field);
      mgmt("send MO FFh, disabled", send(1, 8'hFF, 0), field);
      mgmt("receive MO 1h above MDTS, disabled", recv(1, IO_MGMT_MO_RUH, 32768), field);
      mgmt("receive MO 1h NSID 0, disabled", recv(0, IO_MGMT_MO_RUH), ns);
      mgmt("send MO 1h NSID 17, disabled", send(17, IO_MGMT_MO_RUH, 1), ns);
      mgmt("receive MO 2h NSID 0", recv(0, 8'h02), ns);
      mgmt("send MO 80h NSID FFFFFFFFh", send(-1, 8'h80, 0), ns);
      cmd = recv(1, IO_MGMT_MO_RUH);
      cmd.sqe.cdw0.fuse = 2'b01;
      host.expect_io(cmd);
      mgmt("receive MO 1h fused, disabled", cmd, field);
    endtask

    task enabled_cases();
      hal_status_t field = status_generic(SC_INVALID_FIELD);
      hal_status_t ns = status_generic(SC_INVALID_NAMESPACE);
      mgmt("receive MO 0h", recv(8, IO_MGMT_MO_NONE), STATUS_SUCCESS);
      mgmt("send MO 0h with an NPID field", send(8, IO_MGMT_MO_NONE, 0, 5), STATUS_SUCCESS);
      mgmt("receive MO 3h", recv(8, 8'h03), field);
      mgmt("receive MO FFh", recv(8, 8'hFF), field);
      mgmt("send MO 2h", send(8, 8'h02, 0), field);
      mgmt("send MO 80h", send(8, 8'h80, 0), field);
      mgmt("send of MAXPIDS identifiers", send(8, IO_MGMT_MO_RUH, 4), STATUS_SUCCESS, 1);
      mgmt("send of MAXPIDS + 1 identifiers", send(8, IO_MGMT_MO_RUH, 5), field);
      mgmt("send above MAXPIDS, NSID 0", send(0, IO_MGMT_MO_RUH, 5), ns);
      mgmt("receive MO 1h of 128 KiB", recv(8, IO_MGMT_MO_RUH, 32767), STATUS_SUCCESS);
      mgmt("receive MO 1h above MDTS", recv(8, IO_MGMT_MO_RUH, 32768), field);
      mgmt("receive MO 1h, NUMD 3FFFFFFFh", recv(8, IO_MGMT_MO_RUH, 32'h3FFF_FFFF), field);
      mgmt("receive MO 1h, NUMD FFFFFFFFh", recv(8, IO_MGMT_MO_RUH, 32'hFFFF_FFFF), field);
      mgmt("receive MO 1h above MDTS, NSID 0", recv(0, IO_MGMT_MO_RUH, 32768), ns);
      mgmt("receive MO 5h, NUMD FFFFFFFFh", recv(8, 8'h05, 32'hFFFF_FFFF), field);
      fw.attach(0, 16'h7FFF);
      mgmt("send MO 1h to a detached namespace", send(16, IO_MGMT_MO_RUH, 1), ns);
      mgmt("receive MO 1h of a detached namespace", recv(16, IO_MGMT_MO_RUH), ns);
      fw.attach(0, 16'hFFFF);
      fw.fdp_reg_write(FW_FDP_MAXPIDS, 0);
      mgmt("send with MAXPIDS 0", send(8, IO_MGMT_MO_RUH, 1), field);
      fw.fdp_reg_write(FW_FDP_MAXPIDS, 16'hFFFF);
      mgmt("send of 65536 identifiers", send(8, IO_MGMT_MO_RUH, 0, 16'hFFFF), field);
    endtask

    virtual task run();
      fdp_start();
      disabled_cases();
      fw.fdp_standard(4, 4, 4);
      enabled_cases();
      fw.fdp_reg_write(FW_FDP_MAXPIDS, 4);
      sgl_cases();
    endtask

  endclass

  // RUH Status over PRP1 alone at lengths around the size of the data
  class test_fdp_status_lengths extends fdp_test;

    // lengths around size, with offsets that keep each in the PRP1 page
    task lengths_around(int nsid, int size);
      int lengths[$];
      int more[12] = '{4, 8, 12, 16, 20, 24, 36, 44, 48, 64, 100, 4096};
      foreach (more[i]) lengths.push_back(more[i]);
      for (int delta = -8; delta <= 8; delta += 4) lengths.push_back(size + delta);
      lengths.push_back(size + 60);
      lengths.push_back(size + 1000);
      foreach (lengths[i]) begin
        int room = 4096 - lengths[i];
        int offset = (room > 0) ? ((i * 'h1C4) % room) & ~3 : 0;
        status_read(nsid, lengths[i], offset);
      end
    endtask

    virtual task run();
      fdp_start();
      fw.fdp_standard(4, 4, 64);

      // before any update every RUAMW and EARUTR is zero
      status_read(8, 1040, 'h100);
      status_read(8, 1100, 'h7C4);
      status_read(1, 144, 0);

      inject_all();
      lengths_around(8, 16 + 32 * 32);
      lengths_around(3, 16 + 12 * 32);

      fw.fdp_configure(1, 2, 3, 64);
      fw.fdp_commit(2, 3, 32'h0000_0A5C);
      lengths_around(3, 16 + 6 * 32);

      fw.fdp_configure(1, 1, 0, 64);
      lengths_around(1, 16 + 32);
    endtask

  endclass

  // RUH Status over a PRP list that crosses a list page
  class test_fdp_status_prp_list extends fdp_test;

    virtual task run();
      fdp_start();
      fw.fdp_standard(4, 4, 64);
      inject_all();
      status_read(8, 3 * 4096 + 100, 'h340, 4096 - 16);
      status_read(8, 5 * 4096 + 4, 'hE00, 4096 - 32);
      status_read(3, 4 * 4096 + 52, 'hFFC, 4096 - 24);
      status_read(8, 32 * 1024, 'h40, 4096 - 40);
      fw.fdp_configure(1, 3, 2, 64);
      status_read(6, 2 * 4096 + 8, 'hF04, 4096 - 16);
    endtask

  endclass

  // RUH Status over SGL data blocks and segment lists
  class test_fdp_status_sgl extends fdp_test;

    static function hal_tb_sgl_pkg::hal_tb_sgl_shape shape_of(int b0, int b1, int b2, int b3,
                                                                int s0, int s1);
      hal_tb_sgl_pkg::hal_tb_sgl_shape shape = new();
      int blocks[4] = '{b0, b1, b2, b3};
      foreach (blocks[i]) if (blocks[i] > 0) shape.blocks.push_back(blocks[i]);
      if (s0 > 0) shape.per_segment.push_back(s0);
      if (s1 > 0) shape.per_segment.push_back(s1);
      return shape;
    endfunction

    task shaped_read(int nsid, int length, hal_tb_sgl_pkg::hal_tb_sgl_shape shape,
                     hal_status_t want);
      hal_tb_cmd cmd = host.new_cmd(0, 1, OPC_IO_MGMT_RECV, $sformatf("ruh status nsid %0d over %s",
                                                                       nsid, shape.describe()));
      cmd.sqe.nsid = nsid;
      cmd.nsid = nsid;
      cmd.sqe.cdw10 = {24'h0, IO_MGMT_MO_RUH};
      cmd.sqe.cdw11 = length / 4 - 1;
      hal_tb_sgl_pkg::sgl.build(cmd, length, DIR_D2H, shape, 0);
      host.expect_io(cmd);
      if (want == STATUS_SUCCESS) status_run(cmd);
      else begin
        // the walk reads the segments, so only the status and the buffer are checked here
        cmd.exp_status_any = 1;
        cmd.no_host_access = 0;
        host.run(cmd);
        check_status(cmd, want);
        check_untouched(cmd, 0);
      end
    endtask

    task sgl_read(int nsid, int length, data_form_e form, int offset = 0);
      status_run(host.ruh_status_cmd(0, 1, nsid, length / 4 - 1, IO_MGMT_MO_RUH, form, offset));
    endtask

    task short_block(int nsid, int length);
      hal_tb_cmd cmd = host.ruh_status_cmd(0, 1, nsid, length / 4 - 1, IO_MGMT_MO_RUH,
                                           FORM_SGL_DATA, 'h10);
      hal_sgl_desc_t desc = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      desc.length = length - 4;
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = desc;
      host.expect_io(cmd);
      host.run(cmd);
      check_status(cmd, status_generic(SC_DATA_SGL_LENGTH_INVALID));
      check_untouched(cmd);
    endtask

    virtual task run();
      int lengths[6] = '{16, 208, 1040, 1044, 4100, 9000};
      hal_status_t short_list = status_generic(SC_DATA_SGL_LENGTH_INVALID);
      fdp_start();
      fw.fdp_standard(4, 4, 64);
      inject_all();
      sgl_read(8, 1040, FORM_SGL_DATA, 'h13B);
      sgl_read(8, 3000, FORM_SGL_DATA, 'hFC0);
      sgl_read(3, 400, FORM_SGL_DATA, 'h7);
      foreach (lengths[i]) sgl_read((i % 2) ? 3 : 8, lengths[i], FORM_SGL_LIST);
      shaped_read(8, 1040, shape_of(3, 61, 200, 776, 1, 3), STATUS_SUCCESS);
      shaped_read(8, 1040, shape_of(1040, 0, 0, 0, 1, 0), STATUS_SUCCESS);
      shaped_read(8, 1100, shape_of(17, 1083, 0, 0, 2, 0), STATUS_SUCCESS);
      shaped_read(8, 1040, shape_of(500, 700, 0, 0, 1, 1), STATUS_SUCCESS);
      shaped_read(3, 2000, shape_of(1, 1, 1, 1997, 2, 2), STATUS_SUCCESS);
      shaped_read(8, 1040, shape_of(500, 500, 0, 0, 1, 1), short_list);
      short_block(8, 1040);
    endtask

  endclass

  // translation of RUH Update, the new reclaim units and the status afterwards
  class test_fdp_update_round_trip extends fdp_test;
    int last_index;

    // the identifier as the back end must receive it
    function logic [15:0] xlate_of(int nsid, logic [15:0] pid);
      hal_tb_fdp_ver ver = model.fdp.current();
      logic [31:0] row = ver.ruhid[nsid-1];
      int handle_bits = 16 - ver.rgif;
      int group = int'(pid) >> handle_bits;
      int handle = int'(pid) & ((1 << handle_bits) - 1);
      if (group >= ver.nrg || handle >= ver.nph[nsid-1]) return 16'h0000;
      return 16'h8000 | 16'(group << 4) | 16'(row[4*handle+:4]);
    endfunction

    task update(int nsid, pid_q_t pids, hal_status_t want, int offset = 0);
      hal_tb_cmd cmd = host.ruh_update_cmd(0, 1, nsid, pids, IO_MGMT_MO_RUH, -1, FORM_AUTO_PRP,
                                           offset);
      int from = be_log.size();
      int index;
      host.run(cmd);
      check_status(cmd, want);
      index = be_match(cmd, from);
      last_index = index;
      tb_check(index >= 0, $sformatf("%s: no back-end command", cmd.describe()));
      if (index < 0) return;
      tb_check(be_log[index].length == 2 * pids.size() && be_log[index].place == '0,
               $sformatf("%s: back-end length %0d place %h", cmd.describe(), be_log[index].length,
                         be_log[index].place));
      foreach (pids[i]) begin
        logic [15:0] want_lane = xlate_of(nsid, pids[i]);
        logic [15:0] lane = update_lane(index, i);
        int handle = int'(want_lane[5:4]) * FDP_RUHS + int'(want_lane[3:0]);
        tb_check(lane === want_lane, $sformatf("%s: identifier %0d (%h) reached the back end as %h, expected %h",
                                               cmd.describe(), i, pids[i], lane, want_lane));
        if (want_lane[15]) begin
          want_ruamw[handle] = be.ru_size;
          want_earutr[handle] = be.earutr_start;
        end
      end
    endtask

    virtual task run();
      pid_q_t pids;
      longint unsigned moves;
      fdp_start();
      commit_standard_rows();
      fw.fdp_commit(4, 2, 32'h0000_00C7);
      fw.fdp_configure(1, 2, 1, 64);
      inject_all();

      // four identifiers, CDW10 0003_0001h
      pids.push_back(16'h0000);
      pids.push_back(16'h0003);
      pids.push_back(16'h8001);
      pids.push_back(16'h8007);
      moves = be.ruh_moves;
      update(8, pids, STATUS_SUCCESS);
      if (last_index >= 0)
        tb_check(be_log[last_index].cdw10 == 32'h0003_0001,
                 $sformatf("update of four identifiers: back-end cdw10 %h", be_log[last_index].cdw10));
      tb_check(be.ruh_moves - moves == 4, $sformatf("the back end moved %0d handles for four identifiers",
                                                     be.ruh_moves - moves));
      status_read(8, 16 + 16 * 32);

      // NSID 5, RGIF 1, NRG 2, handles on RUH 7 and RUH 12
      pids.delete();
      pids.push_back(16'h8001);
      tb_check(xlate_of(5, 16'h8001) == 16'h801C, "PID 8001h of NSID 5 is not group 1, RUHID 12");
      update(5, pids, STATUS_SUCCESS);
      status_read(5, 16 + 4 * 32);
      status_read(5, 256, 'h20);

      // one invalid identifier among several
      pids.delete();
      pids.push_back(16'h0000);
      pids.push_back(16'h8000);
      pids.push_back(16'h0002);
      pids.push_back(16'h8001);
      update(5, pids, status_generic(SC_INVALID_FIELD));
      status_read(5, 16 + 4 * 32);

      // sixteen identifiers across a page boundary
      pids.delete();
      for (int i = 0; i < 16; i++) pids.push_back(pid_of(i / 8, 7 - i % 8, 1));
      update(8, pids, STATUS_SUCCESS, 'hFF8);
      status_read(8, 16 + 16 * 32 + 64);
    endtask

  endclass

  function automatic hal_test select_fdp_test(string name);
    case (name)
      "fdp_cfg_rules": begin
        test_fdp_cfg_rules test = new();
        return test;
      end
      "fdp_place_rgif_nrg": begin
        test_fdp_place_rgif_nrg test = new();
        return test;
      end
      "fdp_place_invalid": begin
        test_fdp_place_invalid test = new();
        return test;
      end
      "fdp_place_dtype0_dspec": begin
        test_fdp_place_dtype0_dspec test = new();
        return test;
      end
      "fdp_place_dtype_errors": begin
        test_fdp_place_dtype_errors test = new();
        return test;
      end
      "fdp_io_mgmt_mo": begin
        test_fdp_io_mgmt_mo test = new();
        return test;
      end
      "fdp_status_lengths": begin
        test_fdp_status_lengths test = new();
        return test;
      end
      "fdp_status_prp_list": begin
        test_fdp_status_prp_list test = new();
        return test;
      end
      "fdp_status_sgl": begin
        test_fdp_status_sgl test = new();
        return test;
      end
      "fdp_update_round_trip": begin
        test_fdp_update_round_trip test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
