  // protection information: throughput on PI namespaces and the cycles that
  // the PI path adds to each stream

  // sequential 128 KiB Writes with PRACT clear and every check on, as
  // perf_seq_write measures them
  class test_perf_pi_seq_write extends pi_test;

    int lbads;

    function new(int lbads_);
      lbads = lbads_;
    endfunction

    virtual task run();
      hal_tb_cmd cmds[$];
      longint unsigned start_cycle;
      longint unsigned start_bytes;
      int nlb = (MDTS_BYTES >> lbads) - 1;
      int nsid = nsid_of(lbads, 1);
      real rate;
      be.initial_credits = 64;
      apply_reset();
      start_pi(4, 4);
      mem.rd_latency_min = 400;
      mem.rd_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 40;
      for (int i = 0; i < 96; i++) begin
        hal_tb_cmd cmd = pi_cmd(OPC_IO_WRITE, u64'(i) * u64'(nlb + 1), nlb, nsid, PRCHK_ALL, 16'h1234,
                                16'hFFFF, 0, FORM_AUTO_PRP, 0, 0, 0, 1 + i % 4);
        if (i == 16) begin
          start_cycle = cycle;
          start_bytes = be.wr_bytes;
        end
        host.submit(cmd);
        cmds.push_back(cmd);
        if (cmds.size() >= 16) begin
          host.wait_done(cmds[0]);
          void'(cmds.pop_front());
        end
      end
      rate = real'(be.wr_bytes - start_bytes) / real'(cycle - start_cycle);
      $display("measure: sequential 128 KiB writes on PI type 1 with %0d-byte blocks, PRACT clear, every check on, 400-cycle read latency: %0.1f bytes per cycle (target at least 40)",
               1 << lbads, rate);
      tb_check(rate >= 40.0, $sformatf("sequential PI writes at %0.1f bytes per cycle", rate));
      foreach (cmds[i]) host.wait_done(cmds[i]);
    endtask

  endclass

  // random 4 KiB Reads on 64 SQs, as perf_rand_read measures them
  class test_perf_pi_rand_read extends pi_test;

    int lbads;

    function new(int lbads_);
      lbads = lbads_;
    endfunction

    virtual task run();
      hal_tb_cmd inflight[$];
      longint unsigned start_cycle;
      longint unsigned start_done;
      int nlb = (4096 >> lbads) - 1;
      int nsid = nsid_of(lbads, 1);
      real rate;
      boot();
      format_all();
      setup_function(0, 0, 64, 0, 16, 0, 17, 64, 1024, 8, 64);
      fw.attach(0, PI_ATTACH);
      bring_up(0, 64, 16, 64, 256);
      be.latency_min = 2000;
      be.latency_max = 2000;
      for (int i = 0; i < 900; i++) begin
        hal_tb_cmd cmd;
        while (inflight.size() >= 128) begin
          @(posedge clk);
          for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        end
        if (i == 300) begin
          start_cycle = cycle;
          start_done = host.completed;
        end
        cmd = pi_cmd(OPC_IO_READ, u64'(nlb + 1) * $urandom_range(30000), nlb, nsid, PRCHK_ALL, 16'h0000,
                     16'hFFFF, 0, FORM_AUTO_PRP, 0, 0, 0, 1 + $urandom_range(63));
        host.submit(cmd);
        inflight.push_back(cmd);
      end
      rate = 100.0 * real'(host.completed - start_done) / real'(cycle - start_cycle);
      $display("measure: random 4 KiB reads on 64 sqs on PI type 1 with %0d-byte blocks, PRACT clear, every check on, 2,000-cycle back end: %0.2f commands per 100 cycles (target at least 1)",
               1 << lbads, rate);
      tb_check(rate >= 1.0, $sformatf("random PI reads at %0.2f commands per 100 cycles", rate));
      foreach (inflight[k]) host.wait_done(inflight[k]);
    endtask

  endclass

  // cycles added by the PI path, measured at the ports on one command at a
  // time with fixed latencies. Write: from the host read beat that brings the
  // first data line to the first beat on the back-end write stream. Read:
  // from the first beat taken on the back-end read stream to the host write
  // address of the first data line. Each is averaged over four commands on a
  // PI namespace (PRACT clear, every check on) and on the namespace of the
  // same block size without metadata, and the difference may be at most 4.
  class test_pi_stream_latency extends pi_test;

    bit armed;
    u64 data_line;
    int data_id;
    longint unsigned host_read_cycle;
    longint unsigned be_write_cycle;
    longint unsigned be_read_cycle;
    longint unsigned host_write_cycle;

    task watch();
      forever begin
        @(posedge clk);
        if (!armed) continue;
        if (m_host_arvalid && m_host_arready && (u64'(m_host_araddr) >> 6) == (data_line >> 6))
          data_id = int'(m_host_arid);
        if (m_host_rvalid && m_host_rready && data_id >= 0 && int'(m_host_rid) == data_id &&
            host_read_cycle == 0)
          host_read_cycle = cycle;
        if (be_wr_tvalid && be_wr_tready && be_write_cycle == 0) be_write_cycle = cycle;
        if (be_rd_tvalid && be_rd_tready && be_read_cycle == 0) be_read_cycle = cycle;
        if (m_host_awvalid && m_host_awready && (u64'(m_host_awaddr) >> 6) == (data_line >> 6) &&
            host_write_cycle == 0)
          host_write_cycle = cycle;
      end
    endtask

    task sample(logic [7:0] opcode, int nsid, u64 slba, output int cycles);
      hal_tb_cmd cmd = pi_cmd(opcode, slba, (4096 >> model.ns[nsid-1].lbads) - 1, nsid, PRCHK_ALL);
      data_line = cmd.data_regions[0].base;
      data_id = -1;
      host_read_cycle = 0;
      be_write_cycle = 0;
      be_read_cycle = 0;
      host_write_cycle = 0;
      armed = 1;
      run_pi("latency sample", cmd, STATUS_SUCCESS);
      armed = 0;
      if (opcode == OPC_IO_WRITE) cycles = int'(be_write_cycle) - int'(host_read_cycle);
      else cycles = int'(host_write_cycle) - int'(be_read_cycle);
      if (opcode == OPC_IO_WRITE)
        tb_check(host_read_cycle > 0 && be_write_cycle > 0, "a write sample was not seen at the ports");
      else tb_check(be_read_cycle > 0 && host_write_cycle > 0, "a read sample was not seen at the ports");
    endtask

    task compare(string what, logic [7:0] opcode, int lbads);
      int total[2] = '{0, 0};
      for (int i = 0; i < 4; i++) begin
        int cycles;
        sample(opcode, (lbads == LBADS_512) ? 1 : 2, 64 * u64'(i), cycles);
        total[0] += cycles;
        sample(opcode, nsid_of(lbads, 1), 64 * u64'(i), cycles);
        total[1] += cycles;
      end
      $display("measure: %s with %0d-byte blocks: %0.2f cycles without metadata, %0.2f with PI, %0.2f added (target at most 4)",
               what, 1 << lbads, total[0] / 4.0, total[1] / 4.0, (total[1] - total[0]) / 4.0);
      tb_check(total[1] - total[0] <= 16, $sformatf("%s: PI adds %0.2f cycles", what,
                                                   (total[1] - total[0]) / 4.0));
    endtask

    virtual task run();
      start_pi();
      fork
        watch();
      join_none
      // whole read bursts in issue order and prompt credits, so that only
      // the block's own path varies between the two namespaces
      mem.interleave = 0;
      be.credit_delay_min = 2;
      be.credit_delay_max = 2;
      mem.rd_latency_min = 100;
      mem.rd_latency_max = 100;
      be.latency_min = 100;
      be.latency_max = 100;
      for (int s = 0; s < 2; s++) begin
        int lbads = s ? LBADS_4K : LBADS_512;
        for (int i = 0; i < 4; i++) begin
          pi_io("setup write", OPC_IO_WRITE, 64 * u64'(i), (4096 >> lbads) - 1, nsid_of(lbads, 1),
                PRACT_ALL);
          pi_io("setup write", OPC_IO_WRITE, 64 * u64'(i), (4096 >> lbads) - 1, (s == 0) ? 1 : 2,
                PRACT_ALL);
        end
        compare("host-to-device stream", OPC_IO_WRITE, lbads);
        compare("device-to-host stream", OPC_IO_READ, lbads);
      end
    endtask

  endclass

  // the FLR of a function during PI traffic, as vf_reset_latency measures
  // it, with namespace 1 formatted with PI type 1 and every command on it
  // carrying PI fields and metadata
  class test_pi_vf_reset_latency extends test_vf_reset_latency;

    virtual task run();
      boot();
      fw.namespace(0, 64'h10_0000, LBADS_512, 1, 1, 1);
      host.pi_auto = 1;
      setup_function(0, 0, 1, 0, 1, 0, 2, 64, 1024);
      setup_function(1, 1, 1, 1, 1, 2, 2, 64, 1024);
      setup_function(2, 2, 4, 2, 2, 4, 3, 64, 1024);
      fw.rd_limit(2, 16);
      bring_up(0, 1, 1);
      bring_up(1, 1, 1);
      bring_up(2, 4, 2, 64, 256);
      be.latency_min = 500;
      be.latency_max = 500;
      be.abort_latency = 12000;
      measure("FLR during PI traffic", 1);
      tb_check(pi_check.blocks_checked > 0, "no block's metadata was compared");
    endtask

  endclass

  function automatic hal_test select_pi_perf_test(string name);
    case (name)
      "perf_pi_seq_write_512": begin
        test_perf_pi_seq_write test = new(LBADS_512);
        return test;
      end
      "perf_pi_seq_write_4k": begin
        test_perf_pi_seq_write test = new(LBADS_4K);
        return test;
      end
      "perf_pi_rand_read_512": begin
        test_perf_pi_rand_read test = new(LBADS_512);
        return test;
      end
      "perf_pi_rand_read_4k": begin
        test_perf_pi_rand_read test = new(LBADS_4K);
        return test;
      end
      "pi_stream_latency": begin
        test_pi_stream_latency test = new();
        return test;
      end
      "pi_vf_reset_latency": begin
        test_pi_vf_reset_latency test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
