  class hal_tb_host;
    hal_tb_fn fns[NUM_FN];
    hal_tb_cq active_cqs[$];
    u64 next_address;
    u64 free_pages[$];
    int unsigned cmd_timeout = 400000;
    bit poll_on = 1;
    bit auto_head_doorbell = 1;
    longint unsigned completed;
    longint unsigned dropped;
    hal_status_t last_status;
    logic [31:0] last_dw0;
    byte_q_t last_buffer;
    hal_tb_cmd last_cmd;
    hal_tb_cmd history[$];
    bit keep_history = 0;
    // every Read, Write and Write Zeroes built on a namespace with metadata
    // gets PI fields and a metadata buffer
    bit pi_auto = 0;

    logic [NUM_FN-1:0] bme_o;
    logic [NUM_FN-1:0] msix_en_o;
    logic [NUM_FN-1:0] fmask_o;
    hal_tb_lite_knobs bar;

    function new();
      next_address = 64'h0000_0100_0000_0000;
      bme_o = '0;
      msix_en_o = '0;
      fmask_o = '0;
      bar = host_bar.knobs;
      for (int f = 0; f < NUM_FN; f++) begin
        fns[f] = new();
        fns[f].fn = f;
      end
    endfunction

    // pcie function state follows the fields above, the cq poller and the
    // command timer run every cycle
    task start();
      fork
        drive_function_state();
        poll_loop();
        watch_timeouts();
      join_none
    endtask

    task drive_function_state();
      forever begin
        pcie_bme = bme_o;
        pcie_msix_en = msix_en_o;
        pcie_msix_fmask = fmask_o;
        @(bme_o or msix_en_o or fmask_o);
      end
    endtask


    // host memory allocation

    function u64 alloc(u64 size, u64 align = 4096);
      u64 base = (next_address + align - 1) & ~(align - 1);
      next_address = base + ((size + 4095) & ~u64'(4095)) + 4096;
      return base;
    endfunction

    function u64 alloc_page(u64 page);
      if (page == 4096 && free_pages.size() > 64) begin
        int index = $urandom_range(free_pages.size() - 1);
        u64 base = free_pages[index];
        free_pages.delete(index);
        return base;
      end
      return alloc(page, page);
    endfunction

    function void free_page(u64 base, u64 page);
      host_memory.clear(base, page);
      if (page == 4096) free_pages.push_back(base);
    endfunction

    // registers

    function logic [BAR_ADDR_W-1:0] bar_address(int fn, int offset);
      return {fn[FN_W-1:0], offset[BAR_OFF_W-1:0]};
    endfunction

    task reg_write(int fn, int offset, logic [31:0] data);
      host_bar.write(bar_address(fn, offset), data);
    endtask

    task reg_read(int fn, int offset, output logic [31:0] data);
      host_bar.read(bar_address(fn, offset), data);
    endtask

    task reg_write_wait(int fn, int offset, logic [31:0] data);
      host_bar.write_wait(bar_address(fn, offset), data);
    endtask

    // msi-x

    task msix_setup(int fn, int vector, bit masked = 0);
      hal_tb_fn f = fns[fn];
      u64 address;
      logic [31:0] data = 32'hC0DE_0000 | (fn << 12) | vector;
      if (!f.msix_addr.exists(vector)) begin
        hal_tb_region region;
        address = alloc(16, 16);
        region = host_memory.add(address, 4, RG_MSIX, fn, $sformatf("msi-x fn %0d vector %0d", fn,
                                                                     vector));
        region.vector = vector;
        f.msix_addr[vector] = address;
        f.msix_region[vector] = region;
      end
      address = f.msix_addr[vector];
      f.msix_data[vector] = data;
      f.msix_masked[vector] = masked;
      reg_write(fn, 'h2000 + 16 * vector, address[31:0]);
      reg_write(fn, 'h2004 + 16 * vector, address[63:32]);
      reg_write(fn, 'h2008 + 16 * vector, data);
      reg_write(fn, 'h200C + 16 * vector, masked);
    endtask

    task msix_mask(int fn, int vector, bit masked);
      fns[fn].msix_masked[vector] = masked;
      reg_write(fn, 'h200C + 16 * vector, masked);
    endtask

    // queues

    function hal_tb_cq make_cq(int fn, int qid, u64 base, int entries, int vector, bit ien);
      hal_tb_cq cq = new();
      cq.fn = fn;
      cq.qid = qid;
      cq.base = base;
      cq.entries = entries;
      cq.vector = vector;
      cq.ien = ien;
      cq.phase = 1;
      cq.ctrl_phase = 1;
      cq.exists = 1;
      cq.slot_state = new[entries];
      host_memory.clear(base, entries * 16);
      cq.region = host_memory.add(base, entries * 16, RG_CQ, fn, $sformatf("fn %0d cq %0d", fn, qid));
      cq.region.cq = cq;
      fns[fn].cqs[qid] = cq;
      active_cqs.push_back(cq);
      return cq;
    endfunction

    function hal_tb_sq make_sq(int fn, int qid, u64 base, int entries, int cqid, int prio);
      hal_tb_sq sq = new();
      sq.fn = fn;
      sq.qid = qid;
      sq.base = base;
      sq.entries = entries;
      sq.cqid = cqid;
      sq.prio = prio;
      sq.exists = 1;
      sq.slots = new[entries];
      fns[fn].sqs[qid] = sq;
      return sq;
    endfunction

    function void forget_cq(hal_tb_cq cq);
      int found[$];
      cq.exists = 0;
      host_memory.remove(cq.region);
      found = active_cqs.find_first_index(x) with (x == cq);
      if (found.size() > 0) active_cqs.delete(found[0]);
    endfunction

    // a command dropped without completion, as after a reset or a deletion
    function void drop(hal_tb_cmd cmd);
      hal_tb_fn f = fns[cmd.fn];
      int key = (cmd.sqid << 16) | cmd.cid;
      if (f.outstanding.exists(key) && f.outstanding[key] == cmd) f.outstanding.delete(key);
      cmd.expect_no_cqe = 1;
      cmd.done = 1;
      model.fdp.unregister(cmd);
      dropped++;
      release_cmd(cmd);
    endfunction

    function void release_cmd(hal_tb_cmd cmd);
      u64 page = u64'(4096) << fns[cmd.fn].mps;
      foreach (cmd.regions[i]) host_memory.remove(cmd.regions[i]);
      hal_tb_sgl_pkg::sgl.release_(cmd);
      foreach (cmd.buffer_base[i]) if (cmd.buffer_len[i] == -1) free_page(cmd.buffer_base[i], page);
      cmd.regions.delete();
    endfunction

    // every queue and command of a function is gone, as after a controller reset
    function void forget_function(int fn);
      hal_tb_fn f = fns[fn];
      hal_tb_cmd pending[$];
      foreach (f.outstanding[key]) pending.push_back(f.outstanding[key]);
      foreach (pending[i]) drop(pending[i]);
      foreach (f.sqs[q]) begin
        foreach (f.sqs[q].slots[s]) if (f.sqs[q].slots[s] != null) host_memory.remove(f.sqs[q].slots[s]);
        f.sqs[q].exists = 0;
      end
      foreach (f.cqs[q]) if (f.cqs[q].exists) forget_cq(f.cqs[q]);
      f.sqs.delete();
      f.cqs.delete();
      f.enabled = 0;
      host_memory.forget_vectors(fn);
      model.reload_features(fn);
      if (fn == 0) model.hmb.reset_done();
    endfunction

    // requests not yet issued when function 0's reset starts are aborted,
    // or disabled when they are answered after its end
    function void hmb_reset_begin();
      model.hmb.reset_begin();
      hmb_port.widen(hmb_bit(HMB_ABORTED) | hmb_bit(HMB_DISABLED));
    endfunction

    // commands

    function hal_tb_cmd new_cmd(int fn, int sqid, logic [7:0] opcode, string name);
      hal_tb_cmd cmd = new();
      cmd.fn = fn;
      cmd.sqid = sqid;
      cmd.admin = (sqid == 0);
      cmd.name = name;
      cmd.sqe = '0;
      cmd.sqe.cdw0.opc = opcode;
      cmd.exp_status_known = 1;
      cmd.exp_status = STATUS_SUCCESS;
      cmd.dir = DIR_NONE;
      return cmd;
    endfunction

    // data buffer of a command: separate pages under prp, one block under sgl
    function void build_data(hal_tb_cmd cmd, int length, hal_dir_e dir, int offset = 0,
                                       data_form_e form = FORM_AUTO_PRP, int list_offset = 0,
                                       bit fill = 1);
      hal_tb_fn f = fns[cmd.fn];
      u64 page = u64'(4096) << f.mps;
      region_kind_e kind = (dir == DIR_D2H) ? RG_TO_HOST : RG_FROM_HOST;
      u64 segments[$];
      int seg_len[$];
      cmd.length = length;
      cmd.dir = dir;
      if (length == 0) return;
      if (form == FORM_SGL_LIST) begin
        hal_tb_sgl_pkg::sgl.build_random(cmd, length, dir, fill);
        return;
      end
      if (form == FORM_SGL_DATA) begin
        u64 base = alloc(u64'(length + offset), 4096) + u64'(offset);
        hal_sgl_desc_t sgl;
        segments.push_back(base);
        seg_len.push_back(length);
        sgl = '0;
        sgl.address = base;
        sgl.length = length;
        sgl.sgl_id = {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS};
        {cmd.sqe.dptr2, cmd.sqe.dptr1} = sgl;
        cmd.sqe.cdw0.psdt = 2'b01;
      end else begin
        int remaining = length;
        u64 first_page = alloc_page(page);
        int first_len = int'(page) - offset;
        u64 pages[$];
        cmd.buffer_base.push_back(first_page);
        cmd.buffer_len.push_back(-1);
        segments.push_back(first_page + u64'(offset));
        seg_len.push_back(remaining < first_len ? remaining : first_len);
        remaining -= seg_len[0];
        while (remaining > 0) begin
          u64 next_page = alloc_page(page);
          cmd.buffer_base.push_back(next_page);
          cmd.buffer_len.push_back(-1);
          pages.push_back(next_page);
          segments.push_back(next_page);
          seg_len.push_back(remaining < int'(page) ? remaining : int'(page));
          remaining -= seg_len[$];
        end
        cmd.sqe.dptr1 = first_page + u64'(offset);
        if (pages.size() == 1) cmd.sqe.dptr2 = pages[0];
        else if (pages.size() > 1) begin
          // list pages, chained through the last entry of a full page
          int index = 0;
          u64 list_page = alloc_page(page);
          u64 slot = list_page + u64'(list_offset);
          cmd.buffer_base.push_back(list_page);
          cmd.buffer_len.push_back(-1);
          cmd.sqe.dptr2 = slot;
          while (index < pages.size()) begin
            u64 page_end = list_page + page;
            int capacity = int'((page_end - slot) / 8);
            int left = pages.size() - index;
            int take = (left <= capacity) ? left : capacity - 1;
            u64 region_end;
            for (int i = 0; i < take; i++) host_memory.put_qword(slot + u64'(8 * i), pages[index+i]);
            index += take;
            region_end = (index < pages.size()) ? page_end : slot + u64'(8 * take);
            cmd.regions.push_back(host_memory.add(slot, page_end - slot, RG_LIST, cmd.fn,
                                                  $sformatf("%s list", cmd.describe())));
            cmd.regions[$].cmd = cmd;
            if (index < pages.size()) begin
              u64 chained = alloc_page(page);
              cmd.buffer_base.push_back(chained);
              cmd.buffer_len.push_back(-1);
              host_memory.put_qword(slot + u64'(8 * take), chained);
              list_page = chained;
              slot = chained;
            end
          end
        end
      end
      cmd.data.delete();
      foreach (segments[i]) begin
        hal_tb_region region = host_memory.add(segments[i], seg_len[i], kind, cmd.fn,
                                               $sformatf("%s data %0d", cmd.describe(), i));
        region.cmd = cmd;
        cmd.regions.push_back(region);
        cmd.data_regions.push_back(region);
        if (dir == DIR_H2D && fill) begin
          for (int b = 0; b < seg_len[i]; b += 4) begin
            logic [31:0] word = $urandom();
            for (int k = 0; k < 4 && b + k < seg_len[i]; k++) begin
              host_memory.put_byte(segments[i] + u64'(b + k), word[8*k+:8]);
              cmd.data.push_back(word[8*k+:8]);
            end
          end
        end
      end
    endfunction

    function byte_q_t buffer_bytes(hal_tb_cmd cmd);
      byte_q_t bytes;
      foreach (cmd.data_regions[i])
        for (u64 a = 0; a < cmd.data_regions[i].size; a++)
          bytes.push_back(host_memory.get_byte(cmd.data_regions[i].base + a));
      return bytes;
    endfunction

    // expectation of an i/o command from the model
    function void expect_io(hal_tb_cmd cmd);
      model.expect_cmd(cmd, fns[cmd.fn].mps, model.fdp.current());
    endfunction

    task submit(hal_tb_cmd cmd, bit ring = 1);
      hal_tb_fn f = fns[cmd.fn];
      hal_tb_sq sq;
      int key;
      int waited = 0;
      if (!f.sqs.exists(cmd.sqid)) begin
        tb_error($sformatf("submit to missing sq: %s", cmd.describe()));
        return;
      end
      sq = f.sqs[cmd.sqid];
      while (sq.free_slots() == 0) begin
        @(posedge clk);
        if (++waited > cmd_timeout) begin
          tb_error($sformatf("fn %0d sq %0d stayed full", cmd.fn, cmd.sqid));
          return;
        end
      end
      if (!f.next_cid.exists(cmd.sqid)) f.next_cid[cmd.sqid] = 0;
      do begin
        key = (cmd.sqid << 16) | f.next_cid[cmd.sqid];
        f.next_cid[cmd.sqid]++;
      end while (f.outstanding.exists(key));
      cmd.cid = key[15:0];
      cmd.sqe.cdw0.cid = cmd.cid;
      cmd.cqid = sq.cqid;
      cmd.sq_slot = sq.tail;
      cmd.sq_seq = sq.tail_abs;
      cmd.submit_cycle = cycle;
      model.fdp.register(cmd);
      host_memory.put_entry(sq.base + u64'(64 * sq.tail), cmd.sqe, 64);
      if (sq.slots[sq.tail] != null) host_memory.remove(sq.slots[sq.tail]);
      sq.slots[sq.tail] = host_memory.add(sq.base + u64'(64 * sq.tail), 64, RG_SQE, cmd.fn,
                                          $sformatf("fn %0d sq %0d slot %0d", cmd.fn, cmd.sqid,
                                                    sq.tail));
      sq.slots[sq.tail].cmd = cmd;
      f.outstanding[key] = cmd;
      sq.outstanding++;
      sq.tail = (sq.tail + 1) % sq.entries;
      sq.tail_abs++;
      if (keep_history) history.push_back(cmd);
      tb_debug($sformatf("submit %s slot %0d", cmd.describe(), cmd.sq_slot));
      if (ring) ring_sq(cmd.fn, cmd.sqid);
    endtask

    function void mark_doorbelled(hal_tb_sq sq, int upto);
      for (int s = 0; s < sq.entries; s++)
        if (sq.slots[s] != null && sq.slots[s].cmd != null && !sq.slots[s].cmd.done &&
            ((s - sq.head + sq.entries) % sq.entries) < ((upto - sq.head + sq.entries) % sq.entries))
          sq.slots[s].doorbelled = 1;
    endfunction

    task ring_sq(int fn, int sqid);
      hal_tb_sq sq = fns[fn].sqs[sqid];
      mark_doorbelled(sq, sq.tail);
      reg_write(fn, 'h1000 + 8 * sqid, sq.tail);
    endtask

    task ring_cq(hal_tb_cq cq);
      for (int s = 0; s < cq.entries; s++) if (cq.slot_state[s] == 2) cq.slot_state[s] = 0;
      cq.unrung = 0;
      reg_write(cq.fn, 'h1004 + 8 * cq.qid, cq.head);
    endtask

    task wait_done(hal_tb_cmd cmd, int limit = 0);
      int waited = 0;
      if (limit == 0) limit = cmd_timeout;
      while (!cmd.done && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (!cmd.done) tb_error($sformatf("no completion for %s after %0d cycles", cmd.describe(), limit));
      last_cmd = cmd;
      last_status = cmd.cqe.status;
      last_dw0 = cmd.cqe.dw0;
    endtask

    task run(hal_tb_cmd cmd);
      submit(cmd);
      wait_done(cmd);
    endtask

    // completion processing

    function void check_data(hal_tb_cmd cmd);
      bit success = (cmd.cqe.status == STATUS_SUCCESS);
      int ns;
      int lbads;
      u64 base;
      if (!(cmd.sqe.cdw0.opc inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) || cmd.admin)
        return;
      if (cmd.nsid < 1 || cmd.nsid > NUM_NS) return;
      ns = cmd.nsid - 1;
      lbads = model.ns[ns].lbads;
      base = cmd.slba << lbads;
      case (cmd.sqe.cdw0.opc)
        OPC_IO_READ:
        if (success && cmd.check_read_data) begin
          int mismatches = 0;
          foreach (cmd.data[i]) begin
            u64 address = base + u64'(i);
            if (model.unknown.exists(hal_tb_media::key(ns, address))) continue;
            if (cmd.data[i] !== model.golden.get_byte(ns, address)) begin
              if (mismatches == 0)
                tb_error($sformatf("%s: data byte %0d is %h, expected %h", cmd.describe(), i,
                                   cmd.data[i], model.golden.get_byte(ns, address)));
              mismatches++;
            end
          end
          check_count++;
          if (mismatches > 1) tb_error($sformatf("%s: %0d bytes differ", cmd.describe(), mismatches));
          foreach (cmd.data_regions[i])
            tb_check(cmd.data_regions[i].bytes_written >= cmd.data_regions[i].size,
                     $sformatf("%s: buffer %0d got %0d of %0d bytes", cmd.describe(), i,
                               cmd.data_regions[i].bytes_written, cmd.data_regions[i].size));
        end
        OPC_IO_WRITE:
        if (success) begin
          model.golden_write(ns, base, cmd.data);
          model.golden_known(ns, base, cmd.data.size());
        end else model.golden_unknown(ns, base, u64'(cmd.length));
        OPC_IO_WRITE_ZEROES: begin
          u64 length = (u64'(cmd.sqe.cdw12[15:0]) + 1) << lbads;
          if (success) begin
            model.golden.zero(ns, base, length);
            model.golden_known(ns, base, length);
          end else model.golden_unknown(ns, base, length);
        end
        default: ;
      endcase
    endfunction

    // a placed command that succeeded reached the back end, and a status
    // transfer put exactly its length into the host buffer
    function void check_placement(hal_tb_cmd cmd);
      logic [7:0] opc = cmd.sqe.cdw0.opc;
      bit ruh = (cmd.sqe.cdw10[7:0] == IO_MGMT_MO_RUH);
      model.fdp.unregister(cmd);
      if (cmd.cqe.status != STATUS_SUCCESS) return;
      if (opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES} || (opc == OPC_IO_MGMT_SEND && ruh))
        tb_check(cmd.fdp_be_seen, $sformatf("%s: completed with success but never reached the back end",
                                            cmd.describe()));
      if (opc == OPC_IO_MGMT_RECV && ruh) begin
        u64 written = 0;
        foreach (cmd.data_regions[i]) written += cmd.data_regions[i].bytes_written;
        tb_check(written == u64'(cmd.length), $sformatf("%s: %0d bytes written for a transfer of %0d",
                                                        cmd.describe(), written, cmd.length));
        model.fdp_check_status_data(cmd);
      end
    endfunction

    function void process_entry(hal_tb_cq cq, hal_cqe_t cqe);
      hal_tb_fn f = fns[cq.fn];
      int key = (int'(cqe.sqid) << 16) | cqe.cid;
      hal_tb_cmd cmd;
      hal_tb_sq sq;
      if (!f.outstanding.exists(key)) begin
        tb_error($sformatf("fn %0d cq %0d: completion for no outstanding command: sq %0d cid %0d %s",
                           cq.fn, cq.qid, cqe.sqid, cqe.cid, status_text(cqe.status)));
        return;
      end
      cmd = f.outstanding[key];
      f.outstanding.delete(key);
      cmd.cqe = cqe;
      cmd.done = 1;
      cmd.done_cycle = cycle;
      completed++;
      cmd.done_order = completed;
      tb_debug($sformatf("complete %s: %s dw0 %h sqhd %0d", cmd.describe(), status_text(cqe.status),
                         cqe.dw0, cqe.sqhd));
      tb_check(cmd.cqid == cq.qid, $sformatf("%s completed on cq %0d, expected cq %0d",
                                             cmd.describe(), cq.qid, cmd.cqid));
      if (cmd.expect_no_cqe) tb_error($sformatf("%s: completion not expected", cmd.describe()));
      model.fdp_settle(cmd);
      if (!cmd.exp_status_any && cmd.exp_status_known)
        tb_check(cqe.status == cmd.exp_status || (cmd.exp_alt_valid && cqe.status == cmd.exp_status_alt),
                 $sformatf("%s: status %s, expected %s", cmd.describe(),
                                                         status_text(cqe.status),
                                                         status_text(cmd.exp_status)));
      if (cmd.exp_dw0_valid && cqe.status == cmd.exp_status)
        tb_check(cqe.dw0 == cmd.exp_dw0, $sformatf("%s: dw0 %h, expected %h", cmd.describe(),
                                                   cqe.dw0, cmd.exp_dw0));
      if (cmd.no_host_access) begin
        foreach (cmd.regions[i])
          tb_check(cmd.regions[i].fetch_count == 0 && cmd.regions[i].bytes_written == 0 &&
                   cmd.regions[i].writes_pending == 0,
                   $sformatf("%s: failed command touched host buffer %s", cmd.describe(),
                             cmd.regions[i].name));
      end
      // sq head: within the submitted entries and past this command
      if (f.sqs.exists(cmd.sqid) && f.sqs[cmd.sqid].exists) begin
        sq = f.sqs[cmd.sqid];
        if (cqe.sqhd >= sq.entries) tb_error($sformatf("%s: sqhd %0d", cmd.describe(), cqe.sqhd));
        else begin
          longint unsigned moved = (int'(cqe.sqhd) - sq.head + sq.entries) % sq.entries;
          longint unsigned new_head = sq.head_abs + moved;
          if (new_head > sq.tail_abs)
            tb_error($sformatf("%s: sqhd %0d beyond the tail %0d", cmd.describe(), cqe.sqhd, sq.tail));
          else if (new_head <= cmd.sq_seq)
            tb_error($sformatf("%s: sqhd %0d does not pass slot %0d", cmd.describe(), cqe.sqhd,
                               cmd.sq_slot));
          else begin
            while (sq.head != int'(cqe.sqhd)) begin
              hal_tb_region slot = sq.slots[sq.head];
              if (slot != null && !slot.landed)
                tb_error($sformatf("sqhd %0d passes %s before its fetch landed", cqe.sqhd, slot.name));
              if (slot != null) host_memory.remove(slot);
              sq.slots[sq.head] = null;
              sq.head = (sq.head + 1) % sq.entries;
            end
            sq.head_abs = new_head;
          end
        end
        sq.outstanding--;
      end
      if (cmd.dir == DIR_D2H) cmd.data = buffer_bytes(cmd);
      check_data(cmd);
      pi_check.completed(cmd);
      if (cmd.fdp_track) check_placement(cmd);
      release_cmd(cmd);
    endfunction

    task poll_cq(hal_tb_cq cq);
      int count = 0;
      while (cq.exists && count < cq.entries) begin
        logic [127:0] raw = host_memory.get_entry(cq.base + u64'(16 * cq.head), 16);
        hal_cqe_t cqe = raw;
        if (cqe.phase != cq.phase) break;
        if (cq.slot_state[cq.head] != 1)
          tb_error($sformatf("fn %0d cq %0d slot %0d has a new phase but no write was seen", cq.fn,
                             cq.qid, cq.head));
        process_entry(cq, cqe);
        cq.slot_state[cq.head] = 2;
        cq.head = (cq.head + 1) % cq.entries;
        if (cq.head == 0) cq.phase = !cq.phase;
        cq.unrung++;
        count++;
      end
      if (cq.unrung > 0 && cq.hold_doorbell == 0 && auto_head_doorbell) ring_cq(cq);
    endtask

    task poll_all();
      hal_tb_cq cqs[$] = active_cqs;
      foreach (cqs[i]) poll_cq(cqs[i]);
    endtask

    task poll_loop();
      forever begin
        @(posedge clk);
        if (rst_n && poll_on) poll_all();
      end
    endtask

    // commands that wait too long
    task watch_timeouts();
      forever begin
        repeat (1024) @(posedge clk);
        foreach (fns[f])
          foreach (fns[f].outstanding[key]) begin
            automatic hal_tb_cmd cmd = fns[f].outstanding[key];
            if (cycle > cmd.submit_cycle + cmd_timeout && !cmd.expect_no_cqe && cmd.done_cycle == 0) begin
              tb_error($sformatf("%s: no completion %0d cycles after submission", cmd.describe(),
                                 cycle - cmd.submit_cycle));
              cmd.done_cycle = 1;
            end
          end
      end
    endtask

    function int outstanding_count(int fn = -1);
      int count = 0;
      foreach (fns[f]) if (fn < 0 || fn == f) count += fns[f].outstanding.num();
      return count;
    endfunction

    task wait_idle(int limit = 0);
      int waited = 0;
      if (limit == 0) limit = cmd_timeout;
      while (outstanding_count() != 0 && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (outstanding_count() != 0) begin
        int shown = 0;
        tb_error($sformatf("%0d commands still outstanding", outstanding_count()));
        foreach (fns[f])
          foreach (fns[f].outstanding[key])
            if (shown++ < 10) $display("  outstanding: %s", fns[f].outstanding[key].describe());
      end
    endtask

    // controller state

    task enable(int fn, int asq_entries = 32, int acq_entries = 32, int mps = 0,
                          int ams = 0, bit expect_ready = 1, int limit = 20000);
      hal_tb_fn f = fns[fn];
      u64 page = u64'(4096) << mps;
      u64 asq = alloc(asq_entries * 64, page);
      u64 acq = alloc(acq_entries * 16, page);
      logic [31:0] csts;
      hal_tb_cq cq;
      f.mps = mps;
      f.ams = ams;
      bme_o[fn] = 1'b1;
      msix_en_o[fn] = 1'b1;
      for (int v = 0; v < model.fc[fn].vec_count; v++) msix_setup(fn, v);
      cq = make_cq(fn, 0, acq, acq_entries, 0, 1);
      void'(make_sq(fn, 0, asq, asq_entries, 0, 0));
      reg_write(fn, REG_AQA, ((acq_entries - 1) << 16) | (asq_entries - 1));
      reg_write(fn, REG_ASQ_LO, asq[31:0]);
      reg_write(fn, REG_ASQ_HI, asq[63:32]);
      reg_write(fn, REG_ACQ_LO, acq[31:0]);
      reg_write(fn, REG_ACQ_HI, acq[63:32]);
      model.load_features(fn);
      reg_write(fn, REG_CC, (4 << 20) | (6 << 16) | (ams << 11) | (mps << 7) | 1);
      csts = 0;
      for (int i = 0; i < limit / 8 && !csts[0] && !csts[1]; i++) begin
        repeat (4) @(posedge clk);
        reg_read(fn, REG_CSTS, csts);
      end
      if (expect_ready) begin
        tb_check(csts[0] == 1'b1 && csts[1] == 1'b0,
                 $sformatf("fn %0d not ready after enable: CSTS %h", fn, csts));
        f.enabled = 1;
      end
    endtask

    task disable_fn(int fn, int limit = 200000);
      logic [31:0] csts;
      logic [31:0] cc;
      reg_read(fn, REG_CC, cc);
      reg_write(fn, REG_CC, cc & ~32'h1);
      if (fn == 0) hmb_reset_begin();
      csts = 1;
      for (int i = 0; i < limit / 8 && csts[0]; i++) begin
        repeat (4) @(posedge clk);
        reg_read(fn, REG_CSTS, csts);
      end
      tb_check(csts[0] == 1'b0, $sformatf("fn %0d still ready after CC.EN cleared", fn));
      forget_function(fn);
    endtask

    task shutdown(int fn, int shn = 1, int limit = 200000);
      logic [31:0] csts;
      logic [31:0] cc;
      reg_read(fn, REG_CC, cc);
      reg_write(fn, REG_CC, (cc & ~32'hC000) | (shn << 14));
      csts = 0;
      for (int i = 0; i < limit / 8 && csts[3:2] != 2'b10; i++) begin
        repeat (4) @(posedge clk);
        reg_read(fn, REG_CSTS, csts);
      end
      tb_check(csts[3:2] == 2'b10, $sformatf("fn %0d shutdown not complete: CSTS %h", fn, csts));
    endtask

    task flr(int fn, int limit = 200000);
      int waited = 0;
      pcie_flr[fn] = 1'b1;
      if (fn == 0) hmb_reset_begin();
      while (!pcie_flr_done[fn] && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      tb_check(pcie_flr_done[fn] == 1'b1, $sformatf("fn %0d FLR never done", fn));
      @(posedge clk);
      pcie_flr[fn] = 1'b0;
      @(posedge clk);
      forget_function(fn);
      fns[fn].msix_addr.delete();
    endtask

    // admin commands

    task create_cq(int fn, int qid, int entries, int vector = -1, bit ien = 1,
                             bit pc = 1, int offset = 0);
      hal_tb_fn f = fns[fn];
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_CREATE_CQ, $sformatf("create cq %0d", qid));
      u64 page = u64'(4096) << f.mps;
      u64 base = alloc(entries * 16 + offset, page) + u64'(offset);
      if (vector < 0) vector = (model.fc[fn].vec_count > 1) ? 1 + (qid - 1) % (model.fc[fn].vec_count - 1) : 0;
      cmd.sqe.dptr1 = base;
      cmd.sqe.cdw10 = ((entries - 1) << 16) | qid;
      cmd.sqe.cdw11 = (vector << 16) | (ien << 1) | pc;
      if (qid == 0 || qid > model.fc[fn].cq_count || (f.cqs.exists(qid) && f.cqs[qid].exists))
        cmd.exp_status = status_specific(SC_INVALID_QUEUE_ID);
      else if (entries - 1 == 0 || entries - 1 > 4095)
        cmd.exp_status = status_specific(SC_INVALID_QUEUE_SIZE);
      else if (!pc) cmd.exp_status = status_generic(SC_INVALID_FIELD);
      else if (vector >= model.fc[fn].vec_count)
        cmd.exp_status = status_specific(SC_INVALID_INT_VECTOR);
      else if (base % page != 0) cmd.exp_status = status_generic(SC_PRP_OFFSET_INVALID);
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      run(cmd);
      if (cmd.cqe.status == STATUS_SUCCESS && cmd.exp_status == STATUS_SUCCESS)
        void'(make_cq(fn, qid, base, entries, vector, ien));
    endtask

    task create_sq(int fn, int qid, int entries, int cqid, int prio = 0, bit pc = 1);
      hal_tb_fn f = fns[fn];
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_CREATE_SQ, $sformatf("create sq %0d", qid));
      u64 page = u64'(4096) << f.mps;
      u64 base = alloc(entries * 64, page);
      cmd.sqe.dptr1 = base;
      cmd.sqe.cdw10 = ((entries - 1) << 16) | qid;
      cmd.sqe.cdw11 = (cqid << 16) | (prio << 1) | pc;
      if (qid == 0 || qid > model.fc[fn].sq_count || (f.sqs.exists(qid) && f.sqs[qid].exists))
        cmd.exp_status = status_specific(SC_INVALID_QUEUE_ID);
      else if (entries - 1 == 0 || entries - 1 > 4095)
        cmd.exp_status = status_specific(SC_INVALID_QUEUE_SIZE);
      else if (!pc) cmd.exp_status = status_generic(SC_INVALID_FIELD);
      else if (cqid == 0 || !f.cqs.exists(cqid) || !f.cqs[cqid].exists)
        cmd.exp_status = status_specific(SC_CQ_INVALID);
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      run(cmd);
      if (cmd.cqe.status == STATUS_SUCCESS && cmd.exp_status == STATUS_SUCCESS)
        void'(make_sq(fn, qid, base, entries, cqid, prio));
    endtask

    task delete_sq(int fn, int qid);
      hal_tb_fn f = fns[fn];
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_DELETE_SQ, $sformatf("delete sq %0d", qid));
      cmd.sqe.cdw10 = qid;
      if (qid == 0 || !f.sqs.exists(qid) || !f.sqs[qid].exists)
        cmd.exp_status = status_specific(SC_INVALID_QUEUE_ID);
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      run(cmd);
      if (cmd.cqe.status == STATUS_SUCCESS && cmd.exp_status == STATUS_SUCCESS) begin
        hal_tb_sq sq = f.sqs[qid];
        hal_tb_cmd left[$];
        poll_all();
        foreach (f.outstanding[key]) if (f.outstanding[key].sqid == qid) left.push_back(f.outstanding[key]);
        foreach (left[i]) begin
          tb_debug($sformatf("dropped by deletion: %s", left[i].describe()));
          drop(left[i]);
        end
        foreach (sq.slots[s]) if (sq.slots[s] != null) host_memory.remove(sq.slots[s]);
        sq.exists = 0;
        f.sqs.delete(qid);
      end
    endtask

    task delete_cq(int fn, int qid);
      hal_tb_fn f = fns[fn];
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_DELETE_CQ, $sformatf("delete cq %0d", qid));
      bit used = 0;
      cmd.sqe.cdw10 = qid;
      foreach (f.sqs[s]) if (f.sqs[s].exists && f.sqs[s].cqid == qid && s != 0) used = 1;
      if (qid == 0 || !f.cqs.exists(qid) || !f.cqs[qid].exists)
        cmd.exp_status = status_specific(SC_INVALID_QUEUE_ID);
      else if (used) cmd.exp_status = status_specific(SC_INVALID_QUEUE_DELETION);
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      run(cmd);
      if (cmd.cqe.status == STATUS_SUCCESS && cmd.exp_status == STATUS_SUCCESS) begin
        forget_cq(f.cqs[qid]);
        f.cqs.delete(qid);
      end
    endtask

    function bit has_io_queues(int fn);
      foreach (fns[fn].sqs[q]) if (q != 0 && fns[fn].sqs[q].exists) return 1;
      foreach (fns[fn].cqs[q]) if (q != 0 && fns[fn].cqs[q].exists) return 1;
      return 0;
    endfunction

    task set_features(int fn = 0, logic [7:0] fid = 0, logic [31:0] cdw11 = 0, bit sv = 0,
                                logic [2047:0] buf_ = '0);
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_SET_FEATURES, $sformatf("set features %02h", fid));
      hal_status_t status;
      logic [31:0] dw0;
      bit dw0_known;
      bit save_event;
      cmd.sqe.cdw10 = (sv << 31) | fid;
      cmd.sqe.cdw11 = cdw11;
      if (fid == FID_APST) begin
        byte_q_t bytes;
        build_data(cmd, 256, DIR_H2D, 0, FORM_AUTO_PRP, 0, 0);
        for (int i = 0; i < 256; i++) begin
          host_memory.put_byte(cmd.sqe.dptr1 + u64'(i), buf_[8*i+:8]);
          cmd.data.push_back(buf_[8*i+:8]);
        end
      end
      if (hal_tb_model::hardware_fid(fid)) begin
        model.set_feature(fn, fid, sv, cdw11, has_io_queues(fn), status, dw0, dw0_known, save_event);
        cmd.exp_status = status;
        cmd.exp_dw0 = dw0;
        cmd.exp_dw0_valid = dw0_known;
        if (fid == FID_APST && status == STATUS_SUCCESS)
          for (int i = 0; i < 32; i++) model.apst_cur[i] = buf_[64*i+:64];
      end
      run(cmd);
    endtask

    task get_features(int fn = 0, logic [7:0] fid = 0, int sel = 0, logic [31:0] cdw11 = 0);
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_GET_FEATURES, $sformatf("get features %02h sel %0d", fid,
                                                                       sel));
      hal_status_t status;
      logic [31:0] dw0;
      bit dw0_known;
      cmd.sqe.cdw10 = (sel << 8) | fid;
      cmd.sqe.cdw11 = cdw11;
      if (fid == FID_APST) build_data(cmd, 256, DIR_D2H);
      if (hal_tb_model::hardware_fid(fid)) begin
        model.get_feature(fn, fid, sel, cdw11, status, dw0, dw0_known);
        cmd.exp_status = status;
        cmd.exp_dw0 = dw0;
        cmd.exp_dw0_valid = dw0_known;
      end
      submit(cmd);
      wait_done(cmd);
      last_buffer = cmd.data;
    endtask

    // host memory buffer of function 0

    // one region per entry, each at a page of the given mps; the list sits
    // list_offset bytes into its page and the regions stay closed until an
    // enable opens them
    function hal_tb_hmb_list hmb_list(int mps, int unsigned pages[$], int list_offset = 0,
                                      bit fill = 1);
      hal_tb_hmb_list list = new();
      u64 page = u64'(4096) << mps;
      list.mps = mps;
      list.list_addr = alloc(HMB_LIST_BYTES + list_offset, 4096) + u64'(list_offset);
      foreach (pages[i]) begin
        hmb_desc_t d;
        u64 size = u64'(pages[i]) * page;
        d.badd = alloc(size, page);
        d.bsize = pages[i];
        list.descs.push_back(d);
        list.regions.push_back(host_memory.add(d.badd, size, RG_HMB, 0,
                                               $sformatf("buffer descriptor %0d", i)));
        if (fill && size <= 65536)
          for (u64 a = 0; a < size; a += 64)
            host_memory.put_line(d.badd + a, hal_tb_media::fresh_line((d.badd + a) >> 6), '1);
      end
      list.store();
      return list;
    endfunction

    // set features 0dh, submitted with the model's prediction; hsize and
    // count of -1 are taken from the list, and address_bits go into bits
    // 3:0 of the list address, which the block ignores
    task hmb_set_submit(output hal_tb_cmd cmd, input int fn, bit ehm, hal_tb_hmb_list list = null,
                        bit mr = 0, bit hmnare = 0, bit sv = 0, longint hsize = -1,
                        longint count = -1, logic [3:0] address_bits = 0);
      hal_status_t status;
      bit list_read;
      logic [63:0] list_addr = (list != null) ? list.list_addr : 64'h0;
      logic [31:0] cdw12 = (hsize >= 0) ? hsize[31:0] : ((list != null) ? list.hsize() : 0);
      logic [31:0] cdw15 = (count >= 0) ? count[31:0] : ((list != null) ? list.descs.size() : 0);
      int mps = (list != null) ? list.mps : fns[0].mps;
      cmd = new_cmd(fn, 0, OPC_ADM_SET_FEATURES, $sformatf("set features 0d ehm %0d", ehm));
      cmd.sqe.cdw10 = (sv << 31) | FID_HMB;
      cmd.sqe.cdw11 = {29'h0, hmnare, mr, ehm};
      cmd.sqe.cdw12 = cdw12;
      cmd.sqe.cdw13 = {list_addr[31:4], address_bits};
      cmd.sqe.cdw14 = list_addr[63:32];
      cmd.sqe.cdw15 = cdw15;
      status = model.hmb.set_status(fn, sv, cmd.sqe.cdw11, cdw12, cmd.sqe.cdw13, cmd.sqe.cdw14,
                                    cdw15, mps, bme_o[0], list_read);
      if (mps != fns[0].mps && fn == 0)
        tb_error($sformatf("buffer list built for mps %0d while CC.MPS is %0d", mps, fns[0].mps));
      cmd.exp_status = status;
      cmd.exp_dw0 = 0;
      cmd.exp_dw0_valid = 1;
      cmd.no_host_access = 1;
      if (list_read) begin
        int bytes = HMB_DESC_BYTES * ((cdw15 > HMB_DESCS) ? HMB_DESCS : int'(cdw15));
        model.hmb.list_region = host_memory.add(list_addr & ~64'hF, bytes, RG_HMB_LIST, 0,
                                                "buffer list");
      end
      if (status == STATUS_SUCCESS && ehm && fn == 0 && list != null) begin
        model.hmb.activate_buffer(0);
        model.hmb.buffer_regions = list.regions;
      end
      if (fn == 0) model.hmb.set_submitted(cmd.sqe.cdw11, status, list_read);
      tb_debug($sformatf("buffer set ehm %0d mr %0d hsize %0d count %0d: expect %s", ehm, mr, cdw12,
                         cdw15, status_text(status)));
      submit(cmd);
    endtask

    task hmb_set_finish(hal_tb_cmd cmd, int limit = 0);
      bit releasing = (model.hmb.phase == HMB_RELEASE_WAIT);
      wait_done(cmd, limit);
      if (!cmd.done || cmd.fn != 0) return;
      if (!cmd.sqe.cdw11[0] && cmd.exp_status == STATUS_SUCCESS &&
          model.hmb.phase == HMB_RELEASE_WAIT && releasing)
        tb_error("buffer disable completed before firmware released the buffer");
      model.hmb.set_completed(cmd.sqe.cdw11, cmd.cqe.status);
      if (cmd.sqe.cdw11[0] && cmd.cqe.status == STATUS_SUCCESS && !model.hmb.last_returned)
        hmb_port.forget_contents();
    endtask

    task hmb_set(int fn, bit ehm, hal_tb_hmb_list list = null, bit mr = 0, bit hmnare = 0,
                 bit sv = 0, longint hsize = -1, longint count = -1);
      hal_tb_cmd cmd;
      hmb_set_submit(cmd, fn, ehm, list, mr, hmnare, sv, hsize, count);
      hmb_set_finish(cmd);
    endtask

    // get features 0dh into a 4 KiB buffer offset bytes into its first page
    task hmb_get(int fn, int sel, int offset = 0);
      hal_tb_cmd cmd = new_cmd(fn, 0, OPC_ADM_GET_FEATURES, $sformatf("get features 0d sel %0d", sel));
      logic [31:0] dw0;
      logic [7:0] want[];
      hal_status_t status;
      int bad = 0;
      cmd.sqe.cdw10 = (sel << 8) | FID_HMB;
      build_data(cmd, 4096, DIR_D2H, offset);
      status = model.hmb.get_status(fn, sel, dw0, want);
      cmd.exp_status = status;
      cmd.exp_dw0 = dw0;
      cmd.exp_dw0_valid = 1;
      cmd.no_host_access = (status != STATUS_SUCCESS);
      run(cmd);
      last_buffer = cmd.data;
      if (status != STATUS_SUCCESS || cmd.cqe.status != STATUS_SUCCESS) return;
      tb_check(cmd.data.size() == 4096, $sformatf("%s: %0d bytes", cmd.describe(), cmd.data.size()));
      foreach (cmd.data[i])
        if (i < 4096 && cmd.data[i] !== want[i]) begin
          if (bad == 0)
            tb_error($sformatf("%s offset %0d: attributes byte %0d is %h, expected %h", cmd.describe(),
                               offset, i, cmd.data[i], want[i]));
          bad++;
        end
    endtask

    // i/o commands

    function hal_tb_cmd io_cmd(int fn, int sqid, logic [7:0] opcode, u64 slba, int nlb,
                                         int nsid = 1, int offset = 0,
                                         data_form_e form = FORM_AUTO_PRP, int list_offset = 0);
      hal_tb_cmd cmd = new_cmd(fn, sqid, opcode, $sformatf("io %02h lba %0d", opcode, slba));
      int length;
      cmd.sqe.nsid = nsid;
      cmd.nsid = nsid;
      cmd.slba = slba;
      cmd.nlb = nlb;
      if (opcode != OPC_IO_DSM) begin
        cmd.sqe.cdw10 = slba[31:0];
        cmd.sqe.cdw11 = slba[63:32];
        cmd.sqe.cdw12 = nlb;
      end else cmd.sqe.cdw10 = nlb;
      length = model.transfer_length(cmd.sqe);
      case (opcode)
        OPC_IO_READ: begin
          build_data(cmd, length, DIR_D2H, offset, form, list_offset);
          cmd.check_read_data = 1;
        end
        OPC_IO_WRITE, OPC_IO_DSM: build_data(cmd, length, DIR_H2D, offset, form, list_offset);
        default: ;
      endcase
      expect_io(cmd);
      if (pi_auto) pi_check.apply_auto(cmd);
      return cmd;
    endfunction

    // random traffic: each function owns its own 256 windows of 256 blocks, so
    // commands in flight never overlap
    int window_next[NUM_FN];
    int random_error_pct = 0;
    int random_sgl_pct = 10;
    int random_list_pct = 0;
    int random_big_pct = 10;
    // placement mix: placed writes, of those an invalid identifier, status
    // reads and handle updates
    int random_placed_pct = 0;
    int random_invalid_pid_pct = 20;
    int random_status_pct = 0;
    int random_update_pct = 0;
    // Read, Write and Write Zeroes moved to a namespace of the same block
    // size with PI (nsid 3 to 8) or metadata alone (11 and 12), with random
    // PI fields
    int random_pi_pct = 0;

    // an identifier of the namespace under the current configuration
    function logic [PID_W-1:0] random_pid(int nsid, bit valid);
      hal_tb_fdp_ver ver = model.fdp.current();
      int handle_bits = PID_W - ver.rgif;
      int handles = (handle_bits >= 16) ? 65536 : (1 << handle_bits);
      int groups = 1 << ver.rgif;
      int nph = ver.nph[nsid-1];
      int g = (ver.nrg > 0) ? $urandom_range(ver.nrg - 1) : 0;
      int h = (nph > 0) ? $urandom_range(nph - 1) : 0;
      if (!valid) begin
        if (nph < handles && (ver.nrg >= groups || $urandom_range(1)))
          h = nph + $urandom_range((handles - nph - 1 < 8) ? handles - nph - 1 : 8);
        else if (ver.nrg < groups) g = $urandom_range(groups - 1, ver.nrg);
      end
      return PID_W'((longint'(g) << handle_bits) | longint'(h));
    endfunction

    function hal_tb_cmd random_status_cmd(int fn, int sqid, int nsid);
      hal_tb_fdp_ver ver = model.fdp.current();
      int structure = FDP_HEADER_BYTES + FDP_DESC_BYTES * ver.nrg * ver.nph[nsid-1];
      int length = 4 * $urandom_range((2 * structure + 64) / 4, 1);
      data_form_e form = ($urandom_range(99) < random_sgl_pct) ? FORM_SGL_DATA : FORM_AUTO_PRP;
      if (random_list_pct > 0 && $urandom_range(99) < random_list_pct) form = FORM_SGL_LIST;
      if ($urandom_range(3) == 0) length = structure;
      return ruh_status_cmd(fn, sqid, nsid, length / 4 - 1, IO_MGMT_MO_RUH, form,
                            4 * $urandom_range(1023), 8 * $urandom_range(511));
    endfunction

    function hal_tb_cmd random_update_cmd(int fn, int sqid, int nsid);
      pid_q_t pids;
      int count = $urandom_range(8, 1);
      bit any_invalid = ($urandom_range(99) < random_invalid_pid_pct);
      data_form_e form = ($urandom_range(99) < random_sgl_pct) ? FORM_SGL_DATA : FORM_AUTO_PRP;
      int offset = 4 * $urandom_range(1023);
      // an odd sgl address fails check 16
      if (form == FORM_SGL_DATA && $urandom_range(7) == 0) offset++;
      for (int i = 0; i < count; i++) pids.push_back(random_pid(nsid, !(any_invalid && i == 0)));
      pids.shuffle();
      return ruh_update_cmd(fn, sqid, nsid, pids, IO_MGMT_MO_RUH, -1, form, offset);
    endfunction

    function hal_tb_cmd random_cmd(int fn, int sqid);
      int pick = $urandom_range(99);
      int nsid = ($urandom_range(3) == 0) ? 2 : 1;
      int window = fn * 256 + window_next[fn] % 256;
      int nlb;
      int offset = 4 * $urandom_range(1023);
      logic [7:0] opcode;
      data_form_e form = ($urandom_range(99) < random_sgl_pct) ? FORM_SGL_DATA : FORM_AUTO_PRP;
      u64 slba;
      hal_tb_cmd cmd;
      if (random_status_pct + random_update_pct > 0) begin
        int kind = $urandom_range(99);
        if (kind < random_status_pct) return random_status_cmd(fn, sqid, nsid);
        if (kind < random_status_pct + random_update_pct) return random_update_cmd(fn, sqid, nsid);
      end
      window_next[fn]++;
      if (random_list_pct > 0 && $urandom_range(99) < random_list_pct) form = FORM_SGL_LIST;
      if (nsid == 2) begin
        nlb = ($urandom_range(99) < random_big_pct) ? 31 : $urandom_range(3);
        slba = u64'(window) * 32 + u64'($urandom_range(31 - nlb));
      end else begin
        nlb = ($urandom_range(99) < random_big_pct) ? $urandom_range(255, 64) : $urandom_range(15);
        slba = u64'(window) * 256 + u64'($urandom_range(255 - nlb));
      end
      if ($urandom_range(3) == 0) offset = 0;
      if (pick < 40) opcode = OPC_IO_READ;
      else if (pick < 75) opcode = OPC_IO_WRITE;
      else if (pick < 82) opcode = OPC_IO_FLUSH;
      else if (pick < 90) opcode = OPC_IO_WRITE_ZEROES;
      else opcode = OPC_IO_DSM;
      if (opcode == OPC_IO_DSM) nlb = $urandom_range(15);
      if (opcode inside {OPC_IO_FLUSH, OPC_IO_WRITE_ZEROES}) offset = 0;
      if (random_pi_pct > 0 && opcode inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES} &&
          $urandom_range(99) < random_pi_pct) begin
        int choice = $urandom_range(3);
        cmd = io_cmd(fn, sqid, opcode, slba, nlb, nsid + ((choice == 3) ? 10 : 2 + 2 * choice), offset,
                     form, 8 * $urandom_range(511));
        pi_check.apply_random(cmd);
      end else
        cmd = io_cmd(fn, sqid, opcode, slba, nlb, nsid, offset, form, 8 * $urandom_range(511));
      if (random_placed_pct > 0 && opcode inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES} &&
          $urandom_range(99) < random_placed_pct) begin
        cmd.sqe.cdw12[23:20] = DTYPE_PLACEMENT;
        cmd.sqe.cdw13[31:16] = random_pid(nsid, $urandom_range(99) >= random_invalid_pid_pct);
        expect_io(cmd);
      end
      if ($urandom_range(99) < random_error_pct) begin
        case ($urandom_range(3))
          0: cmd.sqe.nsid = 9;
          1: cmd.sqe.cdw0.opc = 8'h7F;
          2: begin
            cmd.sqe.cdw12[15:0] = 16'd300;
            // a Write Zeroes of 301 blocks is valid and reaches two windows
            // further (ten of 32 blocks in namespace 2), so no later command
            // of the function is given those windows
            if (opcode == OPC_IO_WRITE_ZEROES) window_next[fn] += (nsid == 2) ? 10 : 2;
          end
          default: cmd.sqe.cdw0.fuse = 2'b01;
        endcase
        expect_io(cmd);
      end
      return cmd;
    endfunction

    // keeps up to depth commands in flight over sqs first_sq .. first_sq + nsq - 1
    task traffic(int fn, int first_sq, int nsq, int count, int depth);
      hal_tb_cmd inflight[$];
      for (int i = 0; i < count; i++) begin
        hal_tb_cmd cmd;
        while (inflight.size() >= depth) begin
          @(posedge clk);
          for (int k = inflight.size() - 1; k >= 0; k--) if (inflight[k].done) inflight.delete(k);
        end
        if (!fns[fn].sqs.exists(first_sq + i % nsq)) break;
        cmd = random_cmd(fn, first_sq + i % nsq);
        submit(cmd);
        inflight.push_back(cmd);
      end
      foreach (inflight[k]) wait_done(inflight[k]);
    endtask

    task io(int fn, int sqid, logic [7:0] opcode, u64 slba, int nlb, int nsid = 1,
                      int offset = 0, data_form_e form = FORM_AUTO_PRP, int list_offset = 0,
                      bit wait_ = 1);
      hal_tb_cmd cmd = io_cmd(fn, sqid, opcode, slba, nlb, nsid, offset, form, list_offset);
      submit(cmd);
      if (wait_) wait_done(cmd);
      last_cmd = cmd;
    endtask

    // placement: writes with a directive, status reads and handle updates

    // write or write zeroes with DTYPE (cdw12 bits 23:20) and DSPEC (cdw13
    // bits 31:16)
    function hal_tb_cmd placed_cmd(int fn, int sqid, logic [7:0] opcode, u64 slba, int nlb,
                                   logic [3:0] dtype = DTYPE_PLACEMENT, logic [15:0] dspec = 0,
                                   int nsid = 1, int offset = 0,
                                   data_form_e form = FORM_AUTO_PRP);
      hal_tb_cmd cmd = io_cmd(fn, sqid, opcode, slba, nlb, nsid, offset, form,
                              8 * $urandom_range(511));
      cmd.sqe.cdw12[23:20] = dtype;
      cmd.sqe.cdw13[31:16] = dspec;
      cmd.name = $sformatf("io %02h lba %0d dtype %0d pid %h", opcode, slba, dtype, dspec);
      expect_io(cmd);
      return cmd;
    endfunction

    task placed_io(int fn, int sqid, logic [7:0] opcode, u64 slba, int nlb,
                   logic [3:0] dtype = DTYPE_PLACEMENT, logic [15:0] dspec = 0, int nsid = 1,
                   int offset = 0, data_form_e form = FORM_AUTO_PRP, bit wait_ = 1);
      hal_tb_cmd cmd = placed_cmd(fn, sqid, opcode, slba, nlb, dtype, dspec, nsid, offset, form);
      submit(cmd);
      if (wait_) wait_done(cmd);
      last_cmd = cmd;
    endtask

    // i/o management receive; MO 1h reads (numd + 1) * 4 bytes of reclaim
    // unit handle status into a buffer of the given form
    function hal_tb_cmd ruh_status_cmd(int fn, int sqid, int nsid, logic [31:0] numd,
                                       logic [7:0] mo = IO_MGMT_MO_RUH,
                                       data_form_e form = FORM_AUTO_PRP, int offset = 0,
                                       int list_offset = 0);
      hal_tb_cmd cmd = new_cmd(fn, sqid, OPC_IO_MGMT_RECV, $sformatf("ruh status nsid %0d mo %0h numd %0d",
                                                                     nsid, mo, numd));
      int length;
      cmd.sqe.nsid = nsid;
      cmd.nsid = nsid;
      cmd.sqe.cdw10 = {24'h0, mo};
      cmd.sqe.cdw11 = numd;
      length = model.transfer_length(cmd.sqe);
      if (length <= MDTS_BYTES) build_data(cmd, length, DIR_D2H, offset, form, list_offset);
      expect_io(cmd);
      return cmd;
    endfunction

    task io_mgmt_recv(int fn, int sqid, int nsid, logic [7:0] mo, logic [31:0] numd,
                      data_form_e form = FORM_AUTO_PRP, int offset = 0, output byte_q_t data,
                      output hal_status_t status);
      hal_tb_cmd cmd = ruh_status_cmd(fn, sqid, nsid, numd, mo, form, offset);
      run(cmd);
      data = cmd.data;
      status = cmd.cqe.status;
    endtask

    // i/o management send; MO 1h carries npid + 1 identifiers (npid -1
    // sends the list as given, a short list is padded with zero)
    function hal_tb_cmd ruh_update_cmd(int fn, int sqid, int nsid, pid_q_t pids,
                                       logic [7:0] mo = IO_MGMT_MO_RUH, int npid = -1,
                                       data_form_e form = FORM_AUTO_PRP, int offset = 0);
      hal_tb_cmd cmd = new_cmd(fn, sqid, OPC_IO_MGMT_SEND, "");
      int index = 0;
      if (npid < 0) npid = pids.size() - 1;
      cmd.name = $sformatf("ruh update nsid %0d mo %0h npid %0d", nsid, mo, npid);
      cmd.sqe.nsid = nsid;
      cmd.nsid = nsid;
      cmd.sqe.cdw10 = {16'(npid), 8'h00, mo};
      build_data(cmd, model.transfer_length(cmd.sqe), DIR_H2D, offset, form, 0, 0);
      cmd.data.delete();
      foreach (cmd.data_regions[r])
        for (u64 a = 0; a < cmd.data_regions[r].size; a++) begin
          logic [15:0] pid = (index / 2 < pids.size()) ? pids[index/2] : '0;
          host_memory.put_byte(cmd.data_regions[r].base + a, pid[8*(index%2)+:8]);
          cmd.data.push_back(pid[8*(index%2)+:8]);
          index++;
        end
      expect_io(cmd);
      return cmd;
    endfunction

    task io_mgmt_send(int fn, int sqid, int nsid, logic [7:0] mo, pid_q_t pids, int npid = -1,
                      data_form_e form = FORM_AUTO_PRP, int offset = 0,
                      output hal_status_t status);
      hal_tb_cmd cmd = ruh_update_cmd(fn, sqid, nsid, pids, mo, npid, form, offset);
      run(cmd);
      status = cmd.cqe.status;
    endtask

  endclass
