  // counterexamples of the protocol models, at the top level

  // a flush that carries a number in cdw13 for the back end to report
  function automatic hal_tb_cmd numbered_flush(int fn, int sqid, int number);
    hal_tb_cmd cmd = host.io_cmd(fn, sqid, OPC_IO_FLUSH, 0, 0);
    cmd.sqe.cdw13 = 32'hF100_0000 | number;
    return cmd;
  endfunction

  // entries of one cq in the order the back end completed their commands
  task automatic check_post_order(hal_tb_cmd cmds[$], string what);
    int position[int];
    int last = -1;
    foreach (be.cpl_order[i]) if (be.cpl_order[i][31:24] == 8'hF1) position[be.cpl_order[i][23:0]] = i;
    cmds.sort(x) with (x.done_order);
    foreach (cmds[i]) begin
      int number = cmds[i].sqe.cdw13[23:0];
      if (position.exists(number)) begin
        tb_check(position[number] > last, $sformatf("%s: %s posted out of completion order", what,
                                                    cmds[i].describe()));
        last = position[number];
      end
    end
  endtask

  class test_cq_irq_after_write_ack extends hal_test;

    virtual task run();
      start_fn0();
      mem.wr_latency_min = 1;
      mem.wr_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 22;
      for (int round = 0; round < 40; round++) begin
        hal_tb_cmd a = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        hal_tb_cmd b = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(a, 0);
        host.submit(b, 0);
        host.ring_sq(0, 1);
        host.wait_done(a);
        host.wait_done(b);
      end
    endtask

  endclass

  class test_sq_head_waits_for_landing extends hal_test;

    virtual task run();
      hal_tb_sq sq;
      start_fn0();
      be.latency_min = 1;
      be.latency_max = 2;
      sq = host.fns[0].sqs[1];
      for (int round = 0; round < 20; round++) begin
        hal_tb_cmd a = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        hal_tb_cmd b = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(a);
        repeat (2) @(posedge clk);
        mem.slow_read_lines[(sq.base + u64'(64 * sq.tail)) >> 6] = 2000;
        host.submit(b);
        host.wait_done(a);
        host.wait_done(b);
        tb_check(a.cqe.sqhd != b.cqe.sqhd || a.cqe.sqhd == sq.tail,
                 $sformatf("round %0d: both entries report sq head %0d", round, a.cqe.sqhd));
        mem.slow_read_lines.delete();
      end
    endtask

  endclass

  class test_cq_park_order extends hal_test;

    virtual task run();
      hal_tb_cq cq;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0003));
      host.create_cq(0, 1, 4);
      for (int q = 1; q <= 4; q++) host.create_sq(0, q, 32, 1);
      cq = host.fns[0].cqs[1];
      be.latency_min = 10;
      be.latency_max = 30;
      for (int round = 0; round < 40; round++) begin
        hal_tb_cmd cmds[$];
        cq.hold_doorbell = 1;
        for (int i = 0; i < 6; i++) begin
          hal_tb_cmd cmd = numbered_flush(0, 1 + i % 4, 100 * round + i);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        repeat ($urandom_range(60, 5)) @(posedge clk);
        host.ring_cq(cq);
        repeat ($urandom_range(10)) @(posedge clk);
        cq.hold_doorbell = 0;
        foreach (cmds[i]) host.wait_done(cmds[i], 20000);
        check_post_order(cmds, $sformatf("round %0d", round));
      end
    endtask

  endclass

  class test_cq_drain_finds_full extends hal_test;

    virtual task run();
      hal_tb_cq cq;
      hal_tb_cmd cmds[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0001));
      host.create_cq(0, 1, 2);
      host.create_sq(0, 1, 16, 1);
      host.create_sq(0, 2, 16, 1);
      cq = host.fns[0].cqs[1];
      for (int round = 0; round < 10; round++) begin
        cmds.delete();
        cq.hold_doorbell = 1;
        for (int i = 0; i < 3; i++) begin
          hal_tb_cmd cmd = numbered_flush(0, 1 + i % 2, 10 * round + i);
          host.submit(cmd);
          cmds.push_back(cmd);
        end
        repeat (1500) @(posedge clk);
        tb_check(cq.unrung == 1, $sformatf("round %0d: %0d entries in a cq of 2", round, cq.unrung));
        for (int step = 2; step <= 3; step++) begin
          host.ring_cq(cq);
          repeat (1500) @(posedge clk);
          tb_check(cq.unrung == 1, $sformatf("round %0d: %0d entries after one was freed", round,
                                             cq.unrung));
        end
        cq.hold_doorbell = 0;
        host.ring_cq(cq);
        foreach (cmds[i]) host.wait_done(cmds[i]);
        check_post_order(cmds, $sformatf("round %0d", round));
      end
    endtask

  endclass

  class test_sq_tail_laps_prefetch extends hal_test;

    virtual task run();
      hal_tb_sq sq;
      hal_tb_cmd cmd;
      int old_tail;
      int prior;
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      fw.allowed_event[EVT_BAD_DOORBELL] = 1;
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11('h0000_0000));
      host.create_cq(0, 1, 16);
      host.create_sq(0, 1, 4, 1);
      sq = host.fns[0].sqs[1];
      for (int round = 0; round < 6; round++) begin
        prior = fw.count_events(EVT_BAD_DOORBELL);
        mem.slow_read_lines[(sq.base + u64'(64 * sq.tail)) >> 6] = 1500;
        cmd = host.io_cmd(0, 1, OPC_IO_FLUSH, 0, 0);
        host.submit(cmd);
        old_tail = sq.tail;
        repeat (100) @(posedge clk);
        host.reg_write(0, 'h1008, (old_tail + 3) % 4);
        expect_doorbell_event(prior, DB_TAIL_LAPS, 2, (old_tail + 3) % 4);
        host.wait_done(cmd);
        mem.slow_read_lines.delete();
      end
    endtask

  endclass

  function automatic hal_test select_model_test(string name);
    case (name)
      "cq_irq_after_write_ack": begin
        test_cq_irq_after_write_ack test = new();
        return test;
      end
      "sq_head_waits_for_landing": begin
        test_sq_head_waits_for_landing test = new();
        return test;
      end
      "cq_park_order": begin
        test_cq_park_order test = new();
        return test;
      end
      "cq_drain_finds_full": begin
        test_cq_drain_finds_full test = new();
        return test;
      end
      "sq_tail_laps_prefetch": begin
        test_sq_tail_laps_prefetch test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
