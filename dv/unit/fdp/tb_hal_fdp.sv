module tb_hal_fdp;
  import hal_pkg::*;
  import fdp_model_pkg::*;

  localparam longint WatchdogCycles = 400000;
  localparam int QueueDepth = 4;
  localparam int CompletionDepth = 8;

  logic clk;
  logic rst_n;

  hal_regbus_req_t reg_req;
  hal_regbus_rdata_t reg_rdata;
  logic cfg_error;
  hal_fdp_cfg_t cfg;
  hal_fdp_row_t [NUM_NS-1:0] rows;
  logic pid_evt_valid;
  hal_fdp_event_t pid_evt;
  logic evt_valid;
  logic evt_ready;
  hal_event_t evt;
  logic ruh_valid;
  logic ruh_ready;
  hal_ruh_update_t ruh;
  logic job_valid;
  logic job_ready;
  hal_fdp_job_t job;
  logic rd_valid;
  logic rd_ready;
  hal_be_beat_t rd;
  logic cpl_valid;
  logic cpl_ready;
  hal_be_cpl_t cpl;

  hal_fdp u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reg_i          (reg_req),
      .reg_rdata_o    (reg_rdata),
      .cfg_error_o    (cfg_error),
      .cfg_o          (cfg),
      .rows_o         (rows),
      .pid_evt_valid_i(pid_evt_valid),
      .pid_evt_i      (pid_evt),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready),
      .evt_o          (evt),
      .ruh_valid_i    (ruh_valid),
      .ruh_ready_o    (ruh_ready),
      .ruh_i          (ruh),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_o           (rd),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl)
  );

  // reset falls after time 0 so that the asynchronous reset sees an edge
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // test state shared by the drivers, monitors and tests
  int errors;
  longint cycle;
  int since_reset;
  bit first_edge_seen;
  string test_name;

  int job_percent;
  int rd_ready_percent;
  int cpl_ready_percent;
  int evt_ready_percent;
  int ruh_percent;
  int pid_percent;
  bit ruh_self_check;
  bit random_inputs;

  fdp_reg_model regs;
  hal_fdp_job_t job_stimulus[$];
  tag_t next_tag;
  int ruh_sequence;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR %0t [%s]: %s", $time, test_name, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    first_edge_seen <= 1'b1;
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // drivers: every input changes just after a clock edge

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= random_inputs ? 1'(chance(50)) : 1'b0;
      job <= random_inputs ? $bits(hal_fdp_job_t)'({$urandom, $urandom, $urandom}) : '0;
    end else if (!job_valid || job_ready) begin
      if (job_stimulus.size() != 0 && chance(job_percent)) begin
        job_valid <= 1'b1;
        job <= job_stimulus.pop_front();
      end else begin
        job_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (random_inputs && !rst_n) begin
      rd_ready  <= 1'(chance(50));
      cpl_ready <= 1'(chance(50));
      evt_ready <= 1'(chance(50));
    end else begin
      rd_ready  <= 1'(chance(rd_ready_percent));
      cpl_ready <= 1'(chance(cpl_ready_percent));
      evt_ready <= 1'(chance(evt_ready_percent));
    end
  end

  function automatic hal_ruh_update_t make_update();
    hal_ruh_update_t update;
    int group;
    int ruhid;
    group = $urandom % FDP_GROUPS;
    ruhid = $urandom % FDP_RUHS;
    update.group = FDP_GROUP_W'(group);
    update.ruhid = RUHID_W'(ruhid);
    ruh_sequence++;
    if (ruh_self_check) begin
      update.earutr = check_earutr(group, ruhid, ruh_sequence);
      update.ruamw  = check_ruamw(update.earutr);
    end else begin
      update.earutr = $urandom;
      update.ruamw  = {$urandom, $urandom};
    end
    return update;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ruh_valid <= random_inputs ? 1'(chance(50)) : 1'b0;
      ruh <= make_update();
    end else if (!ruh_valid || ruh_ready) begin
      ruh_valid <= 1'(chance(ruh_percent));
      ruh <= make_update();
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_evt_valid <= random_inputs ? 1'(chance(50)) : 1'b0;
      pid_evt <= $bits(hal_fdp_event_t)'($urandom);
    end else begin
      pid_evt_valid <= since_reset >= 2 && chance(pid_percent);
      pid_evt <= $bits(hal_fdp_event_t)'($urandom);
    end
  end

  // register bus: one access per call, or random traffic while random_inputs
  always @(negedge rst_n) begin
    reg_req <= random_inputs ? $bits(hal_regbus_req_t)'({$urandom, $urandom}) : '0;
  end

  task automatic reg_access(bit write, int offset, bit [31:0] data);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: 12'(offset), wdata: data};
    @(posedge clk);
    reg_req <= '0;
  endtask

  // monitors
  typedef struct {
    hal_fdp_job_t job;
    longint accept_cycle;
    int delivered;
    bit finished;
    longint finish_cycle;
  } job_state_t;

  typedef struct {
    longint cycle;
    logic [EARUTR_W-1:0] earutr;
    logic [RUAMW_W-1:0] ruamw;
  } version_t;

  job_state_t active[int];
  version_t history[FDP_GROUPS][FDP_RUHS][$];
  hal_fdp_event_t event_queue[$];
  int jobs_accepted;
  int jobs_completed;
  int beats_seen;
  int descriptors_checked;
  int status_nonzero;
  int events_popped;
  int events_lost;
  int rejects_seen;
  int reads_checked;
  int writes_seen;
  bit packet_open;
  int packet_tag;
  bit read_pending;
  bit [31:0] read_expected;
  bit error_expected;

  function automatic void clear_models();
    regs.clear();
    active.delete();
    event_queue.delete();
    packet_open = 0;
    read_pending = 0;
    error_expected = 0;
    for (int g = 0; g < FDP_GROUPS; g++) begin
      for (int r = 0; r < FDP_RUHS; r++) begin
        history[g][r].delete();
        history[g][r].push_back('{cycle: -1, earutr: '0, ruamw: '0});
      end
    end
  endfunction

  always @(negedge rst_n) begin
    if (regs != null) clear_models();
  end

  // a descriptor's status is one of the handle's values accepted from before
  // its job was accepted up to the beat
  function automatic void check_status(job_state_t state, int descriptor,
                                       logic [EARUTR_W-1:0] earutr, logic [RUAMW_W-1:0] ruamw,
                                       bit [11:0] present);
    int group;
    int handle;
    int ruhid;
    int high;
    bit found;
    group  = descriptor / int'(state.job.copy.row.nph);
    handle = descriptor % int'(state.job.copy.row.nph);
    ruhid  = int'(state.job.copy.row.ruhid[handle]);
    descriptors_checked++;
    if (earutr != '0 || ruamw != '0) status_nonzero++;
    if (ruh_self_check && present == '1 && !status_consistent(group, ruhid, earutr, ruamw)) begin
      fail($sformatf(
           "tag %0d descriptor %0d (group %0d ruhid %0d): torn status %h %h",
           state.job.tag,
           descriptor,
           group,
           ruhid,
           earutr,
           ruamw
           ));
      return;
    end
    high = history[group][ruhid].size() - 1;
    while (high > 0 && history[group][ruhid][high].cycle >= cycle) high--;
    found = 0;
    for (int v = high; v >= 0 && !found; v--) begin
      bit match;
      match = 1;
      for (int j = 0; j < 12; j++) begin
        logic [7:0] expected;
        logic [7:0] observed;
        expected = j < 4 ? history[group][ruhid][v].earutr[8*j+:8] :
            history[group][ruhid][v].ruamw[8*(j-4)+:8];
        observed = j < 4 ? earutr[8*j+:8] : ruamw[8*(j-4)+:8];
        if (present[j] && expected != observed) match = 0;
      end
      found = match;
      if (history[group][ruhid][v].cycle < state.accept_cycle) break;
    end
    if (!found) begin
      fail($sformatf(
           "tag %0d descriptor %0d (group %0d ruhid %0d): status %h %h is no value %s",
           state.job.tag,
           descriptor,
           group,
           ruhid,
           earutr,
           ruamw,
           "accepted between the job and the beat"
           ));
    end
  endfunction

  function automatic void check_beat();
    job_state_t state;
    int bytes;
    int tag;
    logic [HOST_STRB_W-1:0] keep;
    int descriptor_seen[2];
    logic [1:0][EARUTR_W-1:0] earutr;
    logic [1:0][RUAMW_W-1:0] ruamw;
    bit [1:0][11:0] present;
    tag = int'(rd.tag);
    beats_seen++;
    if (!active.exists(tag) || active[tag].finished) begin
      fail($sformatf("beat of tag %0d, which has no job in progress", tag));
      return;
    end
    if (packet_open && tag != packet_tag) begin
      fail($sformatf("beat of tag %0d inside a packet of tag %0d", tag, packet_tag));
    end
    state = active[tag];
    bytes = int'(state.job.length) - state.delivered;
    if (bytes > BEAT_BYTES) bytes = BEAT_BYTES;
    keep = bytes == BEAT_BYTES ? '1 : (HOST_STRB_W'(1) << bytes) - 1;
    if (rd.keep !== keep) fail($sformatf("tag %0d keep %h, expected %h", tag, rd.keep, keep));
    if (int'(rd.offset) != state.delivered / CHUNK_BYTES * CHUNK_BYTES) begin
      fail($sformatf("tag %0d offset %0d at byte %0d", tag, rd.offset, state.delivered));
    end
    if (rd.last !== (state.delivered + bytes == int'(state.job.length) ||
                     state.delivered % CHUNK_BYTES == CHUNK_BYTES - BEAT_BYTES)) begin
      fail($sformatf(
           "tag %0d last %0d at byte %0d of %0d", tag, rd.last, state.delivered, state.job.length));
    end
    if (rd.poison !== 1'b0) fail("poisoned status beat");
    descriptor_seen = '{NoDescriptor, NoDescriptor};
    present = '0;
    earutr = '0;
    ruamw = '0;
    for (int lane = 0; lane < bytes; lane++) begin
      int descriptor;
      int index;
      int expected;
      logic [7:0] observed;
      observed = rd.data[8*lane+:8];
      expected = structure_byte(state.job.copy, state.delivered + lane, descriptor, index);
      if (expected == StatusByte) begin
        int slot;
        slot = descriptor % 2;
        descriptor_seen[slot] = descriptor;
        present[slot][index-4] = 1'b1;
        if (index < 8) earutr[slot][8*(index-4)+:8] = observed;
        else ruamw[slot][8*(index-8)+:8] = observed;
      end else if (observed !== 8'(expected)) begin
        fail($sformatf(
             "tag %0d byte %0d: %h, expected %h", tag, state.delivered + lane, observed, expected));
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (descriptor_seen[slot] != NoDescriptor) begin
        check_status(state, descriptor_seen[slot], earutr[slot], ruamw[slot], present[slot]);
      end
    end
    state.delivered += bytes;
    if (state.delivered == int'(state.job.length)) begin
      state.finished = 1;
      state.finish_cycle = cycle;
    end
    active[tag] = state;
    packet_open = !rd.last;
    packet_tag  = tag;
  endfunction

  function automatic void check_completion();
    int tag;
    tag = int'(cpl.tag);
    if (!active.exists(tag) || !active[tag].finished || active[tag].finish_cycle >= cycle) begin
      fail($sformatf("completion of tag %0d before its last beat", tag));
    end else begin
      active.delete(tag);
    end
    if (cpl.status !== STATUS_SUCCESS || cpl.dw0 !== '0) begin
      fail($sformatf("completion of tag %0d with status %h dw0 %h", tag, cpl.status, cpl.dw0));
    end
    jobs_completed++;
  endfunction

  function automatic void check_event();
    hal_fdp_event_t expected;
    if (event_queue.size() == 0) begin
      fail("event with none queued");
      return;
    end
    expected = event_queue.pop_front();
    events_popped++;
    if (evt.kind !== EVT_FDP_INVALID_PID || evt.reason !== '0 || evt.fn !== expected.fn ||
        evt.arg0 !== expected.pid || evt.arg1 !== 32'(expected.ns) + 1 || evt.reserved !== '0) begin
      fail($sformatf(
           "event %p, expected fn %0d pid %h ns %0d", evt, expected.fn, expected.pid, expected.ns));
    end
  endfunction

  // registers: read data and the error pulse come one cycle after the access
  function automatic void check_registers();
    if (read_pending) reads_checked++;
    if (read_pending && reg_rdata !== read_expected) begin
      fail($sformatf("register read %h, expected %h", reg_rdata, read_expected));
    end
    if (cfg_error !== error_expected) begin
      fail($sformatf("cfg_error %b, expected %b", cfg_error, error_expected));
    end
    if (cfg_error === 1'b1) rejects_seen++;
    read_pending   = 0;
    error_expected = 0;
    if (reg_req.valid) begin
      if (reg_req.write) begin
        writes_seen++;
        error_expected = regs.write(int'(reg_req.addr), reg_req.wdata);
      end else begin
        read_pending  = 1;
        read_expected = regs.read(int'(reg_req.addr));
      end
    end
  endfunction

  function automatic void check_outputs();
    hal_fdp_cfg_t expected_cfg;
    expected_cfg = '{
        enable: regs.enable,
        nrg: NRG_W'(regs.nrg),
        rgif: RGIF_W'(regs.rgif),
        maxpids: 16'(regs.maxpids)
    };
    if (cfg !== expected_cfg) fail($sformatf("cfg_o %p, expected %p", cfg, expected_cfg));
    for (int n = 0; n < NUM_NS; n++) begin
      if (rows[n].nph !== NPH_W'(regs.nph[n]) || rows[n].ruhid !== regs.ruhid[n]) begin
        fail($sformatf(
             "rows_o[%0d] %h, expected nph %0d ruhid %h", n, rows[n], regs.nph[n], regs.ruhid[n]));
      end
    end
  endfunction

  // the outputs hold their payload until taken
  logic rd_held;
  logic cpl_held;
  logic evt_held;
  hal_be_beat_t rd_last_value;
  hal_be_cpl_t cpl_last_value;
  hal_event_t evt_last_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held  <= 1'b0;
      cpl_held <= 1'b0;
      evt_held <= 1'b0;
    end else begin
      if (rd_held && (!rd_valid || rd !== rd_last_value)) fail("status beat changed before taken");
      if (cpl_held && (!cpl_valid || cpl !== cpl_last_value)) fail("completion changed early");
      if (evt_held && (!evt_valid || evt !== evt_last_value)) fail("event changed before taken");
      rd_held <= rd_valid && !rd_ready;
      cpl_held <= cpl_valid && !cpl_ready;
      evt_held <= evt_valid && !evt_ready;
      rd_last_value <= rd;
      cpl_last_value <= cpl;
      evt_last_value <= evt;
    end
  end

  // ready and valid outputs are low in reset and the two cycles after it.
  // Every flop starts at a random value in Verilator, so its first edge is
  // left out there.
`ifdef VERILATOR
  localparam bit SkipFirstEdge = 1'b1;
`else
  localparam bit SkipFirstEdge = 1'b0;
`endif

  always @(posedge clk) begin
    if ((first_edge_seen || !SkipFirstEdge) && (!rst_n || since_reset < 2)) begin
      if ({ruh_ready, job_ready, rd_valid, cpl_valid, evt_valid} !== '0) begin
        fail($sformatf(
             "ruh_ready %b job_ready %b rd_valid %b cpl_valid %b evt_valid %b %s",
             ruh_ready,
             job_ready,
             rd_valid,
             cpl_valid,
             evt_valid,
             "during reset or the two cycles after"
             ));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && regs != null) begin
      bit full;
      check_registers();
      if (job_valid && job_ready) begin
        active[int'(job.tag)] = '{
            job: job,
            accept_cycle: cycle,
            delivered: 0,
            finished: 0,
            finish_cycle: 0
        };
        jobs_accepted++;
      end
      if (ruh_valid && ruh_ready) begin
        history[ruh.group][ruh.ruhid].push_back('{cycle: cycle, earutr: ruh.earutr,
                                                ruamw: ruh.ruamw});
      end
      if (rd_valid && rd_ready) check_beat();
      if (cpl_valid && cpl_ready) check_completion();
      full = event_queue.size() == QueueDepth;
      if (evt_valid && evt_ready) check_event();
      if (pid_evt_valid) begin
        if (full) begin
          regs.lose_event();
          events_lost++;
        end else begin
          event_queue.push_back(pid_evt);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && regs != null && since_reset >= 1) check_outputs();
  end

  // the event queue is offered whenever it holds an event
  always @(negedge clk) begin
    if (rst_n && regs != null && since_reset >= 2 && evt_valid !== (event_queue.size() != 0)) begin
      fail($sformatf("evt_valid %b with %0d events queued", evt_valid, event_queue.size()));
    end
  end

  // old status values of handles that no job can see any more
  always @(posedge clk) begin
    if (rst_n && cycle % 512 == 0) begin
      longint oldest;
      oldest = cycle;
      foreach (active[t]) if (active[t].accept_cycle < oldest) oldest = active[t].accept_cycle;
      for (int g = 0; g < FDP_GROUPS; g++) begin
        for (int r = 0; r < FDP_RUHS; r++) begin
          while (history[g][r].size() > 2 && history[g][r][1].cycle < oldest - 1) begin
            void'(history[g][r].pop_front());
          end
        end
      end
    end
  end

  // tests, as methods of one class so that their code compiles once
  class fdp_tests;

    task automatic step(int cycles = 1);
      repeat (cycles) @(posedge clk);
    endtask

    task automatic write_expect(int offset, bit [31:0] data, bit rejected, string what);
      int rejects;
      rejects = rejects_seen;
      reg_access(1, offset, data);
      step(2);
      if ((rejects_seen != rejects) != rejected) begin
        fail($sformatf(
             "%s: write %h to %h %s",
             what,
             data,
             offset,
             rejected ? "was not rejected" : "was rejected"
             ));
      end
    endtask

    task automatic read_expect(int offset, bit [31:0] value, string what);
      reg_access(0, offset, 0);
      @(negedge clk);
      if (reg_rdata !== value) fail($sformatf("%s: read %h, expected %h", what, reg_rdata, value));
    endtask

    task automatic commit_row(int ns, int nph, bit [31:0] ruhid, bit rejected = 0);
      reg_access(1, FW_FDP_STAGE_NPH, 32'(nph));
      reg_access(1, FW_FDP_STAGE_RUHID, ruhid);
      write_expect(FW_FDP_COMMIT, 32'(ns), rejected, $sformatf("commit of ns %0d nph %0d", ns, nph
                   ));
    endtask

    task automatic wait_idle();
      longint start;
      start = cycle;
      while ((job_stimulus.size() != 0 || job_valid || active.size() != 0) &&
             cycle - start < WatchdogCycles) begin
        step();
      end
      if (active.size() != 0 || job_stimulus.size() != 0) begin
        fail($sformatf("%0d jobs not completed", active.size() + job_stimulus.size()));
      end
      step(4);
    endtask

    function automatic hal_fdp_copy_t random_copy(int nrg, int rgif, int nph);
      hal_fdp_copy_t copy;
      copy.nrg = NRG_W'(nrg);
      copy.rgif = RGIF_W'(rgif);
      copy.row.nph = NPH_W'(nph);
      copy.row.ruhid = {$urandom};
      return copy;
    endfunction

    function automatic hal_fdp_copy_t random_shape();
      int rgif;
      int nrg_limit;
      rgif = $urandom % 14;
      nrg_limit = rgif >= 2 ? 4 : 1 << rgif;
      return random_copy(1 + $urandom % nrg_limit, rgif, 1 + $urandom % FDP_NS_HANDLES);
    endfunction

    function automatic void add_job(hal_fdp_copy_t copy, int length);
      hal_fdp_job_t new_job;
      new_job.tag = next_tag;
      new_job.fn = fn_t'($urandom);
      new_job.length = XFER_LEN_W'(length);
      new_job.copy = copy;
      next_tag++;
      job_stimulus.push_back(new_job);
    endfunction

    function automatic int random_length(int limit);
      return 4 * (1 + $urandom % (limit / 4));
    endfunction

    // every handle of every group gets a value
    task automatic fill_status();
      int saved;
      saved = ruh_percent;
      ruh_percent = 100;
      step(3 * FDP_GROUPS * FDP_RUHS);
      ruh_percent = saved;
    endtask

    task automatic registers();
      int n;
      for (int offset = 0; offset < 'h100; offset += 4) read_expect(offset, 0, "reset value");
      write_expect(FW_FDP_MAXPIDS, 32'hABCD_1234, 0, "maxpids");
      read_expect(FW_FDP_MAXPIDS, 32'h0000_1234, "maxpids");
      write_expect(FW_FDP_STAGE_NPH, 32'hFFFF_FFFF, 0, "stage nph");
      read_expect(FW_FDP_STAGE_NPH, 32'h0000_000F, "stage nph");
      write_expect(FW_FDP_STAGE_RUHID, 32'h8765_4321, 0, "stage ruhid");
      read_expect(FW_FDP_STAGE_RUHID, 32'h8765_4321, "stage ruhid");
      // disabled: any fields, commits of NPH 0 to 8 but not above
      write_expect(FW_FDP_CONFIG, 32'hFFFF_FFFE, 0, "disabled config");
      read_expect(FW_FDP_CONFIG, 32'h000F_0700, "disabled config");
      write_expect(FW_FDP_CONFIG, 32'h0001_0201, 1, "enable with empty rows");
      read_expect(FW_FDP_CONFIG, 32'h000F_0700, "config kept after reject");
      for (int nph = 9; nph < 16; nph++) commit_row(3, nph, $urandom, 1);
      read_expect(FW_FDP_ROW_BASE + 8 * 3, 0, "row after rejected commits");
      commit_row(3, 0, 32'h1111_2222, 0);
      read_expect(FW_FDP_ROW_BASE + 8 * 3 + 4, 32'h1111_2222, "row ruhid after nph 0 commit");
      for (n = 0; n < NUM_NS - 1; n++) commit_row(n, 1 + n % 8, $urandom);
      write_expect(FW_FDP_CONFIG, 32'h0000_0101, 1, "enable with one empty row");
      commit_row(NUM_NS - 1, 8, 32'hFEDC_BA98);
      for (n = 0; n < NUM_NS; n++) begin
        read_expect(FW_FDP_ROW_BASE + 8 * n, 1 + n % 8, "row nph");
      end
      read_expect(FW_FDP_ROW_BASE + 8 * (NUM_NS - 1) + 4, 32'hFEDC_BA98, "row ruhid");
      // enable: nrg 1 to 4, at most 2^rgif, rgif at most 13
      write_expect(FW_FDP_CONFIG, 32'h0000_0001, 1, "nrg 0");
      for (int nrg = 5; nrg < 8; nrg++) begin
        write_expect(FW_FDP_CONFIG, 32'h0002_0001 | (nrg << 8), 1, "nrg above 4");
      end
      write_expect(FW_FDP_CONFIG, 32'h0000_0201, 1, "nrg 2 with rgif 0");
      write_expect(FW_FDP_CONFIG, 32'h0001_0301, 1, "nrg 3 with rgif 1");
      write_expect(FW_FDP_CONFIG, 32'h000E_0101, 1, "rgif 14");
      write_expect(FW_FDP_CONFIG, 32'h000F_0101, 1, "rgif 15");
      write_expect(FW_FDP_CONFIG, 32'h0000_0101, 0, "nrg 1 rgif 0");
      write_expect(FW_FDP_CONFIG, 32'h0001_0201, 0, "nrg 2 rgif 1");
      write_expect(FW_FDP_CONFIG, 32'h000D_0401, 0, "nrg 4 rgif 13");
      read_expect(FW_FDP_CONFIG, 32'h000D_0401, "enabled config");
      write_expect(FW_FDP_CONFIG, 32'h0002_0001, 1, "nrg 0 while enabled");
      read_expect(FW_FDP_CONFIG, 32'h000D_0401, "config kept after reject");
      // enabled: commits of NPH 1 to 8 only
      commit_row(5, 0, $urandom, 1);
      commit_row(5, 9, $urandom, 1);
      commit_row(5, 8, 32'h7654_3210, 0);
      commit_row(6, 1, 32'h0000_000F, 0);
      read_expect(FW_FDP_ROW_BASE + 8 * 5, 8, "row 5 nph");
      read_expect(FW_FDP_ROW_BASE + 8 * 5 + 4, 32'h7654_3210, "row 5 ruhid");
      write_expect(FW_FDP_CONFIG, 32'h0002_0300, 0, "disable");
      commit_row(6, 0, 32'h0, 0);
      write_expect(FW_FDP_CONFIG, 32'h0002_0301, 1, "enable over an empty row again");
      // read-only, write-only and unmapped offsets
      write_expect(FW_FDP_ROW_BASE, 32'h5, 0, "row is read only");
      write_expect(FW_FDP_ROW_BASE + 4, 32'h5, 0, "row is read only");
      write_expect('h18, 32'hFFFF_FFFF, 0, "unmapped");
      write_expect('h7C, 32'hFFFF_FFFF, 0, "unmapped");
      read_expect(FW_FDP_COMMIT, 0, "commit reads zero");
      read_expect('h18, 0, "unmapped");
      // lost events: counted when the queue is full, any write clears
      evt_ready_percent = 0;
      pid_percent = 100;
      step(20);
      pid_percent = 0;
      step(3);
      read_expect(FW_FDP_LOST_EVENTS, 32'(regs.lost), "lost count");
      if (regs.lost < 10) fail("too few lost events");
      write_expect(FW_FDP_LOST_EVENTS, 32'h0, 0, "clear lost count");
      read_expect(FW_FDP_LOST_EVENTS, 0, "lost count after clear");
      evt_ready_percent = 100;
      step(10);
    endtask

    // back-to-back accesses of every kind, checked against the model each cycle
    task automatic registers_random(int count);
      int offsets[] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h80, 'h84, 'hC4, 'hFC};
      evt_ready_percent = 40;
      pid_percent = 20;
      for (int i = 0; i < count; i++) begin
        int offset;
        bit [31:0] data;
        offset = chance(50) ? offsets[$urandom%offsets.size()] : 4 * ($urandom % 64);
        data   = $urandom;
        if (offset == FW_FDP_CONFIG && chance(70)) begin
          data = {12'h000, 4'($urandom % 15), 5'h00, 3'($urandom % 5), 7'h00, 1'($urandom)};
        end
        if (offset == FW_FDP_STAGE_NPH && chance(80)) data = 1 + $urandom % 8;
        @(posedge clk);
        reg_req <= '{valid: 1'b1, write: 1'(chance(60)), addr: 12'(offset), wdata: data};
        if (chance(40)) begin
          @(posedge clk);
          reg_req <= '0;
        end
      end
      @(posedge clk);
      reg_req <= '0;
      pid_percent = 0;
      evt_ready_percent = 100;
      step(10);
    endtask

    // rows change whole, in the cycle after their commit
    task automatic commit(int count);
      for (int n = 0; n < NUM_NS; n++) commit_row(n, 1 + $urandom % 8, $urandom);
      write_expect(FW_FDP_CONFIG, 32'h0002_0401, 0, "enable");
      for (int i = 0; i < count; i++) begin
        int kind;
        kind = $urandom % 8;
        @(posedge clk);
        case (kind)
          0, 1:
          reg_req <= '{
              valid: 1'b1,
              write: 1'b1,
              addr: 12'(FW_FDP_STAGE_NPH),
              wdata: 32'($urandom % 10)
          };
          2, 3:
          reg_req <= '{
              valid: 1'b1,
              write: 1'b1,
              addr: 12'(FW_FDP_STAGE_RUHID),
              wdata: $urandom
          };
          4, 5, 6:
          reg_req <= '{valid: 1'b1, write: 1'b1, addr: 12'(FW_FDP_COMMIT), wdata: $urandom};
          default:
          reg_req <= '{
              valid: 1'b1,
              write: 1'b0,
              addr: 12'(FW_FDP_ROW_BASE + 4 * ($urandom % 32)),
              wdata: 0
          };
        endcase
      end
      @(posedge clk);
      reg_req <= '0;
      step(4);
    endtask

    task automatic shapes();
      fill_status();
      ruh_percent = 20;
      for (int rgif = 0; rgif < 14; rgif++) begin
        for (int nrg = 1; nrg <= 4 && nrg <= (1 << rgif); nrg++) begin
          for (int nph = 1; nph <= FDP_NS_HANDLES; nph++) begin
            hal_fdp_copy_t copy;
            copy = random_copy(nrg, rgif, nph);
            add_job(copy, structure_bytes(copy));
          end
        end
      end
      wait_idle();
    endtask

    task automatic lengths();
      int fixed[] = '{
          4,
          8,
          12,
          16,
          20,
          28,
          44,
          48,
          52,
          60,
          64,
          68,
          124,
          128,
          132,
          508,
          512,
          516,
          1036,
          1040,
          1044,
          1100,
          4096,
          4108,
          8192 + 60
      };
      fill_status();
      ruh_percent = 10;
      foreach (fixed[i]) add_job(random_shape(), fixed[i]);
      for (int i = 0; i < 40; i++) begin
        hal_fdp_copy_t copy;
        int size;
        copy = random_shape();
        size = structure_bytes(copy);
        add_job(copy, size - 4 * (1 + $urandom % 4));
        add_job(copy, size);
        add_job(copy, size + 4 * (1 + $urandom % 40));
        add_job(copy, random_length(3000));
      end
      add_job(random_copy(4, 2, 8), MDTS_BYTES);
      add_job(random_copy(1, 0, 1), MDTS_BYTES - 4);
      wait_idle();
    endtask

    // one beat per cycle while every ready is held high
    task automatic rate(bit short_jobs);
      longint first_beat;
      longint last_beat;
      int beats;
      int gaps;
      fill_status();
      rd_ready_percent = 100;
      cpl_ready_percent = 100;
      job_percent = 100;
      if (short_jobs) begin
        for (int i = 0; i < 300; i++) add_job(random_shape(), random_length(3 * BEAT_BYTES));
      end else begin
        for (int i = 0; i < 60; i++) add_job(random_shape(), random_length(2000));
        add_job(random_shape(), MDTS_BYTES);
      end
      @(negedge clk);
      while (!rd_valid) @(negedge clk);
      first_beat = cycle;
      last_beat = cycle;
      beats = 0;
      while (job_stimulus.size() != 0 || job_valid || active.size() != 0) begin
        if (rd_valid) begin
          beats++;
          last_beat = cycle;
        end
        @(negedge clk);
      end
      gaps = int'(last_beat - first_beat + 1) - beats;
      $display("rate: %0d beats in %0d cycles, %0d cycles without a beat", beats,
               last_beat - first_beat + 1, gaps);
      if (gaps != 0) begin
        fail("status beats slower than one per cycle with every ready high");
      end
      wait_idle();
    endtask

    // with completions held back, eight jobs end and the last beat of the ninth waits
    task automatic completion_hold();
      int finished;
      int partial;
      fill_status();
      rd_ready_percent = 100;
      cpl_ready_percent = 0;
      job_percent = 100;
      for (int i = 0; i < CompletionDepth + 4; i++) begin
        add_job(random_shape(), BEAT_BYTES + random_length(2 * BEAT_BYTES));
      end
      step(400);
      finished = 0;
      partial  = 0;
      foreach (active[t]) begin
        if (active[t].finished) begin
          finished++;
        end else if (active[t].delivered != 0) begin
          partial++;
          if (int'(active[t].job.length) - active[t].delivered > BEAT_BYTES) begin
            fail($sformatf(
                 "tag %0d stopped %0d bytes before its end",
                 t,
                 int'(active[t].job.length) - active[t].delivered
                 ));
          end
        end
      end
      $display("completion_hold: %0d jobs ended, %0d at their last beat", finished, partial);
      if (finished != CompletionDepth || partial != 1 || rd_valid !== 1'b0) begin
        fail($sformatf(
             "%0d jobs ended and %0d waited at their last beat, rd_valid %b",
             finished,
             partial,
             rd_valid
             ));
      end
      cpl_ready_percent = 100;
      wait_idle();
    endtask

    task automatic traffic(int jobs, int max_length);
      fill_status();
      for (int i = 0; i < jobs; i++) add_job(random_shape(), random_length(max_length));
      wait_idle();
    endtask

    task automatic events();
      // flood with the queue stopped
      evt_ready_percent = 0;
      pid_percent = 100;
      step(200);
      pid_percent = 0;
      step(2);
      if (event_queue.size() != QueueDepth) fail("event queue not full after the flood");
      read_expect(FW_FDP_LOST_EVENTS, 32'(regs.lost), "lost count after the flood");
      if (regs.lost < 190) fail($sformatf("lost count %0d after the flood", regs.lost));
      evt_ready_percent = 100;
      step(10);
      if (event_queue.size() != 0 || evt_valid) fail("events left after draining");
      // random pace, a clear now and then
      evt_ready_percent = 30;
      pid_percent = 40;
      for (int i = 0; i < 40; i++) begin
        step($urandom % 50);
        if (chance(30)) reg_access(1, FW_FDP_LOST_EVENTS, $urandom);
        else reg_access(0, FW_FDP_LOST_EVENTS, 0);
      end
      pid_percent = 0;
      evt_ready_percent = 100;
      step(10);
      $display("events: %0d delivered, %0d lost", events_popped, events_lost);
    endtask

    task automatic apply_reset();
      @(posedge clk);
      #(chance(50) ? 1 + $urandom % 4 : 6 + $urandom % 4);
      rst_n = 1'b0;
      step(1 + $urandom % 4);
      @(negedge clk);
      rst_n = 1'b1;
    endtask

    // status memory and registers read zero after a reset
    task automatic check_reset_state();
      hal_fdp_copy_t copy;
      int saved_ruh;
      saved_ruh   = ruh_percent;
      ruh_percent = 0;
      step(4);
      for (int offset = 0; offset < 'h100; offset += 4) read_expect(offset, 0, "after reset");
      for (int h = 0; h < FDP_NS_HANDLES; h++) begin
        copy = random_copy(4, 2, 8);
        copy.row.ruhid = {4'(h + 8), 4'(h + 8), 4'(h + 8), 4'(h + 8), 4'(h), 4'(h), 4'(h), 4'(h)};
        add_job(copy, structure_bytes(copy));
      end
      wait_idle();
      if (status_nonzero != 0)
        fail($sformatf("%0d nonzero descriptors after reset", status_nonzero));
      ruh_percent = saved_ruh;
    endtask

    task automatic reset_rounds(int rounds);
      for (int round = 0; round < rounds; round++) begin
        commit_row($urandom % NUM_NS, 1 + $urandom % 8, $urandom);
        fill_status();
        pid_percent = 10;
        evt_ready_percent = 20;
        for (int i = 0; i < 30; i++) add_job(random_shape(), random_length(1500));
        step(20 + $urandom % 400);
        apply_reset();
        job_stimulus.delete();
        pid_percent = 0;
        evt_ready_percent = 100;
        status_nonzero = 0;
        check_reset_state();
      end
    endtask

    task automatic random_start();
      status_nonzero = 0;
      check_reset_state();
      traffic(200, 1200);
    endtask

    task automatic run(string name);
      case (name)
        "registers": registers();
        "registers_random": registers_random(10000);
        "commit": commit(10000);
        "shapes": shapes();
        "lengths": lengths();
        "rate": rate(0);
        "back_to_back": rate(1);
        "backpressure": begin
          ruh_self_check = 0;
          rd_ready_percent = 60;
          cpl_ready_percent = 30;
          job_percent = 70;
          ruh_percent = 50;
          traffic(1500, 2500);
        end
        "updates": begin
          ruh_self_check = 1;
          rd_ready_percent = 70;
          ruh_percent = 100;
          traffic(1000, 1100);
        end
        "events": events();
        "completion_hold": completion_hold();
        "reset": reset_rounds(12);
        "random_start": random_start();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask
  endclass

  fdp_tests tests;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    since_reset = 0;
    first_edge_seen = 0;
    next_tag = '0;
    ruh_sequence = 0;
    job_percent = 80;
    rd_ready_percent = 100;
    cpl_ready_percent = 100;
    evt_ready_percent = 100;
    ruh_percent = 0;
    pid_percent = 0;
    ruh_self_check = 1;
    random_inputs = test_name == "random_start";
    regs = new();
    clear_models();
    tests   = new();
    reg_req = random_inputs ? $bits(hal_regbus_req_t)'({$urandom, $urandom}) : '0;
    if (random_inputs) begin
      // inputs change at random while the block is in reset
      repeat (20) begin
        @(posedge clk);
        reg_req <= $bits(hal_regbus_req_t)'({$urandom, $urandom});
      end
      random_inputs = 0;
      @(posedge clk);
      reg_req <= '0;
    end else begin
      repeat (3) @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;
    tests.run(test_name);
    step_out();
    $display("%s: %0d register writes, %0d rejected, %0d reads checked", test_name, writes_seen,
             rejects_seen, reads_checked);
    $display("%s: %0d jobs accepted, %0d completed, %0d beats, %0d descriptors (%0d nonzero)",
             test_name, jobs_accepted, jobs_completed, beats_seen, descriptors_checked,
             status_nonzero);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  task automatic step_out();
    repeat (5) @(posedge clk);
    if (active.size() != 0) fail($sformatf("%0d jobs left in progress", active.size()));
    if (job_valid || job_stimulus.size() != 0) fail("jobs left unsent");
  endtask

  initial begin
    wait (cycle > WatchdogCycles * 2);
    $error("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
