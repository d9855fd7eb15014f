  // main path on function 0 with round robin

  class test_enable_identify extends hal_test;

    virtual task run();
      hal_tb_cmd cmd;
      logic [31:0] value;
      int mismatches = 0;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);

      // registers before enable
      host.reg_read(0, REG_CAP_LO, value);
      tb_check(value == CAP_VALUE[31:0], $sformatf("CAP low %h", value));
      host.reg_read(0, REG_CAP_HI, value);
      tb_check(value == CAP_VALUE[63:32], $sformatf("CAP high %h", value));
      host.reg_read(0, REG_VS, value);
      tb_check(value == VS_VALUE, $sformatf("VS %h", value));
      host.reg_read(0, REG_CSTS, value);
      tb_check(value == 0, $sformatf("CSTS %h before enable", value));
      host.reg_read(0, REG_NSSR, value);
      tb_check(value == 0, $sformatf("NSSR %h", value));

      host.enable(0);
      fw.wait_event(EVT_CTRL_ENABLE, 0);
      host.reg_read(0, REG_AQA, value);
      tb_check(value == 32'h001F_001F, $sformatf("AQA %h", value));

      // identify through the mailbox
      cmd = host.new_cmd(0, 0, OPC_ADM_IDENTIFY, "identify");
      cmd.sqe.cdw10 = 1;
      host.build_data(cmd, 4096, DIR_D2H);
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      host.run(cmd);
      tb_check(fw.received.size() == 1, $sformatf("firmware got %0d commands", fw.received.size()));
      if (fw.received.size() > 0)
        tb_check(fw.received[0].sqe == cmd.sqe && fw.received[0].fn == 0,
                 "mailbox entry differs from the submitted entry");
      tb_check(cmd.data.size() == 4096, $sformatf("identify data %0d bytes", cmd.data.size()));
      for (int i = 0; i < cmd.data.size() / 4; i++) begin
        logic [31:0] word = {cmd.data[4*i+3], cmd.data[4*i+2], cmd.data[4*i+1], cmd.data[4*i]};
        if (word != fw.identify_dword(i)) mismatches++;
      end
      tb_check(mismatches == 0, $sformatf("identify data: %0d dwords differ", mismatches));

      // a second identify at a page offset
      cmd = host.new_cmd(0, 0, OPC_ADM_IDENTIFY, "identify at offset");
      cmd.sqe.cdw10 = 1;
      host.build_data(cmd, 4096, DIR_D2H, 'h200);
      host.run(cmd);
      mismatches = 0;
      for (int i = 0; i < cmd.data.size() / 4; i++) begin
        logic [31:0] word = {cmd.data[4*i+3], cmd.data[4*i+2], cmd.data[4*i+1], cmd.data[4*i]};
        if (word != fw.identify_dword(i)) mismatches++;
      end
      tb_check(mismatches == 0, $sformatf("identify at offset: %0d dwords differ", mismatches));

      // msi-x table and pba as the host left them
      for (int i = 0; i < 4; i++) begin
        host.reg_read(0, 'h2000 + 4 * i, value);
        tb_note($sformatf("msi-x entry 0 dword %0d: %h", i, value));
      end
      host.reg_read(0, 'h3800, value);
      tb_check(value == 0, $sformatf("PBA %h with every vector unmasked", value));
    endtask

  endclass

  class test_num_queues_grant extends hal_test;

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid('h07), .cdw11('h000F000F));
      expect_status("number of queues", STATUS_SUCCESS);
      expect_dw0("number of queues", 32'h0003_0007);
      for (int q = 1; q <= 4; q++) begin
        host.create_cq(0, q, 64);
        expect_status($sformatf("create cq %0d", q), STATUS_SUCCESS);
      end
      for (int q = 1; q <= 8; q++) begin
        host.create_sq(0, q, 64, (q - 1) % 4 + 1);
        expect_status($sformatf("create sq %0d", q), STATUS_SUCCESS);
      end
      host.create_sq(0, 9, 64, 1);
      expect_status("create sq 9", status_specific(SC_INVALID_QUEUE_ID));
      host.set_features(.fn(0), .fid('h07), .cdw11('h0001_0001));
      expect_status("number of queues after creation", status_generic(SC_COMMAND_SEQUENCE_ERROR));
      host.get_features(.fn(0), .fid('h07), .sel(0));
      expect_dw0("number of queues, current", 32'h0003_0007);
      for (int q = 1; q <= 8; q++) write_read(0, q, 64 * q, 7);
    endtask

  endclass

  class test_create_delete_checks extends hal_test;

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid('h07), .cdw11('h0003_0007));

      // an sq before its cq
      host.create_sq(0, 1, 64, 1);
      expect_status("sq before its cq", status_specific(SC_CQ_INVALID));

      // create cq checks in order
      host.create_cq(0, 0, 64);
      expect_status("cq 0", status_specific(SC_INVALID_QUEUE_ID));
      host.create_cq(0, 5, 64);
      expect_status("cq above the grant", status_specific(SC_INVALID_QUEUE_ID));
      host.create_cq(0, 1, 1);
      expect_status("cq of one entry", status_specific(SC_INVALID_QUEUE_SIZE));
      host.create_cq(0, 1, 64, 1, 1, 0);
      expect_status("cq not contiguous", status_generic(SC_INVALID_FIELD));
      host.create_cq(0, 1, 64, 5);
      expect_status("cq vector above the grant", status_specific(SC_INVALID_INT_VECTOR));
      host.create_cq(0, 1, 64, 1, 1, 1, 'h80);
      expect_status("cq base not page aligned", status_generic(SC_PRP_OFFSET_INVALID));
      host.create_cq(0, 1, 64);
      expect_status("cq 1", STATUS_SUCCESS);
      host.create_cq(0, 1, 64);
      expect_status("cq 1 again", status_specific(SC_INVALID_QUEUE_ID));
      host.create_cq(0, 2, 4096);
      expect_status("cq of 4096 entries", STATUS_SUCCESS);

      // create sq checks in order
      host.create_sq(0, 0, 64, 1);
      expect_status("sq 0", status_specific(SC_INVALID_QUEUE_ID));
      host.create_sq(0, 9, 64, 1);
      expect_status("sq 9", status_specific(SC_INVALID_QUEUE_ID));
      host.create_sq(0, 1, 1, 1);
      expect_status("sq of one entry", status_specific(SC_INVALID_QUEUE_SIZE));
      host.create_sq(0, 1, 64, 1, 0, 0);
      expect_status("sq not contiguous", status_generic(SC_INVALID_FIELD));
      host.create_sq(0, 1, 64, 0);
      expect_status("sq on cq 0", status_specific(SC_CQ_INVALID));
      host.create_sq(0, 1, 64, 3);
      expect_status("sq on a missing cq", status_specific(SC_CQ_INVALID));
      host.create_sq(0, 1, 64, 1);
      expect_status("sq 1", STATUS_SUCCESS);
      host.create_sq(0, 2, 64, 1);
      expect_status("sq 2", STATUS_SUCCESS);
      host.create_sq(0, 1, 64, 1);
      expect_status("sq 1 again", status_specific(SC_INVALID_QUEUE_ID));
      write_read(0, 1, 0, 7);
      write_read(0, 2, 8, 7);

      // deletion
      host.delete_cq(0, 1);
      expect_status("cq with sqs attached", status_specific(SC_INVALID_QUEUE_DELETION));
      host.delete_sq(0, 0);
      expect_status("delete sq 0", status_specific(SC_INVALID_QUEUE_ID));
      host.delete_sq(0, 5);
      expect_status("delete a missing sq", status_specific(SC_INVALID_QUEUE_ID));
      host.delete_cq(0, 0);
      expect_status("delete cq 0", status_specific(SC_INVALID_QUEUE_ID));
      host.delete_cq(0, 3);
      expect_status("delete a missing cq", status_specific(SC_INVALID_QUEUE_ID));
      host.delete_sq(0, 1);
      expect_status("delete sq 1", STATUS_SUCCESS);
      host.delete_cq(0, 1);
      expect_status("cq with one sq left", status_specific(SC_INVALID_QUEUE_DELETION));
      host.delete_sq(0, 2);
      expect_status("delete sq 2", STATUS_SUCCESS);
      host.delete_cq(0, 1);
      expect_status("delete cq 1", STATUS_SUCCESS);
      host.delete_cq(0, 1);
      expect_status("delete cq 1 again", status_specific(SC_INVALID_QUEUE_ID));
      host.delete_cq(0, 2);
      expect_status("delete cq 2", STATUS_SUCCESS);

      // the same ids again
      host.create_cq(0, 1, 16);
      expect_status("cq 1 recreated", STATUS_SUCCESS);
      host.create_sq(0, 1, 16, 1);
      expect_status("sq 1 recreated", STATUS_SUCCESS);
      for (int i = 0; i < 20; i++) write_read(0, 1, 100 + i, 0);
    endtask

  endclass

  class test_io_prp_forms extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      start_fn0();

      // each data pointer form, written and read back
      write_read(0, 1, 0, 0);
      write_read(0, 2, 8, 7);
      write_read(0, 3, 16, 7, 1, 'h200);
      write_read(0, 4, 32, 15);
      write_read(0, 5, 64, 31, 1, 'h100);
      write_read(0, 6, 128, 127);
      write_read(0, 7, 512, 7, 1, 'h40, FORM_SGL_DATA);
      write_read(0, 8, 10, 3, 2);
      write_read(0, 1, 20, 1, 2, 'h804);

      // fresh blocks read their original contents
      host.io(0, 2, OPC_IO_READ, 5000, 15, 1, 'h10);
      expect_status("read of fresh blocks", STATUS_SUCCESS);

      // commands without data
      host.io(0, 1, OPC_IO_FLUSH, 0, 0);
      expect_status("flush", STATUS_SUCCESS);
      host.io(0, 2, OPC_IO_FLUSH, 0, 0, -1);
      expect_status("flush of every namespace", STATUS_SUCCESS);
      host.io(0, 3, OPC_IO_WRITE_ZEROES, 8, 7);
      expect_status("write zeroes", STATUS_SUCCESS);
      host.io(0, 3, OPC_IO_READ, 8, 7);
      expect_status("read of zeroes", STATUS_SUCCESS);
      host.io(0, 4, OPC_IO_DSM, 0, 1);
      expect_status("dataset management", STATUS_SUCCESS);
      host.io(0, 5, OPC_IO_DSM, 0, 255, 1, 'h20);
      expect_status("dataset management of 256 ranges", STATUS_SUCCESS);

      // many at once on every sq
      for (int i = 0; i < 64; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, OPC_IO_WRITE, 10000 + 8 * i, 7, 1, (i % 4) * 'h80);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      cmds.delete();
      for (int i = 0; i < 64; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + (i + 3) % 8, OPC_IO_READ, 10000 + 8 * i, 7, 1, (i % 3) * 'h100);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  class test_prp_list_mdts_offset extends hal_test;

    virtual task run();
      start_fn0();
      // prp1 at page + 200h and 32 list entries
      write_read(0, 1, 1024, 255, 1, 'h200);
      // a list that starts in the last two slots of its page and chains
      write_read(0, 2, 2048, 255, 1, 'h200, 0, 'hFF0);
      write_read(0, 3, 4096, 255, 1, 'h4, 0, 'hF80);
      write_read(0, 4, 8192, 255, 1, 0, 0, 'hF00);
      // different forms for the write and the read of the same blocks
      host.io(0, 5, OPC_IO_WRITE, 16384, 255, 1, 'hE00, FORM_AUTO_PRP, 'h8);
      expect_status("write at e00h", STATUS_SUCCESS);
      host.io(0, 6, OPC_IO_READ, 16384, 255, 1, 'h40, FORM_AUTO_PRP, 'hFE8);
      expect_status("read at 40h", STATUS_SUCCESS);
      host.io(0, 7, OPC_IO_READ, 16384, 255, 1, 0, FORM_SGL_DATA);
      expect_status("read as one sgl block", STATUS_SUCCESS);
      // 4 KiB blocks, 32 of them
      write_read(0, 8, 64, 31, 2, 'h600, 0, 'hFF8 - 8);
    endtask

  endclass

  function automatic hal_test select_main_test(string name);
    case (name)
      "enable_identify": begin
        test_enable_identify test = new();
        return test;
      end
      "num_queues_grant": begin
        test_num_queues_grant test = new();
        return test;
      end
      "create_delete_checks": begin
        test_create_delete_checks test = new();
        return test;
      end
      "io_prp_forms": begin
        test_io_prp_forms test = new();
        return test;
      end
      "prp_list_mdts_offset": begin
        test_prp_list_mdts_offset test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
