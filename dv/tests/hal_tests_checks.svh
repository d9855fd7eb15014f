  // decode and doorbell checks, queue wrap, fetch splitting, shared cqs, features

  task automatic decode_case(string what, hal_tb_cmd cmd, hal_status_t expected);
    host.expect_io(cmd);
    tb_check(cmd.exp_status == expected, $sformatf("%s: model predicts %s, test expects %s", what,
                                                   status_text(cmd.exp_status),
                                                   status_text(expected)));
    cmd.no_host_access = 1;
    host.run(cmd);
    steps.expect_status(what, expected);
  endtask

  logic [7:0] bad_opcodes[8] = '{8'h03, 8'h04, 8'h05, 8'h0A, 8'h0D, 8'h11, 8'h80, 8'hFF};

  class test_decode_checks extends hal_test;

    virtual task run();
      hal_tb_cmd cmd;
      hal_sgl_desc_t sgl;
      start_fn0();
      fw.namespace(2, 64'h1000, 9);

      cmd = host.io_cmd(0, 1, OPC_IO_READ, 0, 7);
      cmd.sqe.cdw0.fuse = 2'b01;
      decode_case("fused", cmd, status_generic(SC_INVALID_FIELD));

      cmd = host.new_cmd(0, 0, OPC_ADM_GET_FEATURES, "admin with psdt");
      cmd.sqe.cdw10 = FID_ARBITRATION;
      cmd.sqe.cdw0.psdt = 2'b01;
      cmd.exp_status = status_generic(SC_INVALID_FIELD);
      host.run(cmd);
      expect_status("admin command with psdt", status_generic(SC_INVALID_FIELD));

      foreach (bad_opcodes[i]) begin
        logic [7:0] opcodes[8] = bad_opcodes;
        cmd = host.new_cmd(0, 2, opcodes[i], $sformatf("opcode %02h", opcodes[i]));
        cmd.sqe.nsid = 1;
        cmd.nsid = 1;
        decode_case($sformatf("opcode %02h", opcodes[i]), cmd, status_generic(SC_INVALID_OPCODE));
      end

      cmd = host.io_cmd(0, 3, OPC_IO_READ, 0, 7, 0);
      decode_case("nsid 0", cmd, status_generic(SC_INVALID_NAMESPACE));
      cmd = host.io_cmd(0, 3, OPC_IO_WRITE, 0, 7, 17);
      decode_case("nsid 17", cmd, status_generic(SC_INVALID_NAMESPACE));
      cmd = host.io_cmd(0, 3, OPC_IO_READ, 0, 7, 3);
      decode_case("namespace not attached", cmd, status_generic(SC_INVALID_NAMESPACE));
      cmd = host.io_cmd(0, 3, OPC_IO_READ, 0, 7, 4);
      decode_case("namespace not valid", cmd, status_generic(SC_INVALID_NAMESPACE));
      cmd = host.io_cmd(0, 3, OPC_IO_FLUSH, 0, 0, 3);
      decode_case("flush of a detached namespace", cmd, status_generic(SC_INVALID_NAMESPACE));

      cmd = host.io_cmd(0, 4, OPC_IO_READ, 64'h10_0000 - 4, 7);
      decode_case("read past the end", cmd, status_generic(SC_LBA_OUT_OF_RANGE));
      cmd = host.io_cmd(0, 4, OPC_IO_WRITE, 64'h10_0000 - 8, 8);
      decode_case("write one block past the end", cmd, status_generic(SC_LBA_OUT_OF_RANGE));
      cmd = host.io_cmd(0, 4, OPC_IO_WRITE_ZEROES, 64'hFFFF_FFFF_FFFF_FFFC, 7);
      decode_case("lba wraps 2^64", cmd, status_generic(SC_LBA_OUT_OF_RANGE));
      cmd = host.io_cmd(0, 4, OPC_IO_READ, 64'h10_0000 - 8, 7);
      host.expect_io(cmd);
      host.run(cmd);
      expect_status("read of the last blocks", STATUS_SUCCESS);

      cmd = host.io_cmd(0, 5, OPC_IO_READ, 0, 256);
      decode_case("transfer above mdts", cmd, status_generic(SC_INVALID_FIELD));
      cmd = host.io_cmd(0, 5, OPC_IO_WRITE, 0, 32, 2);
      decode_case("4 KiB blocks above mdts", cmd, status_generic(SC_INVALID_FIELD));
      cmd = host.io_cmd(0, 5, OPC_IO_WRITE_ZEROES, 0, 65535);
      host.expect_io(cmd);
      host.run(cmd);
      expect_status("write zeroes of 65536 blocks", STATUS_SUCCESS);

      cmd = host.io_cmd(0, 6, OPC_IO_READ, 0, 7);
      cmd.sqe.cdw0.psdt = 2'b11;
      decode_case("psdt 11b", cmd, status_generic(SC_INVALID_FIELD));

      cmd = host.io_cmd(0, 6, OPC_IO_READ, 0, 7, 1, 0, FORM_SGL_DATA);
      sgl = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      sgl.length = 512;
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = sgl;
      decode_case("sgl block shorter than the transfer", cmd,
                  status_generic(SC_DATA_SGL_LENGTH_INVALID));
      cmd = host.io_cmd(0, 6, OPC_IO_READ, 0, 7, 1, 0, FORM_SGL_DATA);
      sgl = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      sgl.sgl_id = {SGL_TYPE_BIT_BUCKET, 4'h0};
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = sgl;
      decode_case("sgl bit bucket first", cmd, status_generic(SC_SGL_TYPE_INVALID));
      cmd = host.io_cmd(0, 6, OPC_IO_WRITE, 0, 7, 1, 0, FORM_SGL_DATA);
      sgl = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      sgl.sgl_id = {SGL_TYPE_SEGMENT, 4'h1};
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = sgl;
      decode_case("sgl segment with subtype 1", cmd, status_generic(SC_SGL_TYPE_INVALID));
      cmd = host.io_cmd(0, 6, OPC_IO_WRITE, 0, 7, 1, 0, FORM_SGL_DATA);
      sgl = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      sgl.sgl_id = {4'h5, 4'h0};
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = sgl;
      decode_case("sgl type 5", cmd, status_generic(SC_SGL_TYPE_INVALID));

      cmd = host.io_cmd(0, 7, OPC_IO_READ, 0, 0, 1, 'h2);
      decode_case("prp1 not dword aligned", cmd, status_generic(SC_PRP_OFFSET_INVALID));
      cmd = host.io_cmd(0, 7, OPC_IO_WRITE, 0, 15);
      cmd.sqe.dptr2 = cmd.sqe.dptr2 + 'h10;
      decode_case("prp2 page not aligned", cmd, status_generic(SC_PRP_OFFSET_INVALID));
      cmd = host.io_cmd(0, 7, OPC_IO_READ, 0, 31);
      cmd.sqe.dptr2 = cmd.sqe.dptr2 + 'h4;
      decode_case("prp list not 8-byte aligned", cmd, status_generic(SC_PRP_OFFSET_INVALID));

      // first failing check decides
      cmd = host.io_cmd(0, 8, OPC_IO_READ, 64'h10_0000, 300, 0, 'h2);
      cmd.sqe.cdw0.fuse = 2'b10;
      decode_case("every check fails", cmd, status_generic(SC_INVALID_FIELD));
      cmd = host.io_cmd(0, 8, OPC_IO_READ, 64'h10_0000, 300, 1, 'h2);
      decode_case("range, size and prp fail", cmd, status_generic(SC_LBA_OUT_OF_RANGE));
      cmd = host.io_cmd(0, 8, OPC_IO_READ, 0, 300, 1, 'h2);
      cmd.sqe.cdw0.psdt = 2'b11;
      decode_case("size, psdt and prp fail", cmd, status_generic(SC_INVALID_FIELD));

      // the path still works
      for (int q = 1; q <= 8; q++) write_read(0, q, 200 + 8 * q, 7);
    endtask

  endclass

  task automatic expect_doorbell_event(int count_prior, hal_db_reason_e reason, int index,
                                       int value);
    hal_event_t evt;
    fw.wait_event(EVT_BAD_DOORBELL, 0, count_prior + 1, 20000);
    foreach (fw.events[i])
      if (fw.events[i].evt.kind == EVT_BAD_DOORBELL) evt = fw.events[i].evt;
    tb_check(evt.reason == reason && evt.arg0 == index && evt.arg1 == value,
             $sformatf("bad doorbell event reason %0d arg0 %0d arg1 %0d, expected %0d %0d %0d",
                       evt.reason, evt.arg0, evt.arg1, reason, index, value));
  endtask

  class test_doorbell_checks extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      hal_tb_sq sq;
      int prior;
      int tail;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 2, 4, 2, 5, 3);
      fw.allowed_event[EVT_BAD_DOORBELL] = 1;
      bring_up(0, 4, 2);

      // doorbells of a disabled function are dropped without an event
      host.reg_write(1, 'h1008, 3);
      host.reg_write(1, 'h100C, 1);
      repeat (200) @(posedge clk);
      tb_check(fw.count_events(EVT_BAD_DOORBELL) == 0, "event for a disabled function");

      prior = fw.count_events(EVT_BAD_DOORBELL);
      host.reg_write(0, 'h1000 + 8 * 9, 1);
      expect_doorbell_event(prior, DB_NO_QUEUE, 18, 1);
      prior++;
      host.reg_write(0, 'h1000 + 8 * 6, 1);
      expect_doorbell_event(prior, DB_NO_QUEUE, 12, 1);
      prior++;
      host.reg_write(0, 'h1004 + 8 * 3, 0);
      expect_doorbell_event(prior, DB_NO_QUEUE, 7, 0);
      prior++;
      host.reg_write(0, 'h1000 + 8 * 1, 64);
      expect_doorbell_event(prior, DB_TAIL_RANGE, 2, 64);
      prior++;
      host.reg_write(0, 'h1000 + 8 * 1, 16'hFFFF);
      expect_doorbell_event(prior, DB_TAIL_RANGE, 2, 16'hFFFF);
      prior++;
      host.reg_write(0, 'h1004 + 8 * 1, 64);
      expect_doorbell_event(prior, DB_HEAD_RANGE, 3, 64);
      prior++;
      host.reg_write(0, 'h1004 + 8 * 1, 1);
      expect_doorbell_event(prior, DB_HEAD_BEYOND_TAIL, 3, 1);
      prior++;

      // a tail behind the old tail, written prior the fetch lands
      mem.rd_latency_min = 400;
      mem.rd_latency_max = 400;
      sq = host.fns[0].sqs[2];
      tail = sq.tail;
      for (int i = 0; i < 6; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 2, OPC_IO_WRITE, 300 + 8 * i, 7);
        host.submit(cmd, 0);
        cmds.push_back(cmd);
      end
      host.ring_sq(0, 2);
      host.reg_write(0, 'h1000 + 8 * 2, (tail + 2) % 64);
      host.reg_write(0, 'h1000 + 8 * 2, (tail + 6) % 64);
      expect_doorbell_event(prior, DB_TAIL_LAPS, 4, (tail + 2) % 64);
      prior++;
      foreach (cmds[i]) host.wait_done(cmds[i]);
      mem.rd_latency_min = 20;
      mem.rd_latency_max = 60;
      repeat (100) @(posedge clk);
      tb_check(fw.count_events(EVT_BAD_DOORBELL) == prior, "event for a repeated tail");

      // the queues still work
      for (int q = 1; q <= 4; q++) write_read(0, q, 1000 + 8 * q, 7);
    endtask

  endclass

  class test_sq_wrap_lap extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0, 2, 2);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0003_0003));
      host.create_cq(0, 1, 16);
      host.create_cq(0, 2, 2);
      host.create_sq(0, 1, 16, 1);
      host.create_sq(0, 2, 2, 2);
      host.create_sq(0, 3, 9, 1);
      be.latency_min = 200;
      be.latency_max = 800;

      // the host keeps each sq full and rings once per batch, so the tail
      // wraps to just behind the fetch pointer
      for (int round = 0; round < 12; round++) begin
        for (int q = 1; q <= 3; q++) begin
          hal_tb_sq sq = host.fns[0].sqs[q];
          int room = sq.free_slots();
          for (int i = 0; i < room; i++) begin
            hal_tb_cmd cmd = host.io_cmd(0, q, (i % 2) ? OPC_IO_READ : OPC_IO_WRITE,
                                         4096 * q + 16 * ((round * 16 + i) % 200), 3);
            host.submit(cmd, 0);
            cmds.push_back(cmd);
          end
          if (room > 0) host.ring_sq(0, q);
        end
        repeat ($urandom_range(400, 50)) @(posedge clk);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);

      // the admin queue of two entries wraps too
      for (int i = 0; i < 7; i++) host.get_features(.fn(0), .fid(FID_ARBITRATION), .sel(3));
    endtask

  endclass

  class test_fetch_cross_4k extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0001));
      host.create_cq(0, 1, 256);
      host.create_sq(0, 1, 256, 1);
      host.create_sq(0, 2, 100, 1);

      // fetch pointer at 60, tail at 80: a pick of 8 spans F00h to 10FFh
      for (int i = 0; i < 60; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(cmd, 0);
        cmds.push_back(cmd);
      end
      host.ring_sq(0, 1);
      foreach (cmds[i]) host.wait_done(cmds[i]);
      cmds.delete();
      for (int i = 0; i < 20; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1, OPC_IO_WRITE, 8 * i, 7);
        host.submit(cmd, 0);
        cmds.push_back(cmd);
      end
      host.ring_sq(0, 1);
      foreach (cmds[i]) host.wait_done(cmds[i]);
      cmds.delete();

      // every start position across the wrap of a 100-entry queue
      for (int round = 0; round < 30; round++) begin
        int count = $urandom_range(12, 1);
        for (int i = 0; i < count; i++) begin
          hal_tb_cmd cmd = host.io_cmd(0, 2, OPC_IO_READ, 8 * i, 7);
          host.submit(cmd, 0);
          cmds.push_back(cmd);
        end
        host.ring_sq(0, 2);
        foreach (cmds[i]) host.wait_done(cmds[i]);
        cmds.delete();
      end
    endtask

  endclass

  class test_shared_cq_fill extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      hal_tb_cq cq;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0001_0003));
      host.create_cq(0, 1, 8);
      host.create_cq(0, 2, 64);
      for (int q = 1; q <= 4; q++) host.create_sq(0, q, 32, 1);
      cq = host.fns[0].cqs[1];
      cq.hold_doorbell = 1;

      // 32 commands from four sqs into a cq of 8 entries that the host does not free
      for (int i = 0; i < 32; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 4, (i % 3) ? OPC_IO_READ : OPC_IO_WRITE, 16 * i, 3);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      repeat (5000) @(posedge clk);
      tb_check(cq.entries_posted == 7, $sformatf("cq of 8 got %0d entries without a head doorbell",
                                                 cq.entries_posted));
      tb_check(be.completions >= 32, $sformatf("back end completed %0d of 32", be.completions));

      // free the queue a few entries at a time
      while (cq.entries_posted < 32) begin
        longint unsigned posted = cq.entries_posted;
        host.ring_cq(cq);
        repeat (600) @(posedge clk);
        tb_check(cq.entries_posted > posted, "parked completions not posted after a head doorbell");
        if (cq.entries_posted == posted) break;
      end
      cq.hold_doorbell = 0;
      host.ring_cq(cq);
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  class test_features_sel extends hal_test;

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 2, 4, 2, 5, 3);
      host.enable(0);
      host.enable(1);

      // capabilities
      host.get_features(.fid('h01), .sel(3));
      expect_dw0("arbitration capabilities", 32'h5);
      host.get_features(.fid('h07), .sel(3));
      host.get_features(.fid('h08), .sel(3));
      host.get_features(.fid('h01), .sel(4));
      expect_status("sel 4", status_generic(SC_INVALID_FIELD));
      host.get_features(.fid('h01), .sel(7));
      expect_status("sel 7", status_generic(SC_INVALID_FIELD));

      // current, default and saved
      host.set_features(.fid('h01), .cdw11('h0703_0302));
      expect_status("arbitration", STATUS_SUCCESS);
      host.get_features(.fid('h01), .sel(0));
      expect_dw0("arbitration, current", 32'h0703_0302);
      host.get_features(.fid('h01), .sel(1));
      expect_dw0("arbitration, default", 32'h0000_0003);
      host.get_features(.fid('h01), .sel(2));
      expect_dw0("arbitration, saved falls back to default", 32'h0000_0003);
      host.set_features(.fid('h01), .cdw11('h0102_0301), .sv(1));
      fw.wait_event(EVT_FEATURE_SAVE, 0, 1, 5000);
      host.get_features(.fid('h01), .sel(2));
      expect_dw0("arbitration, saved", 32'h0102_0301);
      host.set_features(.fid('h01), .cdw11('h0403_0201));
      host.get_features(.fid('h01), .sel(0));
      expect_dw0("arbitration, current after a later set", 32'h0403_0201);

      // a controller reset reloads the saved value
      host.disable_fn(0);
      host.enable(0);
      host.get_features(.fid('h01), .sel(0));
      expect_dw0("arbitration after a controller reset", 32'h0102_0301);

      // number of queues is not saveable
      host.set_features(.fid('h07), .cdw11('h0001_0001), .sv(1));
      expect_status("number of queues with sv", status_specific(SC_FEATURE_NOT_SAVEABLE));
      host.set_features(.fid('h07), .cdw11('hFFFF_0001));
      expect_status("number of queues 65535", status_generic(SC_INVALID_FIELD));

      // interrupt coalescing, volatile write cache, thermal thresholds
      host.set_features(.fid('h08), .cdw11('h0507));
      host.get_features(.fid('h08), .sel(0));
      expect_dw0("interrupt coalescing", 32'h0507);
      model.vwc_present = 0;
      host.set_features(.fid('h06), .cdw11(1));
      expect_status("write cache not present", status_generic(SC_INVALID_FIELD));
      fw.write(FW_VWC_PRESENT, 1);
      model.vwc_present = 1;
      host.set_features(.fid('h06), .cdw11(1));
      expect_status("write cache present", STATUS_SUCCESS);
      host.get_features(.fid('h06), .sel(0));
      expect_dw0("write cache enabled", 32'h1);
      host.set_features(.fid('h10), .cdw11('h0154_015E));
      expect_status("thermal thresholds", STATUS_SUCCESS);
      host.get_features(.fid('h10), .sel(0));
      expect_dw0("thermal thresholds", 32'h0154_015E);
      host.set_features(.fid('h10), .cdw11('h015E_0154));
      expect_status("tmt2 below tmt1", status_generic(SC_INVALID_FIELD));
      host.set_features(.fid('h10), .cdw11('h015E_015E));
      expect_status("tmt2 equal to tmt1", status_generic(SC_INVALID_FIELD));
      host.set_features(.fid('h10), .cdw11('h0000_0154));
      expect_status("tmt1 disabled", STATUS_SUCCESS);

      // device-wide features on a virtual function
      host.set_features(.fn(1), .fid('h02), .cdw11(0));
      expect_status("power management on a vf", status_specific(SC_FEATURE_NOT_CHANGEABLE));
      host.set_features(.fn(1), .fid('h10), .cdw11('h0154_015E));
      expect_status("hctm on a vf", status_specific(SC_FEATURE_NOT_CHANGEABLE));
      host.get_features(.fn(1), .fid('h10), .sel(0));
      expect_dw0("hctm read on a vf", 32'h0000_0154);
      host.set_features(.fn(1), .fid('h01), .cdw11('h0000_0001));
      expect_status("arbitration on a vf", STATUS_SUCCESS);
      host.get_features(.fn(0), .fid('h01), .sel(0));
      expect_dw0("arbitration of fn 0 untouched by fn 1", 32'h0102_0301);
    endtask

  endclass

  function automatic hal_test select_checks_test(string name);
    case (name)
      "decode_checks": begin
        test_decode_checks test = new();
        return test;
      end
      "doorbell_checks": begin
        test_doorbell_checks test = new();
        return test;
      end
      "sq_wrap_lap": begin
        test_sq_wrap_lap test = new();
        return test;
      end
      "fetch_cross_4k": begin
        test_fetch_cross_4k test = new();
        return test;
      end
      "shared_cq_fill": begin
        test_shared_cq_fill test = new();
        return test;
      end
      "features_sel": begin
        test_features_sel test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
