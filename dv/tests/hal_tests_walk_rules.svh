  // top-level tests of the data pointer walk rules

  // host reads that reach one watched range, seen on the AR channel
  virtual class walk_rule_test extends hal_test;

    u64 watch_base;
    u64 watch_size;
    u64 watch_hits[$];
    longint unsigned watch_cycles[$];
    bit watching;

    task watch_reads();
      forever begin
        @(posedge clk);
        if (rst_n && m_host_arvalid && m_host_arready && watch_size > 0) begin
          u64 first = m_host_araddr;
          u64 last = first + (u64'(m_host_arlen) + 1) * 64 - 1;
          if (first < watch_base + watch_size && last >= watch_base) begin
            watch_hits.push_back(first);
            watch_cycles.push_back(cycle);
          end
        end
      end
    endtask

    task watch(u64 base, u64 size);
      if (!watching) begin
        watching = 1;
        fork
          watch_reads();
        join_none
        #0;
      end
      watch_base = base;
      watch_size = size;
      watch_hits.delete();
      watch_cycles.delete();
    endtask

    function void check_no_read(string what, u64 pointer);
      tb_check(watch_hits.size() == 0,
               $sformatf("%s: %0d reads at the page of pointer %h, the first at %h in cycle %0d",
                         what, watch_hits.size(), pointer, (watch_hits.size() > 0) ? watch_hits[0] : 0,
                         (watch_cycles.size() > 0) ? watch_cycles[0] : 0));
      watch_size = 0;
    endfunction

    // no byte of the command's data buffers was read or written
    function void check_no_data(string what, hal_tb_cmd cmd);
      int touched = 0;
      foreach (cmd.data_regions[i])
        if (cmd.data_regions[i].fetch_count != 0 || cmd.data_regions[i].bytes_written != 0 ||
            cmd.data_regions[i].writes_pending != 0)
          touched++;
      tb_check(touched == 0, $sformatf("%s: %0d of %0d data buffers read or written", what, touched,
                                       cmd.data_regions.size()));
    endfunction

    // the entries behind the pointer in the last slot of the first list page
    // move to offset bytes into their page, and the pointer with them
    function u64 move_chain(hal_tb_cmd cmd, int first_entries, int total_entries, int offset);
      u64 slot = cmd.sqe.dptr2 + u64'(8 * first_entries);
      u64 next = {host_memory.get_dword(slot + 4), host_memory.get_dword(slot)};
      int count = total_entries - first_entries;
      for (int i = count - 1; i >= 0; i--) begin
        u64 entry = {host_memory.get_dword(next + u64'(8 * i) + 4),
                     host_memory.get_dword(next + u64'(8 * i))};
        host_memory.put_qword(next + u64'(offset + 8 * i), entry);
      end
      for (int i = 0; i < offset / 8 && i < count; i++) host_memory.put_qword(next + u64'(8 * i), 0);
      host_memory.put_qword(slot, next + u64'(offset));
      return next;
    endfunction

  endclass

  class test_prp_chain_offset extends walk_rule_test;

    int serial;
    int misaligned;
    int accepted;

    // a read or write of 32 blocks of 4 KiB from a page-aligned PRP1, whose
    // first list page holds n - 1 entries and then the chain pointer, moved
    // offset bytes into the next list page
    task chained(logic [7:0] opcode, int n, int offset);
      u64 page = u64'(4096) << host.fns[0].mps;
      int entries = int'(u64'(128 * 1024) / page) - 1;
      u64 slba = u64'(32 * serial++);
      hal_tb_cmd cmd = host.io_cmd(0, 1, opcode, slba, 31, 2, 0, FORM_AUTO_PRP, int'(page) - 8 * n);
      string what = $sformatf("%s page %0d, %0d entries before the chain pointer, pointer offset %0h",
                              (opcode == OPC_IO_READ) ? "read" : "write", page, n - 1, offset);
      longint unsigned commands = be.commands;
      u64 next = move_chain(cmd, n - 1, entries, offset);
      hal_status_t expected = (offset % page != 0) ? status_generic(SC_PRP_OFFSET_INVALID) :
          STATUS_SUCCESS;
      host.expect_io(cmd);
      tb_check(cmd.exp_status == expected, $sformatf("%s: the model predicts %s, expected %s", what,
                                                     status_text(cmd.exp_status),
                                                     status_text(expected)));
      cmd.exp_status = expected;
      if (expected != STATUS_SUCCESS) watch(next, page);
      host.run(cmd);
      expect_status(what, expected);
      if (expected == STATUS_SUCCESS) return;
      misaligned++;
      if (cmd.cqe.status != expected) accepted++;
      check_no_read(what, next + u64'(offset));
      check_no_data(what, cmd);
      tb_check(be.commands == commands && !be.seen_slba.exists(be.error_key(1, slba)),
               $sformatf("%s: reached the back end", what));
    endtask

    // the same shape with the pointer aligned, written and read back
    task aligned(int n);
      u64 page = u64'(4096) << host.fns[0].mps;
      u64 slba = u64'(32 * serial++);
      write_read(0, 1, slba, 31, 2, 0, FORM_AUTO_PRP, int'(page) - 8 * n);
    endtask

    task sweep(int offsets[$]);
      for (int n = 1; n <= 8; n++) begin
        aligned(n);
        foreach (offsets[i]) begin
          chained(OPC_IO_READ, n, offsets[i]);
          chained(OPC_IO_WRITE, n, offsets[i]);
        end
        aligned(n);
      end
    endtask

    virtual task run();
      int offsets[$];
      boot();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      bring_up(0, 1, 1);
      for (int k = 1; k <= 16; k++) offsets.push_back(8 * k);
      sweep(offsets);

      // 8 KiB pages, where 1000h is a page offset too
      host.disable_fn(0);
      host.enable(0, 32, 32, 1);
      host.set_features(.fn(0), .fid(FID_NUM_QUEUES), .cdw11(0));
      host.create_cq(0, 1, 64);
      host.create_sq(0, 1, 64, 1);
      offsets = '{8, 'h80, 'h1000};
      sweep(offsets);
      tb_note($sformatf("%0d of %0d commands with a misaligned chain pointer completed with another status",
                        accepted, misaligned));
    endtask

  endclass

  class test_fw_move_chain_offset extends walk_rule_test;

    logic [31:0] pattern[1024];

    task fw_wait_command(output int tag);
      logic [31:0] value;
      int waited = 0;
      do begin
        fw.read(FW_MBX_STATUS, value);
        waited++;
      end while (value[4:0] == 0 && waited < 20000);
      tb_check(value[4:0] != 0, "no command reached the mailbox");
      fw.read(FW_MBX_CMD_TAG, value);
      tag = value[9:0];
      fw.write(FW_MBX_CMD_POP, 1);
    endtask

    task move_wait(int offset, bit from_host, output logic [31:0] status);
      fw.write(FW_MOVE_CMD_OFFSET, offset);
      fw.write(FW_MOVE_CONTROL, (from_host << 31) | 4096);
      for (int i = 0; i < 20000; i++) begin
        fw.read(FW_MOVE_STATUS, status);
        if (status[1]) break;
      end
    endtask

    // a move is done once its last write is issued, so the host copy
    // settles with the write responses
    task settle(hal_tb_region region);
      for (int i = 0; i < 2000 && (region.writes_pending > 0 || region.bytes_written < region.size); i++)
        @(posedge clk);
    endtask

    function bit buffer_matches(hal_tb_region region);
      for (int i = 0; i < 1024; i++)
        if (host_memory.get_dword(region.base + u64'(4 * i)) != pattern[i]) return 0;
      return 1;
    endfunction

    task buffer_check(string what, byte_q_t data, int offset);
      int differ = 0;
      for (int i = 0; i < 1024; i++) begin
        logic [31:0] value;
        fw.read(FW_MBX_BUFFER + FW_ADDR_W'(4 * i), value);
        if (value != {data[offset+4*i+3], data[offset+4*i+2], data[offset+4*i+1], data[offset+4*i]})
          differ++;
      end
      tb_check(differ == 0, $sformatf("%s: %0d buffer dwords differ from the host data", what, differ));
    endtask

    // vendor command of 16 KiB from a page-aligned PRP1 whose list starts
    // two slots before the end of its page: one entry, then the chain
    // pointer, moved offset bytes into the next list page
    task part(logic [7:0] opcode, bit from_host, int offset);
      string what = $sformatf("opcode %02h, pointer offset %0h", opcode, offset);
      hal_tb_cmd cmd = host.new_cmd(0, 0, opcode, what);
      hal_status_t chosen = status_generic(SC_INTERNAL_ERROR);
      logic [31:0] status;
      u64 next;
      int tag;
      host.build_data(cmd, 16384, from_host ? DIR_H2D : DIR_D2H, 0, FORM_AUTO_PRP, 4096 - 16);
      next = move_chain(cmd, 1, 3, offset);
      cmd.exp_status = chosen;
      watch(next, 4096);
      host.submit(cmd);
      fw_wait_command(tag);

      // offsets 4096 to 8191 use the entry before the pointer
      fw.write(FW_MOVE_TAG, tag);
      fw.write(FW_MOVE_TOTAL, 16384);
      move_wait(4096, from_host, status);
      tb_check(status[2:1] == 2'b01, $sformatf("%s: first move status %h, expected done", what,
                                               status));
      if (from_host) buffer_check(what, cmd.data, 4096);
      else begin
        settle(cmd.data_regions[1]);
        tb_check(buffer_matches(cmd.data_regions[1]), {what, ": first move data differs"});
      end

      // offsets 8192 to 12287 need the entry behind the pointer
      move_wait(8192, from_host, status);
      tb_check(status[2:1] == 2'b11, $sformatf("%s: second move status %h, expected done and error",
                                               what, status));
      check_no_read(what, next + u64'(offset));
      tb_check(cmd.data_regions[0].fetch_count == 0 && cmd.data_regions[0].bytes_written == 0,
               {what, ": offsets 0 to 4095 moved"});
      for (int i = 2; i < 4; i++)
        tb_check(cmd.data_regions[i].fetch_count == 0 && cmd.data_regions[i].bytes_written == 0 &&
                 cmd.data_regions[i].writes_pending == 0,
                 $sformatf("%s: data buffer %0d moved after the failed move", what, i));
      if (!from_host)
        tb_check(buffer_matches(cmd.data_regions[1]), {what, ": first move data changed"});

      fw.complete(tag, 0, chosen);
      host.wait_done(cmd);
      expect_status(what, chosen);
    endtask

    virtual task run();
      start_fn0();
      fw.service_on = 0;
      repeat (2000) @(posedge clk);
      for (int i = 0; i < 1024; i++) begin
        pattern[i] = hash32(64'hC2C2_0000 + u64'(i));
        fw.write(FW_MBX_BUFFER + FW_ADDR_W'(4 * i), pattern[i]);
      end
      fw.buffer_filled = 0;
      part(8'hC2, 0, 8);
      part(8'hC2, 0, 'h80);
      part(8'hC1, 1, 8);
      part(8'hC1, 1, 'h80);
      fw.service_on = 1;
      write_read(0, 1, 0, 7);
    endtask

  endclass

  function automatic hal_test select_walk_rules_test(string name);
    case (name)
      "prp_chain_offset": begin
        test_prp_chain_offset test = new();
        return test;
      end
      "fw_move_chain_offset": begin
        test_fw_move_chain_offset test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
