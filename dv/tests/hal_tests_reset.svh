  // resets, bus master enable and shutdown under traffic

  // every command of a function may end in success or a data transfer error
  function automatic void allow_transfer_error(int fn);
    foreach (host.fns[fn].outstanding[key]) begin
      hal_tb_cmd cmd = host.fns[fn].outstanding[key];
      if (cmd.exp_status == STATUS_SUCCESS && cmd.dir != DIR_NONE) begin
        cmd.exp_status_alt = status_generic(SC_DATA_TRANSFER_ERROR);
        cmd.exp_alt_valid = 1;
      end
    end
  endfunction

  task automatic start_traffic_fn(int fn, int nsq, int count, int depth);
    fork
      host.traffic(fn, 1, nsq, count, depth);
    join_none
  endtask

  class test_reset_mid_traffic extends hal_test;

    virtual task run();
      logic [31:0] value;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 8, 4);
      bring_up(1, 4, 2);
      fork
        host.traffic(0, 1, 8, 400, 24);
        host.traffic(1, 1, 4, 400, 12);
      join_none
      repeat (6000) @(posedge clk);

      // reset in mid traffic
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      disable fork;
      for (int f = 0; f < NUM_FN; f++) begin
        host.forget_function(f);
        host.fns[f].msix_addr.delete();
      end
      repeat (8) @(posedge clk);
      rst_n <= 1'b1;

      // an access on every port in the first cycle after reset
      fork
        host.reg_read(0, REG_VS, value);
        begin
          logic [31:0] id;
          fw.read(FW_PWR_BASE + FW_PWR_THERMAL_STAGE, id);
        end
        sample_temperature(310);
      join
      tb_check(value == VS_VALUE, $sformatf("VS %h read in the first cycle after reset", value));
      host.reg_read(0, REG_CSTS, value);
      tb_check(value == 0, $sformatf("CSTS %h after reset", value));

      // the block comes back as after power-up
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 8, 4);
      bring_up(1, 4, 2);
      fork
        host.traffic(0, 1, 8, 200, 24);
        host.traffic(1, 1, 4, 200, 12);
      join
    endtask

  endclass

  class test_bme_clear_inflight extends hal_test;

    virtual task run();
      longint unsigned posted;
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      setup_function(1, 8, 4, 4, 2, 5, 3);
      bring_up(0, 8, 4);
      bring_up(1, 4, 2);
      irq_exact[0] = 0;
      be.latency_min = 200;
      be.latency_max = 1500;

      // 128 KiB reads and writes of function 0 in flight, function 1 running
      for (int i = 0; i < 16; i++) begin
        hal_tb_cmd cmd = host.io_cmd(0, 1 + i % 8, (i % 2) ? OPC_IO_WRITE : OPC_IO_READ, 256 * i,
                                     255, 1, 'h200);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      fork
        host.traffic(1, 1, 4, 300, 12);
      join_none
      repeat (1500) @(posedge clk);
      allow_transfer_error(0);
      host.bme_o[0] = 1'b0;
      repeat (20) @(posedge clk);
      posted = 0;
      foreach (host.fns[0].cqs[q]) posted += host.fns[0].cqs[q].entries_posted;
      repeat (20000) @(posedge clk);
      begin
        longint unsigned later = 0;
        foreach (host.fns[0].cqs[q]) later += host.fns[0].cqs[q].entries_posted;
        tb_check(later == posted, $sformatf("%0d cq entries posted with bus master enable clear",
                                            later - posted));
      end

      // set again: held completions are posted
      host.bme_o[0] = 1'b1;
      foreach (cmds[i]) host.wait_done(cmds[i]);
      wait fork;
      for (int q = 1; q <= 8; q++) write_read(0, q, 10000 + 64 * q, 63, 1, 'h200);
    endtask

  endclass

  class test_vf_reset_mid_traffic extends hal_test;

    virtual task run();
      logic [31:0] value;
      boot();
      for (int f = 0; f < 4; f++) setup_function(f, 8 * f, 4, 4 * f, 2, 5 * f, 3);
      for (int f = 0; f < 4; f++) bring_up(f, 4, 2);
      fork
        host.traffic(0, 1, 4, 300, 12);
        host.traffic(1, 1, 4, 300, 12);
        host.traffic(3, 1, 4, 300, 12);
        begin
          fork
            host.traffic(2, 1, 4, 1000, 12);
          join_none
          repeat (4000) @(posedge clk);
          disable fork;
          fork
            host.flr(2);
            begin
              repeat (3) @(posedge clk);
              host.reg_read(2, REG_CC, value);
              tb_check(value == 0, $sformatf("CC of a function in FLR reads %h", value));
            end
          join
          host.reg_read(2, 'h200C, value);
          tb_check(value[0] == 1'b1, $sformatf("vector 0 control %h after FLR", value));
          host.reg_read(2, REG_CSTS, value);
          tb_check(value == 0, $sformatf("CSTS %h after FLR", value));
          bring_up(2, 4, 2);
          host.traffic(2, 1, 4, 100, 12);
        end
      join
      tb_check(fw.count_events(EVT_FLR, 2) == 1, "FLR event");
      tb_check(be.abort_count[2] == 1, $sformatf("%0d back-end aborts for fn 2", be.abort_count[2]));
    endtask

  endclass

  task automatic aer_command(int fn, output hal_tb_cmd cmd);
    cmd = host.new_cmd(fn, 0, OPC_ADM_ASYNC_EVENT, "asynchronous event request");
    cmd.exp_status_any = 1;
    host.submit(cmd);
    for (int i = 0; i < 5000 && fw.held.size() == 0; i++) @(posedge clk);
    tb_check(fw.held.size() == 1, "firmware holds no asynchronous event request");
  endtask

  class test_reset_with_aer extends hal_test;

    virtual task run();
      hal_tb_cmd aer;
      start_fn0();
      aer_command(0, aer);
      host.traffic(0, 1, 8, 50, 8);
      host.disable_fn(0);
      tb_check(fw.count_events(EVT_CTRL_RESET, 0) == 1, "controller reset event");
      tb_check(fw.held.size() == 0, "request still held after the reset");

      // the same with an flr
      bring_up(0, 8, 4);
      aer_command(0, aer);
      host.flr(0);
      tb_check(fw.count_events(EVT_FLR, 0) == 1, "FLR event");
      bring_up(0, 8, 4);
      host.traffic(0, 1, 8, 50, 8);
    endtask

  endclass

  class test_shutdown_with_aer extends hal_test;

    virtual task run();
      hal_tb_cmd aer;
      logic [31:0] value;
      start_fn0();
      aer_command(0, aer);
      fork
        host.traffic(0, 1, 8, 60, 16);
      join_none
      repeat (800) @(posedge clk);
      wait fork;
      host.shutdown(0, 1);
      tb_check(fw.count_events(EVT_SHUTDOWN, 0) == 1, "shutdown event");
      host.reg_read(0, REG_CSTS, value);
      tb_check(value[3:2] == 2'b10 && value[0], $sformatf("CSTS %h after shutdown", value));
      host.disable_fn(0);
      bring_up(0, 8, 4);
      host.traffic(0, 1, 8, 40, 8);
    endtask

  endclass

  function automatic hal_test select_reset_test(string name);
    case (name)
      "reset_mid_traffic": begin
        test_reset_mid_traffic test = new();
        return test;
      end
      "bme_clear_inflight": begin
        test_bme_clear_inflight test = new();
        return test;
      end
      "vf_reset_mid_traffic": begin
        test_vf_reset_mid_traffic test = new();
        return test;
      end
      "reset_with_aer": begin
        test_reset_with_aer test = new();
        return test;
      end
      "shutdown_with_aer": begin
        test_shutdown_with_aer test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
