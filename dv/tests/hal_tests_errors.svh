  // bus errors, back-end errors, deletion and parking under load

  function automatic hal_status_t transfer_error();
    return status_generic(SC_DATA_TRANSFER_ERROR);
  endfunction

  class test_axi_errors extends hal_test;

    virtual task run();
      hal_tb_cmd cmd;
      hal_tb_cmd others[$];
      hal_fn_status_t status;
      logic [31:0] csts;
      start_fn0();

      // read error on write data, with other commands around it
      for (int i = 0; i < 6; i++) begin
        hal_tb_cmd other = host.io_cmd(0, 2 + i % 6, OPC_IO_WRITE, 2000 + 16 * i, 15, 1, 'h40);
        host.submit(other);
        others.push_back(other);
      end
      cmd = host.io_cmd(0, 1, OPC_IO_WRITE, 0, 31, 1, 'h100);
      mem.mem.read_error_lines[(cmd.data_regions[2].base >> 6) + 1] = 1;
      cmd.exp_status = transfer_error();
      cmd.exp_dw0_valid = 0;
      host.run(cmd);
      expect_status("read error on write data", transfer_error());
      foreach (others[i]) host.wait_done(others[i]);

      // read error on a prp list, for a write and for a read
      cmd = host.io_cmd(0, 1, OPC_IO_WRITE, 100, 63);
      mem.mem.read_error_lines[cmd.sqe.dptr2 >> 6] = 1;
      cmd.exp_status = transfer_error();
      cmd.exp_dw0_valid = 0;
      host.run(cmd);
      expect_status("read error on a prp list of a write", transfer_error());
      cmd = host.io_cmd(0, 1, OPC_IO_READ, 200, 63, 1, 'h200, FORM_AUTO_PRP, 'hF00);
      mem.mem.read_error_lines[cmd.sqe.dptr2 >> 6] = 1;
      cmd.exp_status = transfer_error();
      cmd.exp_dw0_valid = 0;
      host.run(cmd);
      expect_status("read error on a prp list of a read", transfer_error());

      // write error on read data
      cmd = host.io_cmd(0, 3, OPC_IO_READ, 300, 15, 1, 'h80);
      mem.mem.write_error_lines[(cmd.data_regions[1].base >> 6) + 3] = 1;
      cmd.exp_status = transfer_error();
      cmd.exp_dw0_valid = 0;
      host.run(cmd);
      expect_status("write error on read data", transfer_error());

      // the function still works after data errors
      for (int q = 1; q <= 8; q++) write_read(0, q, 4000 + 16 * q, 15);
      tb_check(fw.count_events(EVT_FATAL_FETCH) == 0 && fw.count_events(EVT_FATAL_CQ_WRITE) == 0,
               "fatal event after data errors");

      // write error on a cq entry: cfs and an event, and no entry for the host
      fw.allowed_event[EVT_FATAL_CQ_WRITE] = 1;
      fw.allowed_event[EVT_FATAL_FETCH] = 1;
      cmd = host.io_cmd(0, 4, OPC_IO_FLUSH, 0, 0);
      begin
        hal_tb_cq cq = host.fns[0].cqs[host.fns[0].sqs[4].cqid];
        mem.mem.write_error_lines[(cq.base + u64'(16 * cq.ctrl_tail)) >> 6] = 1;
      end
      host.submit(cmd);
      fw.wait_event(EVT_FATAL_CQ_WRITE, 0, 1, 20000);
      host.reg_read(0, REG_CSTS, csts);
      tb_check(csts[1] == 1'b1, $sformatf("CSTS %h after a cq write error", csts));
      host.disable_fn(0);
      host.reg_read(0, REG_CSTS, csts);
      tb_check(csts[1:0] == 2'b00, $sformatf("CSTS %h after the controller reset", csts));

      // read error on an sq fetch
      bring_up(0, 8, 4);
      write_read(0, 1, 0, 7);
      cmd = host.io_cmd(0, 2, OPC_IO_READ, 0, 7);
      begin
        hal_tb_sq sq = host.fns[0].sqs[2];
        mem.mem.read_error_lines[(sq.base + u64'(64 * sq.tail)) >> 6] = 1;
      end
      host.submit(cmd);
      fw.wait_event(EVT_FATAL_FETCH, 0, 1, 20000);
      host.reg_read(0, REG_CSTS, csts);
      tb_check(csts[1] == 1'b1, $sformatf("CSTS %h after a fetch error", csts));
      host.disable_fn(0);

      // write error on a message
      fw.allowed_event[EVT_MSIX_WRITE_ERROR] = 1;
      irq_exact[0] = 0;
      bring_up(0, 8, 4);
      mem.mem.write_error_lines[host.fns[0].msix_addr[1] >> 6] = 1;
      write_read(0, 1, 0, 7);
      fw.wait_event(EVT_MSIX_WRITE_ERROR, 0, 1, 20000);
      foreach (fw.events[i])
        if (fw.events[i].evt.kind == EVT_MSIX_WRITE_ERROR)
          tb_check(fw.events[i].evt.arg0 == 1, $sformatf("message error names vector %0d",
                                                         fw.events[i].evt.arg0));
      for (int q = 1; q <= 8; q++) write_read(0, q, 6000 + 16 * q, 15);
    endtask

  endclass

  class test_be_error_data_in_flight extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      hal_status_t media_error = '{dnr: 1'b0, more: 1'b0, crd: 2'b00, sct: SCT_MEDIA, sc: 8'h81};
      start_fn0();
      mem.wr_latency_min = 100;
      mem.wr_latency_max = 300;
      be.max_packet_units = 2;
      for (int round = 0; round < 8; round++) begin
        // 16 KiB read that fails after 8 KiB, among others
        hal_tb_cmd cmd = host.io_cmd(0, 1, OPC_IO_READ, 64 * round, 31, 1, 'h100);
        be.error_status[be.error_key(0, 64 * round)] = media_error;
        be.error_after[be.error_key(0, 64 * round)] = 8192;
        cmd.exp_status = media_error;
        cmd.exp_dw0_valid = 0;
        host.submit(cmd);
        cmds.push_back(cmd);
        for (int i = 0; i < 6; i++) begin
          hal_tb_cmd other = host.io_cmd(0, 2 + i, (i % 2) ? OPC_IO_WRITE : OPC_IO_READ,
                                         5000 + 512 * round + 32 * i, 31, 1, 'h100);
          host.submit(other);
          cmds.push_back(other);
        end
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      // the tags come back into use
      for (int q = 1; q <= 8; q++) write_read(0, q, 20000 + 64 * q, 31, 1, 'h100);
    endtask

  endclass

  class test_interleaved_reads_offset_100 extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      start_fn0();
      be.max_packet_units = 1;
      be.latency_min = 300;
      be.latency_max = 320;
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 16; i++) begin
          hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, OPC_IO_READ, 1000 * round + 8 * i, 7, 1, 'h100);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        foreach (cmds[i]) host.wait_done(cmds[i]);
        cmds.delete();
      end
      // mixed sizes, 4 KiB blocks and sgl
      for (int i = 0; i < 24; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, OPC_IO_READ, 100 + 8 * i, 3, 2, 'h100,
                                     (i % 3 == 0) ? FORM_SGL_DATA : FORM_AUTO_PRP);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  class test_delete_sq_inflight extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      start_fn0();
      be.latency_min = 3000;
      be.latency_max = 5000;
      for (int i = 0; i < 24; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1, (i % 2) ? OPC_IO_WRITE : OPC_IO_READ, 64 * i, 15);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      repeat (1500) @(posedge clk);
      tb_check(be.commands >= 8, $sformatf("only %0d commands reached the back end", be.commands));
      host.delete_sq(0, 1);
      expect_status("delete sq with commands in the back end", STATUS_SUCCESS);
      begin
        int reached = 0;
        foreach (cmds[i]) begin
          if (be.seen_slba.exists(be.error_key(0, cmds[i].slba))) begin
            reached++;
            tb_check(cmds[i].done && !cmds[i].expect_no_cqe,
                     $sformatf("%s reached the back end but completed after its sq was deleted",
                               cmds[i].describe()));
          end
        end
        tb_note($sformatf("%0d of 24 commands reached the back end before the deletion", reached));
      end
      be.latency_min = 50;
      be.latency_max = 300;
      host.create_sq(0, 1, 64, 1);
      expect_status("sq 1 created again", STATUS_SUCCESS);
      for (int i = 0; i < 10; i++) write_read(0, 1, 3000 + 16 * i, 15);
    endtask

  endclass

  class test_cq_head_db_during_park extends hal_test;

    virtual task run();
      hal_tb_cq cq;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0001));
      host.create_cq(0, 1, 4);
      host.create_sq(0, 1, 32, 1);
      host.create_sq(0, 2, 32, 1);
      cq = host.fns[0].cqs[1];
      be.latency_min = 5;
      be.latency_max = 40;
      for (int round = 0; round < 60; round++) begin
        hal_tb_cmd cmds[$];
        cq.hold_doorbell = 1;
        for (int i = 0; i < 3 + round % 5; i++) begin
          hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 2, OPC_IO_FLUSH, 0, 0);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        // free the queue at a different moment each round, often while a
        // completion is between its head read and its park
        repeat ($urandom_range(120, round % 40)) @(posedge clk);
        cq.hold_doorbell = 0;
        foreach (cmds[i]) host.wait_done(cmds[i], 20000);
      end
    endtask

  endclass

  class test_pick_stall_no_double extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      start_fn0(8, 4);
      mem.ar_ready_pct = 20;
      mem.rd_latency_min = 300;
      mem.rd_latency_max = 500;
      for (int i = 0; i < 400; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, (i % 3 == 0) ? OPC_IO_WRITE : OPC_IO_FLUSH,
                                     8 * i, 0);
        host.submit(cmd, 0);
        cmds.push_back(cmd);
        if (i % 8 == 7) for (int q = 1; q <= 8; q++) host.ring_sq(0, q);
      end
      for (int q = 1; q <= 8; q++) host.ring_sq(0, q);
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  class test_write_early_be_error extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      hal_status_t write_fault = '{dnr: 1'b1, more: 1'b0, crd: 2'b00, sct: SCT_MEDIA, sc: 8'h80};
      start_fn0();
      for (int round = 0; round < 12; round++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + round % 8, OPC_IO_WRITE, 512 * round, 255, 1,
                                     (round % 2) ? 'h4 : 0);
        be.error_status[be.error_key(0, 512 * round)] = write_fault;
        be.error_after[be.error_key(0, 512 * round)] = (round % 3) * 5120;
        cmd.exp_status = write_fault;
        cmd.exp_dw0_valid = 0;
        host.submit(cmd);
        cmds.push_back(cmd);
        for (int i = 0; i < 3; i++) begin
          hal_tb_cmd other = host.io_cmd(0, 1 + (round + i + 1) % 8, OPC_IO_WRITE,
                                         20000 + 1024 * round + 256 * i, 63, 1, 'h200);
          host.submit(other);
          cmds.push_back(other);
        end
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      // enough writes afterwards to use every credit many times
      for (int i = 0; i < 40; i++) write_read(0, 1 + i % 8, 40000 + 256 * i, 63, 1, 'h4);
    endtask

  endclass

  class test_unaligned_write_credits extends hal_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      start_fn0();
      be.credit_delay_min = 20;
      be.credit_delay_max = 200;
      for (int i = 0; i < 300; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, OPC_IO_WRITE, 8 * i, 7, 1, 4 * (1 + i % 100));
        host.submit(cmd);
        cmds.push_back(cmd);
        if (cmds.size() > 48) begin
          host.wait_done(cmds[0]);
          void'(cmds.pop_front());
        end
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      tb_note($sformatf("%0d write packets for 300 writes of 4 KiB", be.wr_packets));
      for (int i = 0; i < 16; i++) begin
        host.io(0, 1 + i % 8, OPC_IO_READ, 8 * i, 7, 1, 'h40);
        expect_status("read back", STATUS_SUCCESS);
      end
    endtask

  endclass

  // a back end whose write buffer holds 64 units
  class test_credit_grant_64 extends hal_test;

    virtual task run();
      be.initial_credits = 64;
      apply_reset();
      start_fn0();
      for (int i = 0; i < 64; i++) write_read(0, 1 + i % 8, 64 * i, 63, 1, 'h200);
    endtask

  endclass

  function automatic hal_test select_errors_test(string name);
    case (name)
      "axi_errors": begin
        test_axi_errors test = new();
        return test;
      end
      "be_error_data_in_flight": begin
        test_be_error_data_in_flight test = new();
        return test;
      end
      "interleaved_reads_offset_100": begin
        test_interleaved_reads_offset_100 test = new();
        return test;
      end
      "delete_sq_inflight": begin
        test_delete_sq_inflight test = new();
        return test;
      end
      "cq_head_db_during_park": begin
        test_cq_head_db_during_park test = new();
        return test;
      end
      "pick_stall_no_double": begin
        test_pick_stall_no_double test = new();
        return test;
      end
      "write_early_be_error": begin
        test_write_early_be_error test = new();
        return test;
      end
      "unaligned_write_credits": begin
        test_unaligned_write_credits test = new();
        return test;
      end
      "credit_grant_64": begin
        test_credit_grant_64 test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
