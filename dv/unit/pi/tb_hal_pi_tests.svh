  class pi_tests extends pi_steps;

    task defaults();
      write_count = 12;
      read_count = 12;
      fn_count = 4;
      max_blocks_512 = 20;
      max_blocks_4k = 3;
      block4k_percent = 40;
      meta_percent = 85;
      pi_percent = 80;
      pract_percent = 30;
      corrupt_percent = 3;
      escape_percent = 5;
      meta_poison_percent = 0;
      sgl_percent = 50;
      cut_style = 0;
      packet_max = 8;
      burst_percent = 50;
      force_type = -1;
      force_prchk = -1;
      force_pract = -1;
      done_with_beat = 1'b0;
      h2d_ready_percent = 80;
      d2h_ready_percent = 80;
      meta_ready_percent = 70;
      valid_percent = 85;
      cmd_valid = 1'b0;
      cmd = '0;
      h2d_valid = 1'b0;
      h2d_in = '0;
      h2d_done_with_beat = 1'b0;
      d2h_valid = 1'b0;
      d2h_in = '0;
      fn_clear = '0;
      scoring = 1'b1;
      reset_model();
    endtask

    // the crc model against the published check value of crc-16 t10-dif
    task model_self_check();
      string text;
      bit [15:0] crc;
      text = "123456789";
      crc = 16'h0000;
      foreach (text[i]) crc = crc_byte(crc, text[i]);
      check("model crc of 123456789", crc, 16'hD0DB);
    endtask

    task drain();
      int waited;
      waited = 0;
      while ((exp_h2d.size() != 0 || exp_d2h.size() != 0 || exp_meta.size() != 0 ||
              exp_done.size() != 0 || done_send.size() != 0) && waited < 200000) begin
        @(negedge clk);
        waited++;
      end
      idle(8);
      check("h2d beats left", exp_h2d.size(), 0);
      check("d2h beats left", exp_d2h.size(), 0);
      check("metadata writes left", exp_meta.size(), 0);
      check("dones left", exp_done.size(), 0);
      check("errs left", exp_err.size(), 0);
      check("rd_errs left", exp_rd_err.size(), 0);
    endtask

    task final_checks();
      check("busy low at the end", fn_busy, 0);
      check("h2d output idle", h2d_out_valid, 0);
      check("d2h output idle", d2h_out_valid, 0);
      check("metadata write idle", meta_wr_valid, 0);
    endtask

    task both();
      fork
        run_writes(write_count);
        run_reads(read_count);
      join
    endtask

    task run_test(string name);
      case (name)
        "writes": test_writes();
        "reads": test_reads();
        "mixed": test_mixed();
        "byte_runs": test_byte_runs();
        "prp_offset": test_prp_offset();
        "prchk": test_prchk();
        "escapes": test_escapes();
        "fail_blocks": test_fail_blocks();
        "fail_packets": test_fail_packets();
        "backpressure": test_backpressure();
        "meta_poison": test_meta_poison();
        "fn_clear": test_fn_clear();
        "reset": test_reset();
        "latency": test_latency();
        "done_with_beat": test_done_with_beat();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // with every output ready, a beat leaves at most 4 cycles after it was
    // taken, in both directions, and no input is refused
    task test_latency();
      h2d_ready_percent = 100;
      d2h_ready_percent = 100;
      meta_ready_percent = 100;
      valid_percent = 100;
      corrupt_percent = 0;
      h2d_latency_max = 0;
      d2h_latency_max = 0;
      both();
      drain();
      $display("measure: cycles added, host to device %0d, device to host %0d", h2d_latency_max,
               d2h_latency_max);
      check("host-to-device beats seen", h2d_latency_max > 0, 1);
      check("device-to-host beats seen", d2h_latency_max > 0, 1);
      check("host-to-device cycles added within 4", h2d_latency_max <= 4, 1);
      check("device-to-host cycles added within 4", d2h_latency_max <= 4, 1);
    endtask

    task test_writes();
      write_count = 40;
      fn_count = 8;
      corrupt_percent = 4;
      run_writes(write_count);
    endtask

    task test_reads();
      read_count = 40;
      corrupt_percent = 4;
      run_reads(read_count);
    endtask

    task test_mixed();
      write_count = 30;
      read_count = 30;
      both();
    endtask

    // runs of valid lanes that start and end on any byte
    task test_byte_runs();
      cut_style = 0;
      corrupt_percent = 0;
      escape_percent = 0;
      pi_percent = 100;
      meta_percent = 100;
      write_count = 30;
      fn_count = 3;
      run_writes(write_count);
    endtask

    // 512-byte blocks with chunks cut at 100h past every 512 bytes, so
    // chunks end one metadata group and start the next
    task test_prp_offset();
      cut_style = 1;
      block4k_percent = 0;
      max_blocks_512 = 40;
      force_type = 1;
      force_pract = 0;
      force_prchk = 7;
      corrupt_percent = 2;
      write_count = 20;
      fn_count = 2;
      run_writes(write_count);
    endtask

    // every type, prchk and pract, each check failing somewhere
    task test_prchk();
      for (int pi_type = 1; pi_type <= 3; pi_type++) begin
        for (int prchk = 0; prchk < 8; prchk++) begin
          for (int pract = 0; pract < 2; pract++) begin
            force_type = pi_type;
            force_prchk = prchk;
            force_pract = pract;
            corrupt_percent = 15;
            write_count = 2;
            read_count = 2;
            max_blocks_512 = 10;
            max_blocks_4k = 2;
            both();
          end
        end
      end
    endtask

    task test_escapes();
      escape_percent = 40;
      corrupt_percent = 0;
      pi_percent = 100;
      meta_percent = 100;
      force_prchk = 7;
      force_pract = 0;
      write_count = 20;
      read_count = 20;
      both();
    endtask

    // one corrupted block, the first, a middle or the last
    task fail_one(bit write, int where, int field);
      pi_command c;
      pi_write_state w;
      tag_t tag;
      corrupt_percent = 0;
      escape_percent = 0;
      force_type = pick(1, 2);
      force_prchk = 7;
      force_pract = 0;
      if (write) begin
        while (write_tags.size() == 0) @(negedge clk);
        tag = write_tags.pop_front();
        w = new();
        w.cmd = new_command(1'b1, tag, fn_t'(pick(0, 3)));
        c = w.cmd;
      end else begin
        while (read_tags.size() == 0) @(negedge clk);
        tag = read_tags.pop_front();
        c = new_command(1'b0, tag, fn_t'(0));
      end
      c.corrupt_block((where == 0) ? 0 : (where == 1) ? c.blocks / 2 : c.blocks - 1, field);
      write_table(c);
      if (write) begin
        plan_chunks(w);
        while (w.next_chunk < w.cuts.size()) send_chunk(w);
        pulse_done(tag);
        release_write_tag(tag);
      end else begin
        int at;
        at = 0;
        while (at < c.length()) begin
          int stop;
          stop = at + 512 * pick(1, packet_max);
          if (stop > c.length()) stop = c.length();
          send_packet(c, at, stop);
          at = stop;
        end
        release_read_tag(tag);
      end
    endtask

    task test_fail_blocks();
      max_blocks_512 = 24;
      max_blocks_4k = 6;
      for (int where = 0; where < 3; where++) begin
        for (int field = 0; field < 3; field++) begin
          fail_one(1'b1, where, field);
          fail_one(1'b0, where, field);
        end
      end
    endtask

    // read failures inside a packet and at its end, with the tag's next
    // packet straight behind
    task test_fail_packets();
      burst_percent = 100;
      packet_max = 2;
      block4k_percent = 50;
      max_blocks_4k = 6;
      for (int n = 0; n < 12; n++) begin
        fail_one(1'b0, pick(0, 2), pick(0, 2));
      end
      corrupt_percent = 10;
      read_count = 20;
      run_reads(read_count);
    endtask

    task test_backpressure();
      h2d_ready_percent = 25;
      d2h_ready_percent = 25;
      meta_ready_percent = 15;
      valid_percent = 100;
      write_count = 16;
      read_count = 16;
      both();
    endtask

    // the mover's order: writes of eight functions interleaved by chunk with
    // no gap, metadata beats between data beats, each done in the cycle of
    // its last beat, a stalled output and tags used again soon
    task test_done_with_beat();
      done_with_beat = 1'b1;
      h2d_ready_percent = 40;
      valid_percent = 100;
      fn_count = 8;
      meta_percent = 100;
      pi_percent = 90;
      pract_percent = 50;
      corrupt_percent = 1;
      block4k_percent = 50;
      max_blocks_512 = 40;
      max_blocks_4k = 6;
      write_count = 60;
      run_writes(write_count);
      h2d_ready_percent = 90;
      cut_style = 1;
      write_count = 30;
      run_writes(write_count);
    endtask

    task test_meta_poison();
      meta_poison_percent = 20;
      meta_percent = 100;
      pract_percent = 0;
      write_count = 20;
      run_writes(write_count);
    endtask

    // a function cleared between writes starts its next write afresh, even
    // with the same tag and no done in between
    task test_fn_clear();
      pi_write_state w;
      tag_t tag;
      corrupt_percent = 0;
      force_type = 1;
      force_pract = 1;
      max_blocks_4k = 4;
      for (int n = 0; n < 6; n++) begin
        tag = tag_t'(900 + n);
        w = new();
        w.cmd = new_command(1'b1, tag, fn_t'(5));
        plan_chunks(w);
        write_table(w.cmd);
        for (int c = 0; c < w.cuts.size() / 2 + 1 && w.next_chunk < w.cuts.size(); c++) begin
          send_chunk(w);
        end
        while (fn_busy[5] || exp_h2d.size() != 0) @(negedge clk);
        fn_clear[5] = 1'b1;
        @(negedge clk);
        fn_clear[5] = 1'b0;
        check("busy low after the clear", fn_busy[5], 0);
        w = new();
        w.cmd = new_command(1'b1, tag, fn_t'(5));
        plan_chunks(w);
        write_table(w.cmd);
        while (w.next_chunk < w.cuts.size()) send_chunk(w);
        pulse_done(tag);
        while (exp_done.size() != 0) @(negedge clk);
      end
      write_count = 10;
      run_writes(write_count);
    endtask

    // a reset in mid-traffic, then traffic again from a clean state
    task test_reset();
      write_count = 100;
      read_count = 100;
      fork
        both();
        idle(pick(300, 1500));
      join_any
      disable fork;
      scoring = 1'b0;
      rst_n = 1'b0;
      cmd_valid = 1'b0;
      h2d_valid = 1'b0;
      h2d_done_with_beat = 1'b0;
      d2h_valid = 1'b0;
      done_send.delete();
      idle(3);
      check("outputs idle in reset", h2d_out_valid || d2h_out_valid || meta_wr_valid || err_valid ||
            rd_err_valid || h2d_done_out_valid || fn_busy != 0, 0);
      rst_n = 1'b1;
      reset_model();
      scoring = 1'b1;
      write_count = 15;
      read_count = 15;
      both();
    endtask
  endclass
