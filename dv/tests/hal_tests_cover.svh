  // queue sizes, full cqs, power states and shutdowns that the other tests leave out

  class test_cover_queue_sizes extends hal_test;

    virtual task run();
      int sizes[4] = '{2, 16, 300, 4096};
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 2, 4, 2, 5, 3);
      bring_up(0, 2, 2);

      // admin queues of every size class, each used past its end
      foreach (sizes[i]) begin
        host.enable(1, sizes[i], sizes[i]);
        for (int k = 0; k < 3; k++) host.get_features(.fn(1), .fid(FID_ARBITRATION));
        expect_status($sformatf("get features with admin queues of %0d", sizes[i]), STATUS_SUCCESS);
        host.disable_fn(1);
      end

      // i/o queues of 1,000 and 4,096 entries
      host.enable(1);
      host.set_features(.fn(1), .fid(FID_NUM_QUEUES), .cdw11(32'h0001_0001));
      host.create_cq(1, 1, 4096);
      host.create_cq(1, 2, 1000);
      host.create_sq(1, 1, 4096, 1);
      host.create_sq(1, 2, 1000, 2);
      for (int q = 1; q <= 2; q++) write_read(1, q, 64 * q, 7);
      host.traffic(1, 1, 2, 40, 8);
      host.traffic(0, 1, 2, 20, 4);
    endtask

  endclass

  class test_cover_cq_full extends hal_test;

    virtual task run();
      hal_tb_cq cq;
      hal_tb_cmd cmds[$];
      start_fn0(1, 1);

      // admin cq of 32 left with one free slot
      cq = host.fns[0].cqs[0];
      cq.hold_doorbell = 1;
      for (int i = 0; i < 31; i++) host.get_features(.fn(0), .fid(FID_ARBITRATION));
      expect_status("get features into the held admin cq", STATUS_SUCCESS);
      cq.hold_doorbell = 0;
      host.ring_cq(cq);

      // i/o cq of 64 filled the same way, then one more command parks
      cq = host.fns[0].cqs[1];
      cq.hold_doorbell = 1;
      for (int i = 0; i < 64; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      for (int i = 0; i < 20000 && cq.entries_posted < 63; i++) @(posedge clk);
      repeat (2000) @(posedge clk);
      tb_check(cq.entries_posted == 63, $sformatf("%0d entries posted into a cq of 64 with its head held",
                                                  cq.entries_posted));
      cq.hold_doorbell = 0;
      host.ring_cq(cq);
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  class test_cover_power_shutdown extends hal_test;

    virtual task run();
      int states[4] = '{1, 4, 31, 0};
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 2, 4, 2, 5, 3);
      power_states(31, 32'h0);
      bring_up(0, 2, 2);

      // power states 1, 4, 31 and back to 0, each acknowledged
      foreach (states[i]) begin
        host.set_features(.fn(0), .fid(FID_POWER_MGMT), .cdw11(states[i]));
        expect_status($sformatf("power state %0d", states[i]), STATUS_SUCCESS);
        for (int k = 0; k < 5000 && pm_state != states[i]; k++) @(posedge clk);
        tb_check(pm_state == states[i], $sformatf("power state %0d never acknowledged, at %0d",
                                                  states[i], pm_state));
        write_read(0, 1, 16 * i, 3);
      end

      // abrupt and normal shutdown of function 1, each followed by CC.EN clear
      for (int shn = 2; shn >= 1; shn--) begin
        bring_up(1, 2, 2);
        write_read(1, 1, 0, 7);
        host.shutdown(1, shn);
        host.disable_fn(1);
      end
      write_read(0, 2, 512, 7);
    endtask

  endclass

  function automatic hal_test select_cover_test(string name);
    case (name)
      "cover_queue_sizes": begin
        test_cover_queue_sizes test = new();
        return test;
      end
      "cover_cq_full": begin
        test_cover_cq_full test = new();
        return test;
      end
      "cover_power_shutdown": begin
        test_cover_power_shutdown test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
