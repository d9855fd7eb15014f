  // steps with waits are class methods, so each compiles once rather than
  // into every test that calls it
  class hmb_steps;

    task idle(int count);
      repeat (count) @(negedge clk);
    endtask

    task reg_write(logic [7:0] offset, logic [31:0] data);
      @(negedge clk);
      reg_req = '{valid: 1'b1, write: 1'b1, addr: 12'(offset), wdata: data};
      @(negedge clk);
      reg_req = '0;
    endtask

    task reg_read(logic [7:0] offset, output logic [31:0] data);
      @(negedge clk);
      reg_req = '{valid: 1'b1, write: 1'b0, addr: 12'(offset), wdata: '0};
      @(negedge clk);
      reg_req = '0;
      data = reg_rdata;
    endtask

    task set_limits(longint hmmin, int hmmaxd, bit hmnar);
      reg_write(FW_HMB_MIN, 32'(hmmin));
      reg_write(FW_HMB_CONFIG, 32'(hmmaxd) | (32'(hmnar) << HMB_CONFIG_HMNAR));
      m_hmmin  = hmmin;
      m_hmmaxd = hmmaxd;
      m_hmnar  = hmnar;
    endtask

    // sends one set features and waits for its answer
    task send_set(hal_hmb_set_t value, output hal_hmb_done_t answer);
      @(negedge clk);
      set_valid = 1'b1;
      set = value;
      do @(posedge clk); while (!set_ready);
      @(negedge clk);
      set_valid = 1'b0;
      wait_done(value.tag, answer);
    endtask

    // done_ready stays high, so every answer shows for one cycle
    task wait_done(tag_t tag, output hal_hmb_done_t answer);
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!(done_valid && done.tag == tag) && waited < 200000);
      if (!done_valid) fail("set answered");
      answer = done;
      @(negedge clk);
    endtask

    // enable through the set path; returns the answer and checks the event
    task enable(desc_t descs[$], longint hsize, longint list, bit mr, bit hmnare,
                          output hal_hmb_done_t answer);
      bit returned;
      int prior;
      returned = mr && same_record(descs, hsize, int'(cc_mps), list);
      prior = events.size();
      write_list(list, descs);
      send_set(make_set(1'b1, mr, hmnare, hsize, list, descs.size()), answer);
      if (answer.status == STATUS_SUCCESS && !answer.drop) begin
        check("enabled event", events.size(), prior + 1);
        if (events.size() == prior + 1) check_enable_event(events[$], returned, descs.size(), hsize);
        adopt(descs, hsize, list, hmnare);
      end else if (!answer.drop && answer.status.sc != SC_COMMAND_SEQUENCE_ERROR) begin
        check("no event on a failed enable", events.size(), prior);
      end
    endtask

    // disable with the firmware handshake
    task disable_buffer();
      hal_hmb_done_t answer;
      hal_hmb_set_t value;
      int prior;
      prior = events.size();
      @(negedge clk);
      set_valid = 1'b1;
      value = make_set(1'b0, 1'b0, 1'b0, 0, 0, 0);
      set = value;
      do @(posedge clk); while (!set_ready);
      @(negedge clk);
      set_valid = 1'b0;
      wait_event(prior);
      if (events.size() > prior) check("disable event", events[prior].kind, EVT_HMB_DISABLE_REQUEST);
      check("no answer before release", done_valid && done.tag == value.tag, 0);
      idle(release_delay);
      reg_write(FW_HMB_RELEASE, 1);
      m_released = 1'b1;
      wait_done(value.tag, answer);
      check("disable answered after the host finished", host_quiet(), 1);
      check("disable status", answer.status, STATUS_SUCCESS);
      check("disable not dropped", answer.drop, 0);
      m_enabled  = 1'b0;
      m_released = 1'b0;
    endtask

    task wait_event(int prior);
      int waited;
      waited = 0;
      while (events.size() == prior && waited < 10000) begin
        @(negedge clk);
        waited++;
      end
    endtask

    function void queue_request(bit write, bit admin, longint offset, int length);
      hal_hmb_req_t req;
      byte unsigned bytes[$];
      req = '{write: write, admin: admin, offset: offset, length: length, id: 8'($urandom)};
      for (int i = 0; i < length; i++) bytes.push_back(8'($urandom));
      req_queue.push_back(req);
      req_bytes.push_back(bytes);
      if (write) queue_beats(offset, length, bytes);
    endfunction

    function void queue_beats(longint offset, int length, byte unsigned bytes[$]);
      int beats;
      longint first;
      beats = beats_of_request(offset, length);
      first = offset & ~longint'(63);
      for (int b = 0; b < beats; b++) begin
        hal_hmb_wbeat_t beat;
        beat.data = {16{32'($urandom)}};
        beat.keep = '0;
        beat.last = b == beats - 1;
        for (int i = 0; i < 64; i++) begin
          longint off;
          int index;
          off = first + 64 * b + i;
          index = int'(off - offset);
          if (off >= offset && off < offset + length) begin
            beat.data[8*i+:8] = bytes[index];
            beat.keep[i] = 1'b1;
          end
        end
        wbeat_queue.push_back(beat);
      end
    endfunction

  endclass
