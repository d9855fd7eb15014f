  // top-level tests of completion order across the completion sources

  // sqs of function 0 that share cq 1, and the cycle in which the back end's
  // completion of each command was accepted, by slba
  virtual class cpl_order_test extends hal_test;

    hal_tb_cmd cmds[$];
    u64 tag_slba[int];
    longint unsigned accept_cycle[u64];
    int accept_count;
    u64 next_slba = 4096;
    bit watching;

    task watch_backend();
      forever begin
        @(posedge clk);
        if (!rst_n) continue;
        if (be_cmd_valid && be_cmd_ready && be_cmd.kind == BE_CMD_IO)
          tag_slba[int'(be_cmd.tag)] = be_cmd.slba;
        if (be_cpl_valid && be_cpl_ready) begin
          int tag = int'(be_cpl.tag);
          accept_count++;
          if (!tag_slba.exists(tag))
            tb_error($sformatf("back-end completion of tag %0d, whose command was not seen", tag));
          else begin
            if (accept_cycle.exists(tag_slba[tag]))
              tb_error($sformatf("second back-end completion of slba %0d", tag_slba[tag]));
            accept_cycle[tag_slba[tag]] = cycle;
            tag_slba.delete(tag);
          end
        end
      end
    endtask

    task create_queues(int sqs);
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11(32'(sqs - 1)));
      host.create_cq(0, 1, 128);
      for (int q = 1; q <= sqs; q++) host.create_sq(0, q, 64, 1);
      if (!watching) begin
        watching = 1;
        fork
          watch_backend();
        join_none
        #0;
      end
    endtask

    task wait_accepted(int count, string what);
      for (int i = 0; i < 3000 && accept_count < count; i++) @(posedge clk);
      tb_check(accept_count == count, $sformatf("%s: %0d of %0d back-end completions accepted", what,
                                               accept_count, count));
    endtask

    // commands

    function bit is_zeroes(hal_tb_cmd cmd);
      return cmd.sqe.cdw0.opc == OPC_IO_WRITE_ZEROES;
    endfunction

    function hal_tb_cmd zeroes_cmd(int sq, int nlb = 0);
      hal_tb_cmd cmd = host.io_cmd(0, sq, OPC_IO_WRITE_ZEROES, next_slba, nlb);
      next_slba += 64;
      return cmd;
    endfunction

    function hal_tb_cmd opcode_cmd(int sq);
      hal_tb_cmd cmd = host.io_cmd(0, sq, 8'h81 + 8'($urandom_range(14)), next_slba, 0);
      next_slba += 64;
      return cmd;
    endfunction

    // a read of whole pages from a page-aligned PRP1, with one entry of its
    // prp list moved off its page boundary
    function hal_tb_cmd list_cmd(int sq, int pages);
      hal_tb_cmd cmd = host.io_cmd(0, sq, OPC_IO_READ, next_slba, 8 * pages - 1);
      u64 slot = cmd.sqe.dptr2 + u64'(8 * $urandom_range(pages - 2));
      u64 entry = {host_memory.get_dword(slot + 4), host_memory.get_dword(slot)};
      host_memory.put_qword(slot, entry + u64'(8 * $urandom_range(511, 1)));
      host.expect_io(cmd);
      next_slba += 64;
      return cmd;
    endfunction

    // the model agrees with the status each kind of command was built for,
    // and a decode failure is the only kind that may not touch host memory
    function void check_prediction(hal_tb_cmd cmd);
      hal_status_t want = STATUS_SUCCESS;
      bit decode = 0;
      if (cmd.sqe.cdw0.opc == OPC_IO_READ) want = status_generic(SC_PRP_OFFSET_INVALID);
      else if (!is_zeroes(cmd)) begin
        want = status_generic(SC_INVALID_OPCODE);
        decode = 1;
      end
      tb_check(cmd.exp_status == want && cmd.no_host_access == decode,
               $sformatf("%s: the model predicts %s (decode failure %0d), expected %s (%0d)",
                         cmd.describe(), status_text(cmd.exp_status), cmd.no_host_access,
                         status_text(want), decode));
    endfunction

    // one entry each with the model's status, errors never at the back end,
    // and every Write Zeroes completed there
    function void check_entries();
      foreach (cmds[i]) begin
        hal_tb_cmd cmd = cmds[i];
        tb_check(cmd.done && cmd.cqe.status == cmd.exp_status,
                 $sformatf("%s: done %0d, status %s, expected %s", cmd.describe(), cmd.done,
                           status_text(cmd.cqe.status), status_text(cmd.exp_status)));
        if (is_zeroes(cmd))
          tb_check(accept_cycle.exists(cmd.slba),
                   $sformatf("%s: no back-end completion seen", cmd.describe()));
        else
          tb_check(!be.seen_slba.exists(be.error_key(0, cmd.slba)),
                   $sformatf("%s: reached the back end", cmd.describe()));
      end
      tb_check(host.fns[0].cqs[1].entries_posted == cmds.size(),
               $sformatf("%0d cq 1 entries for %0d commands", host.fns[0].cqs[1].entries_posted,
                         cmds.size()));
    endfunction

    function longint unsigned accepted_at(hal_tb_cmd cmd);
      return accept_cycle.exists(cmd.slba) ? accept_cycle[cmd.slba] : 0;
    endfunction

    function string event_text(hal_tb_cmd cmd);
      if (is_zeroes(cmd)) return $sformatf("back-end completion accepted in cycle %0d", accepted_at(cmd));
      return $sformatf("submitted in cycle %0d, fetched in cycle %0d", cmd.submit_cycle, cmd.fetch_cycle);
    endfunction

    function void show_order();
      hal_tb_cmd seen[$] = cmds;
      seen.sort(x) with (x.done_order);
      foreach (seen[i])
        $display("  cq 1 entry %0d: %s, %s, seen by the host in cycle %0d", i, seen[i].describe(),
                 event_text(seen[i]), seen[i].done_cycle);
    endfunction

  endclass

  // twelve Write Zeroes and then A on sq 1, completed by the back end while
  // the host holds AWREADY low, and after them a failing command B on sq 2
  virtual class cq_order_held_test extends cpl_order_test;

    localparam int FILLERS = 12;

    hal_tb_cmd held[$];
    hal_tb_cmd late;

    pure virtual function hal_tb_cmd late_command();

    task submit_held();
      be.cpl_hold = 1;
      for (int i = 0; i <= FILLERS; i++) begin
        hal_tb_cmd cmd = zeroes_cmd(1);
        host.submit(cmd);
        held.push_back(cmd);
        cmds.push_back(cmd);
      end
      for (int i = 0; i < 20000 && be.fn_tags(0) < FILLERS + 1; i++) @(posedge clk);
      tb_check(be.fn_tags(0) == FILLERS + 1, $sformatf("%0d of %0d commands at the back end",
                                                       be.fn_tags(0), FILLERS + 1));
      // every held command past its back-end latency, so releases go out as given
      repeat (be.latency_max + 2) @(posedge clk);
    endtask

    task release_held();
      hal_tb_cmd order[$];
      for (int i = 0; i < FILLERS; i++) order.push_back(held[i]);
      for (int i = FILLERS - 1; i > 0; i--) begin
        int j = $urandom_range(i);
        hal_tb_cmd swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      foreach (order[i]) begin
        be.cpl_release.push_back(be.error_key(0, order[i].slba));
        repeat ($urandom_range(3, 1)) @(posedge clk);
      end
      wait_accepted(FILLERS, "fillers");
      repeat (40) @(posedge clk);
      be.cpl_release.push_back(be.error_key(0, held[FILLERS].slba));
      wait_accepted(FILLERS + 1, "write zeroes A");
    endtask

    task submit_late();
      late = late_command();
      host.submit(late);
      cmds.push_back(late);
      for (int i = 0; i < 5000 && late.fetch_cycle == 0; i++) @(posedge clk);
      tb_check(late.fetch_cycle != 0, $sformatf("%s not fetched", late.describe()));
      repeat (300) @(posedge clk);
      tb_check(host.fns[0].cqs[1].entries_posted == 0,
               $sformatf("%0d cq 1 entries posted while AWREADY was held low",
                         host.fns[0].cqs[1].entries_posted));
    endtask

    // the Write Zeroes in the order of their back-end completions, and B
    // behind all. B's doorbell write starts at the earliest in the edge that
    // ends the cycle of A's back-end completion, which carries the same cycle
    // number.
    function void check_order();
      int wrong = 0;
      tb_check(late.submit_cycle >= accepted_at(held[FILLERS]),
               $sformatf("%s submitted in cycle %0d, A completed in cycle %0d", late.describe(),
                         late.submit_cycle, accepted_at(held[FILLERS])));
      foreach (held[i]) begin
        foreach (held[j])
          if (accepted_at(held[i]) < accepted_at(held[j]) && held[i].done_order > held[j].done_order)
            wrong++;
        if (held[i].done_order > late.done_order) wrong++;
      end
      tb_check(wrong == 0, $sformatf("%0d pairs of cq 1 entries out of completion order", wrong));
      if (wrong > 0) show_order();
    endfunction

    virtual task run();
      create_queues(2);
      submit_held();
      mem.aw_ready_pct = 0;
      release_held();
      submit_late();
      mem.aw_ready_pct = 100;
      be.cpl_hold = 0;
      foreach (cmds[i]) host.wait_done(cmds[i], 20000);
      foreach (cmds[i]) check_prediction(cmds[i]);
      check_entries();
      check_order();
    endtask

  endclass

  // B with an I/O opcode from 81h to 8Fh
  class test_cq_order_decode_held extends cq_order_held_test;
    virtual function hal_tb_cmd late_command();
      return opcode_cmd(2);
    endfunction
  endclass

  // B a 12 KiB Read whose prp list holds an entry off its page boundary
  class test_cq_order_walk_held extends cq_order_held_test;
    virtual function hal_tb_cmd late_command();
      return list_cmd(2, 3);
    endfunction
  endclass

  // Write Zeroes released in a random order, invalid opcodes and Reads with
  // a misaligned list entry on two or three sqs of cq 1, with AWREADY low for
  // random stretches
  class test_cq_order_mixed extends cpl_order_test;

    localparam int COMMANDS = 90;
    localparam int MARGIN = 50;

    int sqs;
    bit driven;
    bit released;
    bit chosen[u64];
    int zero_count;
    int release_count;

    task drive();
      for (int i = 0; i < COMMANDS; i++) begin
        int pick = $urandom_range(99);
        int sq = $urandom_range(sqs, 1);
        hal_tb_cmd cmd;
        if (pick < 60) begin
          cmd = zeroes_cmd(sq, $urandom_range(7));
          zero_count++;
        end else if (pick < 80) cmd = opcode_cmd(sq);
        else cmd = list_cmd(sq, $urandom_range(8, 3));
        host.submit(cmd);
        cmds.push_back(cmd);
        repeat ($urandom_range(40)) @(posedge clk);
      end
      driven = 1;
    endtask

    // one to three Write Zeroes that have reached the back end at a time
    task release_some();
      hal_tb_cmd waiting[$];
      foreach (cmds[i])
        if (is_zeroes(cmds[i]) && !chosen.exists(cmds[i].slba) &&
            be.seen_slba.exists(be.error_key(0, cmds[i].slba)))
          waiting.push_back(cmds[i]);
      if (waiting.size() == 0) begin
        @(posedge clk);
        return;
      end
      for (int k = $urandom_range(3, 1); k > 0 && waiting.size() > 0; k--) begin
        int index = $urandom_range(waiting.size() - 1);
        chosen[waiting[index].slba] = 1;
        be.cpl_release.push_back(be.error_key(0, waiting[index].slba));
        waiting.delete(index);
        release_count++;
      end
      wait_accepted(release_count, "released write zeroes");
      repeat ($urandom_range(30)) @(posedge clk);
    endtask

    task release_all();
      while ((!driven || release_count < zero_count) && accept_count == release_count)
        release_some();
      released = 1;
    endtask

    task stay(int cycles);
      for (int i = 0; i < cycles && !(driven && released); i++) @(posedge clk);
    endtask

    task toggle_ready();
      while (!(driven && released)) begin
        mem.aw_ready_pct = 0;
        stay($urandom_range(800, 100));
        mem.aw_ready_pct = 100;
        stay($urandom_range(300, 20));
      end
    endtask

    // bounds of a command's completion cycle seen from the ports: a Write
    // Zeroes completes when the back end's completion is accepted, and a
    // decode or walk failure after its submission and before the host sees
    // its entry
    function longint unsigned earliest(hal_tb_cmd cmd);
      return is_zeroes(cmd) ? accepted_at(cmd) : cmd.submit_cycle;
    endfunction

    function longint unsigned latest(hal_tb_cmd cmd);
      return is_zeroes(cmd) ? accepted_at(cmd) : cmd.done_cycle;
    endfunction

    // Two Write Zeroes are ordered by their back-end completions, which one
    // channel accepts in distinct cycles. A pair with a decode or walk
    // failure is ordered only when the earliest completion of one is more
    // than MARGIN cycles after the latest of the other; closer pairs are left
    // unchecked, because the decode and walk failure cycles are not seen at
    // the ports.
    function void check_pairs();
      int checked[4] = '{default: 0};
      int wrong = 0;
      foreach (cmds[i])
        foreach (cmds[j]) begin
          hal_tb_cmd first = cmds[i];
          hal_tb_cmd second = cmds[j];
          int kind = 2 * int'(!is_zeroes(first)) + int'(!is_zeroes(second));
          if (i == j || !first.done || !second.done) continue;
          if ((is_zeroes(first) && !accept_cycle.exists(first.slba)) ||
              (is_zeroes(second) && !accept_cycle.exists(second.slba)))
            continue;
          if (kind == 0 ? accepted_at(first) >= accepted_at(second) :
              latest(first) + MARGIN >= earliest(second))
            continue;
          checked[kind]++;
          if (first.done_order > second.done_order && wrong++ < 5)
            tb_error($sformatf("%s (%s) posted after %s (%s)", first.describe(), event_text(first),
                               second.describe(), event_text(second)));
        end
      tb_check(wrong == 0, $sformatf("%0d ordered pairs of cq 1 entries posted out of order", wrong));
      tb_check(checked[1] > 0 && checked[2] > 0,
               $sformatf("ordered pairs of a Write Zeroes and a failure: %0d with the Write Zeroes first, %0d with the failure first",
                         checked[1], checked[2]));
      tb_note($sformatf("ordered pairs checked: %0d of Write Zeroes, %0d Write Zeroes before a failure, %0d failure before a Write Zeroes, %0d of failures",
                        checked[0], checked[1], checked[2], checked[3]));
      if (wrong > 0) show_order();
    endfunction

    virtual task run();
      sqs = $urandom_range(3, 2);
      create_queues(sqs);
      be.latency_min = 10;
      be.latency_max = 60;
      be.cpl_hold = 1;
      fork
        drive();
        release_all();
        toggle_ready();
      join
      mem.aw_ready_pct = 100;
      be.cpl_hold = 0;
      foreach (cmds[i]) host.wait_done(cmds[i], 20000);
      foreach (cmds[i]) check_prediction(cmds[i]);
      check_entries();
      check_pairs();
    endtask

  endclass

  // invalid opcodes on sq 2 that fail decode well before held Write Zeroes of
  // sq 1 complete in the back end, all while the host holds AWREADY low
  class test_cq_order_failure_first extends cpl_order_test;

    localparam int ZEROES = 6;
    localparam int FAILURES = 4;

    hal_tb_cmd held[$];
    hal_tb_cmd failures[$];
    int margin;
    longint unsigned last_fetch;

    task submit_held();
      be.cpl_hold = 1;
      for (int i = 0; i < ZEROES; i++) begin
        hal_tb_cmd cmd = zeroes_cmd(1);
        host.submit(cmd);
        held.push_back(cmd);
        cmds.push_back(cmd);
      end
      for (int i = 0; i < 20000 && be.fn_tags(0) < ZEROES; i++) @(posedge clk);
      tb_check(be.fn_tags(0) == ZEROES, $sformatf("%0d of %0d commands at the back end",
                                                  be.fn_tags(0), ZEROES));
      repeat (be.latency_max + 2) @(posedge clk);
    endtask

    // The margin is four times the fetch to entry time of one failure with
    // the write channel open, and at least 200 cycles, so that every failure
    // has been offered for posting well before the first release.
    task measure();
      hal_tb_cmd probe = opcode_cmd(2);
      longint unsigned latency;
      host.submit(probe);
      cmds.push_back(probe);
      host.wait_done(probe, 5000);
      tb_check(probe.fetch_cycle != 0 && probe.done_cycle > probe.fetch_cycle,
               $sformatf("%s fetched in cycle %0d, entry seen in cycle %0d", probe.describe(),
                         probe.fetch_cycle, probe.done_cycle));
      latency = probe.done_cycle - probe.fetch_cycle;
      margin = (4 * latency > 200) ? int'(4 * latency) : 200;
      tb_note($sformatf("fetch to entry %0d cycles, margin %0d cycles", latency, margin));
    endtask

    task submit_failures();
      for (int i = 0; i < FAILURES; i++) begin
        hal_tb_cmd cmd = opcode_cmd(2);
        host.submit(cmd);
        failures.push_back(cmd);
        cmds.push_back(cmd);
      end
      foreach (failures[i]) begin
        for (int k = 0; k < 5000 && failures[i].fetch_cycle == 0; k++) @(posedge clk);
        tb_check(failures[i].fetch_cycle != 0, $sformatf("%s not fetched", failures[i].describe()));
        if (failures[i].fetch_cycle > last_fetch) last_fetch = failures[i].fetch_cycle;
      end
      while (cycle < last_fetch + longint'(margin)) @(posedge clk);
    endtask

    task release_held();
      hal_tb_cmd order[$] = held;
      for (int i = ZEROES - 1; i > 0; i--) begin
        int j = $urandom_range(i);
        hal_tb_cmd swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      foreach (order[i]) begin
        be.cpl_release.push_back(be.error_key(0, order[i].slba));
        repeat ($urandom_range(3, 1)) @(posedge clk);
      end
      wait_accepted(ZEROES, "write zeroes");
      repeat (300) @(posedge clk);
      tb_check(host.fns[0].cqs[1].entries_posted == 1,
               $sformatf("%0d cq 1 entries posted, only the probe's expected while AWREADY was low",
                         host.fns[0].cqs[1].entries_posted));
    endtask

    // every failure ahead of every Write Zeroes, and the Write Zeroes in the
    // order of their back-end completions
    function void check_order();
      int wrong = 0;
      foreach (held[i]) begin
        tb_check(accepted_at(held[i]) > last_fetch + longint'(margin),
                 $sformatf("%s completed in cycle %0d, less than %0d cycles after the last fetch in cycle %0d",
                           held[i].describe(), accepted_at(held[i]), margin, last_fetch));
        foreach (held[j])
          if (accepted_at(held[i]) < accepted_at(held[j]) && held[i].done_order > held[j].done_order)
            wrong++;
        foreach (failures[j])
          if (failures[j].done_order > held[i].done_order) wrong++;
      end
      tb_check(wrong == 0, $sformatf("%0d pairs of cq 1 entries out of completion order", wrong));
      if (wrong > 0) show_order();
    endfunction

    virtual task run();
      create_queues(2);
      submit_held();
      measure();
      mem.aw_ready_pct = 0;
      submit_failures();
      release_held();
      mem.aw_ready_pct = 100;
      be.cpl_hold = 0;
      foreach (cmds[i]) host.wait_done(cmds[i], 20000);
      foreach (cmds[i]) check_prediction(cmds[i]);
      check_entries();
      check_order();
    endtask

  endclass

  function automatic hal_test select_cpl_order_test(string name);
    case (name)
      "cq_order_decode_held": begin
        test_cq_order_decode_held test = new();
        return test;
      end
      "cq_order_walk_held": begin
        test_cq_order_walk_held test = new();
        return test;
      end
      "cq_order_mixed": begin
        test_cq_order_mixed test = new();
        return test;
      end
      "cq_order_failure_first": begin
        test_cq_order_failure_first test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
