module tb_hal_be_port;
  import hal_pkg::*;

  localparam int Pending = 1;
  localparam int Queued = 2;
  localparam int AtBackEnd = 3;
  localparam int Completed = 4;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  // knobs
  string scenario;
  int commands_total;
  int disp_percent;
  int cmd_ready_percent;
  int cpl_delay_max;
  int error_percent;
  int stray_percent;
  int rd_gap_percent;
  int rd_ready_percent;
  int wr_percent;
  int wr_ready_percent;
  int read_percent;
  int max_nlb;
  int functions_used;
  bit toggle_bme;
  bit aborts;
  bit check_round_robin;
  int reset_at;
  int flood_fn;
  int probe_fn;

  // dut ports
  logic dec_disp_valid;
  logic dec_disp_ready;
  hal_tag_msg_t dec_disp;
  logic walk_disp_valid;
  logic walk_disp_ready;
  hal_tag_msg_t walk_disp;
  logic ctx_rd_valid;
  tag_t ctx_rd_tag;
  hal_ctx_be_t ctx;
  logic be_cmd_valid;
  logic be_cmd_ready;
  hal_be_cmd_t be_cmd;
  logic be_cpl_valid;
  logic be_cpl_ready;
  hal_be_cpl_t be_cpl;
  logic be_wr_tvalid;
  logic be_wr_tready;
  logic [HOST_DATA_W-1:0] be_wr_tdata;
  logic [HOST_STRB_W-1:0] be_wr_tkeep;
  logic [TAG_W-1:0] be_wr_tid;
  hal_be_wr_user_t be_wr_tuser;
  logic be_wr_tlast;
  logic be_rd_tvalid;
  logic be_rd_tready;
  logic [HOST_DATA_W-1:0] be_rd_tdata;
  logic [HOST_STRB_W-1:0] be_rd_tkeep;
  logic [TAG_W-1:0] be_rd_tid;
  hal_be_rd_user_t be_rd_tuser;
  logic be_rd_tlast;
  logic fdp_job_valid;
  logic fdp_job_ready;
  hal_fdp_job_t fdp_job;
  logic fdp_rd_valid;
  logic fdp_rd_ready;
  hal_be_beat_t fdp_rd;
  logic fdp_cpl_valid;
  logic fdp_cpl_ready;
  hal_be_cpl_t fdp_cpl;
  logic cpl_valid;
  hal_be_cpl_t cpl;
  logic data_inc_valid;
  tag_t data_inc_tag;
  logic data_err_valid;
  tag_t data_err_tag;
  logic h2d_start_valid;
  hal_tag_msg_t h2d_start;
  logic h2d_abort_valid;
  tag_t h2d_abort_tag;
  logic wr_beat_valid;
  logic wr_beat_ready;
  hal_be_beat_t wr_beat;
  logic rd_beat_valid;
  logic rd_beat_ready;
  hal_be_beat_t rd_beat;
  logic abort_valid;
  logic abort_ready;
  fn_t abort_fn;
  logic [NUM_FN-1:0] h2d_busy;
  logic [NUM_FN-1:0] quiesce;
  logic [NUM_FN-1:0] bme;
  logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit;

  hal_be_port u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dec_disp_valid_i (dec_disp_valid),
      .dec_disp_ready_o (dec_disp_ready),
      .dec_disp_i       (dec_disp),
      .walk_disp_valid_i(walk_disp_valid),
      .walk_disp_ready_o(walk_disp_ready),
      .walk_disp_i      (walk_disp),
      .ctx_rd_valid_o   (ctx_rd_valid),
      .ctx_rd_tag_o     (ctx_rd_tag),
      .ctx_i            (ctx),
      .be_cmd_valid_o   (be_cmd_valid),
      .be_cmd_ready_i   (be_cmd_ready),
      .be_cmd_o         (be_cmd),
      .be_cpl_valid_i   (be_cpl_valid),
      .be_cpl_ready_o   (be_cpl_ready),
      .be_cpl_i         (be_cpl),
      .be_wr_tvalid_o   (be_wr_tvalid),
      .be_wr_tready_i   (be_wr_tready),
      .be_wr_tdata_o    (be_wr_tdata),
      .be_wr_tkeep_o    (be_wr_tkeep),
      .be_wr_tid_o      (be_wr_tid),
      .be_wr_tuser_o    (be_wr_tuser),
      .be_wr_tlast_o    (be_wr_tlast),
      .be_rd_tvalid_i   (be_rd_tvalid),
      .be_rd_tready_o   (be_rd_tready),
      .be_rd_tdata_i    (be_rd_tdata),
      .be_rd_tkeep_i    (be_rd_tkeep),
      .be_rd_tid_i      (be_rd_tid),
      .be_rd_tuser_i    (be_rd_tuser),
      .be_rd_tlast_i    (be_rd_tlast),
      .fdp_job_valid_o  (fdp_job_valid),
      .fdp_job_ready_i  (fdp_job_ready),
      .fdp_job_o        (fdp_job),
      .fdp_rd_valid_i   (fdp_rd_valid),
      .fdp_rd_ready_o   (fdp_rd_ready),
      .fdp_rd_i         (fdp_rd),
      .fdp_cpl_valid_i  (fdp_cpl_valid),
      .fdp_cpl_ready_o  (fdp_cpl_ready),
      .fdp_cpl_i        (fdp_cpl),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .data_inc_valid_o (data_inc_valid),
      .data_inc_tag_o   (data_inc_tag),
      .data_err_valid_o (data_err_valid),
      .data_err_tag_o   (data_err_tag),
      .h2d_start_valid_o(h2d_start_valid),
      .h2d_start_o      (h2d_start),
      .h2d_abort_valid_o(h2d_abort_valid),
      .h2d_abort_tag_o  (h2d_abort_tag),
      .wr_beat_valid_i  (wr_beat_valid),
      .wr_beat_ready_o  (wr_beat_ready),
      .wr_beat_i        (wr_beat),
      .rd_beat_valid_o  (rd_beat_valid),
      .rd_beat_ready_i  (rd_beat_ready),
      .rd_beat_o        (rd_beat),
      .abort_valid_i    (abort_valid),
      .abort_ready_o    (abort_ready),
      .abort_fn_i       (abort_fn),
      .fn_h2d_busy_i    (h2d_busy),
      .fn_quiesce_i     (quiesce),
      .pcie_bme_i       (bme),
      .rd_limit_i       (rd_limit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // no placement traffic
  initial begin
    fdp_job_ready = 1'b0;
    fdp_rd_valid = 1'b0;
    fdp_rd = '0;
    fdp_cpl_valid = 1'b0;
    fdp_cpl = '0;
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // the reset check starts after the first edge, when the flops have seen the reset
  bit clocked = 1'b0;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    clocked <= 1'b1;
  end

  // command model
  hal_ctx_be_t ctx_memory[NUM_TAGS];
  int tag_state[NUM_TAGS];
  int tag_fn[NUM_TAGS];
  bit tag_error[NUM_TAGS];
  bit lost_packet[NUM_TAGS];
  bit tag_be_abort[NUM_TAGS];
  bit tag_before_abort[NUM_TAGS];
  bit tag_h2d_aborted[NUM_TAGS];
  bit tag_drop_start_due[NUM_TAGS];
  bit tag_h2d[NUM_TAGS];
  bit tag_read[NUM_TAGS];
  int tag_units[NUM_TAGS];
  int tag_packets[NUM_TAGS];
  int tag_data_events[NUM_TAGS];
  int tag_packets_at_cpl[NUM_TAGS];
  int tag_strays[NUM_TAGS];
  bit tag_h2d_started[NUM_TAGS];
  longint unsigned tag_dispatched_at[NUM_TAGS];
  int tag_free[$];
  int issued;
  int completed;
  int queued_count[NUM_FN];
  int outstanding_units[NUM_FN];
  longint unsigned probe_latency_max;
  int probe_count;

  function automatic hal_ctx_be_t make_context(int f);
    hal_ctx_be_t c;
    int kind;
    int nlb;
    c = '0;
    c.fn = fn_t'(f);
    c.nsid = 32'(1 + $urandom_range(3));
    c.cdw10 = $urandom();
    c.cdw11 = $urandom();
    c.cdw13 = $urandom();
    nlb = $urandom_range(max_nlb);
    c.cdw12 = {$urandom_range(65535) & 32'hffff_0000} | 32'(nlb);
    kind = $urandom_range(99);
    if (kind < read_percent) begin
      c.opcode = OPC_IO_READ;
      c.dir = DIR_D2H;
      c.length = XFER_LEN_W'((nlb + 1) * 512);
    end else if (kind < read_percent + (100 - read_percent) / 2) begin
      c.opcode = OPC_IO_WRITE;
      c.dir = DIR_H2D;
      c.length = XFER_LEN_W'((nlb + 1) * 512);
    end else begin
      case ($urandom_range(
          2
      ))
        0: begin
          c.opcode = OPC_IO_FLUSH;
          c.dir = DIR_NONE;
        end
        1: begin
          c.opcode = OPC_IO_WRITE_ZEROES;
          c.dir = DIR_NONE;
        end
        default: begin
          c.opcode = OPC_IO_DSM;
          c.dir = DIR_H2D;
          c.length = XFER_LEN_W'(16 * (1 + $urandom_range(15)));
        end
      endcase
    end
    return c;
  endfunction

  // context read port, one cycle
  always @(posedge clk) begin
    if (ctx_rd_valid) begin
      ctx <= ctx_memory[ctx_rd_tag];
    end
  end

  // dispatch sources
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_disp_valid  <= 1'b0;
      walk_disp_valid <= 1'b0;
    end else begin
      for (int source = 0; source < 2; source++) begin
        bit valid;
        bit ready;
        hal_tag_msg_t message;
        valid   = source == 0 ? dec_disp_valid : walk_disp_valid;
        ready   = source == 0 ? dec_disp_ready : walk_disp_ready;
        message = source == 0 ? dec_disp : walk_disp;
        if (valid && ready) begin
          int t;
          t = int'(message.tag);
          tag_state[t] = Queued;
          tag_dispatched_at[t] = cycle;
          queued_count[tag_fn[t]]++;
        end
        if (!valid || ready) begin
          bit go;
          int f;
          go = issued < commands_total && tag_free.size() != 0 && chance(disp_percent);
          f  = $urandom_range(functions_used - 1);
          if (flood_fn >= 0) begin
            // a flooding function and one queue-depth-one reader
            f = flood_fn;
            if (tag_state_probe_idle() && chance(20)) f = probe_fn;
            else if (open_commands(flood_fn) >= 64) go = 1'b0;
          end
          if (quiesce[f] && !aborts) go = 1'b0;
          if (go) begin
            int t;
            t = tag_free.pop_front();
            ctx_memory[t] = make_context(f);
            if (f == probe_fn && flood_fn >= 0) begin
              ctx_memory[t].opcode = OPC_IO_READ;
              ctx_memory[t].dir = DIR_D2H;
              ctx_memory[t].length = XFER_LEN_W'(4096);
              probe_count++;
            end
            tag_fn[t] = f;
            tag_state[t] = Pending;
            tag_error[t] = 1'b0;
            lost_packet[t] = 1'b0;
            tag_be_abort[t] = 1'b0;
            tag_before_abort[t] = 1'b0;
            tag_h2d_aborted[t] = 1'b0;
            tag_h2d[t] = ctx_memory[t].dir == DIR_H2D && ctx_memory[t].length != 0;
            tag_read[t] = ctx_memory[t].opcode == OPC_IO_READ;
            tag_units[t] = tag_read[t] ? (int'(ctx_memory[t].length) + 511) / 512 : 0;
            tag_packets[t] = 0;
            tag_data_events[t] = 0;
            tag_strays[t] = 0;
            tag_h2d_started[t] = 1'b0;
            issued++;
            if (source == 0) begin
              dec_disp_valid <= 1'b1;
              dec_disp <= '{tag: tag_t'(t), fn: fn_t'(f)};
            end else begin
              walk_disp_valid <= 1'b1;
              walk_disp <= '{tag: tag_t'(t), fn: fn_t'(f)};
            end
          end else if (source == 0) begin
            dec_disp_valid <= 1'b0;
          end else begin
            walk_disp_valid <= 1'b0;
          end
        end
      end
    end
  end

  function automatic int open_commands(int f);
    int open;
    open = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_fn[t] == f && tag_state[t] != 0 && tag_state[t] != Completed) open++;
    end
    return open;
  endfunction

  function automatic bit tag_state_probe_idle();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_fn[t] == probe_fn && tag_state[t] != 0 && tag_state[t] != Completed) return 1'b0;
    end
    return 1'b1;
  endfunction

  // back-end model
  typedef struct {
    int tag;
    int offset;
    int beats;
    bit stray;
  } packet_t;

  int ready_at[NUM_TAGS];
  int data_left[NUM_TAGS];
  int data_offset[NUM_TAGS];
  int backend_tags[$];
  packet_t packet;
  bit packet_active;
  int packet_beat;
  packet_t strays[$];
  bit abort_sent_for[NUM_FN];
  bit abort_requested[NUM_FN];
  bit busy_low_seen[NUM_FN];
  int wr_beats_in[NUM_FN];
  int wr_beats_out[NUM_FN];

  hal_be_beat_t expect_forward[$];
  hal_be_beat_t pending_beats[$];
  bit pending_open;
  int expected_drops;
  int expected_forwards;
  int err_events;
  int inc_events;
  int first_beat_tag;
  bit first_beat_pending;
  int current_drop;
  int resumed_after_loss;

  always @(posedge clk) begin
    if (!rst_n) begin
      be_cmd_ready <= 1'b0;
      be_cpl_valid <= 1'b0;
      be_rd_tvalid <= 1'b0;
      backend_tags.delete();
      strays.delete();
      packet_active = 1'b0;
      first_beat_pending = 1'b0;
      expect_forward.delete();
    end else begin
      // decide the fate of a packet whose first beat went in last cycle
      if (first_beat_pending) begin
        int t;
        t = first_beat_tag;
        current_drop = tag_error[t] || !bme[tag_fn[t]] || quiesce[tag_fn[t]];
        if (lost_packet[t] && bme[tag_fn[t]] && !quiesce[tag_fn[t]]) resumed_after_loss++;
        if (current_drop) begin
          expected_drops++;
          // the rest of a tag's data goes after one of its packets is dropped
          tag_error[t]   = 1'b1;
          lost_packet[t] = 1'b1;
        end else begin
          expected_forwards++;
        end
        first_beat_pending = 1'b0;
        for (int i = 0; i < pending_beats.size(); i++) begin
          if (!current_drop) expect_forward.push_back(pending_beats[i]);
        end
        pending_beats.delete();
        pending_open = 1'b1;
      end

      // commands
      if (be_cmd_valid && be_cmd_ready) begin
        int t;
        int f;
        t = int'(be_cmd.tag);
        f = int'(be_cmd.fn);
        if (be_cmd.kind == BE_CMD_ABORT_FN) begin
          if (!abort_requested[f] || abort_sent_for[f]) begin
            $error("abort of function %0d not requested or sent twice", f);
            errors++;
          end
          if (wr_beats_in[f] != wr_beats_out[f]) begin
            $error("abort of function %0d ahead of %0d write beats", f,
                   wr_beats_in[f] - wr_beats_out[f]);
            errors++;
          end
          if (!busy_low_seen[f]) begin
            $error("abort of function %0d while its mover stayed busy", f);
            errors++;
          end
          for (int u = 0; u < NUM_TAGS; u++) begin
            if (tag_before_abort[u] && tag_state[u] == Queued) begin
              $error("abort of function %0d ahead of its queued tag %0d", f, u);
              errors++;
            end
          end
          abort_sent_for[f] = 1'b1;
          // the back end returns every tag of the function
          foreach (backend_tags[i]) begin
            int u;
            u = backend_tags[i];
            if (tag_fn[u] == f) begin
              data_left[u] = 0;
              ready_at[u] = int'(cycle) + $urandom_range(20);
              tag_be_abort[u] = 1'b1;
            end
          end
        end else begin
          hal_ctx_be_t c;
          bit lba;
          c = ctx_memory[t];
          lba = c.opcode == OPC_IO_READ || c.opcode == OPC_IO_WRITE ||
              c.opcode == OPC_IO_WRITE_ZEROES;
          if (tag_state[t] != Queued || f != tag_fn[t] || be_cmd.opcode != c.opcode ||
              be_cmd.nsid != c.nsid || be_cmd.length != c.length || be_cmd.cdw10 != c.cdw10 ||
              be_cmd.cdw11 != c.cdw11 || be_cmd.cdw12 != c.cdw12 || be_cmd.cdw13 != c.cdw13 ||
              be_cmd.slba != (lba ? {c.cdw11, c.cdw10} : 64'd0) ||
              be_cmd.nlb != (lba ? c.cdw12[15:0] : 16'd0)) begin
            $error("command of tag %0d state %0d differs from its context", t, tag_state[t]);
            errors++;
          end
          if (abort_sent_for[f]) begin
            $error("command of function %0d after its abort", f);
            errors++;
          end
          if (tag_read[t] && rd_limit[f] != 0 && outstanding_units[f] != 0 &&
              outstanding_units[f] + tag_units[t] > int'(rd_limit[f])) begin
            $error("function %0d read limit %0d passed: %0d + %0d", f, rd_limit[f],
                   outstanding_units[f], tag_units[t]);
            errors++;
          end
          if (f == probe_fn && flood_fn >= 0) begin
            longint unsigned wait_cycles;
            wait_cycles = cycle - tag_dispatched_at[t];
            if (wait_cycles > probe_latency_max) probe_latency_max = wait_cycles;
          end
          outstanding_units[f] += tag_units[t];
          queued_count[f]--;
          tag_state[t] = AtBackEnd;
          backend_tags.push_back(t);
          data_left[t] = tag_read[t] ? int'(c.length) : 0;
          data_offset[t] = 0;
          ready_at[t] = int'(cycle) + $urandom_range(cpl_delay_max);

        end
      end
      be_cmd_ready <= chance(cmd_ready_percent);

      // read stream
      if (be_rd_tvalid && be_rd_tready) begin
        hal_be_beat_t b;
        b = '{
            data: be_rd_tdata,
            keep: be_rd_tkeep,
            tag: be_rd_tid,
            offset: be_rd_tuser.offset,
            poison: 1'b0,
            last: be_rd_tlast
        };
        if (packet_beat == 0) begin
          tag_packets[packet.tag]++;
          first_beat_tag = packet.tag;
          first_beat_pending = 1'b1;
          pending_open = 1'b0;
        end
        if (pending_open) begin
          if (!current_drop) expect_forward.push_back(b);
        end else begin
          pending_beats.push_back(b);
        end
        packet_beat++;
        if (packet_beat == packet.beats) begin
          packet_active = 1'b0;
        end
      end
      if (!be_rd_tvalid || be_rd_tready) begin
        if (!packet_active) begin
          int candidates[$];
          candidates.delete();
          candidates.delete();
          if (strays.size() != 0) begin
            packet = strays.pop_front();
            packet_active = 1'b1;
            packet_beat = 0;
          end else begin
            foreach (backend_tags[i]) begin
              if (data_left[backend_tags[i]] != 0) candidates.push_back(backend_tags[i]);
            end
            if (candidates.size() != 0) begin
              int t;
              int bytes;
              t = candidates[$urandom_range(candidates.size()-1)];
              bytes = 512 * (1 + $urandom_range(3));
              if (bytes > data_left[t]) bytes = data_left[t];
              packet = '{tag: t, offset: data_offset[t], beats: (bytes + 63) / 64, stray: 1'b0};
              data_left[t] -= bytes;
              data_offset[t] += bytes;
              packet_active = 1'b1;
              packet_beat   = 0;
            end
          end
        end
        if (packet_active && !chance(rd_gap_percent)) begin
          be_rd_tvalid <= 1'b1;
          for (int i = 0; i < 16; i++) be_rd_tdata[i*32+:32] <= $urandom();
          be_rd_tkeep <= packet_beat == packet.beats - 1 ? {$urandom(), $urandom()} | 64'h1 : '1;
          be_rd_tid   <= TAG_W'(packet.tag);
          be_rd_tuser <= '{offset: XFER_OFF_W'(packet.offset)};
          be_rd_tlast <= packet_beat == packet.beats - 1;
        end else begin
          be_rd_tvalid <= 1'b0;
        end
      end

      // completions
      if (be_cpl_valid && be_cpl_ready) begin
        int t;
        t = int'(be_cpl.tag);
        tag_packets_at_cpl[t] = tag_packets[t];
        if (tag_read[t]) outstanding_units[tag_fn[t]] -= tag_units[t];
        if ({be_cpl.status.sct, be_cpl.status.sc} != 0) begin
          tag_error[t] = 1'b1;
          if (tag_read[t] && chance(stray_percent)) begin
            strays.push_back('{tag: t, offset: data_offset[t], beats: 8, stray: 1'b1});
            tag_strays[t]++;
          end
        end
        begin
          int found[$];
          found = backend_tags.find_first_index(x) with (x == t);
          if (found.size() == 0) begin
            $error("back end completed tag %0d twice", t);
            errors++;
          end else begin
            backend_tags.delete(found[0]);
          end
        end
      end
      if (!be_cpl_valid || be_cpl_ready) begin
        int candidates[$];
        candidates.delete();
        foreach (backend_tags[i]) begin
          int t;
          t = backend_tags[i];
          if (data_left[t] == 0 && ready_at[t] <= int'(cycle) &&
              !(packet_active && packet.tag == t) && !(be_cpl_valid && int'(be_cpl.tag) == t))
          begin
            candidates.push_back(t);
          end
        end
        if (candidates.size() != 0 && chance(70)) begin
          int t;
          hal_status_t status;
          t = candidates[$urandom_range(candidates.size()-1)];
          status = STATUS_SUCCESS;
          if (tag_be_abort[t]) begin
            status = status_generic(SC_ABORT_REQUESTED);
          end else if (chance(error_percent)) begin
            status = '{dnr: 1'b0, more: 1'b0, crd: 2'b00, sct: SCT_MEDIA, sc: 8'h81};
          end
          be_cpl_valid <= 1'b1;
          be_cpl <= '{tag: tag_t'(t), status: status, dw0: $urandom()};
        end else begin
          be_cpl_valid <= 1'b0;
        end
      end
    end
  end

  // events and streams
  hal_be_cpl_t cpl_expect[NUM_TAGS];

  always @(posedge clk) begin
    if (be_cpl_valid && be_cpl_ready) begin
      cpl_expect[be_cpl.tag] <= be_cpl;
    end
  end

  int h2d_start_due[NUM_TAGS];
  int h2d_abort_due[NUM_TAGS];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_beat_ready <= 1'b0;
    end else begin
      if (rd_beat_valid && rd_beat_ready) begin
        if (expect_forward.size() == 0) begin
          $error("forwarded read beat of tag %0d not expected", rd_beat.tag);
          errors++;
        end else if (rd_beat != expect_forward[0]) begin
          $error("forwarded read beat of tag %0d differs (want tag %0d)", rd_beat.tag,
                 expect_forward[0].tag);
          errors++;
          void'(expect_forward.pop_front());
        end else begin
          void'(expect_forward.pop_front());
        end
      end
      rd_beat_ready <= chance(rd_ready_percent);

      if (data_inc_valid) begin
        tag_data_events[data_inc_tag]++;
        inc_events++;
      end
      if (data_err_valid) begin
        tag_data_events[data_err_tag]++;
        err_events++;
      end
      if (data_inc_valid && data_err_valid && data_inc_tag == data_err_tag) begin
        $error("both data events for tag %0d", data_inc_tag);
        errors++;
      end

      if (h2d_start_valid) begin
        int t;
        t = int'(h2d_start.tag);
        if (tag_drop_start_due[t]) begin
          // a host-to-device command dropped by a reset gets its start too
          if (int'(h2d_start.fn) != tag_fn[t]) begin
            $error("h2d start of dropped tag %0d with the wrong function", t);
            errors++;
          end
          tag_drop_start_due[t] = 1'b0;
        end else begin
          if (!tag_h2d[t] || tag_h2d_started[t] || int'(h2d_start.fn) != tag_fn[t] ||
              tag_state[t] < AtBackEnd) begin
            $error("unexpected h2d start for tag %0d", t);
            errors++;
          end
          tag_h2d_started[t] = 1'b1;
        end
      end
      if (h2d_abort_valid) begin
        int t;
        t = int'(h2d_abort_tag);
        if (!tag_h2d[t] || {cpl_expect[t].status.sct, cpl_expect[t].status.sc} == 0) begin
          $error("unexpected h2d abort for tag %0d", t);
          errors++;
        end
        tag_h2d_aborted[t] = 1'b1;
      end

      if (cpl_valid) begin
        int t;
        t = int'(cpl.tag);
        if (tag_state[t] == Queued) begin
          // a command dropped by a function reset
          if (!quiesce[tag_fn[t]] || cpl.status != status_generic(
                  SC_ABORT_REQUESTED
              ) || cpl.dw0 != 0) begin
            $error("tag %0d completed from the queue without an abort", t);
            errors++;
          end
          queued_count[tag_fn[t]]--;
          queue_drops++;
          tag_drop_start_due[t] = tag_h2d[t];
        end else if (tag_state[t] != AtBackEnd || cpl != cpl_expect[t]) begin
          $error("completion of tag %0d in state %0d differs from the back end's", t, tag_state[t]);
          errors++;
        end else begin
          if (tag_data_events[t] != tag_packets_at_cpl[t]) begin
            $error("completion of tag %0d ahead of its data events (%0d of %0d)", t,
                   tag_data_events[t], tag_packets_at_cpl[t]);
            errors++;
          end
          if (tag_h2d[t] && {cpl.status.sct, cpl.status.sc} != 0 && !tag_h2d_aborted[t]) begin
            $error("h2d tag %0d failed without h2d abort", t);
            errors++;
          end
          if (tag_h2d[t] && !tag_h2d_started[t]) begin
            $error("h2d tag %0d completed without h2d start", t);
            errors++;
          end
        end
        tag_state[t] = Completed;
        completed++;
      end
    end
  end

  // tags return to the pool once every packet of theirs has gone by
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_state[t] == Completed && tag_data_events[t] == tag_packets[t] &&
            !tag_drop_start_due[t] &&
            !(packet_active && packet.tag == t) && !stray_waiting(
                t
            )) begin
          tag_state[t] = 0;
          tag_free.push_back(t);
        end
      end
    end
  end

  function automatic bit stray_waiting(int t);
    foreach (strays[i]) begin
      if (strays[i].tag == t) return 1'b1;
    end
    return first_beat_pending && first_beat_tag == t;
  endfunction

  // write stream from the mover
  hal_be_beat_t wr_expect[$];
  int wr_packet_fn[$];
  int wr_fn;
  int wr_left;
  int busy_tail[NUM_FN];
  int mover_hold[NUM_FN];
  int late_fn;
  bit winding_down;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_beat_valid <= 1'b0;
      be_wr_tready  <= 1'b0;
      wr_left = 0;
      h2d_busy <= '0;
      wr_expect.delete();
      wr_packet_fn.delete();
      late_fn = -1;
      for (int f = 0; f < NUM_FN; f++) mover_hold[f] = 0;
    end else begin
      if (wr_beat_valid && wr_beat_ready) begin
        wr_expect.push_back(wr_beat);
        wr_packet_fn.push_back(wr_fn);
        wr_beats_in[wr_fn]++;
        wr_left--;
      end
      if (be_wr_tvalid && be_wr_tready) begin
        hal_be_beat_t want;
        int f;
        want = wr_expect.pop_front();
        f = wr_packet_fn.pop_front();
        wr_beats_out[f]++;
        if (be_wr_tdata != want.data || be_wr_tkeep != want.keep || be_wr_tid != want.tag ||
            be_wr_tuser.poison != want.poison || be_wr_tuser.offset != want.offset ||
            be_wr_tlast != want.last) begin
          $error("write stream beat of tag %0d differs", want.tag);
          errors++;
        end
      end
      be_wr_tready <= chance(wr_ready_percent);
      if (!wr_beat_valid || wr_beat_ready) begin
        if (wr_left == 0 && late_fn >= 0 && mover_hold[late_fn] <= 8) begin
          // the last packet the mover started before the reset
          wr_fn   = late_fn;
          wr_left = 1 + $urandom_range(7);
          late_fn = -1;
        end else if (wr_left == 0 && !winding_down && chance(wr_percent)) begin
          int f;
          f = $urandom_range(functions_used - 1);
          if (!quiesce[f]) begin
            wr_fn = f;
            wr_left = 1 + $urandom_range(7);
            busy_tail[f] = $urandom_range(6);
          end
        end
        if (wr_left != 0) begin
          wr_beat_valid <= 1'b1;
          for (int i = 0; i < 16; i++) wr_beat.data[i*32+:32] <= $urandom();
          wr_beat.keep <= {$urandom(), $urandom()};
          wr_beat.tag <= tag_t'($urandom_range(NUM_TAGS - 1));
          wr_beat.offset <= XFER_OFF_W'($urandom());
          wr_beat.poison <= chance(10);
          wr_beat.last <= wr_left == 1;
        end else begin
          wr_beat_valid <= 1'b0;
        end
      end
      for (int f = 0; f < NUM_FN; f++) begin
        if (mover_hold[f] != 0) mover_hold[f]--;
        if ((wr_left != 0 && wr_fn == f) || mover_hold[f] != 0 || late_fn == f) begin
          h2d_busy[f] <= 1'b1;
        end else if (busy_tail[f] != 0) begin
          busy_tail[f]--;
          h2d_busy[f] <= 1'b1;
        end else begin
          h2d_busy[f] <= 1'b0;
        end
      end
    end
  end

  // function resets and bus master enable
  int abort_phase;
  int abort_target;
  int aborts_done;
  int queue_drops;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_valid <= 1'b0;
      quiesce <= '0;
      bme <= '1;
      abort_phase = 0;
    end else begin
      for (int f = 0; f < NUM_FN; f++) begin
        if (abort_requested[f] && !abort_sent_for[f] && !h2d_busy[f]) busy_low_seen[f] = 1'b1;
      end
      if (toggle_bme && cycle % 300 == 0) begin
        int f;
        f = $urandom_range(functions_used - 1);
        bme[f] <= !bme[f];
      end
      case (abort_phase)
        0: begin
          if (aborts && cycle % 2000 == 1000) begin
            abort_target = $urandom_range(functions_used - 1);
            quiesce[abort_target] <= 1'b1;
            abort_phase = 1;
          end
        end
        1: begin
          abort_valid <= 1'b1;
          abort_fn <= fn_t'(abort_target);
          abort_requested[abort_target] = 1'b1;
          busy_low_seen[abort_target]   = 1'b0;
          for (int t = 0; t < NUM_TAGS; t++) begin
            tag_before_abort[t] = tag_fn[t] == abort_target && tag_state[t] == Queued;
          end
          // a packet of the function is still on its way through the mover
          mover_hold[abort_target] = 20 + $urandom_range(180);
          late_fn = abort_target;
          abort_phase = 2;
        end
        2: begin
          if (abort_valid && abort_ready) begin
            if (!abort_sent_for[abort_target]) begin
              $error("abort acknowledged before the back end took it");
              errors++;
            end
            abort_valid <= 1'b0;
            aborts_done++;
            abort_phase = 3;
          end
        end
        default: begin
          // the reset ends once every tag of the function has completed
          if (function_idle(abort_target)) begin
            quiesce[abort_target] <= 1'b0;
            abort_requested[abort_target] = 1'b0;
            abort_sent_for[abort_target] = 1'b0;
            abort_phase = 0;
          end
        end
      endcase
    end
  end

  function automatic bit function_idle(int f);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_fn[t] == f && (tag_state[t] == Pending || tag_state[t] == Queued ||
                             tag_state[t] == AtBackEnd)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // round robin on picks: a function is not picked twice while another waits
  longint unsigned last_pick[NUM_FN];
  longint unsigned waiting_since[NUM_FN];
  int unpicked[NUM_FN];

  always @(posedge clk) begin
    if (rst_n && check_round_robin) begin
      if (dec_disp_valid && dec_disp_ready) unpicked[int'(dec_disp.fn)]++;
      if (walk_disp_valid && walk_disp_ready) unpicked[int'(walk_disp.fn)]++;
      if (ctx_rd_valid) begin
        int f;
        f = tag_fn[ctx_rd_tag];
        unpicked[f]--;
        for (int g = 0; g < NUM_FN; g++) begin
          if (g != f && last_pick[f] != 0 && unpicked[g] != 0 && waiting_since[g] + 2 < last_pick[f]
              && last_pick[g] < last_pick[f]) begin
            $error("function %0d picked twice while function %0d waited", f, g);
            errors++;
          end
        end
        last_pick[f] = cycle;
      end
      for (int f = 0; f < NUM_FN; f++) begin
        if (unpicked[f] == 0) waiting_since[f] = cycle + 1;
      end
    end
  end

  // ready outputs stay low in reset
  always @(negedge clk) begin
    if (clocked && !rst_n && (dec_disp_ready || walk_disp_ready || be_cpl_ready || be_rd_tready ||
                   wr_beat_ready || abort_ready)) begin
      $error("a ready output is high in reset");
      errors++;
    end
  end

  // control
  task automatic model_reset();
    tag_free.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_free.push_back(t);
      tag_state[t] = 0;
      tag_fn[t] = -1;
      tag_packets[t] = 0;
      tag_data_events[t] = 0;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      queued_count[f] = 0;
      outstanding_units[f] = 0;
      abort_sent_for[f] = 1'b0;
      abort_requested[f] = 1'b0;
      wr_beats_in[f] = 0;
      wr_beats_out[f] = 0;
      busy_tail[f] = 0;
      last_pick[f] = 0;
      waiting_since[f] = 0;
      unpicked[f] = 0;
    end
    pending_beats.delete();
    pending_open = 1'b1;
    current_drop = 0;
    expected_drops = 0;
    expected_forwards = 0;
    aborts_done = 0;
    queue_drops = 0;
    err_events = 0;
    inc_events = 0;
    issued = 0;
    completed = 0;
  endtask

  initial begin
    int seed;
    int waited;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    cycle = 0;
    errors = 0;
    winding_down = 1'b0;
    commands_total = 3000;
    disp_percent = 50;
    cmd_ready_percent = 70;
    cpl_delay_max = 200;
    error_percent = 10;
    stray_percent = 50;
    rd_gap_percent = 10;
    rd_ready_percent = 80;
    wr_percent = 30;
    wr_ready_percent = 70;
    read_percent = 50;
    max_nlb = 15;
    functions_used = NUM_FN;
    toggle_bme = 1'b0;
    resumed_after_loss = 0;
    aborts = 1'b0;
    check_round_robin = 1'b0;
    reset_at = 0;
    flood_fn = -1;
    probe_fn = -1;
    probe_latency_max = 0;
    probe_count = 0;
    rd_limit = '0;
    case (scenario)
      "random": begin
        toggle_bme = 1'b1;
        for (int f = 0; f < NUM_FN; f++) rd_limit[f] = BE_RD_LIMIT_W'($urandom_range(64));
      end
      "round_robin": begin
        disp_percent = 100;
        cmd_ready_percent = 30;
        error_percent = 0;
        check_round_robin = 1'b1;
      end
      "read_limit": begin
        commands_total = 1500;
        disp_percent = 100;
        cmd_ready_percent = 100;
        cpl_delay_max = 2000;
        error_percent = 0;
        read_percent = 100;
        max_nlb = 31;
        flood_fn = 0;
        probe_fn = 1;
        rd_limit[0] = 12'd64;
      end
      "abort": begin
        aborts = 1'b1;
        cmd_ready_percent = 40;
        wr_percent = 60;
        for (int f = 0; f < NUM_FN; f++) rd_limit[f] = BE_RD_LIMIT_W'($urandom_range(64));
      end
      "reset": begin
        toggle_bme = 1'b1;
        reset_at   = 4000;
      end
      "bme_resume": begin
        // long reads of two functions whose bus master enable toggles mid-stream
        commands_total = 600;
        toggle_bme = 1'b1;
        functions_used = 2;
        read_percent = 100;
        max_nlb = 63;
        error_percent = 0;
        aborts = 1'b0;
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    model_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      model_reset();
      rst_n <= 1'b1;
      $display("reset applied in mid-traffic at cycle %0d", cycle);
    end

    waited = 0;
    while (completed < commands_total || issued < commands_total) begin
      @(posedge clk);
      waited++;
      if (waited > 2000000) begin
        $fatal(1, "watchdog: %0d of %0d commands completed", completed, commands_total);
      end
    end
    winding_down = 1'b1;
    repeat (200) @(posedge clk);
    if (expect_forward.size() != 0) begin
      $error("%0d read beats never forwarded", expect_forward.size());
      errors++;
    end
    if (expected_drops != err_events || expected_forwards != inc_events) begin
      $error("packets: %0d dropped and %0d forwarded, events %0d and %0d", expected_drops,
             expected_forwards, err_events, inc_events);
      errors++;
    end
    $display("read packets: %0d forwarded, %0d dropped, %0d after a lost packet", inc_events,
             err_events, resumed_after_loss);
    if (scenario == "bme_resume" && resumed_after_loss == 0) begin
      $error("no packet arrived after its tag lost one with bus master enable set again");
      errors++;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      if (wr_beats_in[f] != wr_beats_out[f]) begin
        $error("function %0d: %0d write beats in, %0d out", f, wr_beats_in[f], wr_beats_out[f]);
        errors++;
      end
    end
    if (flood_fn >= 0) begin
      $display("queue-depth-one reads: %0d, longest wait for the back end: %0d cycles",
               probe_count, probe_latency_max);
      if (probe_latency_max > 20) begin
        $error("a queue-depth-one read waited %0d cycles behind the flood", probe_latency_max);
        errors++;
      end
    end
    $display(
        "%0d commands completed in %0d cycles, %0d function aborts, %0d dropped from the queue",
        completed, cycle, aborts_done, queue_drops);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
