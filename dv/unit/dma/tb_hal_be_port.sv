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
  int job_percent;
  int update_percent;
  int update_fn;
  int job_bytes_max;
  int update_npid_min;
  int fdp_gap_percent;
  int fdp_job_ready_percent;
  bit shape_sweep;
  bit merge_rate;
  bit early_cpl;
  bit rate_check;
  bit order_check;

  // dut ports
  logic dec_disp_valid;
  logic dec_disp_ready;
  hal_tag_msg_t dec_disp;
  logic walk_disp_valid;
  logic walk_disp_ready;
  hal_disp_t walk_disp;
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
  hal_h2d_start_t h2d_start;
  logic pi_cmd_valid;
  hal_pi_cmd_t pi_cmd;
  logic rd_err_valid;
  tag_t rd_err_tag;
  logic h2d_abort_valid;
  tag_t h2d_abort_tag;
  logic h2d_done_valid;
  tag_t h2d_done_tag;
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
      .h2d_done_valid_i (h2d_done_valid),
      .h2d_done_tag_i   (h2d_done_tag),
      .wr_beat_valid_i  (wr_beat_valid),
      .wr_beat_ready_o  (wr_beat_ready),
      .wr_beat_i        (wr_beat),
      .rd_beat_valid_o  (rd_beat_valid),
      .rd_beat_ready_i  (rd_beat_ready),
      .rd_beat_o        (rd_beat),
      .pi_cmd_valid_o   (pi_cmd_valid),
      .pi_cmd_o         (pi_cmd),
      .rd_err_valid_i   (rd_err_valid),
      .rd_err_tag_i     (rd_err_tag),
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
  bit tag_job[NUM_TAGS];
  bit tag_update[NUM_TAGS];
  int update_left[NUM_TAGS];
  int update_offset[NUM_TAGS];
  int update_in_stream[NUM_TAGS];
  bit done_owed[NUM_TAGS];
  bit update_cpl_seen[NUM_TAGS];
  bit row_held[NUM_TAGS];
  int discards[$];
  int tag_units[NUM_TAGS];
  int tag_packets[NUM_TAGS];
  int tag_data_events[NUM_TAGS];
  int tag_packets_at_cpl[NUM_TAGS];
  int tag_strays[NUM_TAGS];
  bit tag_h2d_started[NUM_TAGS];
  // protection fields: metadata address, command fields sent, failed reads
  haddr_t tag_meta_addr[NUM_TAGS];
  bit pi_cmd_seen[NUM_TAGS];
  bit check_failed[NUM_TAGS];
  longint unsigned last_beat_at[NUM_TAGS];
  int rd_err_percent;
  int rd_errs_sent;
  int silent_drops;
  int pi_cmds_seen;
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
    c.cdw14 = $urandom();
    c.cdw15 = $urandom();
    c.pi.meta = chance(50);
    c.pi.meta_host = c.pi.meta && chance(70);
    c.pi.pi_type = hal_pi_type_e'($urandom_range(3));
    c.pi.lbads = chance(50) ? 4'(LBADS_512) : 4'(LBADS_4K);
    c.pi.mptr = {$urandom(), $urandom()};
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
    if (job_percent + update_percent != 0) begin
      c.place = hal_place_t'($urandom);
      c.fdp = make_copy(1'b0);
      kind = $urandom_range(99);
      if (update_fn >= 0) begin
        kind = f == update_fn ? job_percent : 100;
      end
      if (kind < job_percent) begin
        int numd;
        // ruh status: NUMD in cdw11, (NUMD + 1) * 4 bytes
        numd = chance(30) ? $urandom_range(31) : $urandom_range(job_bytes_max / 4 - 1);
        c.opcode = OPC_IO_MGMT_RECV;
        c.dir = DIR_D2H;
        c.cdw10 = {c.cdw10[31:8], IO_MGMT_MO_RUH};
        c.cdw11 = 32'(numd);
        c.length = XFER_LEN_W'((numd + 1) * 4);
      end else if (kind < job_percent + update_percent) begin
        int npid;
        // ruh update: NPID in cdw10 bits 31:16, (NPID + 1) * 2 bytes
        npid = shape_sweep || chance(50) ?
            $urandom_range(63) : (chance(80) ? $urandom_range(255) : $urandom_range(1023));
        if (npid < update_npid_min) npid = update_npid_min + $urandom_range(255);
        c.opcode = OPC_IO_MGMT_SEND;
        c.dir = DIR_H2D;
        c.fdp = make_copy(shape_sweep);
        c.cdw10 = {16'(npid), c.cdw10[15:8], IO_MGMT_MO_RUH};
        c.length = XFER_LEN_W'((npid + 1) * 2);
      end
    end
    return c;
  endfunction

  // namespace rows of the placement commands
  typedef struct {
    int rgif;
    int nrg;
    int nph;
  } shape_t;

  shape_t shapes[$];
  int shape_next;

  function automatic hal_fdp_copy_t make_copy(bit sweep);
    hal_fdp_copy_t copy;
    copy = '0;
    for (int h = 0; h < FDP_NS_HANDLES; h++) copy.row.ruhid[h] = RUHID_W'($urandom);
    if (sweep) begin
      shape_t shape;
      shape = shapes[shape_next%shapes.size()];
      shape_next++;
      copy.rgif = RGIF_W'(shape.rgif);
      copy.nrg = NRG_W'(shape.nrg);
      copy.row.nph = NPH_W'(shape.nph);
    end else begin
      copy.rgif = RGIF_W'(chance(80) ? $urandom_range(13) : $urandom_range(15));
      copy.nrg = NRG_W'(chance(80) ? 1 + $urandom_range(3) : $urandom_range(7));
      copy.row.nph = NPH_W'(chance(90) ? 1 + $urandom_range(7) : $urandom_range(8));
    end
    return copy;
  endfunction

  // translated identifier, from the placement identifier rules
  function automatic logic [15:0] expect_xlate(logic [15:0] pid, hal_fdp_copy_t copy);
    int group;
    int handle;
    if (copy.rgif == 0) begin
      group  = 0;
      handle = int'(pid);
    end else begin
      group  = int'(pid) >> (16 - int'(copy.rgif));
      handle = int'(pid) % (1 << (16 - int'(copy.rgif)));
    end
    if (group < int'(copy.nrg) && handle < int'(copy.row.nph)) begin
      return 16'h8000 | 16'((group % 4) * 16) | 16'(copy.row.ruhid[handle]);
    end
    return 16'h0000;
  endfunction

  // identifiers near the edges of the row, valid or not
  function automatic logic [15:0] make_pid(hal_fdp_copy_t copy);
    int handle_bits;
    int group;
    int handle;
    handle_bits = 16 - int'(copy.rgif);
    if (chance(20)) return 16'($urandom);
    if (chance(50)) begin
      group  = $urandom_range(int'(copy.nrg));
      handle = $urandom_range(int'(copy.row.nph));
    end else begin
      group  = copy.nrg == 0 ? 0 : $urandom_range(int'(copy.nrg) - 1);
      handle = copy.row.nph == 0 ? 0 : $urandom_range(int'(copy.row.nph) - 1);
    end
    if (copy.rgif == 0) group = 0;
    else if (group >= (1 << int'(copy.rgif))) group = (1 << int'(copy.rgif)) - 1;
    if (handle >= (1 << handle_bits)) handle = (1 << handle_bits) - 1;
    return 16'((group << handle_bits) | handle);
  endfunction

  // context read port, one cycle
  always @(posedge clk) begin
    if (ctx_rd_valid) begin
      ctx <= ctx_memory[ctx_rd_tag];
      if (rst_n && tag_state[ctx_rd_tag] == Queued) note_read(int'(ctx_rd_tag));
    end
  end

  // Dispatch order. Every command gets a serial number when the port takes
  // it, and each port must pass a function's commands in that order. A
  // command is at the head of its function's list from its first context
  // read after the last read of the command before it.
  typedef struct {
    longint unsigned at;
    int fn;
  } send_t;

  int tag_serial[NUM_TAGS];
  int serial_fn[$];
  int serial_before[$];
  longint unsigned serial_start[$];
  longint unsigned serial_last_read[$];
  int serial_reads[$];
  int last_serial[NUM_FN];
  int last_sent_serial[2][NUM_FN];
  send_t sends_of_kind[2][$];
  int others_max[2];
  int head_waits[2];
  longint unsigned rate_first;
  longint unsigned rate_last;
  int rate_count;

  task automatic note_queued(int t);
    int f;
    f = tag_fn[t];
    tag_serial[t] = serial_fn.size();
    serial_fn.push_back(f);
    serial_before.push_back(last_serial[f]);
    serial_start.push_back(0);
    serial_last_read.push_back(0);
    serial_reads.push_back(0);
    last_serial[f] = tag_serial[t];
  endtask

  task automatic note_read(int t);
    int serial;
    int previous;
    serial = tag_serial[t];
    previous = serial_before[serial];
    if (serial_start[serial] == 0 || (previous >= 0 &&
                                      serial_start[serial] <= serial_last_read[previous])) begin
      serial_start[serial] = cycle;
      serial_reads[serial] = 0;
    end
    serial_last_read[serial] = cycle;
    serial_reads[serial]++;
  endtask

  // port 0 is the back-end command port, port 1 the job queue
  task automatic note_sent(int t, int port);
    int serial;
    int f;
    serial = tag_serial[t];
    f = tag_fn[t];
    if (serial <= last_sent_serial[port][f]) begin
      $error("tag %0d of function %0d passed port %0d out of order", t, f, port);
      errors++;
    end
    last_sent_serial[port][f] = serial;
    if (tag_job[t] || tag_update[t]) note_place_taken(t, tag_job[t] ? 1 : 0);
  endtask

  // Sends of other functions that took a place of the same kind while the
  // command was at its head. A command read again from there has waited. A waiting command is served before any other
  // function is served twice, after the sends already under way: three for a
  // row (the send stage and the two stages behind it) and four for a job,
  // whose queue adds two but whose sends at the head's first read are already
  // in it.
  task automatic note_place_taken(int t, int kind);
    int serial;
    int f;
    int others;
    longint unsigned start;
    serial = tag_serial[t];
    f = tag_fn[t];
    start = serial_start[serial];
    others = 0;
    for (int i = sends_of_kind[kind].size() - 1; i >= 0; i--) begin
      if (sends_of_kind[kind][i].at < start) break;
      if (sends_of_kind[kind][i].fn != f) others++;
    end
    if (serial_reads[serial] > 1) head_waits[kind]++;
    if (others > others_max[kind]) others_max[kind] = others;
    if (order_check && others > functions_used + 2 + kind) begin
      $error("%s of tag %0d waited while other functions took %0d places", kind != 0 ? "job" : "update",
             t, others);
      errors++;
    end
    sends_of_kind[kind].push_back('{at: cycle, fn: f});
  endtask

  // protection fields of every send, from the context and the walker
  function automatic hal_pi_cmd_t expect_pi_cmd(int t);
    hal_pi_cmd_t want;
    hal_ctx_be_t c;
    c = ctx_memory[t];
    want = '0;
    want.tag = tag_t'(t);
    want.fn = fn_t'(tag_fn[t]);
    if (c.opcode == OPC_IO_READ || c.opcode == OPC_IO_WRITE || c.opcode == OPC_IO_WRITE_ZEROES) begin
      want.meta = c.pi.meta;
      want.meta_host = c.pi.meta_host;
      want.pi_type = c.pi.pi_type;
    end
    want.prinfo = hal_prinfo_t'(c.cdw12[29:26]);
    want.lbads = c.pi.lbads;
    want.ilbrt = c.cdw14;
    want.lbat = c.cdw15[15:0];
    want.lbatm = c.cdw15[31:16];
    want.meta_addr = tag_meta_addr[t];
    return want;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pi_cmd_valid) begin
      int t;
      t = int'(pi_cmd.tag);
      pi_cmds_seen++;
      if (tag_state[t] != Queued || pi_cmd_seen[t] || pi_cmd != expect_pi_cmd(t)) begin
        $error("protection fields of tag %0d state %0d differ from its context", t, tag_state[t]);
        errors++;
      end
      pi_cmd_seen[t] = 1'b1;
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
        message = source == 0 ? dec_disp : '{tag: walk_disp.tag, fn: walk_disp.fn};
        if (valid && ready) begin
          int t;
          t = int'(message.tag);
          tag_state[t] = Queued;
          note_queued(t);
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
            tag_job[t] = ctx_memory[t].opcode == OPC_IO_MGMT_RECV && ctx_memory[t].dir == DIR_D2H &&
                ctx_memory[t].length != 0;
            tag_update[t] = ctx_memory[t].opcode == OPC_IO_MGMT_SEND &&
                ctx_memory[t].dir == DIR_H2D && ctx_memory[t].length != 0;
            tag_units[t] = tag_read[t] || tag_job[t] ? (int'(ctx_memory[t].length) + 511) / 512 : 0;
            update_left[t] = tag_update[t] ? int'(ctx_memory[t].length) : 0;
            update_offset[t] = 0;
            update_in_stream[t] = 0;
            update_cpl_seen[t] = 1'b0;
            tag_packets[t] = 0;
            tag_data_events[t] = 0;
            tag_strays[t] = 0;
            tag_h2d_started[t] = 1'b0;
            pi_cmd_seen[t] = 1'b0;
            check_failed[t] = 1'b0;
            tag_meta_addr[t] = ctx_memory[t].pi.mptr;
            issued++;
            if (source == 0) begin
              dec_disp_valid <= 1'b1;
              dec_disp <= '{tag: tag_t'(t), fn: fn_t'(f)};
            end else begin
              bit meta_valid;
              haddr_t meta_addr;
              // the walker's address wins over MPTR when it read one
              meta_valid = chance(50);
              meta_addr = {$urandom(), $urandom()};
              if (meta_valid) tag_meta_addr[t] = meta_addr;
              walk_disp_valid <= 1'b1;
              walk_disp <= '{tag: tag_t'(t), fn: fn_t'(f), meta_valid: meta_valid, meta_addr: meta_addr};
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

  // placement state seen by the back end and the merge checks
  int live_updates;
  int table_full_cycles;
  int other_sends_while_full;
  bit fdp_in_packet;
  bit first_is_job;
  int fdp_forwards;
  int fdp_drops;
  int fdp_completions;
  int start_source;
  bit start_other_waited;
  int contended_starts;
  int contended_completions;
  longint unsigned rate_cycles;
  longint unsigned rate_beats;

  // bookkeeping of one beat taken from the merged read stream
  task automatic take_read_beat(hal_be_beat_t b, bit first);
    last_beat_at[b.tag] = cycle;
    if (first) begin
      tag_packets[b.tag]++;
      first_beat_tag = int'(b.tag);
      first_beat_pending = 1'b1;
      pending_open = 1'b0;
    end
    if (pending_open) begin
      if (!current_drop) expect_forward.push_back(b);
    end else begin
      pending_beats.push_back(b);
    end
  endtask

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
        if (tag_job[t]) begin
          if (current_drop) fdp_drops++;
          else fdp_forwards++;
        end
        if (!current_drop && check_failed[t]) begin
          // dropped after a failed check, with no data event of its own
          silent_drops++;
          tag_data_events[t]++;
          first_beat_pending = 1'b0;
          pending_beats.delete();
          pending_open = 1'b1;
          current_drop = 1;
        end else if (current_drop) begin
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
            if (tag_before_abort[u] && tag_state[u] == Queued && !tag_job[u]) begin
              $error("abort of function %0d ahead of its queued tag %0d", f, u);
              errors++;
            end
          end
          abort_sent_for[f] = 1'b1;
          if (stream_xlate_in_reset[f] != 0) aborts_after_xlate++;
          stream_xlate_in_reset[f] = 0;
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
              be_cmd.place != c.place || tag_job[t] || be_cmd.cdw14 != c.cdw14 ||
              be_cmd.cdw15 != c.cdw15 || !pi_cmd_seen[t] ||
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
          note_sent(t, 0);
          if (rate_check) begin
            if (rate_count == 0) rate_first = cycle;
            rate_last = cycle;
            rate_count++;
          end
          outstanding_units[f] += tag_units[t];
          queued_count[f]--;
          tag_state[t] = AtBackEnd;
          backend_tags.push_back(t);
          if (tag_update[t]) begin
            if (live_updates >= FDP_UPDATE_ROWS) begin
              $error("update of tag %0d beyond %0d rows", t, FDP_UPDATE_ROWS);
              errors++;
            end
            live_updates++;
            update_open.push_back(t);
            done_owed[t] = 1'b1;
            row_held[t]  = 1'b1;
          end else if (live_updates == FDP_UPDATE_ROWS) begin
            other_sends_while_full++;
          end
          data_left[t] = tag_read[t] ? int'(c.length) : 0;
          data_offset[t] = 0;
          ready_at[t] = int'(cycle) + $urandom_range(cpl_delay_max);

        end
      end
      be_cmd_ready <= chance(cmd_ready_percent);

      // read stream, merged with the status packets
      if (live_updates == FDP_UPDATE_ROWS) table_full_cycles++;
      check_read_merge();
      if (fdp_rd_valid && fdp_rd_ready) begin
        take_read_beat(fdp_rd, !fdp_in_packet);
        fdp_in_packet = !fdp_rd.last;
      end
      if (be_rd_tvalid && be_rd_tready) begin
        hal_be_beat_t b;
        b = '{
            data: be_rd_tdata,
            keep: be_rd_tkeep,
            tag: be_rd_tid,
            offset: be_rd_tuser.offset,
            poison: 1'b0,
            last: be_rd_tlast,
            meta_valid: be_rd_tuser.meta_valid,
            meta: be_rd_tuser.meta,
            meta_chunk: 1'b0,
            no_write: 1'b0
        };
        take_read_beat(b, packet_beat == 0);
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
              if (data_left[backend_tags[i]] != 0 && cycle > last_beat_at[backend_tags[i]] + 6)
                candidates.push_back(backend_tags[i]);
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
          be_rd_tuser.offset <= XFER_OFF_W'(packet.offset);
          // metadata in TUSER goes through unchanged
          if (chance(30)) begin
            be_rd_tuser.meta_valid <= 1'b1;
            be_rd_tuser.meta <= {$urandom(), $urandom()};
          end else begin
            be_rd_tuser.meta_valid <= 1'b0;
            be_rd_tuser.meta <= '0;
          end
          be_rd_tlast <= packet_beat == packet.beats - 1;
        end else begin
          be_rd_tvalid <= 1'b0;
        end
      end

      // completions of both sources
      if (be_cpl_valid && be_cpl_ready && fdp_cpl_valid && fdp_cpl_ready) begin
        $error("two completions taken in one cycle");
        errors++;
      end
      if (be_cpl_valid && fdp_cpl_valid && (be_cpl_ready || fdp_cpl_ready)) contended_completions++;
      if (fdp_cpl_valid && fdp_cpl_ready) begin
        int t;
        t = int'(fdp_cpl.tag);
        if (!tag_job[t] || tag_state[t] != AtBackEnd || fdp_cpl.status != STATUS_SUCCESS) begin
          $error("status completion of tag %0d not expected", t);
          errors++;
        end
        tag_packets_at_cpl[t] = tag_packets[t];
        outstanding_units[tag_fn[t]] -= tag_units[t];
        fdp_completions++;
      end
      if (be_cpl_valid && be_cpl_ready) begin
        int t;
        t = int'(be_cpl.tag);
        if (tag_update[t]) begin
          // the row is held until the end of the data too
          update_cpl_seen[t] = 1'b1;
          if (!done_owed[t]) release_row(t);
        end
        tag_packets_at_cpl[t] = tag_packets[t];
        if (tag_read[t]) outstanding_units[tag_fn[t]] -= tag_units[t];
        if (tag_update[t] && !tag_be_abort[t] && !early_cpl &&
            (update_left[t] != 0 || update_in_stream[t] != 0))
        begin
          $error("update of tag %0d completed before its data", t);
          errors++;
        end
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
              !(packet_active && packet.tag == t) && !(be_cpl_valid && int'(be_cpl.tag) == t) &&
              !(tag_update[t] && !tag_be_abort[t] && !early_cpl && (update_left[t] != 0 ||
              update_in_stream[t] != 0 || !tag_h2d_started[t])))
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
    if (fdp_cpl_valid && fdp_cpl_ready) begin
      cpl_expect[fdp_cpl.tag] <= fdp_cpl;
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
          if (int'(h2d_start.fn) != tag_fn[t] || h2d_start.meta_addr != tag_meta_addr[t]) begin
            $error("h2d start of dropped tag %0d with the wrong function", t);
            errors++;
          end
          tag_drop_start_due[t] = 1'b0;
          done_owed[t] = 1'b1;
          discards.push_back(t);
        end else begin
          if (!tag_h2d[t] || tag_h2d_started[t] || int'(h2d_start.fn) != tag_fn[t] ||
              tag_state[t] < AtBackEnd || h2d_start.meta_addr != tag_meta_addr[t]) begin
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

  // failed read checks, for reads at the back end with no packet near
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_err_valid <= 1'b0;
    end else begin
      rd_err_valid <= 1'b0;
      if (backend_tags.size() != 0 && chance(rd_err_percent)) begin
        int t;
        t = backend_tags[$urandom_range(backend_tags.size() - 1)];
        if (tag_read[t] && tag_state[t] == AtBackEnd && !check_failed[t] &&
            !(packet_active && packet.tag == t) && !first_beat_pending &&
            cycle > last_beat_at[t] + 6 && !stray_waiting(t)) begin
          check_failed[t] = 1'b1;
          last_beat_at[t] = cycle;
          rd_errs_sent++;
          rd_err_valid <= 1'b1;
          rd_err_tag <= tag_t'(t);
        end
      end
    end
  end

  // tags return to the pool once every packet of theirs has gone by
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_state[t] == Completed && tag_data_events[t] == tag_packets[t] &&
            !tag_drop_start_due[t] && !done_owed[t] &&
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
  bit wr_update;
  int wr_tag;
  int wr_offset;
  int wr_bytes;
  bit wr_beat_update;
  bit wr_expect_update[$];
  int update_open[$];
  int shape_seen[int];
  int lanes_valid;
  int lanes_invalid;
  int stream_xlate_in_reset[NUM_FN];
  int aborts_after_xlate;
  bit wr_beat_final;
  bit discard_valid;
  tag_t discard_tag;
  int beats_after_cpl;
  int update_discards;

  // the mover's end of a tag's data: its last beat taken, or the rest discarded
  assign h2d_done_valid = (wr_beat_valid && wr_beat_ready && wr_beat_final) || discard_valid;
  assign h2d_done_tag   = discard_valid ? discard_tag : wr_beat.tag;

  function automatic void release_row(int t);
    row_held[t] = 1'b0;
    live_updates--;
  endfunction

  function automatic void end_data(int t);
    if (!done_owed[t]) begin
      $error("end of data of tag %0d not owed", t);
      errors++;
    end
    done_owed[t] = 1'b0;
    if (row_held[t] && update_cpl_seen[t]) release_row(t);
  endfunction

  function automatic int shape_key(hal_fdp_copy_t copy);
    return int'(copy.rgif) * 72 + int'(copy.nrg) * 9 + int'(copy.row.nph);
  endfunction

  // next update tag with data to send, or -1
  function automatic int pick_update(int f);
    int found[$];
    for (int i = update_open.size() - 1; i >= 0; i--) begin
      int t;
      t = update_open[i];
      if ((tag_state[t] != AtBackEnd && tag_state[t] != Completed) || update_left[t] == 0) begin
        update_open.delete(i);
      end else if (tag_h2d_started[t] && (f >= 0 ? tag_fn[t] == f : !quiesce[tag_fn[t]])) begin
        found.push_back(t);
      end
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1)];
  endfunction

  task automatic start_update_packet(int t);
    int bytes;
    bytes = update_left[t] > 512 ? 512 : update_left[t];
    wr_update = 1'b1;
    wr_tag = t;
    wr_fn = tag_fn[t];
    wr_offset = update_offset[t];
    wr_bytes = bytes;
    wr_left = (bytes + 63) / 64;
    update_left[t] -= bytes;
    update_offset[t] += bytes;
    update_in_stream[t] += wr_left;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_beat_valid <= 1'b0;
      be_wr_tready  <= 1'b0;
      wr_left = 0;
      h2d_busy <= '0;
      wr_expect.delete();
      wr_packet_fn.delete();
      wr_expect_update.delete();
      wr_update = 1'b0;
      late_fn   = -1;
      for (int f = 0; f < NUM_FN; f++) mover_hold[f] = 0;
      discards.delete();
      discard_valid <= 1'b0;
    end else begin
      if (discard_valid) end_data(int'(discard_tag));
      if (wr_beat_valid && wr_beat_ready && wr_beat_final) end_data(int'(wr_beat.tag));
      if (wr_beat_valid && wr_beat_ready && wr_beat_update && update_cpl_seen[wr_beat.tag]) begin
        beats_after_cpl++;
      end
      if (wr_beat_valid && wr_beat_ready) begin
        hal_be_beat_t want;
        want = wr_beat;
        if (wr_beat_update) begin
          hal_fdp_copy_t copy;
          copy = ctx_memory[wr_beat.tag].fdp;
          for (int i = 0; i < HOST_DATA_W / 16; i++) begin
            want.data[i*16+:16] = expect_xlate(wr_beat.data[i*16+:16], copy);
            if (want.data[i*16+15]) lanes_valid++;
            else lanes_invalid++;
          end
          shape_seen[shape_key(copy)] = 1;
        end
        wr_expect.push_back(want);
        wr_expect_update.push_back(wr_beat_update);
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
        if (wr_expect_update.pop_front()) begin
          update_in_stream[want.tag]--;
          if (abort_requested[f] && !abort_sent_for[f]) stream_xlate_in_reset[f]++;
        end
        if (be_wr_tdata != want.data || be_wr_tkeep != want.keep || be_wr_tid != want.tag ||
            be_wr_tuser.poison != want.poison || be_wr_tuser.offset != want.offset ||
            be_wr_tuser.meta_valid != want.meta_valid || be_wr_tuser.meta != want.meta ||
            be_wr_tlast != want.last) begin
          $error("write stream beat of tag %0d differs", want.tag);
          errors++;
        end
      end
      be_wr_tready <= chance(wr_ready_percent);
      // an abort discards what has not started; a packet under way ends the data
      if (h2d_abort_valid && done_owed[h2d_abort_tag] && update_left[h2d_abort_tag] != 0) begin
        int t;
        t = int'(h2d_abort_tag);
        update_left[t] = 0;
        if (wr_update && wr_left != 0 && wr_tag == t) begin
          if (wr_left == 1) wr_beat_final <= 1'b1;
        end else begin
          discards.push_back(t);
          update_discards++;
        end
      end
      discard_valid <= 1'b0;
      if (!wr_beat_valid || wr_beat_ready) begin
        if (wr_left == 0) wr_update = 1'b0;
        if (wr_left == 0 && late_fn >= 0 && mover_hold[late_fn] <= 8) begin
          int t;
          // the last packet the mover started before the reset, an update's when it has one
          t = pick_update(late_fn);
          if (t >= 0) begin
            start_update_packet(t);
          end else begin
            wr_fn   = late_fn;
            wr_left = 1 + $urandom_range(7);
          end
          late_fn = -1;
        end else if (wr_left == 0) begin
          int t;
          t = chance(60) ? pick_update(-1) : -1;
          if (t >= 0) begin
            start_update_packet(t);
            busy_tail[wr_fn] = $urandom_range(6);
          end else if (!winding_down && chance(wr_percent)) begin
            int f;
            f = $urandom_range(functions_used - 1);
            if (!quiesce[f]) begin
              wr_fn = f;
              wr_left = 1 + $urandom_range(7);
              busy_tail[f] = $urandom_range(6);
            end
          end
        end
        if (wr_left != 0 && wr_update) begin
          hal_be_beat_t b;
          int bytes;
          bytes = wr_bytes > 64 ? 64 : wr_bytes;
          b = '0;
          for (int i = 0; i < HOST_DATA_W / 16; i++) begin
            b.data[i*16+:16] = make_pid(ctx_memory[wr_tag].fdp);
          end
          b.keep = bytes == 64 ? '1 : (64'(1) << bytes) - 64'(1);
          b.tag = tag_t'(wr_tag);
          b.offset = XFER_OFF_W'(wr_offset);
          b.last = wr_left == 1;
          wr_bytes -= bytes;
          wr_beat_valid <= 1'b1;
          wr_beat <= b;
          wr_beat_update <= 1'b1;
          wr_beat_final <= wr_left == 1 && update_left[wr_tag] == 0;
        end else if (wr_left != 0) begin
          wr_beat_valid <= 1'b1;
          for (int i = 0; i < 16; i++) wr_beat.data[i*32+:32] <= $urandom();
          wr_beat.keep <= {$urandom(), $urandom()};
          // tags of the upper half never belong to a command
          wr_beat.tag <= tag_t'(NUM_TAGS / 2 + $urandom_range(NUM_TAGS / 2 - 1));
          wr_beat.offset <= XFER_OFF_W'($urandom());
          wr_beat.poison <= chance(10);
          wr_beat.last <= wr_left == 1;
          wr_beat.meta_valid <= chance(30);
          wr_beat.meta <= {$urandom(), $urandom()};
          wr_beat_update <= 1'b0;
          wr_beat_final <= 1'b0;
        end else begin
          wr_beat_valid <= 1'b0;
          wr_beat_final <= 1'b0;
          if (discards.size() != 0) begin
            discard_valid <= 1'b1;
            discard_tag   <= tag_t'(discards.pop_front());
          end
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

  // placement unit model: takes status jobs, sends their packets and completes them
  typedef struct {
    int tag;
    int left;
    int offset;
  } job_work_t;

  typedef struct {
    int tag;
    longint unsigned at;
  } job_done_t;

  job_work_t jobs_open[$];
  job_done_t jobs_done[$];
  bit fdp_open;
  bit fdp_final;
  int fdp_tag;
  int fdp_offset;
  int fdp_bytes;
  int fdp_beats_left;
  int jobs_taken;

  task automatic take_job();
    int t;
    int f;
    hal_ctx_be_t c;
    t = int'(fdp_job.tag);
    f = tag_fn[t];
    c = ctx_memory[t];
    if (tag_state[t] != Queued || !tag_job[t] || int'(fdp_job.fn) != f || !pi_cmd_seen[t] ||
        fdp_job.length != c.length || fdp_job.copy != c.fdp) begin
      $error("status job of tag %0d state %0d differs from its context", t, tag_state[t]);
      errors++;
    end
    if (rd_limit[f] != 0 && outstanding_units[f] != 0 &&
        outstanding_units[f] + tag_units[t] > int'(rd_limit[f])) begin
      $error("function %0d read limit %0d passed by a status job: %0d + %0d", f, rd_limit[f],
             outstanding_units[f], tag_units[t]);
      errors++;
    end
    note_sent(t, 1);
    outstanding_units[f] += tag_units[t];
    queued_count[f]--;
    tag_state[t] = AtBackEnd;
    jobs_open.push_back('{tag: t, left: int'(c.length), offset: 0});
    jobs_taken++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fdp_job_ready <= 1'b0;
      fdp_rd_valid  <= 1'b0;
      fdp_cpl_valid <= 1'b0;
      jobs_open.delete();
      jobs_done.delete();
      fdp_open = 1'b0;
    end else begin
      if (fdp_job_valid && fdp_job_ready) take_job();
      fdp_job_ready <= chance(fdp_job_ready_percent);

      // status packets, 512 bytes except the transfer's last
      if (fdp_rd_valid && fdp_rd_ready) begin
        fdp_beats_left--;
        if (fdp_beats_left == 0) begin
          fdp_open = 1'b0;
          if (fdp_final) begin
            jobs_done.push_back(
                '{tag: fdp_tag,
                at: cycle + longint'($urandom_range(3) == 0 ? 0 : $urandom_range(20))});
          end
        end
      end
      if (!fdp_rd_valid || fdp_rd_ready) begin
        if (!fdp_open && jobs_open.size() != 0) begin
          int i;
          i = $urandom_range(jobs_open.size() - 1);
          fdp_tag = jobs_open[i].tag;
          fdp_offset = jobs_open[i].offset;
          fdp_bytes = jobs_open[i].left > 512 ? 512 : jobs_open[i].left;
          fdp_beats_left = (fdp_bytes + 63) / 64;
          jobs_open[i].left -= fdp_bytes;
          jobs_open[i].offset += fdp_bytes;
          fdp_final = jobs_open[i].left == 0;
          if (fdp_final) jobs_open.delete(i);
          fdp_open = 1'b1;
        end
        if (fdp_open && !chance(fdp_gap_percent)) begin
          hal_be_beat_t b;
          int bytes;
          bytes = fdp_bytes > 64 ? 64 : fdp_bytes;
          b = '0;
          for (int i = 0; i < 16; i++) b.data[i*32+:32] = $urandom();
          b.keep = bytes == 64 ? '1 : (64'(1) << bytes) - 64'(1);
          b.tag = tag_t'(fdp_tag);
          b.offset = XFER_OFF_W'(fdp_offset);
          b.last = fdp_beats_left == 1;
          fdp_bytes -= bytes;
          fdp_rd_valid <= 1'b1;
          fdp_rd <= b;
        end else begin
          fdp_rd_valid <= 1'b0;
        end
      end

      // completions, no earlier than the cycle after the last beat
      if (!fdp_cpl_valid || fdp_cpl_ready) begin
        int due[$];
        due = jobs_done.find_index(x) with (x.at <= cycle);
        if (due.size() != 0) begin
          int i;
          i = due[$urandom_range(due.size()-1)];
          fdp_cpl_valid <= 1'b1;
          fdp_cpl <= '{tag: tag_t'(jobs_done[i].tag), status: STATUS_SUCCESS, dw0: '0};
          jobs_done.delete(i);
        end else begin
          fdp_cpl_valid <= 1'b0;
        end
      end
    end
  end

  // merge checks: one beat per cycle, packets whole, round robin at packet starts
  task automatic check_read_merge();
    bit be_take;
    bit fdp_take;
    be_take  = be_rd_tvalid && be_rd_tready;
    fdp_take = fdp_rd_valid && fdp_rd_ready;
    if (be_take && fdp_take) begin
      $error("two read beats taken in one cycle");
      errors++;
    end
    if (fdp_take && packet_active && packet_beat != 0) begin
      $error("status beat of tag %0d inside a back-end packet", fdp_rd.tag);
      errors++;
    end
    if (be_take && fdp_in_packet) begin
      $error("back-end beat of tag %0d inside a status packet", be_rd_tid);
      errors++;
    end
    if ((be_take && packet_beat == 0) || (fdp_take && !fdp_in_packet)) begin
      int source;
      bit other_waits;
      source = fdp_take ? 1 : 0;
      other_waits = fdp_take ? be_rd_tvalid : fdp_rd_valid;
      if (other_waits && start_other_waited && start_source == source) begin
        $error("read source %0d passed over twice", 1 - source);
        errors++;
      end
      if (other_waits) contended_starts++;
      start_source = source;
      start_other_waited = other_waits;
    end
    if (merge_rate && cycle > 1000 && (be_rd_tvalid || fdp_rd_valid)) begin
      rate_cycles++;
      if (be_take || fdp_take) rate_beats++;
    end
  endtask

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
          int t;
          // preferably a function with an update part-way through its data
          t = aborts && update_percent != 0 && cycle % 2000 >= 1000 ? pick_update(-1) : -1;
          if (aborts && (cycle % 2000 == (update_percent != 0 ? 1999 : 1000) || t >= 0)) begin
            abort_target = t >= 0 ? tag_fn[t] : $urandom_range(functions_used - 1);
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
      // commands use the lower half of the tags
      if (t < NUM_TAGS / 2) tag_free.push_back(t);
      tag_state[t] = 0;
      update_left[t] = 0;
      update_in_stream[t] = 0;
      done_owed[t] = 1'b0;
      row_held[t] = 1'b0;
      update_cpl_seen[t] = 1'b0;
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
      stream_xlate_in_reset[f] = 0;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      last_serial[f] = -1;
      last_sent_serial[0][f] = -1;
      last_sent_serial[1][f] = -1;
    end
    for (int k = 0; k < 2; k++) begin
      sends_of_kind[k].delete();
      others_max[k] = 0;
      head_waits[k] = 0;
    end
    rate_count = 0;
    update_open.delete();
    live_updates = 0;
    fdp_in_packet = 1'b0;
    start_source = 0;
    start_other_waited = 1'b0;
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
    rd_err_tag = '0;
    rd_err_percent = 0;
    rd_errs_sent = 0;
    silent_drops = 0;
    pi_cmds_seen = 0;
    for (int t = 0; t < NUM_TAGS; t++) last_beat_at[t] = 0;
    job_percent = 0;
    update_percent = 0;
    update_fn = -1;
    job_bytes_max = 16384;
    update_npid_min = 0;
    fdp_gap_percent = 20;
    fdp_job_ready_percent = 70;
    shape_sweep = 1'b0;
    merge_rate = 1'b0;
    rate_check = 1'b0;
    order_check = 1'b0;
    shape_next = 0;
    table_full_cycles = 0;
    other_sends_while_full = 0;
    fdp_forwards = 0;
    fdp_drops = 0;
    fdp_completions = 0;
    contended_starts = 0;
    contended_completions = 0;
    rate_cycles = 0;
    rate_beats = 0;
    jobs_taken = 0;
    lanes_valid = 0;
    lanes_invalid = 0;
    aborts_after_xlate = 0;
    early_cpl = 1'b0;
    beats_after_cpl = 0;
    update_discards = 0;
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
      "rd_err": begin
        // failed read checks from hal_pi drop later packets without a data error
        commands_total = 800;
        read_percent = 100;
        max_nlb = 63;
        error_percent = 5;
        rd_err_percent = 1;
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
      "fdp_random": begin
        // status jobs and updates among reads and writes, bus master enable toggling
        toggle_bme = 1'b1;
        job_percent = 20;
        update_percent = 20;
        for (int f = 0; f < NUM_FN; f++) rd_limit[f] = BE_RD_LIMIT_W'($urandom_range(64));
      end
      "fdp_merge": begin
        // both read sources busy, back-pressure from the chunker
        commands_total = 2000;
        disp_percent = 100;
        read_percent = 100;
        job_percent = 45;
        job_bytes_max = 4096;
        rd_gap_percent = 30;
        fdp_gap_percent = 30;
        rd_ready_percent = 50;
        cpl_delay_max = 20;
        error_percent = 5;
      end
      "fdp_merge_rate": begin
        // both read sources stream without gaps into a chunker that is always ready
        commands_total = 800;
        disp_percent = 100;
        cmd_ready_percent = 100;
        read_percent = 100;
        max_nlb = 63;
        job_percent = 50;
        job_bytes_max = 32768;
        rd_gap_percent = 0;
        fdp_gap_percent = 0;
        rd_ready_percent = 100;
        fdp_job_ready_percent = 100;
        error_percent = 0;
        merge_rate = 1'b1;
      end
      "fdp_xlate": begin
        // every row shape: RGIF 0 to 15, NRG 0 to 7, NPH 0 to 8
        commands_total = 2000;
        update_percent = 80;
        error_percent = 5;
        shape_sweep = 1'b1;
        for (int rgif = 0; rgif < 16; rgif++) begin
          for (int nrg = 0; nrg < 8; nrg++) begin
            for (int nph = 0; nph <= FDP_NS_HANDLES; nph++) shapes.push_back('{rgif, nrg, nph});
          end
        end
        shapes.shuffle();
      end
      "fdp_table_full": begin
        // function 0 sends only updates to a slow back end, the others keep reading and writing
        commands_total = 2000;
        disp_percent = 100;
        functions_used = 4;
        update_fn = 0;
        update_percent = 100;
        cpl_delay_max = 600;
        wr_ready_percent = 90;
      end
      "fdp_early_cpl": begin
        // the back end completes updates before it has taken their data, often with an error
        commands_total = 2000;
        disp_percent = 100;
        update_percent = 60;
        cpl_delay_max = 40;
        error_percent = 20;
        wr_ready_percent = 50;
        early_cpl = 1'b1;
      end
      "fdp_abort": begin
        aborts = 1'b1;
        cmd_ready_percent = 40;
        wr_percent = 60;
        job_percent = 25;
        update_percent = 30;
        update_npid_min = 256;
        for (int f = 0; f < NUM_FN; f++) rd_limit[f] = BE_RD_LIMIT_W'($urandom_range(64));
      end
      "dispatch_rate": begin
        // one function, commands without read data, a back end always ready
        commands_total = 4000;
        functions_used = 1;
        disp_percent = 100;
        cmd_ready_percent = 100;
        read_percent = 0;
        cpl_delay_max = 20;
        error_percent = 0;
        rate_check = 1'b1;
      end
      "wait_order": begin
        // every function keeps status jobs and updates waiting for places
        commands_total = 3000;
        disp_percent = 100;
        cmd_ready_percent = 100;
        read_percent = 0;
        job_percent = 35;
        update_percent = 35;
        job_bytes_max = 256;
        fdp_job_ready_percent = 5;
        cpl_delay_max = 300;
        error_percent = 0;
        order_check = 1'b1;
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
    $display("protection: %0d command fields, %0d failed reads, %0d packets dropped after them",
             pi_cmds_seen, rd_errs_sent, silent_drops);
    if (pi_cmds_seen == 0) begin
      $error("no protection fields sent");
      errors++;
    end
    if (scenario == "rd_err" && silent_drops == 0) begin
      $error("no packet dropped after a failed read check");
      errors++;
    end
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
    if (job_percent + update_percent != 0) begin
      $display("status jobs %0d, completions %0d, packets %0d forwarded and %0d dropped",
               jobs_taken, fdp_completions, fdp_forwards, fdp_drops);
      $display("read packet starts with both sources waiting %0d, completions meeting %0d",
               contended_starts, contended_completions);
      $display("translated lanes %0d valid and %0d not, %0d row shapes", lanes_valid,
               lanes_invalid, shape_seen.num());
    end
    if (job_percent != 0 && (jobs_taken == 0 || fdp_completions != jobs_taken)) begin
      $error("status jobs: %0d taken, %0d completed", jobs_taken, fdp_completions);
      errors++;
    end
    if ((scenario == "fdp_random" || scenario == "fdp_abort") && fdp_drops == 0) begin
      $error("no status packet was dropped");
      errors++;
    end
    if (scenario == "fdp_merge" && (contended_starts == 0 || contended_completions == 0)) begin
      $error("the two sources never met");
      errors++;
    end
    if (merge_rate) begin
      $display("merged read beats per cycle with a source valid: %0.3f over %0d cycles",
               real'(rate_beats) / real'(rate_cycles), rate_cycles);
      if (rate_beats != rate_cycles || rate_cycles < 10000) begin
        $error("merged read rate below one beat per cycle (%0d beats in %0d cycles)", rate_beats,
               rate_cycles);
        errors++;
      end
    end
    if (update_percent != 0 && (lanes_valid == 0 || lanes_invalid == 0)) begin
      $error("translation saw no valid or no invalid identifier");
      errors++;
    end
    if (shape_sweep && shape_seen.num() != shapes.size()) begin
      $error("%0d of %0d row shapes translated", shape_seen.num(), shapes.size());
      errors++;
    end
    if (update_fn >= 0) begin
      $display("cycles with the table full %0d, other commands sent meanwhile %0d",
               table_full_cycles, other_sends_while_full);
      if (table_full_cycles == 0 || other_sends_while_full == 0) begin
        $error("the table never filled, or other functions waited behind it");
        errors++;
      end
    end
    foreach (done_owed[t]) begin
      if (done_owed[t]) begin
        $error("tag %0d never reached the end of its data", t);
        errors++;
      end
    end
    if (early_cpl) begin
      $display("update beats after their completion %0d, updates discarded after an abort %0d",
               beats_after_cpl, update_discards);
      if (beats_after_cpl == 0 || update_discards == 0) begin
        $error("no update beat followed its completion, or no update was cut short");
        errors++;
      end
    end
    if (scenario == "fdp_abort") begin
      $display("aborts after translated beats of the function %0d", aborts_after_xlate);
      if (aborts_after_xlate == 0) begin
        $error("no abort followed translated beats");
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
    if (rate_check) begin
      real rate;
      rate = rate_count > 1 ? real'(rate_count - 1) / real'(rate_last - rate_first) : 0.0;
      $display("one function's commands per cycle at the back-end port: %0.3f over %0d commands",
               rate, rate_count);
      if (rate_count < 1000 || rate < 0.5) begin
        $error("dispatch rate of one function below one command every two cycles");
        errors++;
      end
    end
    if (order_check) begin
      $display("waits: %0d updates and %0d jobs read more than once", head_waits[0], head_waits[1]);
      $display("most places taken by other functions while a command was at its head: %0d rows, %0d jobs",
               others_max[0], others_max[1]);
      if (head_waits[0] == 0 || head_waits[1] == 0) begin
        $error("no update or no status job waited for a place");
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
