  class pi_write_state;
    pi_command cmd;
    int cuts[$];
    int next_chunk;
    int groups_sent;
    bit poisoned;
    bit failed;
    bit tainted;
  endclass

  class pi_steps;
    // knobs
    int write_count;
    int read_count;
    int fn_count;
    int max_blocks_512;
    int max_blocks_4k;
    int block4k_percent;
    int meta_percent;
    int pi_percent;
    int pract_percent;
    int corrupt_percent;
    int escape_percent;
    int meta_poison_percent;
    int sgl_percent;
    // 0: random chunk lengths, 1: prp1 offset 100h, 2: 512-byte chunks
    int cut_style;
    int packet_max;
    int burst_percent;
    int force_type;
    int force_prchk;
    int force_pract;
    // a write's done rides on its last beat instead of following it
    bit done_with_beat;

    semaphore table_lock;
    tag_t write_tags[$];
    tag_t read_tags[$];
    bit fn_active[NUM_FN];
    bit errored[tag_t];
    int meta_predicted;

    // device-to-host gather of the model
    bit gather_valid;
    meta_write_t gather;

    function new();
      table_lock = new(1);
    endfunction

    task idle(int cycles);
      repeat (cycles) @(negedge clk);
    endtask

    function void reset_model();
      write_tags.delete();
      read_tags.delete();
      for (int t = 0; t < 24; t++) write_tags.push_back(tag_t'(t * 37 % NUM_TAGS));
      for (int t = 0; t < 24; t++) read_tags.push_back(tag_t'(512 + t * 21));
      foreach (fn_active[f]) fn_active[f] = 1'b0;
      errored.delete();
      meta_predicted = 0;
      gather_valid = 1'b0;
      clear_score();
    endfunction

    function pi_command new_command(bit write, tag_t tag, fn_t fn);
      pi_command c;
      c = new();
      c.tag = tag;
      c.fn = fn;
      c.write = write;
      c.lbads = chance(block4k_percent) ? LBADS_4K : LBADS_512;
      c.blocks = pick(1, (c.lbads == LBADS_4K) ? max_blocks_4k : max_blocks_512);
      c.meta = chance(meta_percent);
      c.pi_type = (c.meta && chance(pi_percent)) ? hal_pi_type_e'(pick(1, 3)) : PI_NONE;
      if (force_type >= 0) begin
        c.meta = 1'b1;
        c.pi_type = hal_pi_type_e'(force_type);
      end
      c.pract = (force_pract >= 0) ? force_pract[0] : chance(pract_percent);
      {c.check_guard, c.check_app, c.check_ref} = (force_prchk >= 0) ? 3'(force_prchk) :
          3'($urandom);
      c.ilbrt = $urandom;
      c.lbat = 16'($urandom);
      c.lbatm = chance(30) ? 16'hFFFF : chance(30) ? 16'h0000 : 16'($urandom);
      c.meta_addr = longint'({$urandom, $urandom}) & 64'h0000_FFFF_FFFF_FFFF;
      if (!chance(sgl_percent)) c.meta_addr &= ~longint'(3);
      c.fill(corrupt_percent, escape_percent);
      foreach (c.meta_poison[j]) c.meta_poison[j] = chance(meta_poison_percent);
      tag_fn[tag] = fn;
      return c;
    endfunction

    // command fields, two cycles ahead of the first beat
    task write_table(pi_command c);
      table_lock.get();
      @(negedge clk);
      cmd_valid = 1'b1;
      cmd = c.row();
      @(negedge clk);
      cmd_valid = 1'b0;
      cmd = '0;
      table_lock.put();
      errored[c.tag] = 1'b0;
      idle(2);
    endtask

    task send_h2d(hal_be_beat_t beat, bit done = 1'b0);
      while (!chance(valid_percent)) @(negedge clk);
      h2d_valid = 1'b1;
      h2d_in = beat;
      h2d_done_with_beat = done;
      forever begin
        #1;
        if (h2d_ready) break;
        @(negedge clk);
      end
      @(negedge clk);
      h2d_valid = 1'b0;
      h2d_done_with_beat = 1'b0;
    endtask

    task send_d2h(hal_be_beat_t beat);
      while (!chance(valid_percent)) @(negedge clk);
      d2h_valid = 1'b1;
      d2h_in = beat;
      forever begin
        #1;
        if (d2h_ready) break;
        @(negedge clk);
      end
      @(negedge clk);
      d2h_valid = 1'b0;
    endtask

    function void pulse_done(tag_t tag);
      exp_done.push_back(tag);
      done_send.push_back(tag);
    endfunction

    // host to device

    function void plan_chunks(pi_write_state w);
      int at;
      int length;
      length = w.cmd.length();
      at = 0;
      while (at < length) begin
        int size;
        if (cut_style == 1) size = (at == 0) ? 256 : 512;
        else if (cut_style == 2) size = 512;
        else size = chance(20) ? pick(1, 16) : pick(1, 512);
        at = (at + size > length) ? length : at + size;
        w.cuts.push_back(at);
      end
    endfunction

    task send_group(pi_write_state w, int group);
      int first;
      int stop;
      pi_command c;
      c = w.cmd;
      first = 64 * group;
      stop = (first + 64 < 8 * c.blocks) ? first + 64 : 8 * c.blocks;
      while (first < stop) begin
        hal_be_beat_t beat;
        int piece_end;
        piece_end = first + 1;
        while (piece_end < stop && ((c.meta_addr + piece_end) % 512) != 0) piece_end++;
        beat = '0;
        beat.data = {16{$urandom}};
        for (int i = first; i < piece_end; i++) begin
          beat.keep[i-64*group] = 1'b1;
          beat.data[8*(i-64*group)+:8] = c.meta_bytes[i];
        end
        beat.tag = c.tag;
        beat.offset = XFER_OFF_W'(first);
        beat.poison = c.meta_poison[group];
        beat.last = 1'b1;
        beat.meta_chunk = 1'b1;
        if (beat.poison) begin
          w.poisoned = 1'b1;
          w.tainted = 1'b1;
        end
        send_h2d(beat);
        first = piece_end;
      end
    endtask

    task send_chunk(pi_write_state w);
      pi_command c;
      int start;
      int stop;
      bit final_chunk;
      c = w.cmd;
      start = (w.next_chunk == 0) ? 0 : w.cuts[w.next_chunk-1];
      stop = w.cuts[w.next_chunk];
      w.next_chunk++;
      final_chunk = w.next_chunk == w.cuts.size();
      if (c.meta_host()) begin
        int last_block;
        last_block = (stop - 1) >> c.lbads;
        while (8 * w.groups_sent <= last_block) begin
          send_group(w, w.groups_sent);
          w.groups_sent++;
        end
      end
      for (int window = start / 64; window <= (stop - 1) / 64; window++) begin
        hal_be_beat_t beat;
        hal_be_beat_t expected;
        int block;
        bit block_last;
        bit fail;
        beat = '0;
        beat.data = {16{$urandom}};
        for (int lane = 0; lane < 64; lane++) begin
          int at;
          at = 64 * window + lane;
          if (at >= start && at < stop) begin
            beat.keep[lane] = 1'b1;
            beat.data[8*lane+:8] = c.data[at];
          end
        end
        beat.tag = c.tag;
        beat.offset = XFER_OFF_W'(start);
        beat.last = window == (stop - 1) / 64;
        block = (64 * window) >> c.lbads;
        block_last = ((64 * (window + 1)) % c.block_bytes()) == 0 && beat.keep[63];

        expected = beat;
        fail = 1'b0;
        if (block_last && c.meta_host() && c.pi_type != PI_NONE && !c.pract && !w.failed &&
            !w.tainted && c.check(block) != 0) begin
          fail = 1'b1;
          w.failed = 1'b1;
          exp_err[c.tag] = c.check(block);
        end
        expected.poison = w.poisoned || fail;
        w.poisoned |= fail;
        if (block_last && c.meta) begin
          bytes_t info;
          expected.meta_valid = 1'b1;
          if (c.pi_type != PI_NONE && c.pract) begin
            info = pi_bytes(c.guard[block], c.lbat, c.ref_tag(block));
          end else begin
            info = new[8];
            for (int i = 0; i < 8; i++) info[i] = c.meta_bytes[8*block+i];
          end
          for (int i = 0; i < 8; i++) expected.meta[8*i+:8] = info[i];
        end
        exp_h2d.push_back(expected);
        h2d_inside[c.tag] = h2d_inside.exists(c.tag) ? h2d_inside[c.tag] + 1 : 1;
        if (done_with_beat && final_chunk && beat.last) begin
          exp_done.push_back(c.tag);
          send_h2d(beat, 1'b1);
        end else begin
          send_h2d(beat);
        end
      end
    endtask

    task release_write_tag(tag_t tag);
      fork
        begin
          bit waiting;
          do begin
            @(negedge clk);
            waiting = h2d_inside[tag] != 0;
            foreach (exp_done[i]) if (exp_done[i] == tag) waiting = 1'b1;
          end while (waiting);
          write_tags.push_back(tag);
        end
      join_none
    endtask

    task start_write(ref pi_write_state active[$]);
      pi_write_state w;
      int f;
      tag_t tag;
      do f = pick(0, fn_count - 1); while (fn_active[f]);
      while (write_tags.size() == 0) @(negedge clk);
      tag = write_tags.pop_front();
      w = new();
      w.cmd = new_command(1'b1, tag, fn_t'(f));
      plan_chunks(w);
      fn_active[f] = 1'b1;
      write_table(w.cmd);
      active.push_back(w);
    endtask

    task run_writes(int count);
      pi_write_state active[$];
      int started;
      started = 0;
      while (started < count || active.size() != 0) begin
        if (started < count && active.size() < fn_count && (active.size() == 0 || chance(30))) begin
          start_write(active);
          started++;
        end else begin
          int index;
          pi_write_state w;
          index = pick(0, active.size() - 1);
          w = active[index];
          send_chunk(w);
          if (w.next_chunk == w.cuts.size()) begin
            if (!done_with_beat) pulse_done(w.cmd.tag);
            fn_active[w.cmd.fn] = 1'b0;
            release_write_tag(w.cmd.tag);
            active.delete(index);
          end
        end
      end
    endtask

    // device to host

    task send_packet(pi_command c, int start, int stop);
      for (int window = start / 64; window < stop / 64; window++) begin
        hal_be_beat_t beat;
        hal_be_beat_t expected;
        int block;
        bit block_last;
        bit errored_before;
        bit fail;
        bit append;
        beat = '0;
        for (int lane = 0; lane < 64; lane++) beat.data[8*lane+:8] = c.data[64*window+lane];
        beat.keep = '1;
        beat.tag = c.tag;
        beat.offset = XFER_OFF_W'(start);
        beat.last = window == stop / 64 - 1;
        block = (64 * window) >> c.lbads;
        block_last = ((64 * (window + 1)) % c.block_bytes()) == 0;
        if (block_last && c.meta) begin
          beat.meta_valid = 1'b1;
          for (int i = 0; i < 8; i++) beat.meta[8*i+:8] = c.meta_bytes[8*block+i];
        end

        errored_before = errored[c.tag];
        fail = 1'b0;
        if (block_last && c.pi_type != PI_NONE && !errored_before && c.check(block) != 0) begin
          fail = 1'b1;
          errored[c.tag] = 1'b1;
          exp_err[c.tag] = c.check(block);
          exp_rd_err[c.tag] = 1'b1;
        end
        expected = beat;
        expected.no_write = errored_before || fail;
        expected.meta_valid = 1'b0;
        expected.meta = '0;

        append = block_last && c.meta_host() && !errored_before && !fail;
        if (append) begin
          for (int i = 0; i < 8; i++) begin
            longint at;
            at = c.meta_addr + 8 * block + i;
            if (!gather_valid) begin
              gather_valid = 1'b1;
              gather.tag = c.tag;
              gather.addr = at;
              gather.length = 0;
              gather.bytes.delete();
            end
            gather.bytes.push_back(c.meta_bytes[8*block+i]);
            gather.length++;
            // never across a 512-byte host boundary
            if (((at + 1) % 512) == 0) close_gather();
          end
          if (gather_valid && gather.length > 56) close_gather();
        end
        if (gather_valid && (beat.last || fail)) close_gather();
        if (beat.last) exp_meta_due.push_back(meta_predicted);
        exp_d2h.push_back(expected);
        d2h_inside[c.tag] = d2h_inside.exists(c.tag) ? d2h_inside[c.tag] + 1 : 1;
        send_d2h(beat);
      end
    endtask

    function void close_gather();
      exp_meta.push_back(gather);
      meta_predicted++;
      gather_valid = 1'b0;
    endfunction

    task release_read_tag(tag_t tag);
      fork
        begin
          do @(negedge clk); while (d2h_inside[tag] != 0);
          read_tags.push_back(tag);
        end
      join_none
    endtask

    task run_reads(int count);
      pi_command active[$];
      int sent[$];
      int started;
      int index;
      started = 0;
      index = 0;
      while (started < count || active.size() != 0) begin
        if (started < count && active.size() < 6 && (active.size() == 0 || chance(30))) begin
          tag_t tag;
          pi_command c;
          while (read_tags.size() == 0) @(negedge clk);
          tag = read_tags.pop_front();
          c = new_command(1'b0, tag, fn_t'(pick(0, NUM_FN - 1)));
          write_table(c);
          active.push_back(c);
          sent.push_back(0);
          started++;
        end else begin
          int stop;
          pi_command c;
          // a tag's packets often follow each other directly
          if (!(chance(burst_percent) && index < active.size())) index = pick(0, active.size() - 1);
          c = active[index];
          stop = sent[index] + 512 * pick(1, packet_max);
          if (stop > c.length()) stop = c.length();
          send_packet(c, sent[index], stop);
          sent[index] = stop;
          if (stop == c.length()) begin
            release_read_tag(c.tag);
            active.delete(index);
            sent.delete(index);
          end
        end
      end
    endtask
  endclass
