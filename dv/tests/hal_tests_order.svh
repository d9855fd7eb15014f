  // top-level tests of completion order and feature value loading

  // register values that firmware writes for the tests below, with the model
  // following each write
  virtual class feature_load_test extends hal_test;

    function logic [FW_ADDR_W-1:0] feature_address(int fn, logic [5:0] offset);
      return FW_FEAT_BASE + FW_ADDR_W'(fn * FW_FEAT_FN_STRIDE) + FW_ADDR_W'(offset);
    endfunction

    task saved_value(int fn, logic [5:0] offset, logic [7:0] fid, logic [31:0] value);
      fw.write(feature_address(fn, offset), value);
      model.feat[fn].saved[fid] = value;
    endtask

    task saved_valid(int fn, logic [31:0] bits);
      fw.write(feature_address(fn, FW_FEAT_SAVED_VALID), bits);
      for (int fid = 0; fid < 32; fid++)
        if (hal_tb_model::saveable(8'(fid)) && fid != FID_INT_VECTOR_CFG)
          model.feat[fn].saved_valid[fid] = bits[fid];
    endtask

    // Get Features against a value taken from the rule; the model checks
    // the same completion against its own value
    task expect_feature(int fn, logic [7:0] fid, int sel, logic [31:0] value,
                        logic [31:0] cdw11 = 0);
      string what = $sformatf("fn %0d get features %02h sel %0d cdw11 %h", fn, fid, sel, cdw11);
      host.get_features(.fn(fn), .fid(fid), .sel(sel), .cdw11(cdw11));
      expect_status(what, STATUS_SUCCESS);
      expect_dw0(what, value);
    endtask

    task controller_reset(int fn);
      host.disable_fn(fn);
      host.enable(fn);
    endtask

    task flush_one(int fn, int sqid);
      hal_tb_cmd cmd = host.io_cmd(fn, sqid, OPC_IO_FLUSH, 0, 0);
      host.run(cmd);
    endtask

    // no message on the vector for a while after an entry
    task expect_quiet(int fn, int vector, longint unsigned count, string what);
      repeat (2000) @(posedge clk);
      tb_check(messages(fn, vector) == count,
               $sformatf("%s: %0d messages on fn %0d vector %0d, expected %0d", what,
                         messages(fn, vector), fn, vector, count));
    endtask

    task expect_message(int fn, int vector, longint unsigned count, string what);
      wait_messages(fn, vector, count, 3000);
      tb_check(messages(fn, vector) == count,
               $sformatf("%s: %0d messages on fn %0d vector %0d, expected %0d", what,
                         messages(fn, vector), fn, vector, count));
    endtask

  endclass

  // 26 Write Zeroes of two SQs on one CQ, completed by the back end in a
  // random order while the host holds AWREADY low
  class test_cq_order_held_host extends hal_test;

    localparam int COMMANDS = 26;

    hal_tb_cmd cmds[$];
    hal_tb_cmd released[$];

    task create_queues();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0001));
      host.create_cq(0, 1, 64);
      host.create_sq(0, 1, 32, 1);
      host.create_sq(0, 2, 32, 1);
    endtask

    task submit_held();
      be.cpl_hold = 1;
      for (int i = 0; i < COMMANDS; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 2, OPC_IO_WRITE_ZEROES, 2000 + 8 * i, 0);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      for (int i = 0; i < 20000 && be.fn_tags(0) < COMMANDS; i++) @(posedge clk);
      tb_check(be.fn_tags(0) == COMMANDS, $sformatf("%0d of %0d commands at the back end",
                                                    be.fn_tags(0), COMMANDS));
    endtask

    function void shuffle_order();
      released = cmds;
      for (int i = released.size() - 1; i > 0; i--) begin
        int j = $urandom_range(i);
        hal_tb_cmd swap = released[i];
        released[i] = released[j];
        released[j] = swap;
      end
    endfunction

    task release_one(hal_tb_cmd cmd);
      longint unsigned accepted = be.completions;
      be.cpl_release.push_back(be.error_key(cmd.nsid - 1, cmd.slba));
      for (int i = 0; i < 2000 && be.completions == accepted; i++) @(posedge clk);
      tb_check(be.completions == accepted + 1, $sformatf("%s not completed by the back end",
                                                       cmd.describe()));
      repeat ($urandom_range(12, 2)) @(posedge clk);
    endtask

    function void check_order();
      hal_tb_cmd read[$] = cmds;
      int wrong = 0;
      read.sort(x) with (x.done_order);
      foreach (read[i])
        if (read[i] != released[i]) begin
          if (wrong++ < 3)
            tb_error($sformatf("cq 1 entry %0d is sq %0d cid %0d, back-end completion %0d was sq %0d cid %0d",
                               i, read[i].sqid, read[i].cid, i, released[i].sqid, released[i].cid));
        end
      tb_check(wrong == 0, $sformatf("%0d of %0d cq entries out of back-end completion order",
                                     wrong, COMMANDS));
      tb_check(host.fns[0].cqs[1].entries_posted == COMMANDS,
               $sformatf("%0d cq entries for %0d commands", host.fns[0].cqs[1].entries_posted,
                         COMMANDS));
    endfunction

    virtual task run();
      create_queues();
      submit_held();
      mem.aw_ready_pct = 0;
      shuffle_order();
      foreach (released[i]) release_one(released[i]);
      repeat (300) @(posedge clk);
      mem.aw_ready_pct = 100;
      be.cpl_hold = 0;
      foreach (cmds[i]) host.wait_done(cmds[i], 20000);
      check_order();
    endtask

  endclass

  // feature values that firmware writes after reset are in effect from the
  // first enable, and later writes from the next controller reset
  class test_features_power_up extends feature_load_test;

    task write_values();
      fw.feature_default(0, FW_FEAT_ARB_DEFAULT, FID_ARBITRATION, 32'h0302_0107);
      fw.feature_default(0, FW_FEAT_IC_DEFAULT, FID_INT_COALESCING, 32'h0A05);
      saved_value(0, FW_FEAT_IC_SAVED, FID_INT_COALESCING, 32'h0102);
      saved_value(0, FW_FEAT_HCTM_SAVED, FID_HCTM, 32'h0154_015E);
      saved_valid(0, (1 << 8) | (1 << 16));
      fw.feature_default(1, FW_FEAT_ARB_DEFAULT, FID_ARBITRATION, 32'h0504_0302);
      fw.feature_default(1, FW_FEAT_IC_DEFAULT, FID_INT_COALESCING, 32'h0003);
      saved_value(1, FW_FEAT_ARB_SAVED, FID_ARBITRATION, 32'h0100_0001);
      saved_valid(1, 1 << 1);
    endtask

    task check_fn0();
      expect_feature(0, FID_ARBITRATION, 0, 32'h0302_0107);
      expect_feature(0, FID_INT_COALESCING, 0, 32'h0102);
      expect_feature(0, FID_HCTM, 0, 32'h0154_015E);
      expect_feature(0, FID_ARBITRATION, 1, 32'h0302_0107);
      expect_feature(0, FID_INT_COALESCING, 1, 32'h0A05);
      expect_feature(0, FID_HCTM, 1, 32'h0);
      expect_feature(0, FID_ARBITRATION, 2, 32'h0302_0107);
      expect_feature(0, FID_INT_COALESCING, 2, 32'h0102);
      expect_feature(0, FID_HCTM, 2, 32'h0154_015E);
    endtask

    task check_vf();
      expect_feature(1, FID_ARBITRATION, 0, 32'h0100_0001);
      expect_feature(1, FID_ARBITRATION, 1, 32'h0504_0302);
      expect_feature(1, FID_INT_COALESCING, 0, 32'h0003);
      expect_feature(1, FID_HCTM, 0, 32'h0154_015E);
    endtask

    // 345 K is above TMT1 of the saved value
    task check_thermal();
      logic [31:0] value;
      sample_temperature(345);
      fw.wait_event(EVT_THERMAL_STAGE, -1, 1, 5000);
      fw.read(FW_PWR_BASE + FW_PWR_THERMAL_STAGE, value);
      tb_check(value == 1, $sformatf("thermal stage %0d at 345 K", value));
      sample_temperature(300);
      fw.wait_event(EVT_THERMAL_STAGE, -1, 2, 5000);
    endtask

    // 0102h: three entries or 100 us, and the third comes long ahead of 100 us
    task check_coalescing();
      longint unsigned prior;
      irq_exact[0] = 0;
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0000));
      host.create_cq(0, 1, 64, 1);
      host.create_sq(0, 1, 64, 1);
      prior = messages(0, 1);
      flush_one(0, 1);
      expect_quiet(0, 1, prior, "first entry at 0102h");
      flush_one(0, 1);
      expect_quiet(0, 1, prior, "second entry at 0102h");
      flush_one(0, 1);
      expect_message(0, 1, prior + 1, "third entry at 0102h");
    endtask

    task check_late_write();
      fw.feature_default(0, FW_FEAT_ARB_DEFAULT, FID_ARBITRATION, 32'h0101_0102);
      saved_value(0, FW_FEAT_IC_SAVED, FID_INT_COALESCING, 32'h0304);
      expect_feature(0, FID_ARBITRATION, 0, 32'h0302_0107);
      expect_feature(0, FID_ARBITRATION, 1, 32'h0101_0102);
      expect_feature(0, FID_INT_COALESCING, 0, 32'h0102);
      expect_feature(0, FID_INT_COALESCING, 2, 32'h0304);
      controller_reset(0);
      expect_feature(0, FID_ARBITRATION, 0, 32'h0101_0102);
      expect_feature(0, FID_INT_COALESCING, 0, 32'h0304);
      expect_feature(0, FID_HCTM, 0, 32'h0154_015E);
    endtask

    virtual task run();
      boot();
      write_values();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 2, 4, 2, 5, 3);
      host.enable(0);
      check_fn0();
      check_thermal();
      check_coalescing();
      host.enable(1);
      check_vf();
      check_late_write();
    endtask

  endclass

  // saved Interrupt Vector Configuration per vector of function 2, whose
  // four vectors start at global vector 8
  class test_ivc_saved_per_vector extends feature_load_test;

    localparam int FN = 2;
    localparam int BASE = 8;

    function logic [31:0] ivc(bit cd, int vector);
      return {15'b0, cd, 16'(vector)};
    endfunction

    task expect_cd(int sel, int vector, bit cd);
      expect_feature(FN, FID_INT_VECTOR_CFG, sel, ivc(cd, vector), vector);
    endtask

    // saved cd and saved-valid bits of global vectors 0 to 31
    task expect_saved_words(logic [31:0] cd, logic [31:0] valid);
      logic [31:0] value;
      fw.read(FW_FEAT_IVC_SAVED_BASE, value);
      tb_check(value == cd, $sformatf("saved cd bits %h, expected %h", value, cd));
      fw.read(FW_FEAT_IVC_SAVED_VALID_BASE, value);
      tb_check(value == valid, $sformatf("saved-valid bits %h, expected %h", value, valid));
      for (int d = 1; d < 9; d++) begin
        fw.read(FW_FEAT_IVC_SAVED_VALID_BASE + FW_ADDR_W'(4 * d), value);
        tb_check(value == 0, $sformatf("saved-valid dword %0d reads %h", d, value));
      end
    endtask

    task set_with_save();
      int saves = fw.count_events(EVT_FEATURE_SAVE, FN);
      host.set_features(.fn(FN), .fid(FID_INT_VECTOR_CFG), .cdw11(32'h0000_0001), .sv(1));
      expect_status("set features ivc 00000001h with sv", STATUS_SUCCESS);
      fw.wait_event(EVT_FEATURE_SAVE, FN, saves + 1, 5000);
      foreach (fw.events[i])
        if (fw.events[i].evt.kind == EVT_FEATURE_SAVE && int'(fw.events[i].evt.fn) == FN)
          tb_check(fw.events[i].evt.arg0 == 16'(FID_INT_VECTOR_CFG),
                   $sformatf("feature save event arg0 %h", fw.events[i].evt.arg0));
    endtask

    task check_reserved_bit();
      logic [31:0] value;
      fw.read(feature_address(FN, FW_FEAT_SAVED_VALID), value);
      tb_check(value[9] == 0, $sformatf("FW_FEAT_SAVED_VALID %h after a save of vector 1", value));
      fw.write(feature_address(FN, FW_FEAT_SAVED_VALID), 32'h200);
      fw.read(feature_address(FN, FW_FEAT_SAVED_VALID), value);
      tb_check(value == 0, $sformatf("FW_FEAT_SAVED_VALID %h after a write of bit 9", value));
    endtask

    // firmware restores vector 3 as saved with cd 0, as after a power cycle
    task restore_vector3();
      logic [31:0] cd;
      logic [31:0] valid;
      fw.read(FW_FEAT_IVC_SAVED_BASE, cd);
      fw.read(FW_FEAT_IVC_SAVED_VALID_BASE, valid);
      fw.write(FW_FEAT_IVC_SAVED_BASE, cd & ~(32'h1 << (BASE + 3)));
      fw.write(FW_FEAT_IVC_SAVED_VALID_BASE, valid | (32'h1 << (BASE + 3)));
      model.ivc_cd_saved[BASE+3] = 0;
      model.ivc_saved_valid[BASE+3] = 1;
    endtask

    // with coalescing on, vector 1 (cd 0) aggregates and vector 2 (cd 1)
    // fires on each entry
    task check_coalescing();
      longint unsigned prior[3];
      irq_exact[FN] = 0;
      host.set_features(.fn(FN), .fid(FID_INT_COALESCING), .cdw11(32'h0A03));
      host.set_features(.fn(FN), .fid(FID_NUM_QUEUES), .cdw11(32'h0001_0001));
      for (int q = 1; q <= 2; q++) host.create_cq(FN, q, 64, q);
      for (int q = 1; q <= 2; q++) host.create_sq(FN, q, 64, q);
      for (int v = 1; v <= 2; v++) prior[v] = messages(FN, v);
      flush_one(FN, 2);
      expect_message(FN, 2, prior[2] + 1, "vector 2 with cd 1");
      flush_one(FN, 1);
      expect_quiet(FN, 1, prior[1], "vector 1 with cd 0, one entry at 0A03h");
      for (int i = 0; i < 3; i++) flush_one(FN, 1);
      expect_message(FN, 1, prior[1] + 1, "vector 1 with cd 0, four entries at 0A03h");
    endtask

    virtual task run();
      boot();
      fw.feature_default(FN, FW_FEAT_IVC_DEFAULT, FID_INT_VECTOR_CFG, 32'h0001_0000);
      setup_function(FN, 8, 2, 4, 2, BASE, 4);
      host.enable(FN);
      for (int v = 0; v < 4; v++) expect_cd(0, v, 1);

      set_with_save();
      expect_cd(2, 1, 0);
      expect_cd(2, 2, 1);
      expect_cd(1, 1, 1);
      expect_cd(0, 1, 0);
      expect_saved_words(0, 32'h1 << (BASE + 1));
      check_reserved_bit();

      controller_reset(FN);
      expect_cd(0, 1, 0);
      expect_cd(0, 2, 1);
      expect_cd(0, 3, 1);

      restore_vector3();
      expect_saved_words(0, (32'h1 << (BASE + 1)) | (32'h1 << (BASE + 3)));
      expect_cd(2, 3, 0);
      expect_cd(0, 3, 1);
      host.flr(FN);
      host.enable(FN);
      for (int v = 0; v < 4; v++) expect_cd(0, v, v == 0 || v == 2);
      check_coalescing();
    endtask

  endclass

  function automatic hal_test select_order_test(string name);
    case (name)
      "cq_order_held_host": begin
        test_cq_order_held_host test = new();
        return test;
      end
      "features_power_up": begin
        test_features_power_up test = new();
        return test;
      end
      "ivc_saved_per_vector": begin
        test_ivc_saved_per_vector test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
