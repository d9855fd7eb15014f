  // top-level tests of admin completion order

  // Set Features with SV that the block completes while the host holds
  // AWREADY low, and the completion of an admin command fetched before them
  // that is held outside the command sequencer and sent well after them.
  // Each Set raises EVT_FEATURE_SAVE, which the firmware model records, so
  // the test knows which Sets the block had completed when the held
  // completion was sent.
  virtual class admin_order_test extends hmb_test;

    localparam int SETS = 24;
    // The release is sent once no save event has come for this many cycles.
    // A Set gives its completion within a few cycles of its save event, and
    // the model reads an event within about 200 cycles of it, so a Set
    // recorded before the release completed long before it.
    localparam int QUIET = 1500;
    // Sets recorded after the release must be this far past it, so that no
    // pair is near the same cycle
    localparam int SEPARATION = 100;

    hal_tb_cmd sets[$];
    hal_tb_cmd held;
    int first_event;
    longint unsigned saved_cycle[$];
    longint unsigned released;
    int completed_early;

    function hal_tb_cmd set_cmd(int index);
      hal_tb_cmd cmd;
      logic [7:0] fid;
      logic [31:0] cdw11;
      hal_status_t status;
      logic [31:0] dw0;
      bit dw0_known;
      bit save_event;
      case (index % 3)
        0: begin
          fid = FID_ARBITRATION;
          cdw11 = $urandom() & 32'hFFFF_FF07;
        end
        1: begin
          fid = FID_INT_COALESCING;
          cdw11 = $urandom() & 32'h0000_FFFF;
        end
        default: begin
          fid = FID_INT_VECTOR_CFG;
          cdw11 = {15'b0, 1'($urandom()), 16'($urandom_range(model.fc[0].vec_count - 1))};
        end
      endcase
      cmd = host.new_cmd(0, 0, OPC_ADM_SET_FEATURES, $sformatf("set features %02h sv %0d", fid,
                                                                index));
      cmd.sqe.cdw10 = (1 << 31) | fid;
      cmd.sqe.cdw11 = cdw11;
      model.set_feature(0, fid, 1, cdw11, host.has_io_queues(0), status, dw0, dw0_known,
                        save_event);
      cmd.exp_status = status;
      cmd.exp_dw0 = dw0;
      cmd.exp_dw0_valid = dw0_known;
      if (status != STATUS_SUCCESS || !save_event)
        tb_error($sformatf("%s: the model expects %s and %0d save events", cmd.describe(),
                           status_text(status), save_event));
      return cmd;
    endfunction

    // host write channel held from here on
    task submit_sets();
      mem.aw_ready_pct = 0;
      repeat (20) @(posedge clk);
      first_event = fw.events.size();
      for (int i = 0; i < SETS; i++) begin
        hal_tb_cmd cmd = set_cmd(i);
        host.submit(cmd);
        sets.push_back(cmd);
      end
    endtask

    // cycles at which the model read the save events since the first Set
    function void collect_saves();
      saved_cycle.delete();
      for (int i = first_event; i < fw.events.size(); i++)
        if (fw.events[i].evt.kind == EVT_FEATURE_SAVE && fw.events[i].evt.fn == 0)
          saved_cycle.push_back(fw.events[i].cycle);
    endfunction

    task wait_quiet();
      int count = -1;
      longint unsigned since = cycle;
      while (cycle < since + QUIET && cycle < sets[0].submit_cycle + 200000) begin
        @(posedge clk);
        collect_saves();
        if (saved_cycle.size() != count) begin
          count = saved_cycle.size();
          since = cycle;
        end
      end
      tb_check(cycle >= since + QUIET, "save events never stopped while AWREADY was low");
      completed_early = saved_cycle.size();
      tb_note($sformatf("%0d of %0d sets completed while AWREADY was low", completed_early, SETS));
      tb_check(completed_early > 0, "no set completed while AWREADY was low");

      // the stall must still hold every entry back
      foreach (sets[i])
        tb_check(!sets[i].done, $sformatf("%s posted while AWREADY was low", sets[i].describe()));
      tb_check(!held.done, $sformatf("%s posted before its completion was sent", held.describe()));
    endtask

    virtual task finish_held();
      host.wait_done(held, 20000);
    endtask

    task release_stall();
      repeat (300) @(posedge clk);
      mem.aw_ready_pct = 100;
      foreach (sets[i]) host.wait_done(sets[i], 50000);
      finish_held();
      repeat (500) @(posedge clk);
    endtask

    // the save events name each Set in submission order
    function void check_saves();
      int i = 0;
      collect_saves();
      tb_check(saved_cycle.size() == SETS, $sformatf("%0d save events for %0d sets",
                                                     saved_cycle.size(), SETS));
      for (int e = first_event; e < fw.events.size(); e++) begin
        hal_event_t evt = fw.events[e].evt;
        if (evt.kind != EVT_FEATURE_SAVE || evt.fn != 0 || i >= SETS) continue;
        tb_check(evt.arg0 == 16'(sets[i].sqe.cdw10[7:0]) &&
                 (evt.arg0 != 16'(FID_INT_VECTOR_CFG) || evt.arg1 == 32'(sets[i].sqe.cdw11[15:0])),
                 $sformatf("save event %0d has arg0 %h arg1 %h, expected %s", i, evt.arg0, evt.arg1,
                           sets[i].describe()));
        i++;
      end
      for (int s = completed_early; s < saved_cycle.size(); s++)
        tb_check(saved_cycle[s] > released + SEPARATION,
                 $sformatf("set %0d recorded at cycle %0d, %0d cycles after the release", s,
                           saved_cycle[s], saved_cycle[s] - released));
    endfunction

    // expected: the Sets recorded before the release, the held command, then
    // the others; done_order counts entries as the host reads them
    function void check_order();
      hal_tb_cmd expected[$];
      hal_tb_cmd seen[$];
      int wrong = 0;
      for (int i = 0; i < completed_early; i++) expected.push_back(sets[i]);
      expected.push_back(held);
      for (int i = completed_early; i < SETS; i++) expected.push_back(sets[i]);
      seen = expected;
      seen.sort(x) with (x.done_order);
      foreach (expected[i]) begin
        tb_check(expected[i].done, $sformatf("%s never completed", expected[i].describe()));
        if (seen[i] != expected[i] && wrong++ < 4)
          tb_error($sformatf("admin cq entry %0d of the test is %s, expected %s (release at cycle %0d)",
                             i, seen[i].describe(), expected[i].describe(), released));
      end
      tb_check(wrong == 0, $sformatf("%0d of %0d admin cq entries out of completion order", wrong,
                                     expected.size()));
    endfunction

  endclass

  // firmware holds a Set Features of a firmware-owned FID in the mailbox
  class test_admin_cq_order_fw_held extends admin_order_test;

    localparam logic [7:0] FID_ASYNC_EVENT_CFG = 8'h0B;
    localparam logic [31:0] HELD_DW0 = 32'h0000_0B5A;

    int tag;

    // the firmware model's service is off so that the test pops the command
    // itself and the model does not complete it at once
    task hold_in_mailbox();
      fw.service_on = 0;
      repeat (200) @(posedge clk);
      held = host.new_cmd(0, 0, OPC_ADM_SET_FEATURES, "set features 0b");
      held.sqe.cdw10 = FID_ASYNC_EVENT_CFG;
      held.sqe.cdw11 = 32'h0000_0100;
      held.exp_dw0 = HELD_DW0;
      held.exp_dw0_valid = 1;
      host.submit(held);
      take_command();
      fw.service_on = 1;
    endtask

    task take_command();
      logic [31:0] value;
      int waited = 0;
      do begin
        fw.read(FW_MBX_STATUS, value);
        waited++;
      end while (value[4:0] == 0 && waited < 5000);
      tb_check(value[4:0] == 1, $sformatf("%0d commands in the mailbox, expected 1", value[4:0]));
      fw.read(FW_MBX_CMD_TAG, value);
      tag = value[9:0];
      tb_check(value[19:16] == 0, $sformatf("mailbox command of fn %0d", value[19:16]));
      fw.read(FW_MBX_CMD_ENTRY, value);
      tb_check(value == held.sqe[31:0], $sformatf("mailbox entry dword 0 %h, expected %h", value,
                                                  held.sqe[31:0]));
      fw.write(FW_MBX_CMD_POP, 1);
    endtask

    // The writes are posted without waiting for their response, because the
    // mailbox may hold the status write until its completion has room, and
    // that room comes only once the host takes CQ entries again.
    task complete_held();
      fw.write(FW_MBX_CPL_TAG, tag);
      fw.write(FW_MBX_CPL_DW0, HELD_DW0);
      released = cycle;
      fw.write(FW_MBX_CPL_STATUS, STATUS_SUCCESS);
    endtask

    // bit 7 of FW_CFG_ERROR marks a completion of a tag that firmware does
    // not hold
    task check_accepted();
      logic [31:0] value;
      fw_bus.drain();
      fw.read(FW_CFG_ERROR, value);
      tb_check(value[7] == 0, $sformatf("FW_CFG_ERROR %h after the completion of tag %0d", value,
                                        tag));
    endtask

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      hold_in_mailbox();
      submit_sets();
      wait_quiet();
      complete_held();
      release_stall();
      check_accepted();
      check_saves();
      check_order();
    endtask

  endclass

  // Rounds of Set Features submitted one at a time while the host holds
  // AWREADY low, each after the save event of the one before, followed by an
  // admin command with FUSE 01b. The rounds take from 8 to 18 Sets, so that
  // some end while the stalled post holds completions inside the block but
  // has not yet stopped the sequencer. The sequencer fails the command after
  // the Sets ahead of it, so it is posted behind every Set of its round.
  class test_admin_cq_order_field_check extends admin_order_test;

    // a Set that gives no save event within this many cycles waits for the post
    localparam int STOPPED = 3000;
    localparam int GAP = 400;

    task round(int count);
      hal_tb_cmd failing;
      sets.delete();
      mem.aw_ready_pct = 0;
      repeat (20) @(posedge clk);
      first_event = fw.events.size();
      for (int i = 0; i < count; i++) begin
        hal_tb_cmd cmd = set_cmd(i);
        bit saved = 0;
        host.submit(cmd);
        sets.push_back(cmd);
        for (int waited = 0; waited < STOPPED && !saved; waited++) begin
          @(posedge clk);
          collect_saves();
          saved = saved_cycle.size() == sets.size();
        end
        if (!saved) break;
        repeat (GAP) @(posedge clk);
      end
      completed_early = saved_cycle.size();

      failing = host.new_cmd(0, 0, OPC_ADM_GET_FEATURES, $sformatf("get features 01 fuse 01 %0d",
                                                                     count));
      failing.sqe.cdw10 = FID_ARBITRATION;
      failing.sqe.cdw0.fuse = 2'b01;
      failing.exp_status = status_generic(SC_INVALID_FIELD);
      released = cycle;
      host.submit(failing);
      repeat (300) @(posedge clk);
      tb_check(!failing.done, $sformatf("%s posted while AWREADY was low", failing.describe()));
      mem.aw_ready_pct = 100;
      foreach (sets[i]) host.wait_done(sets[i], 50000);
      host.wait_done(failing, 20000);
      repeat (200) @(posedge clk);

      tb_check(failing.cqe.status == failing.exp_status,
               $sformatf("%s status %s", failing.describe(), status_text(failing.cqe.status)));
      foreach (sets[i])
        tb_check(sets[i].done && sets[i].done_order < failing.done_order,
                 $sformatf("%s posted after %s, submitted at cycle %0d when %0d of %0d sets had saved",
                           sets[i].describe(), failing.describe(), released, completed_early,
                           sets.size()));
    endtask

    virtual task run();
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      for (int count = 8; count <= 18; count++) round(count);
    endtask

  endclass

  // the buffer unit holds a disable of the Host Memory Buffer until
  // firmware releases the buffer
  class test_admin_cq_order_hmb_held extends admin_order_test;

    task hold_disable();
      int requests = fw.count_events(EVT_HMB_DISABLE_REQUEST, 0);
      fw.hmb_release_delay = -1;
      host.hmb_set_submit(held, 0, 0);
      fw.wait_event(EVT_HMB_DISABLE_REQUEST, 0, requests + 1, 5000);
    endtask

    task release_buffer();
      released = cycle;
      fw.hmb_release();
      fw.hmb_release_delay = 50;
    endtask

    virtual task finish_held();
      host.hmb_set_finish(held, 20000);
      expect_status("buffer disable", STATUS_SUCCESS);
    endtask

    virtual task run();
      hmb_start();
      list = mixed_list(4, 4);
      enable_buffer(list);
      hold_disable();
      submit_sets();
      wait_quiet();
      release_buffer();
      release_stall();
      check_saves();
      check_order();
      fw.hmb_check_registers();
    endtask

  endclass

  // firmware pops two Set Features of a firmware-owned FID and completes them
  // in the reverse order, the later popped first, with block Sets completing
  // between its two writes while the admin CQ post is stalled
  class test_admin_cq_order_fw_reorder extends admin_order_test;

    localparam logic [7:0] FID_ASYNC_EVENT_CFG = 8'h0B;
    localparam int GAP = 400;

    hal_tb_cmd owned[2];
    hal_tb_cmd popped[$];
    int popped_tag[$];
    hal_tb_cmd first;
    // completion status writes seen at the firmware port, with the tag last
    // written before each
    int written_tag[$];
    longint unsigned written_cycle[$];
    longint unsigned posted;

    task watch_firmware();
      logic [FW_ADDR_W-1:0] addresses[$];
      logic [31:0] values[$];
      int tag = -1;
      forever begin
        @(posedge clk);
        if (!rst_n) continue;
        if (s_fw_awvalid && s_fw_awready) addresses.push_back(s_fw_awaddr);
        if (s_fw_wvalid && s_fw_wready) values.push_back(s_fw_wdata);
        while (addresses.size() > 0 && values.size() > 0) begin
          logic [FW_ADDR_W-1:0] address = addresses.pop_front();
          logic [31:0] value = values.pop_front();
          if (address == FW_MBX_CPL_TAG) tag = int'(value[9:0]);
          if (address == FW_MBX_CPL_STATUS) begin
            written_tag.push_back(tag);
            written_cycle.push_back(cycle);
          end
        end
      end
    endtask

    // the firmware model's service is off while the test pops both commands
    task take_owned();
      fw.service_on = 0;
      repeat (200) @(posedge clk);
      foreach (owned[i]) begin
        owned[i] = host.new_cmd(0, 0, OPC_ADM_SET_FEATURES, $sformatf("set features 0b %0d", i));
        owned[i].sqe.cdw10 = FID_ASYNC_EVENT_CFG;
        owned[i].sqe.cdw11 = 32'h0000_0100 << i;
        owned[i].exp_dw0 = 32'h0000_0B5A + i;
        owned[i].exp_dw0_valid = 1;
        host.submit(owned[i]);
      end
      pop_owned();
      fw.service_on = 1;
    endtask

    task pop_owned();
      logic [31:0] value;
      int waited = 0;
      do begin
        fw.read(FW_MBX_STATUS, value);
        waited++;
      end while (value[4:0] < 2 && waited < 5000);
      tb_check(value[4:0] == 2, $sformatf("%0d commands in the mailbox, expected 2", value[4:0]));
      repeat (2) begin
        int tag;
        fw.read(FW_MBX_CMD_TAG, value);
        tag = value[9:0];
        tb_check(value[19:16] == 0, $sformatf("mailbox command of fn %0d", value[19:16]));
        fw.read(FW_MBX_CMD_ENTRY, value);
        foreach (owned[i])
          if (value == owned[i].sqe[31:0]) begin
            popped.push_back(owned[i]);
            popped_tag.push_back(tag);
          end
        fw.write(FW_MBX_CMD_POP, 1);
      end
      tb_check(popped.size() == 2 && popped[0] != popped[1],
               $sformatf("%0d of the two commands found in the mailbox", popped.size()));
    endtask

    // Writes are posted without waiting for their response, because the
    // mailbox may hold the status write until its completion has room, and
    // that room comes only once the host takes CQ entries again.
    task complete_popped(int index);
      fw.write(FW_MBX_CPL_TAG, popped_tag[index]);
      fw.write(FW_MBX_CPL_DW0, popped[index].exp_dw0);
      fw.write(FW_MBX_CPL_STATUS, STATUS_SUCCESS);
    endtask

    function longint unsigned written_at(int index);
      foreach (written_tag[i]) if (written_tag[i] == popped_tag[index]) return written_cycle[i];
      return 0;
    endfunction

    // the later popped command is completed first, and its write must be
    // seen before the block Sets are submitted
    task complete_second();
      mem.aw_ready_pct = 0;
      repeat (20) @(posedge clk);
      complete_popped(1);
      for (int i = 0; i < 5000 && written_at(1) == 0; i++) @(posedge clk);
      tb_check(written_at(1) != 0, $sformatf("no completion write of %s seen", popped[1].describe()));
    endtask

    task complete_first();
      while (cycle < written_at(1) + GAP) @(posedge clk);
      tb_check(!popped[1].done, $sformatf("%s posted while AWREADY was low", popped[1].describe()));
      posted = cycle;
      complete_popped(0);
    endtask

    virtual task finish_held();
      foreach (popped[i]) host.wait_done(popped[i], 20000);
    endtask

    task check_accepted();
      logic [31:0] value;
      fw_bus.drain();
      fw.read(FW_CFG_ERROR, value);
      tb_check(value[7] == 0, $sformatf("FW_CFG_ERROR %h after the completions of tags %0d and %0d",
                                        value, popped_tag[1], popped_tag[0]));
    endtask

    // The command whose status write the port saw first is expected first.
    // The Sets were submitted after that write, and those recorded before
    // the other write go ahead of it.
    function void check_writes();
      tb_check(written_tag.size() == 2, $sformatf("%0d completion writes seen, expected 2",
                                                  written_tag.size()));
      tb_check(written_at(0) >= written_at(1) + GAP,
               $sformatf("completion writes in cycles %0d and %0d, expected the second popped first and %0d cycles apart",
                         written_at(1), written_at(0), GAP));
      tb_note($sformatf("completion writes of tags %0d and %0d in cycles %0d and %0d, the second posted in cycle %0d",
                        popped_tag[1], popped_tag[0], written_at(1), written_at(0), posted));
      first = (written_at(1) != 0 && written_at(1) < written_at(0)) ? popped[1] : popped[0];
      held = (first == popped[1]) ? popped[0] : popped[1];
      released = (first == popped[1]) ? written_at(0) : written_at(1);
      foreach (sets[i])
        tb_check(sets[i].submit_cycle > written_at(1),
                 $sformatf("%s submitted in cycle %0d, before the first completion write in cycle %0d",
                           sets[i].describe(), sets[i].submit_cycle, written_at(1)));
    endfunction

    function void check_reorder();
      hal_tb_cmd expected[$];
      hal_tb_cmd seen[$];
      int wrong = 0;
      expected.push_back(first);
      for (int i = 0; i < completed_early; i++) expected.push_back(sets[i]);
      expected.push_back(held);
      for (int i = completed_early; i < SETS; i++) expected.push_back(sets[i]);
      seen = expected;
      seen.sort(x) with (x.done_order);
      foreach (expected[i]) begin
        tb_check(expected[i].done, $sformatf("%s never completed", expected[i].describe()));
        if (seen[i] != expected[i] && wrong++ < 4)
          tb_error($sformatf("admin cq entry %0d of the test is %s, expected %s (writes in cycles %0d and %0d)",
                             i, seen[i].describe(), expected[i].describe(), written_at(1),
                             written_at(0)));
      end
      tb_check(wrong == 0, $sformatf("%0d of %0d admin cq entries out of completion order", wrong,
                                     expected.size()));
    endfunction

    virtual task run();
      fork
        watch_firmware();
      join_none
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      host.enable(0);
      take_owned();
      complete_second();
      held = popped[0];
      submit_sets();
      wait_quiet();
      complete_first();
      release_stall();
      check_accepted();
      check_writes();
      check_saves();
      check_reorder();
    endtask

  endclass

  function automatic hal_test select_admin_order_test(string name);
    case (name)
      "admin_cq_order_fw_held": begin
        test_admin_cq_order_fw_held test = new();
        return test;
      end
      "admin_cq_order_field_check": begin
        test_admin_cq_order_field_check test = new();
        return test;
      end
      "admin_cq_order_hmb_held": begin
        test_admin_cq_order_hmb_held test = new();
        return test;
      end
      "admin_cq_order_fw_reorder": begin
        test_admin_cq_order_fw_reorder test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
