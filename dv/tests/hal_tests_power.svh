  // interrupts, the reference guide's scenarios, power and thermal

  function automatic longint unsigned messages(int fn, int vector);
    int key = vector_key(fn, vector);
    return host_memory.msix_count.exists(key) ? host_memory.msix_count[key] : 0;
  endfunction

  task automatic wait_messages(int fn, int vector, longint unsigned count, int limit = 5000);
    for (int i = 0; i < limit && messages(fn, vector) < count; i++) @(posedge clk);
  endtask

  class test_msix_mask_pba extends hal_test;

    virtual task run();
      logic [31:0] value;
      longint unsigned prior;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      irq_exact[0] = 0;

      // reset state of the table
      host.reg_read(0, 'h200C, value);
      tb_check(value[0] == 1'b1, $sformatf("vector 0 control %h after reset", value));
      host.reg_read(0, 'h204C, value);
      tb_check(value[0] == 1'b1, $sformatf("vector 4 control %h after reset", value));
      bring_up(0, 8, 4);

      // entries beyond the grant read 0 and ignore writes
      host.reg_write(0, 'h2050, 32'h1234_5678);
      host.reg_read(0, 'h2050, value);
      tb_check(value == 0, $sformatf("entry 5 beyond the grant reads %h", value));
      host.reg_read(0, 'h2010, value);
      tb_check(value == host.fns[0].msix_addr[1][31:0], $sformatf("entry 1 address reads %h", value));

      // vector mask: pending bit, then one message on unmask
      prior = messages(0, 1);
      host.msix_mask(0, 1, 1);
      for (int i = 0; i < 3; i++) write_read(0, 1, 64 * i, 7);
      repeat (500) @(posedge clk);
      tb_check(messages(0, 1) == prior, "message sent while the vector was masked");
      host.reg_read(0, 'h3800, value);
      tb_check(value[1] == 1'b1, $sformatf("PBA %h with vector 1 masked and fired", value));
      host.reg_write(0, 'h3800, 0);
      host.reg_read(0, 'h3800, value);
      tb_check(value[1] == 1'b1, $sformatf("PBA %h after a write", value));
      host.msix_mask(0, 1, 0);
      wait_messages(0, 1, prior + 1);
      tb_check(messages(0, 1) == prior + 1, $sformatf("%0d messages after unmask, expected 1",
                                                       messages(0, 1) - prior));
      host.reg_read(0, 'h3800, value);
      tb_check(value[1] == 1'b0, $sformatf("PBA %h after the pending message", value));

      // function mask
      prior = messages(0, 2);
      host.fmask_o[0] = 1'b1;
      for (int i = 0; i < 2; i++) write_read(0, 2, 1000 + 64 * i, 7);
      repeat (500) @(posedge clk);
      tb_check(messages(0, 2) == prior, "message sent under the function mask");
      host.reg_read(0, 'h3800, value);
      tb_check(value[2] == 1'b1, $sformatf("PBA %h under the function mask", value));
      host.fmask_o[0] = 1'b0;
      wait_messages(0, 2, prior + 1);
      tb_check(messages(0, 2) == prior + 1, "no single message after the function mask cleared");

      // msi-x disabled
      prior = messages(0, 3);
      host.msix_en_o[0] = 1'b0;
      write_read(0, 3, 2000, 7);
      repeat (500) @(posedge clk);
      tb_check(messages(0, 3) == prior, "message sent with msi-x disabled");
      host.msix_en_o[0] = 1'b1;
      wait_messages(0, 3, prior + 1);
      tb_check(messages(0, 3) == prior + 1, "no single message after msi-x enabled");

      // unmasked vectors still get one message per entry
      prior = messages(0, 4);
      for (int i = 0; i < 4; i++) write_read(0, 4, 3000 + 64 * i, 7);
      wait_messages(0, 4, prior + 8);
      tb_check(messages(0, 4) == prior + 8, $sformatf("%0d messages for 8 entries",
                                                       messages(0, 4) - prior));
    endtask

  endclass

  // the aggregation time runs from the write response of the first
  // aggregated entry to the message's write address
  class test_coalesce_timing extends watched_test;

    task threshold();
      hal_tb_cmd cmds[$];
      longint unsigned prior;
      host.set_features(.fid(FID_INT_COALESCING), .cdw11('h0507));
      repeat (200) @(posedge clk);
      prior = messages(0, 1);
      for (int i = 0; i < 8; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + 4 * (i % 2), OPC_IO_FLUSH, 0, 0);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      wait_messages(0, 1, prior + 1, 2000);
      repeat (500) @(posedge clk);
      tb_check(messages(0, 1) == prior + 1, $sformatf("%0d messages for a threshold of 8",
                                                       messages(0, 1) - prior));
    endtask

    task aggregation_time(int time_units);
      int target = time_units * 100 * 360;
      longint error;
      host.set_features(.fid(FID_INT_COALESCING), .cdw11((time_units << 8) | 'h07));
      repeat (100) @(posedge clk);
      entry_ack_cycles.delete();
      message_aw_cycles.delete();
      host.io(0, 1, OPC_IO_FLUSH, 0, 0);
      for (int i = 0; i < target + 5000 && message_aw_cycles.size() == 0; i++) @(posedge clk);
      tb_check(entry_ack_cycles.size() == 1 && message_aw_cycles.size() == 1,
               $sformatf("TIME %0d: %0d entries and %0d messages", time_units,
                         entry_ack_cycles.size(), message_aw_cycles.size()));
      if (entry_ack_cycles.size() == 0 || message_aw_cycles.size() == 0) return;
      error = longint'(message_aw_cycles[0] - entry_ack_cycles[0]) - target;
      $display("measure: coalesced interrupt at TIME %0d: message address %0d cycles after the entry's write response, programmed %0d, error %0d cycles (%0.2f us), target within 2 us",
               time_units, message_aw_cycles[0] - entry_ack_cycles[0], target, error,
               real'(error) / 360.0);
      tb_check(error >= -720 && error <= 720,
               $sformatf("TIME %0d: message %0d cycles from its programmed time", time_units, error));
    endtask

    virtual task run();
      longint unsigned prior;
      start_fn0();
      irq_exact[0] = 0;
      watch_cq_base = host.fns[0].cqs[1].base;
      watch_cq_end = watch_cq_base + 16 * host.fns[0].cqs[1].entries;
      watch_message_line = host.fns[0].msix_addr[1] & ~u64'(63);
      start_watch();

      // eight entries fire at once, then one entry fires after TIME x 100 us
      threshold();
      aggregation_time(1);
      aggregation_time(2);

      // coalescing disabled for one vector
      host.set_features(.fid('h09), .cdw11((1 << 16) | 2));
      prior = messages(0, 2);
      for (int i = 0; i < 3; i++) host.io(0, 2, OPC_IO_FLUSH, 0, 0);
      wait_messages(0, 2, prior + 3, 2000);
      tb_check(messages(0, 2) == prior + 3, "vector with CD set did not fire per entry");

      // the admin cq is exempt
      prior = messages(0, 0);
      for (int i = 0; i < 3; i++) host.get_features(.fid('h08), .sel(0));
      wait_messages(0, 0, prior + 3, 2000);
      tb_check(messages(0, 0) == prior + 3, "admin cq coalesced");
      host.set_features(.fid('h08), .cdw11(0));
    endtask

  endclass

  task automatic power_states(int npss, bit [31:0] nonop);
    fw.write(FW_NPSS, npss);
    model.npss = npss;
    for (int p = 0; p <= npss; p++) begin
      fw.write(FW_PS_BASE + FW_ADDR_W'(4 * p), nonop[p]);
      model.ps_nonop[p] = nonop[p];
    end
  endtask

  function automatic logic [2047:0] apst_table(logic [31:0] ps0, logic [31:0] ps2);
    logic [2047:0] table_ = '0;
    table_[63:0] = {32'h0, ps0};
    table_[64*2+:64] = {32'h0, ps2};
    return table_;
  endfunction

  class test_guide_scenarios extends hal_test;

    virtual task run();
      logic [31:0] value;
      longint unsigned prior;
      longint unsigned idle_start;
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);

      // capabilities of a saveable, changeable feature
      host.get_features(.fid('h01), .sel(3));
      expect_dw0("arbitration sel 3", 32'h5);

      // sixteen queues requested, eight and four granted
      host.set_features(.fn(0), .fid('h07), .cdw11('h000F000F));
      expect_dw0("number of queues", 32'h0003_0007);
      for (int q = 1; q <= 4; q++) host.create_cq(0, q, 64);
      for (int q = 1; q <= 8; q++) host.create_sq(0, q, 64, (q - 1) % 4 + 1);
      host.create_sq(0, 9, 64, 1);
      expect_status("sq 9", status_specific(SC_INVALID_QUEUE_ID));

      // weights 8, 4 and 4, bursts of 4
      host.set_features(.fid('h01), .cdw11('h0703_0302));
      expect_status("arbitration", STATUS_SUCCESS);
      host.get_features(.fid('h01), .sel(0));
      expect_dw0("arbitration", 32'h0703_0302);

      // eight completions or 500 us
      irq_exact[0] = 0;
      host.set_features(.fid('h08), .cdw11('h0507));
      prior = messages(0, 1);
      for (int i = 0; i < 16; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1, OPC_IO_WRITE, 8 * i, 7);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      wait_messages(0, 1, prior + 2, 3000);
      tb_check(messages(0, 1) == prior + 2, $sformatf("%0d messages for 16 entries at 0507h",
                                                       messages(0, 1) - prior));
      host.set_features(.fid('h08), .cdw11(0));

      // thermal thresholds of 340 K and 350 K
      host.set_features(.fid('h10), .cdw11('h0154_015E));
      expect_status("hctm", STATUS_SUCCESS);
      sample_temperature(345);
      fw.wait_event(EVT_THERMAL_STAGE, -1, 1, 5000);
      fw.read(FW_PWR_BASE + FW_PWR_THERMAL_STAGE, value);
      tb_check(value == 1, $sformatf("thermal stage %0d at 345 K", value));
      fw.read(FW_PWR_BASE + FW_PWR_TMT1_COUNT, value);
      tb_check(value == 1, $sformatf("TMT1 transition count %0d", value));
      write_read(0, 1, 500, 7);
      sample_temperature(355);
      fw.wait_event(EVT_THERMAL_STAGE, -1, 2, 5000);
      fw.read(FW_PWR_BASE + FW_PWR_THERMAL_STAGE, value);
      tb_check(value == 2, $sformatf("thermal stage %0d at 355 K", value));
      fw.read(FW_PWR_BASE + FW_PWR_TMT2_COUNT, value);
      tb_check(value == 1, $sformatf("TMT2 transition count %0d", value));
      write_read(0, 2, 600, 7);
      sample_temperature(300);
      fw.wait_event(EVT_THERMAL_STAGE, -1, 3, 5000);
      fw.read(FW_PWR_BASE + FW_PWR_THERMAL_STAGE, value);
      tb_check(value == 0, $sformatf("thermal stage %0d at 300 K", value));
      fw.read(FW_PWR_BASE + FW_PWR_LAST_TEMP, value);
      tb_check(value[TEMP_W-1:0] == 300, $sformatf("last temperature %h", value));

      // apst: PS0 to PS2 after 100 ms idle, PS2 to PS3 500 ms later; one
      // microsecond is one cycle here to keep the run short
      power_states(4, 32'b11100);
      fw.write(FW_US_PRESCALE, 0);
      pm_delay_min = 20;
      pm_delay_max = 20;
      host.set_features(.fid('h0C), .cdw11(1), .buf_(apst_table(32'h0000_6410, 32'h0001_F418)));
      expect_status("apst", STATUS_SUCCESS);
      host.wait_idle();
      idle_start = cycle;
      pm_changes.delete();
      pm_change_cycle.delete();
      for (int i = 0; i < 700_000 && pm_changes.size() < 2; i += 1000) repeat (1000) @(posedge clk);
      tb_check(pm_changes.size() == 2 && pm_changes[0] == 2 && pm_changes[1] == 3,
               $sformatf("%0d power state changes after 700 ms idle", pm_changes.size()));
      if (pm_changes.size() == 2) begin
        longint first = pm_change_cycle[0] - idle_start;
        longint second = pm_change_cycle[1] - pm_change_cycle[0];
        $display("measure: apst PS0 to PS2 after %0d us idle, PS2 to PS3 after %0d us", first, second);
        tb_check(first >= 100_000 && first <= 102_000, $sformatf("PS2 after %0d us", first));
        tb_check(second >= 500_000 && second <= 502_000, $sformatf("PS3 after %0d us", second));
      end
      fw.read(FW_PWR_BASE + FW_PWR_STATE, value);
      tb_check(value[PS_W-1:0] == 3, $sformatf("power state register %h", value));
      tb_check(fw.count_events(EVT_POWER_STATE) >= 2, "power state events");

      // a command wakes the device
      write_read(0, 3, 700, 7);
      tb_check(pm_changes.size() >= 3 && pm_changes[2] == 0, "no wake to PS0");
      fw.write(FW_US_PRESCALE, 359);
    endtask

  endclass

  class test_apst_wake_during_request extends hal_test;

    virtual task run();
      hal_tb_cmd cmd;
      int index;
      start_fn0();
      power_states(4, 32'b11100);
      fw.write(FW_US_PRESCALE, 0);
      pm_delay_min = 3000;
      pm_delay_max = 3000;
      host.set_features(.fid('h0C), .cdw11(1), .buf_(apst_table(32'h0000_0110, 32'h0)));
      for (int round = 0; round < 3; round++) begin
        host.wait_idle();
        pm_changes.delete();
        for (int i = 0; i < 20000 && !(pm_req && pm_ps == 2); i++) @(posedge clk);
        tb_check(pm_req && pm_ps == 2, "no request for PS2 after 1 ms idle");
        // a doorbell while the request is pending
        repeat (1000 * (round + 1) - 200) @(posedge clk);
        cmd = host.io_cmd(0, 1 + round, OPC_IO_READ, 100 * round, 7);
        host.submit(cmd);
        host.wait_done(cmd, 40000);
        tb_check(pm_changes.size() >= 2 && pm_changes[0] == 2 && pm_changes[1] == 0,
                 $sformatf("power changes %p around a doorbell during the PS2 request", pm_changes));
      end
      fw.write(FW_US_PRESCALE, 359);
      pm_delay_min = 5;
      pm_delay_max = 200;
    endtask

  endclass

  function automatic hal_test select_power_test(string name);
    case (name)
      "msix_mask_pba": begin
        test_msix_mask_pba test = new();
        return test;
      end
      "coalesce_timing": begin
        test_coalesce_timing test = new();
        return test;
      end
      "guide_scenarios": begin
        test_guide_scenarios test = new();
        return test;
      end
      "apst_wake_during_request": begin
        test_apst_wake_during_request test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
