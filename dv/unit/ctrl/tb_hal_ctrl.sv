`define WAIT_FOR(condition, limit, message) \
  begin \
    int waited; \
    waited = 0; \
    while (!(condition) && waited < (limit)) begin \
      step(); \
      waited++; \
    end \
    if (!(condition)) error_message({message, ": timed out"}); \
  end

interface hal_ctrl_tb_if;
  import hal_pkg::*;

  logic clk;
  logic rst_n;
  int unsigned cycle = 0;

  // bar slave
  logic s_bar_awvalid;
  logic s_bar_awready;
  logic [BAR_ADDR_W-1:0] s_bar_awaddr;
  logic s_bar_wvalid;
  logic s_bar_wready;
  logic [31:0] s_bar_wdata;
  logic [3:0] s_bar_wstrb;
  logic s_bar_bvalid;
  logic s_bar_bready;
  logic [1:0] s_bar_bresp;
  logic s_bar_arvalid;
  logic s_bar_arready;
  logic [BAR_ADDR_W-1:0] s_bar_araddr;
  logic s_bar_rvalid;
  logic s_bar_rready;
  logic [31:0] s_bar_rdata;
  logic [1:0] s_bar_rresp;

  // function state and stand-ins
  logic [NUM_FN-1:0] pcie_bme;
  logic [NUM_FN-1:0] flr;
  logic [NUM_FN-1:0] flr_done;
  logic [NUM_FN-1:0] fn_running;
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0] fn_clear;
  logic [NUM_FN-1:0] fn_flr;
  logic [NUM_FN-1:0][3:0] cc_mps;
  logic [NUM_FN-1:0][2:0] cc_ams;
  hal_fn_status_t [NUM_FN-1:0] fn_status;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] fn_aer_held;
  logic [NUM_FN-1:0] fn_fetch_busy;
  logic [NUM_FN-1:0] fn_dma_busy;
  logic [NUM_FN-1:0] fn_msix_busy;
  logic hmb_busy;
  logic be_abort_valid;
  logic be_abort_ready;
  fn_t be_abort_fn;
  logic shn_ack_valid;
  fn_t shn_ack_fn;
  logic fetch_fatal_valid;
  fn_t fetch_fatal_fn;
  logic cq_fatal_valid;
  fn_t cq_fatal_fn;
  logic ctrl_evt_valid;
  logic ctrl_evt_ready;
  hal_event_t ctrl_evt;

  // ctrl to qstate
  logic db_valid;
  logic db_ready;
  hal_doorbell_t db;
  logic aq_cfg_valid;
  hal_aq_cfg_t aq_cfg;

  // msix bar port
  logic msix_req_valid;
  logic msix_req_ready;
  hal_msix_bar_req_t msix_req;
  logic msix_rsp_valid;
  logic [31:0] msix_rsp_rdata;

  // qstate
  hal_grant_t [NUM_FN-1:0] grant;
  logic qop_valid;
  logic qop_ready;
  hal_qop_t qop;
  logic [NUM_QUEUES-1:0] sq_valid;
  logic [NUM_QUEUES-1:0] cq_valid;
  logic [NUM_QUEUES-1:0] cq_attached;
  logic [NUM_FN-1:0] fn_has_ioq;
  logic [NUM_QUEUES-1:0] sq_ready;
  logic [NUM_QUEUES-1:0] sq_stopped;
  hal_prio_e [NUM_QUEUES-1:0] sq_prio;
  logic arb_rd_valid;
  qidx_t arb_rd_sq;
  hal_sq_state_t arb_rd_state;
  logic commit_valid;
  hal_reserve_t commit;
  logic land_valid;
  qidx_t land_sq;
  logic [PICK_CNT_W-1:0] land_count;
  logic cq_rd_valid;
  qidx_t cq_rd_idx;
  hal_cq_state_t cq_rd_state;
  qidx_t sqhd_rd_sq;
  qptr_t sqhd_rd_head;
  logic cq_wr_valid;
  qidx_t cq_wr_idx;
  qptr_t cq_wr_tail;
  logic cq_wr_phase;
  logic cq_head_db_valid;
  qidx_t cq_head_db_idx;
  logic [NUM_QUEUES-1:0] cq_space;
  logic q_evt_valid;
  logic q_evt_ready;
  hal_event_t q_evt;

endinterface

module tb_hal_ctrl;
  import hal_pkg::*;

  hal_ctrl_tb_if tb_if ();

  class hal_ctrl_tb_env;
    virtual hal_ctrl_tb_if vif;
    localparam int CycleLimit = 200000;

    // spec values typed in from the NVM Express Base Specification, Controller Registers
    localparam logic [31:0] CapLow = 32'h1403_0FFF;
    localparam logic [31:0] CapHigh = 32'h0040_0020;
    localparam logic [31:0] VsValue = 32'h0002_0000;


    int errors;
    string test_name;

    function new(virtual hal_ctrl_tb_if vif);
      this.vif = vif;
    endfunction

    // ready modes: 0 always ready, 1 random, 2 held low
    int ctrl_evt_mode;
    int q_evt_mode;
    int abort_mode;
    int msix_latency;

    // monitors, sampled just after the falling edge when every input for the next edge is set
    hal_event_t ctrl_events[$];
    hal_event_t db_events[$];
    hal_aq_cfg_t aq_cfgs[$];
    int unsigned aq_cfg_cycle;
    int clear_count[NUM_FN];
    int unsigned clear_cycle[NUM_FN];
    int abort_count[NUM_FN];
    int unsigned rdy_fall_cycle[NUM_FN];
    int unsigned flr_done_cycle[NUM_FN];
    int unsigned rdy_rise_cycle[NUM_FN];
    qidx_t head_db_seen[$];
    int unsigned head_db_cycle;
    int msix_requests;
    hal_msix_bar_req_t msix_last;
    int unsigned msix_rsp_cycle;
    int unsigned b_cycle;
    int unsigned r_cycle;
    int unsigned db_fire_cycle[$];
    logic [NUM_FN-1:0] rdy_previous;
    logic [NUM_FN-1:0] done_previous;

    int msix_countdown;
    logic [31:0] msix_memory[int];

    task drive_readies();
      forever begin
        @(negedge vif.clk);
        vif.ctrl_evt_ready = (ctrl_evt_mode == 0) || (ctrl_evt_mode == 1 && ($urandom % 3) != 0);
        vif.q_evt_ready = (q_evt_mode == 0) || (q_evt_mode == 1 && ($urandom % 3) != 0);
        vif.be_abort_ready = (abort_mode == 0) || (abort_mode == 1 && ($urandom % 4) == 0);
        vif.msix_req_ready = ($urandom % 2) == 0;
      end
    endtask

    task monitor();
      forever begin
        @(negedge vif.clk);
        #1;
        if (vif.rst_n) begin
          if (vif.ctrl_evt_valid && vif.ctrl_evt_ready) ctrl_events.push_back(vif.ctrl_evt);
          if (vif.q_evt_valid && vif.q_evt_ready) db_events.push_back(vif.q_evt);
          if (vif.aq_cfg_valid) begin
            aq_cfgs.push_back(vif.aq_cfg);
            aq_cfg_cycle = vif.cycle;
          end
          for (int f = 0; f < NUM_FN; f++) begin
            if (vif.fn_clear[f]) begin
              clear_count[f]++;
              clear_cycle[f] = vif.cycle;
            end
            if (rdy_previous[f] && !vif.fn_status[f].rdy) rdy_fall_cycle[f] = vif.cycle;
            if (!rdy_previous[f] && vif.fn_status[f].rdy) rdy_rise_cycle[f] = vif.cycle;
            if (!done_previous[f] && vif.flr_done[f]) flr_done_cycle[f] = vif.cycle;
            rdy_previous[f]  = vif.fn_status[f].rdy;
            done_previous[f] = vif.flr_done[f];
          end
          if (vif.be_abort_valid && vif.be_abort_ready) abort_count[vif.be_abort_fn]++;
          if (vif.cq_head_db_valid) begin
            head_db_seen.push_back(vif.cq_head_db_idx);
            head_db_cycle = vif.cycle;
          end
          if (vif.s_bar_bvalid && vif.s_bar_bready) b_cycle = vif.cycle;
          if (vif.s_bar_rvalid && vif.s_bar_rready) r_cycle = vif.cycle;
          if (vif.db_valid && vif.db_ready) db_fire_cycle.push_back(vif.cycle);
          if (vif.s_bar_bvalid && vif.s_bar_bresp != 2'b00) error_message("bresp not okay");
          if (vif.s_bar_rvalid && vif.s_bar_rresp != 2'b00) error_message("rresp not okay");
        end
      end
    endtask

    // msix stand-in: a dword store that answers reads and acknowledges writes
    task msix_standin();
      forever begin
        @(negedge vif.clk);
        #2;
        vif.msix_rsp_valid = 1'b0;
        if (!vif.rst_n) begin
          msix_countdown = -1;
        end else begin
          if (msix_countdown == 0) begin
            vif.msix_rsp_valid = 1'b1;
            vif.msix_rsp_rdata = msix_last.write ?
                32'hDEAD_BEEF : (msix_memory.exists({msix_last.fn, msix_last.offset}) ?
                                 msix_memory[{msix_last.fn, msix_last.offset}] : 32'h0);
            if (msix_last.write) msix_memory[{msix_last.fn, msix_last.offset}] = msix_last.wdata;
            msix_rsp_cycle = vif.cycle;
          end
          if (msix_countdown >= 0) msix_countdown--;
          if (vif.msix_req_valid && vif.msix_req_ready) begin
            msix_requests++;
            msix_last = vif.msix_req;
            msix_countdown = msix_latency;
          end
        end
      end
    endtask

    task error_message(string message);
      errors++;
      $error("[%s] cycle %0d: %s", test_name, vif.cycle, message);
    endtask

    task check(logic condition, string message);
      if (!condition) error_message(message);
    endtask

    task check_value(longint seen, longint expected, string message);
      if (seen != expected) begin
        error_message($sformatf("%s: seen 0x%0h, expected 0x%0h", message, seen, expected));
      end
    endtask

    task step(int count = 1);
      repeat (count) @(negedge vif.clk);
    endtask

    // reset, with the first access presented in the first vif.cycle after release
    task apply_reset();
      vif.rst_n = 1'b0;
      vif.s_bar_awvalid = 0;
      vif.s_bar_wvalid = 0;
      vif.s_bar_arvalid = 0;
      vif.s_bar_bready = 1;
      vif.s_bar_rready = 1;
      vif.pcie_bme = '1;
      vif.flr = '0;
      vif.fn_tags_held = '0;
      vif.fn_aer_held = '0;
      vif.fn_fetch_busy = '0;
      vif.fn_dma_busy = '0;
      vif.fn_msix_busy = '0;
      vif.hmb_busy = 0;
      vif.shn_ack_valid = 0;
      vif.shn_ack_fn = '0;
      vif.fetch_fatal_valid = 0;
      vif.fetch_fatal_fn = '0;
      vif.cq_fatal_valid = 0;
      vif.cq_fatal_fn = '0;
      vif.qop_valid = 0;
      vif.qop = '0;
      vif.arb_rd_valid = 0;
      vif.arb_rd_sq = '0;
      vif.commit_valid = 0;
      vif.commit = '0;
      vif.land_valid = 0;
      vif.land_sq = '0;
      vif.land_count = '0;
      vif.cq_rd_valid = 0;
      vif.cq_rd_idx = '0;
      vif.sqhd_rd_sq = '0;
      vif.cq_wr_valid = 0;
      vif.cq_wr_idx = '0;
      vif.cq_wr_tail = '0;
      vif.cq_wr_phase = 0;
      ctrl_evt_mode = 0;
      q_evt_mode = 0;
      abort_mode = 0;
      msix_latency = 3;
      ctrl_events.delete();
      db_events.delete();
      aq_cfgs.delete();
      head_db_seen.delete();
      db_fire_cycle.delete();
      msix_memory.delete();
      msix_requests = 0;
      rdy_previous  = '0;
      done_previous = '0;
      for (int f = 0; f < NUM_FN; f++) begin
        clear_count[f] = 0;
        abort_count[f] = 0;
      end
      model_reset();
      step(4);
      @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
    endtask

    // bar master

    function logic [BAR_ADDR_W-1:0] bar_address(int fn, int offset);
      return {fn_t'(fn), BAR_OFF_W'(offset)};
    endfunction

    // aw and w are presented aw_delay and w_delay cycles after the call
    task bar_write(int fn, int offset, logic [31:0] data, logic [3:0] strb = 4'hF, int aw_delay = 0,
                   int w_delay = 0);
      int elapsed;
      bit aw_done;
      bit w_done;
      bit aw_taken;
      bit w_taken;
      elapsed = 0;
      aw_done = 0;
      w_done  = 0;
      @(negedge vif.clk);
      while (!(aw_done && w_done)) begin
        vif.s_bar_awvalid = !aw_done && elapsed >= aw_delay;
        vif.s_bar_awaddr = bar_address(fn, offset);
        vif.s_bar_wvalid = !w_done && elapsed >= w_delay;
        vif.s_bar_wdata = data;
        vif.s_bar_wstrb = strb;
        aw_taken = vif.s_bar_awvalid && vif.s_bar_awready;
        w_taken = vif.s_bar_wvalid && vif.s_bar_wready;
        @(negedge vif.clk);
        aw_done |= aw_taken;
        w_done |= w_taken;
        elapsed++;
      end
      vif.s_bar_awvalid = 0;
      vif.s_bar_wvalid  = 0;
      while (!vif.s_bar_bvalid) @(negedge vif.clk);
      @(negedge vif.clk);
    endtask

    task bar_read(int fn, int offset, output logic [31:0] data);
      @(negedge vif.clk);
      vif.s_bar_arvalid = 1;
      vif.s_bar_araddr  = bar_address(fn, offset);
      while (!vif.s_bar_arready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.s_bar_arvalid = 0;
      while (!vif.s_bar_rvalid) @(negedge vif.clk);
      data = vif.s_bar_rdata;
      @(negedge vif.clk);
    endtask

    task expect_read(int fn, int offset, logic [31:0] expected, string message);
      logic [31:0] data;
      bar_read(fn, offset, data);
      check_value(data, expected, $sformatf("%s (fn %0d offset 0x%0h)", message, fn, offset));
    endtask

    // queue model, written from the doorbell rules

    typedef struct {
      bit valid;
      int fn;
      int size;
      int tail;
      int fptr;
      int head;
      int cqidx;
    } model_sq_t;

    typedef struct {
      bit valid;
      int fn;
      int size;
      int tail;
      int head;
      int attached;
    } model_cq_t;

    model_sq_t msq[NUM_QUEUES];
    model_cq_t mcq[NUM_QUEUES];

    function void model_reset();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        msq[q] = '{default: 0};
        mcq[q] = '{default: 0};
      end
    endfunction

    function void model_clear(int fn);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (msq[q].fn == fn) msq[q].valid = 0;
        if (mcq[q].fn == fn) begin
          mcq[q].valid = 0;
          mcq[q].attached = 0;
        end
      end
    endfunction

    function int modulo(int value, int size);
      int ring;
      ring = size + 1;
      return ((value % ring) + ring) % ring;
    endfunction

    function int model_qidx(int fn, int index);
      int qid;
      qid = index / 2;
      if (qid == 0) return ADMIN_QIDX_BASE + fn;
      if (qid <= 16) return 16 * fn + qid - 1;
      return -1;
    endfunction

    function hal_db_reason_e model_doorbell(int fn, int index, int value);
      int q;
      q = model_qidx(fn, index);
      if (index % 2 == 0) begin
        if (q < 0 || !msq[q].valid || msq[q].fn != fn) return DB_NO_QUEUE;
        if (value > msq[q].size) return DB_TAIL_RANGE;
        if (modulo(
                value - msq[q].head, msq[q].size
            ) < modulo(
                msq[q].tail - msq[q].head, msq[q].size
            ))
          return DB_TAIL_LAPS;
        msq[q].tail = value;
      end else begin
        if (q < 0 || !mcq[q].valid || mcq[q].fn != fn) return DB_NO_QUEUE;
        if (value > mcq[q].size) return DB_HEAD_RANGE;
        if (modulo(
                value - mcq[q].head, mcq[q].size
            ) > modulo(
                mcq[q].tail - mcq[q].head, mcq[q].size
            ))
          return DB_HEAD_BEYOND_TAIL;
        mcq[q].head = value;
      end
      return DB_OK;
    endfunction

    // queue-side drivers

    task queue_op(hal_qop_e op, int qidx, int fn, int size = 0, int cqidx = 0,
                  hal_prio_e prio = PRIO_MEDIUM, int host_qid = 1);
      @(negedge vif.clk);
      vif.qop_valid = 1;
      vif.qop = '0;
      vif.qop.op = op;
      vif.qop.qidx = qidx_t'(qidx);
      vif.qop.fn = fn_t'(fn);
      vif.qop.host_qid = HOST_QID_W'(host_qid);
      vif.qop.base = page_addr_t'(64'h1234_0000 + qidx);
      vif.qop.size = qptr_t'(size);
      vif.qop.cqidx = qidx_t'(cqidx);
      vif.qop.prio = prio;
      vif.qop.ien = 1'b1;
      vif.qop.vector = vec_t'(17 * fn + 1);
      while (!vif.qop_ready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.qop_valid = 0;
      // the operation takes effect in the cycle after it is accepted
      @(negedge vif.clk);
      unique case (op)
        QOP_CREATE_SQ: begin
          msq[qidx] = '{
              valid: 1,
              fn: fn,
              size: size,
              tail: 0,
              fptr: 0,
              head: 0,
              cqidx: cqidx
          };
          mcq[cqidx].attached++;
        end
        QOP_CREATE_CQ:
        mcq[qidx] = '{valid: 1, fn: fn, size: size, tail: 0, head: 0, attached: 0};
        QOP_DELETE_SQ: begin
          msq[qidx].valid = 0;
          mcq[msq[qidx].cqidx].attached--;
        end
        QOP_DELETE_CQ: mcq[qidx].valid = 0;
        default: ;
      endcase
    endtask

    task do_commit(int qidx, int count);
      @(negedge vif.clk);
      vif.commit_valid = 1;
      vif.commit.sq = qidx_t'(qidx);
      vif.commit.fn = fn_t'(msq[qidx].fn);
      vif.commit.count = PICK_CNT_W'(count);
      @(negedge vif.clk);
      vif.commit_valid = 0;
      msq[qidx].fptr   = modulo(msq[qidx].fptr + count, msq[qidx].size);
    endtask

    task do_land(int qidx, int count);
      @(negedge vif.clk);
      vif.land_valid = 1;
      vif.land_sq = qidx_t'(qidx);
      vif.land_count = PICK_CNT_W'(count);
      @(negedge vif.clk);
      vif.land_valid = 0;
      msq[qidx].head = modulo(msq[qidx].head + count, msq[qidx].size);
    endtask

    task do_cq_write(int qidx, int tail, bit phase);
      @(negedge vif.clk);
      vif.cq_wr_valid = 1;
      vif.cq_wr_idx   = qidx_t'(qidx);
      vif.cq_wr_tail  = qptr_t'(tail);
      vif.cq_wr_phase = phase;
      @(negedge vif.clk);
      vif.cq_wr_valid = 0;
      mcq[qidx].tail  = tail;
    endtask

    task read_sq(int qidx, output hal_sq_state_t state);
      @(negedge vif.clk);
      vif.arb_rd_valid = 1;
      vif.arb_rd_sq = qidx_t'(qidx);
      @(negedge vif.clk);
      vif.arb_rd_valid = 0;
      state = vif.arb_rd_state;
    endtask

    task read_cq(int qidx, output hal_cq_state_t state);
      @(negedge vif.clk);
      vif.cq_rd_valid = 1;
      vif.cq_rd_idx   = qidx_t'(qidx);
      @(negedge vif.clk);
      vif.cq_rd_valid = 0;
      state = vif.cq_rd_state;
    endtask

    task check_sq_model(int qidx, string message);
      hal_sq_state_t state;
      read_sq(qidx, state);
      check_value(state.valid, msq[qidx].valid, {message, ": sq valid"});
      if (msq[qidx].valid) begin
        check_value(state.tail, msq[qidx].tail, {message, ": sq tail"});
        check_value(state.fptr, msq[qidx].fptr, {message, ": sq fetch pointer"});
        check_value(state.head, msq[qidx].head, {message, ": sq head"});
        check_value(state.size, msq[qidx].size, {message, ": sq size"});
      end
    endtask

    task check_cq_model(int qidx, string message);
      hal_cq_state_t state;
      read_cq(qidx, state);
      check_value(state.valid, mcq[qidx].valid, {message, ": cq valid"});
      if (mcq[qidx].valid) begin
        check_value(state.tail, mcq[qidx].tail, {message, ": cq tail"});
        check_value(state.head, mcq[qidx].head, {message, ": cq head"});
        check_value(state.size, mcq[qidx].size, {message, ": cq size"});
        check_value(vif.cq_attached[qidx], mcq[qidx].attached != 0, {message, ": cq attached"});
      end
    endtask

    // controller helpers

    function logic [31:0] cc_value(bit en, int css = 0, int mps = 0, int ams = 0, int shn = 0);
      return 32'(en) | (32'(css) << 4) | (32'(mps) << 7) | (32'(ams) << 11) | (32'(shn) << 14) |
        (32'd6 << 16) | (32'd4 << 20);
    endfunction

    task expect_event(ref hal_event_t events[$], input hal_event_e kind, input int fn,
                      int reason = 0, int arg0 = 0, int arg1 = 0, string message = "event");
      hal_event_t seen;
      int waited;
      waited = 0;
      while (events.size() == 0 && waited < 200) begin
        step();
        waited++;
      end
      if (events.size() == 0) begin
        error_message($sformatf("%s: no event, expected %s fn %0d", message, kind.name(), fn));
        return;
      end
      seen = events.pop_front();
      if (seen.kind != kind || seen.fn != fn_t'(fn) || seen.reason != 8'(reason) ||
        seen.arg0 != 16'(arg0) || seen.arg1 != 32'(arg1)) begin
        error_message($sformatf(
                      "%s: event %s fn %0d reason %0d arg0 0x%0h arg1 0x%0h, expected %s fn %0d reason %0d arg0 0x%0h arg1 0x%0h",
                      message,
                      seen.kind.name(),
                      seen.fn,
                      seen.reason,
                      seen.arg0,
                      seen.arg1,
                      kind.name(),
                      fn,
                      reason,
                      arg0,
                      arg1
                      ));
      end
    endtask

    task expect_no_event(ref hal_event_t events[$], input string message);
      if (events.size() != 0) begin
        error_message($sformatf(
                      "%s: unexpected event %s fn %0d reason %0d",
                      message,
                      events[0].kind.name(),
                      events[0].fn,
                      events[0].reason
                      ));
        events.delete();
      end
    endtask

    // program the admin queue registers and enable; asqs and acqs are zero-based sizes
    task enable_function(int fn, int asqs = 7, int acqs = 7);
      bar_write(fn, REG_AQA, (32'(acqs) << 16) | 32'(asqs));
      bar_write(fn, REG_ASQ_LO, 32'h0010_0000 + 32'(fn << 12));
      bar_write(fn, REG_ASQ_HI, 32'h0000_0001);
      bar_write(fn, REG_ACQ_LO, 32'h0020_0000 + 32'(fn << 12));
      bar_write(fn, REG_ACQ_HI, 32'h0000_0002);
      bar_write(fn, REG_CC, cc_value(1));
      step(3);
      check(vif.fn_status[fn].rdy, $sformatf("fn %0d ready after enable", fn));
      expect_event(ctrl_events, EVT_CTRL_ENABLE, fn, .message("enable event"));
      msq[ADMIN_QIDX_BASE+fn] = '{
          valid: 1,
          fn: fn,
          size: asqs,
          tail: 0,
          fptr: 0,
          head: 0,
          cqidx: ADMIN_QIDX_BASE + fn
      };
      mcq[ADMIN_QIDX_BASE+fn] = '{
          valid: 1,
          fn: fn,
          size: acqs,
          tail: 0,
          head: 0,
          attached: 1
      };
      aq_cfgs.delete();
    endtask

    task ring(int fn, int index, int value, string message);
      hal_db_reason_e reason;
      reason = model_doorbell(fn, index, value);
      bar_write(fn, REG_DOORBELL_BASE + 4 * index, 32'(value));
      step(4);
      if (reason == DB_OK) begin
        expect_no_event(db_events, message);
      end else begin
        expect_event(db_events, EVT_BAD_DOORBELL, fn, reason, index, value, message);
      end
    endtask

    // tests

    task test_reset_values();
      logic [31:0] data;
      test_name = "reset_values";
      // first access presented in the first vif.cycle after reset is released
      vif.rst_n = 1'b0;
      step(3);
      vif.s_bar_arvalid = 1;
      vif.s_bar_araddr  = bar_address(4, REG_CAP_LO);
      @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
      while (!(vif.s_bar_arvalid && vif.s_bar_arready)) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.s_bar_arvalid = 0;
      while (!vif.s_bar_rvalid) @(negedge vif.clk);
      check_value(vif.s_bar_rdata, CapLow, "first read after reset");
      @(negedge vif.clk);

      for (int f = 0; f < NUM_FN; f++) check_value(vif.fn_status[f], 0, "fn status after reset");
      check_value(vif.fn_running, 0, "running after reset");
      check_value(vif.sq_valid, 0, "sq valid after reset");
      check_value(vif.cq_valid, 0, "cq valid after reset");
      check_value(vif.flr_done, 0, "flr done after reset");

      for (int f = 0; f < NUM_FN; f += 5) begin
        expect_read(f, REG_CAP_LO, CapLow, "cap low");
        expect_read(f, REG_CAP_HI, CapHigh, "cap high");
        expect_read(f, REG_VS, VsValue, "vs");
        expect_read(f, REG_INTMS, 0, "intms");
        expect_read(f, REG_INTMC, 0, "intmc");
        expect_read(f, REG_CC, 0, "cc");
        expect_read(f, REG_CSTS, 0, "csts");
        expect_read(f, REG_NSSR, 0, "nssr");
        expect_read(f, REG_AQA, 0, "aqa");
        expect_read(f, REG_ASQ_LO, 0, "asq low");
        expect_read(f, REG_ASQ_HI, 0, "asq high");
        expect_read(f, REG_ACQ_LO, 0, "acq low");
        expect_read(f, REG_ACQ_HI, 0, "acq high");
        expect_read(f, 'h38, 0, "unimplemented");
        expect_read(f, 'hF00, 0, "unimplemented");
        expect_read(f, 'h1000, 0, "doorbell read");
        expect_read(f, 'h1FFC, 0, "doorbell read");
      end

      // read-only and ignored registers
      bar_write(2, REG_CAP_LO, 32'hFFFF_FFFF);
      bar_write(2, REG_CAP_HI, 32'hFFFF_FFFF);
      bar_write(2, REG_VS, 32'hFFFF_FFFF);
      bar_write(2, REG_INTMS, 32'hFFFF_FFFF);
      bar_write(2, REG_INTMC, 32'hFFFF_FFFF);
      bar_write(2, REG_CSTS, 32'hFFFF_FFFF);
      bar_write(2, REG_NSSR, 32'h4E56_4D65);
      expect_read(2, REG_CAP_LO, CapLow, "cap after write");
      expect_read(2, REG_CAP_HI, CapHigh, "cap after write");
      expect_read(2, REG_VS, VsValue, "vs after write");
      expect_read(2, REG_INTMS, 0, "intms after write");
      expect_read(2, REG_INTMC, 0, "intmc after write");
      expect_read(2, REG_CSTS, 0, "csts after write");
      expect_read(2, REG_NSSR, 0, "nssr after write");

      // writable fields, reserved bits and byte enables
      bar_write(2, REG_AQA, 32'hFFFF_FFFF);
      expect_read(2, REG_AQA, 32'h0FFF_0FFF, "aqa reserved bits");
      bar_write(2, REG_AQA, 32'h0000_0000, 4'b0001);
      expect_read(2, REG_AQA, 32'h0FFF_0F00, "aqa byte 0 written");
      bar_write(2, REG_ASQ_LO, 32'hFFFF_FFFF);
      bar_write(2, REG_ASQ_HI, 32'h89AB_CDEF);
      expect_read(2, REG_ASQ_LO, 32'hFFFF_F000, "asq low reserved bits");
      expect_read(2, REG_ASQ_HI, 32'h89AB_CDEF, "asq high");
      bar_write(2, REG_ACQ_LO, 32'h1234_5678, 4'b1100);
      expect_read(2, REG_ACQ_LO, 32'h1234_0000, "acq low upper half");
      bar_write(2, REG_CC, 32'hFFFF_FFFE);
      // shn = 11b is reserved and leaves shn at 00b
      expect_read(2, REG_CC, 32'h00FF_3FF0, "cc writable fields");
      check_value(vif.cc_mps[2], 4'hF, "cc_mps output");
      check_value(vif.cc_ams[2], 3'h7, "cc_ams output");
      check_value(vif.fn_status[3], 0, "other function untouched");
      expect_read(3, REG_AQA, 0, "other function aqa");
    endtask

    task test_enable();
      logic [31:0] data;
      hal_sq_state_t sq_state;
      hal_cq_state_t cq_state;
      int bad_cc[6];
      int bad_aqa[6];
      test_name = "enable";

      // good enable with vif.aq_cfg in the vif.cycle before ready
      bar_write(3, REG_AQA, 32'h001F_003F);
      bar_write(3, REG_ASQ_LO, 32'hABCD_E000);
      bar_write(3, REG_ASQ_HI, 32'h0000_0012);
      bar_write(3, REG_ACQ_LO, 32'h5555_5000);
      bar_write(3, REG_ACQ_HI, 32'h0000_0034);
      bar_write(3, REG_CC, cc_value(1, 0, 4, 1));
      step(2);
      check_value(aq_cfgs.size(), 1, "one aq_cfg");
      if (aq_cfgs.size() == 1) begin
        check_value(aq_cfgs[0].fn, 3, "aq_cfg fn");
        check_value(aq_cfgs[0].asq_base, 52'h12_ABCDE, "aq_cfg asq");
        check_value(aq_cfgs[0].acq_base, 52'h34_55555, "aq_cfg acq");
        check_value(aq_cfgs[0].asqs, 63, "aq_cfg asqs");
        check_value(aq_cfgs[0].acqs, 31, "aq_cfg acqs");
      end
      check_value(rdy_rise_cycle[3], aq_cfg_cycle + 1, "ready the cycle after aq_cfg");
      aq_cfgs.delete();
      expect_event(ctrl_events, EVT_CTRL_ENABLE, 3, .message("enable event"));
      expect_read(3, REG_CSTS, 32'h1, "csts ready");
      check_value(vif.cc_mps[3], 4, "cc_mps");
      check_value(vif.cc_ams[3], 1, "cc_ams");
      check(vif.fn_running[3], "running after enable");
      vif.pcie_bme[3] = 0;
      step(2);
      check(!vif.fn_running[3], "not running without bus master enable");
      vif.pcie_bme[3] = 1;
      step(2);
      check(vif.fn_running[3], "running with bus master enable again");

      read_sq(ADMIN_QIDX_BASE + 3, sq_state);
      check_value(sq_state.valid, 1, "admin sq valid");
      check_value(sq_state.base, 52'h12_ABCDE, "admin sq base");
      check_value(sq_state.size, 63, "admin sq size");
      check_value(sq_state.cqidx, ADMIN_QIDX_BASE + 3, "admin sq cq");
      check_value(sq_state.host_qid, 0, "admin sq host qid");
      check_value(sq_state.prio, PRIO_URGENT, "admin sq priority");
      check_value(sq_state.fn, 3, "admin sq fn");
      check_value({sq_state.tail, sq_state.fptr, sq_state.head}, 0, "admin sq pointers");
      read_cq(ADMIN_QIDX_BASE + 3, cq_state);
      check_value(cq_state.valid, 1, "admin cq valid");
      check_value(cq_state.base, 52'h34_55555, "admin cq base");
      check_value(cq_state.size, 31, "admin cq size");
      check_value(cq_state.ien, 1, "admin cq interrupts");
      check_value(cq_state.vector, 17 * 3, "admin cq vector");
      check_value(cq_state.phase, 1, "admin cq phase");
      check_value({cq_state.tail, cq_state.head}, 0, "admin cq pointers");
      check_value(vif.fn_has_ioq[3], 0, "admin queues are not io queues");
      check(vif.cq_space[ADMIN_QIDX_BASE+3], "admin cq has space");
      check(!vif.sq_ready[ADMIN_QIDX_BASE+3], "admin sq empty");

      // writes ignored while enabled
      bar_write(3, REG_AQA, 32'h0001_0001);
      bar_write(3, REG_ASQ_LO, 32'h0);
      bar_write(3, REG_ACQ_HI, 32'h0);
      bar_write(3, REG_CC, cc_value(1, 0, 0, 0) | (32'd7 << 16));
      expect_read(3, REG_AQA, 32'h001F_003F, "aqa held while enabled");
      expect_read(3, REG_ASQ_LO, 32'hABCD_E000, "asq held while enabled");
      expect_read(3, REG_ACQ_HI, 32'h34, "acq held while enabled");
      expect_read(3, REG_CC, 32'h0047_0A01, "css mps ams held, iosqes written");
      expect_no_event(ctrl_events, "no event for ignored writes");

      // bad configurations set cfs and stay not ready
      bad_cc = '{
          cc_value(1, 0, 5, 0),
          cc_value(1, 0, 0, 2),
          cc_value(1, 0, 0, 7),
          cc_value(1, 1, 0, 0),
          cc_value(1, 0, 0, 0),
          cc_value(1, 0, 0, 0)
      };
      bad_aqa = '{
          32'h0007_0007,
          32'h0007_0007,
          32'h0007_0007,
          32'h0007_0007,
          32'h0007_0000,
          32'h0000_0007
      };
      for (int i = 0; i < 6; i++) begin
        bar_write(5, REG_AQA, bad_aqa[i]);
        bar_write(5, REG_CC, bad_cc[i]);
        step(3);
        expect_read(5, REG_CSTS, 32'h2, $sformatf("bad enable %0d sets cfs", i));
        check_value(aq_cfgs.size(), 0, "no aq_cfg on a bad enable");
        check(!vif.sq_valid[ADMIN_QIDX_BASE+5], "no admin sq on a bad enable");
        expect_no_event(ctrl_events, "no event on a bad enable");
        check(!vif.fn_running[5], "not running after a bad enable");
        bar_write(5, REG_CC, bad_cc[i] & ~32'h1);
        step(2);
        expect_read(5, REG_CSTS, 32'h0, "clearing en clears cfs");
        expect_no_event(ctrl_events, "no reset event after a failed enable");
        check_value(clear_count[5], 0, "no clear after a failed enable");
      end

      // mps at the limit and weighted round robin are accepted
      bar_write(5, REG_AQA, 32'h0001_0001);
      bar_write(5, REG_CC, cc_value(1, 0, 4, 1));
      step(3);
      expect_read(5, REG_CSTS, 32'h1, "enable at mpsmax");
      expect_event(ctrl_events, EVT_CTRL_ENABLE, 5, .message("enable event"));
      check(vif.fn_running[3], "function 3 kept running");
    endtask

    task test_doorbell();
      hal_sq_state_t sq_state;
      hal_cq_state_t cq_state;
      int sq1;
      int cq1;
      int admin;
      test_name = "doorbell";
      sq1 = 16 * 2;
      cq1 = 16 * 2;
      admin = ADMIN_QIDX_BASE + 2;

      // doorbells of a disabled function are dropped without an event
      bar_write(2, REG_DOORBELL_BASE, 32'h1);
      step(4);
      check_value(db_fire_cycle.size(), 0, "no doorbell forwarded while disabled");
      expect_no_event(db_events, "disabled function");

      enable_function(2, 7, 7);
      queue_op(QOP_CREATE_CQ, cq1, 2, 7);
      queue_op(QOP_CREATE_SQ, sq1, 2, 7, cq1);
      check(vif.fn_has_ioq[2], "function has io queues");
      check_cq_model(cq1, "created cq");
      check_sq_model(sq1, "created sq");

      // queues that do not exist
      ring(2, 2 * 17, 1, "sq beyond the grant");
      ring(2, 2 * 17 + 1, 1, "cq beyond the grant");
      ring(2, 2 * 2, 1, "sq 2 not created");
      ring(2, 2 * 2 + 1, 1, "cq 2 not created");
      ring(2, 1023, 0, "last doorbell index");

      // range
      ring(2, 2, 8, "sq tail past the end");
      ring(2, 3, 8, "cq head past the end");
      ring(2, 2, 32'h8000, "sq tail far past the end");

      // tail moves and laps
      ring(2, 2, 7, "sq tail to 7");
      check_sq_model(sq1, "tail 7");
      step(2);
      check(vif.sq_ready[sq1], "sq ready with entries");
      ring(2, 2, 0, "tail that laps the head");
      ring(2, 2, 7, "same tail again");
      do_commit(sq1, 7);
      step(1);
      check(!vif.sq_ready[sq1], "sq not ready once fetched");
      check_sq_model(sq1, "after commit");

      // the tail may pass the old head only by the entries landed in the same vif.cycle, which
      // the model applies before the doorbell
      msq[sq1].head = 3;
      fork
        begin
          ring(2, 2, 2, "tail with a land in the same cycle");
        end
        begin
          while (!(vif.db_valid && vif.db_ready)) @(negedge vif.clk);
          vif.land_valid = 1;
          vif.land_sq = qidx_t'(sq1);
          vif.land_count = 3;
          @(negedge vif.clk);
          vif.land_valid = 0;
        end
      join
      check_sq_model(sq1, "forwarded head");
      check(vif.sq_ready[sq1], "ready after the forwarded tail");

      // a land one vif.cycle after the doorbell does not count
      do_commit(sq1, 3);
      fork
        ring(2, 2, 5, "tail with a land one cycle later");
        begin
          while (!(vif.db_valid && vif.db_ready)) @(negedge vif.clk);
          @(negedge vif.clk);
          vif.land_valid = 1;
          vif.land_sq = qidx_t'(sq1);
          vif.land_count = 3;
          @(negedge vif.clk);
          vif.land_valid = 0;
        end
      join
      msq[sq1].head = 6;
      check_sq_model(sq1, "late land");
      ring(2, 2, 5, "tail once the land is in");

      // cq head
      do_cq_write(cq1, 5, 1);
      ring(2, 3, 6, "cq head beyond tail");
      ring(2, 3, 0, "cq head unchanged");
      head_db_seen.delete();
      ring(2, 3, 4, "cq head to 4");
      check_value(head_db_seen.size(), 1, "one head doorbell notice");
      if (head_db_seen.size() > 0) check_value(head_db_seen[0], cq1, "head doorbell index");
      check_cq_model(cq1, "head 4");
      ring(2, 3, 3, "cq head going back");
      ring(2, 3, 5, "cq head to the tail");
      do_cq_write(cq1, 7, 1);
      do_cq_write(cq1, 0, 0);
      ring(2, 3, 0, "cq head across the wrap");
      check_cq_model(cq1, "head across the wrap");

      // head notice is seen in the first vif.cycle cq_rd returns the new head
      do_cq_write(cq1, 3, 0);
      fork
        ring(2, 3, 2, "cq head with a read");
        begin
          while (!vif.cq_head_db_valid) @(negedge vif.clk);
          vif.cq_rd_valid = 1;
          vif.cq_rd_idx   = qidx_t'(cq1);
          @(negedge vif.clk);
          vif.cq_rd_valid = 0;
          check_value(vif.cq_rd_state.head, 2, "cq_rd in the notice cycle");
        end
      join

      // cq space follows tail and head
      do_cq_write(cq1, 1, 1);
      step(1);
      check(!vif.cq_space[cq1], "cq full one behind the head");
      ring(2, 3, 3, "cq head frees space");
      check(vif.cq_space[cq1], "cq space after the head doorbell");

      // admin queue doorbells
      ring(2, 0, 7, "admin tail");
      ring(2, 0, 8, "admin tail past the end");
      ring(2, 1, 1, "admin head beyond tail");
      check_sq_model(admin, "admin sq");

      // stop and delete
      queue_op(QOP_STOP_SQ, sq1, 2);
      step(1);
      check(vif.sq_stopped[sq1], "stopped");
      check(!vif.sq_ready[sq1], "stopped sq is not ready");
      queue_op(QOP_DELETE_SQ, sq1, 2);
      step(1);
      check(!vif.sq_valid[sq1] && !vif.sq_stopped[sq1], "deleted sq");
      check(!vif.cq_attached[cq1], "cq detached");
      ring(2, 2, 1, "doorbell of a deleted sq");
      queue_op(QOP_DELETE_CQ, cq1, 2);
      step(1);
      check(!vif.fn_has_ioq[2], "no io queues left");
      ring(2, 3, 1, "doorbell of a deleted cq");
    endtask

    task test_throughput();
      int count;
      int sent;
      int unsigned first;
      int unsigned last;
      bit aw_taken;
      bit w_taken;
      test_name = "throughput";
      enable_function(1, 4095, 7);
      count = 64;

      // back-to-back tail doorbells with aw and w together and bready high
      sent  = 0;
      @(negedge vif.clk);
      while (sent < count) begin
        vif.s_bar_awvalid = 1;
        vif.s_bar_awaddr = bar_address(1, REG_DOORBELL_BASE);
        vif.s_bar_wvalid = 1;
        vif.s_bar_wdata = 32'(sent + 1);
        vif.s_bar_wstrb = 4'hF;
        aw_taken = vif.s_bar_awready;
        w_taken = vif.s_bar_wready;
        if (aw_taken && w_taken) begin
          if (sent == 0) first = vif.cycle;
          last = vif.cycle;
          sent++;
        end
        @(negedge vif.clk);
        if (aw_taken && w_taken) begin
          vif.s_bar_awvalid = 0;
          vif.s_bar_wvalid  = 0;
        end else if (aw_taken || w_taken) begin
          error_message("aw and w taken in different cycles");
        end
      end
      vif.s_bar_awvalid = 0;
      vif.s_bar_wvalid  = 0;
      step(6);
      $display("[%s] %0d doorbells in %0d cycles", test_name, count, last - first);
      check(last - first <= 2 * (count - 1), "one doorbell every two cycles");
      check_value(db_fire_cycle.size(), count, "doorbells forwarded");
      expect_no_event(db_events, "good doorbells");
      msq[ADMIN_QIDX_BASE+1].tail = count;
      check_sq_model(ADMIN_QIDX_BASE + 1, "tail after the stream");

      // aw before w, and w before aw
      bar_write(1, REG_DOORBELL_BASE, 32'd100, 4'hF, 0, 3);
      bar_write(1, REG_DOORBELL_BASE, 32'd101, 4'hF, 3, 0);
      step(4);
      msq[ADMIN_QIDX_BASE+1].tail = 101;
      check_sq_model(ADMIN_QIDX_BASE + 1, "aw and w apart");

      // full event fifo holds doorbells back, and no event is lost
      q_evt_mode = 2;
      db_fire_cycle.delete();
      sent = 0;
      fork
        begin
          for (int i = 0; i < 20; i++) begin
            bar_write(1, REG_DOORBELL_BASE + 4 * (2 * 20 + (i % 4)), 32'(i));
          end
          sent = 1;
        end
        begin
          step(120);
          check(!vif.db_ready, "doorbells held back while the event fifo is full");
          check(sent == 0, "bar writes stall behind the full fifo");
          q_evt_mode = 1;
        end
      join
      step(60);
      check_value(db_events.size(), 20, "every bad doorbell reported");
      for (int i = 0; i < 20 && db_events.size() > 0; i++) begin
        expect_event(db_events, EVT_BAD_DOORBELL, 1, DB_NO_QUEUE, 2 * 20 + (i % 4), i,
                     "event in order");
      end
    endtask

    task test_shutdown();
      int unsigned start;
      test_name = "shutdown";
      for (int round = 0; round < 4; round++) begin
        int fn;
        bit abrupt;
        bit aer;
        fn = 6 + round;
        abrupt = round >= 2;
        aer = round % 2 == 1;
        enable_function(fn);
        vif.fn_tags_held[fn]  = 5;
        vif.fn_aer_held[fn]   = aer ? 2 : 0;
        vif.fn_fetch_busy[fn] = 1;
        bar_write(fn, REG_CC, cc_value(1, 0, 0, 0, abrupt ? 2 : 1));
        step(2);
        expect_read(fn, REG_CSTS, 32'h5, "shutdown occurring");
        check(!vif.fn_running[fn], "not running while shutting down");
        check(vif.fn_status[fn].shst == SHST_OCCURRING, "fn_status shst");
        step(20);
        if (!abrupt) begin
          expect_no_event(ctrl_events, "normal shutdown waits for commands");
          vif.fn_fetch_busy[fn] = 0;
          step(10);
          expect_no_event(ctrl_events, "normal shutdown waits for tags");
          vif.fn_tags_held[fn] = aer ? 2 : 0;
        end
        expect_event(ctrl_events, EVT_SHUTDOWN, fn, 0, abrupt ? 2 : 1, 0, "shutdown event");
        vif.fn_fetch_busy[fn] = 0;
        // an acknowledge of another function changes nothing
        @(negedge vif.clk);
        vif.shn_ack_valid = 1;
        vif.shn_ack_fn = fn_t'(fn + 1);
        @(negedge vif.clk);
        vif.shn_ack_valid = 0;
        step(3);
        expect_read(fn, REG_CSTS, 32'h5, "still occurring before the acknowledge");
        @(negedge vif.clk);
        vif.shn_ack_valid = 1;
        vif.shn_ack_fn = fn_t'(fn);
        @(negedge vif.clk);
        vif.shn_ack_valid = 0;
        step(2);
        expect_read(fn, REG_CSTS, 32'h9, "shutdown complete");
        check(vif.fn_status[fn].shst == SHST_COMPLETE, "fn_status complete");
        // clearing shn does not restart fetching
        bar_write(fn, REG_CC, cc_value(1));
        step(3);
        check(!vif.fn_running[fn], "not running after shn is cleared");
        expect_read(fn, REG_CSTS, 32'h9, "shst stays complete");
        check_value(clear_count[fn], 0, "no clear during shutdown");
        // a controller reset ends it
        vif.fn_tags_held[fn] = 0;
        vif.fn_aer_held[fn]  = 0;
        bar_write(fn, REG_CC, cc_value(0));
        expect_event(ctrl_events, EVT_CTRL_RESET, fn, .message("reset after shutdown"));
        `WAIT_FOR(!vif.fn_quiesce[fn], 100, "reset after shutdown ends")
        expect_read(fn, REG_CSTS, 32'h0, "csts after reset");
        check_value(clear_count[fn], 1, "one clear");
        bar_write(fn, REG_CC, cc_value(1));
        step(3);
        expect_event(ctrl_events, EVT_CTRL_ENABLE, fn, .message("enable after shutdown"));
        check(vif.fn_running[fn], "running again after enable");
        expect_no_event(ctrl_events, "no stray event");
      end
    endtask

    task test_ctrl_reset();
      logic [31:0] data;
      int fn;
      int other;
      test_name = "ctrl_reset";
      fn = 4;
      other = 9;
      enable_function(other);
      enable_function(fn);
      queue_op(QOP_CREATE_CQ, 16 * fn, fn, 15);
      queue_op(QOP_CREATE_SQ, 16 * fn, fn, 15, 16 * fn);
      ring(fn, 2, 9, "traffic before the reset");

      vif.fn_tags_held[fn] = 7;
      vif.fn_fetch_busy[fn] = 1;
      vif.fn_dma_busy[fn] = 1;
      vif.fn_msix_busy[fn] = 1;
      abort_mode = 2;
      bar_write(fn, REG_CC, cc_value(0));
      step(1);
      check(vif.fn_quiesce[fn], "quiesce");
      check(!vif.fn_running[fn], "not running");
      check(vif.fn_status[fn].quiesce, "status quiesce");
      check(!vif.fn_flr[fn], "no flr");
      expect_event(ctrl_events, EVT_CTRL_RESET, fn, .message("reset event"));
      step(5);
      check(vif.be_abort_valid && vif.be_abort_fn == fn_t'(fn), "abort held until ready");
      check(vif.fn_status[fn].rdy, "still ready while quiescing");

      // doorbells of a quiesced function are dropped
      db_fire_cycle.delete();
      bar_write(fn, REG_DOORBELL_BASE + 8, 32'd1);
      step(3);
      check_value(db_fire_cycle.size(), 0, "no doorbell while quiesced");

      // en set during the reset waits for the reset to finish
      bar_write(fn, REG_CC, cc_value(1));
      abort_mode = 0;
      step(5);
      check_value(abort_count[fn], 1, "one abort");
      vif.fn_tags_held[fn] = 0;
      step(5);
      check_value(clear_count[fn], 0, "no clear while fetches are busy");
      vif.fn_fetch_busy[fn] = 0;
      step(5);
      check_value(clear_count[fn], 0, "no clear while dma is busy");
      check(vif.fn_status[fn].rdy, "ready until the clear");
      vif.fn_dma_busy[fn] = 0;
      step(5);
      check_value(clear_count[fn], 0, "no clear while a message waits for the dma");
      vif.fn_msix_busy[fn] = 0;
      `WAIT_FOR(vif.fn_clear[fn], 20, "clear")
      step(1);
      check(!vif.fn_clear[fn], "clear lasts one cycle");
      `WAIT_FOR(vif.fn_running[fn], 50, "enable after the reset")
      step(1);
      check_value(clear_count[fn], 1, "one clear");
      check_value(rdy_fall_cycle[fn], clear_cycle[fn] + 4, "ready falls four cycles after clear");
      check(rdy_rise_cycle[fn] > rdy_fall_cycle[fn], $sformatf(
            "ready again after the held-off enable (fall %0d rise %0d clear %0d now %0d)",
            rdy_fall_cycle[fn],
            rdy_rise_cycle[fn],
            clear_cycle[fn],
            vif.cycle
            ));
      expect_event(ctrl_events, EVT_CTRL_ENABLE, fn, .message("held-off enable"));
      check(vif.fn_running[other], "other function kept running");
      model_clear(fn);
      msq[ADMIN_QIDX_BASE+fn] = '{
          valid: 1,
          fn: fn,
          size: 7,
          tail: 0,
          fptr: 0,
          head: 0,
          cqidx: ADMIN_QIDX_BASE + fn
      };
      mcq[ADMIN_QIDX_BASE+fn] = '{valid: 1, fn: fn, size: 7, tail: 0, head: 0, attached: 1};
      check(!vif.sq_valid[16*fn] && !vif.cq_valid[16*fn], "io queues cleared");
      check(!vif.fn_has_ioq[fn], "no io queues after the reset");
      check_sq_model(ADMIN_QIDX_BASE + fn, "admin sq recreated");

      // access in the first vif.cycle after the reset ends
      bar_write(fn, REG_CC, cc_value(0));
      expect_event(ctrl_events, EVT_CTRL_RESET, fn, .message("second reset"));
      while (!vif.fn_status[fn].quiesce) @(negedge vif.clk);
      while (vif.fn_status[fn].rdy) @(negedge vif.clk);
      // this negedge is in the first vif.cycle with ready low
      vif.s_bar_arvalid = 1;
      vif.s_bar_araddr  = bar_address(fn, REG_CSTS);
      while (!vif.s_bar_arready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.s_bar_arvalid = 0;
      while (!vif.s_bar_rvalid) @(negedge vif.clk);
      check_value(vif.s_bar_rdata, 32'h0, "csts read in the first cycle after reset");
      @(negedge vif.clk);
      expect_read(fn, REG_CC, cc_value(0), "cc keeps its value");
      expect_read(fn, REG_AQA, 32'h0007_0007, "aqa keeps its value");
      bar_write(fn, REG_AQA, 32'h0003_0003);
      expect_read(fn, REG_AQA, 32'h0003_0003, "aqa writable after the reset");
      expect_no_event(ctrl_events, "no stray event");
    endtask

    task test_flr();
      logic [31:0] data;
      int fn;
      int other;
      test_name = "flr";
      fn = 11;
      other = 12;
      enable_function(other);
      enable_function(fn);
      queue_op(QOP_CREATE_CQ, 16 * fn + 3, fn, 15);
      queue_op(QOP_CREATE_SQ, 16 * fn + 5, fn, 15, 16 * fn + 3);
      vif.fn_tags_held[fn] = 3;
      vif.fn_dma_busy[fn] = 1;
      vif.fn_msix_busy[fn] = 1;
      abort_mode = 1;
      msix_requests = 0;

      @(negedge vif.clk);
      vif.flr[fn] = 1;
      step(1);
      check(vif.fn_flr[fn] && vif.fn_quiesce[fn], "flr and quiesce");
      expect_event(ctrl_events, EVT_FLR, fn, .message("flr event"));

      // accesses during vif.flr complete without effect
      expect_read(fn, REG_CSTS, 0, "csts reads zero in flr");
      expect_read(fn, REG_CAP_LO, 0, "cap reads zero in flr");
      bar_write(fn, REG_CC, cc_value(0));
      check(vif.fn_status[fn].en, "cc write ignored in flr");
      bar_write(fn, 'h2000, 32'h1234_5678);
      expect_read(fn, 'h2000, 0, "msix table reads zero in flr");
      check_value(msix_requests, 0, "no msix access in flr");
      db_fire_cycle.delete();
      bar_write(fn, REG_DOORBELL_BASE, 32'd1);
      check_value(db_fire_cycle.size(), 0, "no doorbell in flr");
      expect_read(other, REG_CSTS, 1, "other function reads normally");

      vif.fn_tags_held[fn] = 0;
      step(10);
      check_value(clear_count[fn], 0, "no clear while dma is busy");
      vif.fn_dma_busy[fn] = 0;
      step(5);
      check_value(clear_count[fn], 0, "no clear while a message waits for the dma");
      vif.fn_msix_busy[fn] = 0;
      `WAIT_FOR(vif.fn_clear[fn], 50, "clear")
      check(vif.fn_flr[fn], "fn_flr high at the clear");
      `WAIT_FOR(vif.flr_done[fn], 10, "flr done")
      step(1);
      check_value(flr_done_cycle[fn], clear_cycle[fn] + 4, "done four cycles after clear");
      check_value(abort_count[fn], 1, "one abort");
      check_value(vif.fn_status[fn], 0, "status reset");
      check(!vif.sq_valid[16*fn+5] && !vif.cq_valid[16*fn+3], "queues cleared");
      check(!vif.sq_valid[ADMIN_QIDX_BASE+fn], "admin queue cleared");
      step(10);
      check(vif.flr_done[fn], "done held until flr falls");
      check(vif.fn_running[other], "other function kept running");

      // access in the vif.cycle vif.flr falls
      @(negedge vif.clk);
      vif.flr[fn] = 0;
      vif.s_bar_awvalid = 1;
      vif.s_bar_awaddr = bar_address(fn, REG_AQA);
      vif.s_bar_wvalid = 1;
      vif.s_bar_wdata = 32'h0002_0005;
      vif.s_bar_wstrb = 4'hF;
      while (!(vif.s_bar_awready && vif.s_bar_wready)) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.s_bar_awvalid = 0;
      vif.s_bar_wvalid  = 0;
      check(!vif.flr_done[fn], "done falls after flr");
      while (!vif.s_bar_bvalid) @(negedge vif.clk);
      @(negedge vif.clk);
      expect_read(fn, REG_AQA, 32'h0002_0005, "write in the first cycle after flr");
      expect_read(fn, REG_CC, 0, "cc reset by flr");
      expect_read(fn, REG_ASQ_LO, 0, "asq reset by flr");
      expect_read(fn, REG_CAP_LO, CapLow, "cap after flr");
      check(!vif.fn_flr[fn], "fn_flr low after flr");
      model_clear(fn);

      // vif.flr during a controller reset
      enable_function(fn);
      vif.fn_tags_held[fn] = 1;
      abort_mode = 0;
      bar_write(fn, REG_CC, cc_value(0));
      expect_event(ctrl_events, EVT_CTRL_RESET, fn, .message("reset before flr"));
      step(5);
      @(negedge vif.clk);
      vif.flr[fn] = 1;
      expect_event(ctrl_events, EVT_FLR, fn, .message("flr during reset"));
      vif.fn_tags_held[fn] = 0;
      `WAIT_FOR(vif.flr_done[fn], 50, "flr done after reset")
      check_value(abort_count[fn], 2, "one abort for the reset, none more for the flr");
      check_value(clear_count[fn], 2, "one clear for the combined reset");
      @(negedge vif.clk);
      vif.flr[fn] = 0;
      step(2);

      // vif.flr of a function never enabled
      @(negedge vif.clk);
      vif.flr[14] = 1;
      expect_event(ctrl_events, EVT_FLR, 14, .message("flr of an idle function"));
      `WAIT_FOR(vif.flr_done[14], 50, "idle flr done")
      check_value(abort_count[14], 1, "abort for an idle flr");
      @(negedge vif.clk);
      vif.flr[14] = 0;
      step(2);
      expect_no_event(ctrl_events, "no stray event");
    endtask

    // accesses after flr_done_o rises while flr_i is still high
    task test_flr_done_access();
      int fn;
      test_name = "flr_done_access";
      fn = 6;
      enable_function(fn);
      @(negedge vif.clk);
      vif.flr[fn] = 1;
      expect_event(ctrl_events, EVT_FLR, fn, .message("flr event"));
      `WAIT_FOR(vif.flr_done[fn], 50, "flr done")
      model_clear(fn);
      step(1);

      // handled as for a disabled function
      msix_requests = 0;
      bar_write(fn, REG_AQA, 32'h001F_001F);
      expect_read(fn, REG_AQA, 32'h001F_001F, "aqa written after flr done");
      expect_read(fn, REG_CC, 0, "cc after flr done");
      expect_read(fn, REG_CSTS, 0, "csts after flr done");
      expect_read(fn, REG_CAP_LO, CapLow, "cap after flr done");
      bar_write(fn, 'h200C, 32'h1);
      expect_read(fn, 'h200C, 32'h1, "msix vector control after flr done");
      check_value(msix_requests, 2, "msix accesses forwarded after flr done");
      db_fire_cycle.delete();
      bar_write(fn, REG_DOORBELL_BASE, 32'd1);
      check_value(db_fire_cycle.size(), 0, "no doorbell while disabled");
      check(vif.flr_done[fn], "done held while flr is high");

      // an enable written now starts once flr_i falls
      bar_write(fn, REG_CC, cc_value(1));
      step(10);
      check(vif.flr_done[fn], "done held after a cc write");
      check(!vif.fn_status[fn].rdy, "no enable while flr is high");
      expect_read(fn, REG_CC, cc_value(1), "cc written after flr done");
      expect_no_event(ctrl_events, "no event while flr is high");
      @(negedge vif.clk);
      vif.flr[fn] = 0;
      `WAIT_FOR(vif.fn_status[fn].rdy, 20, "enable after flr falls")
      check(!vif.flr_done[fn], "done falls after flr");
      expect_event(ctrl_events, EVT_CTRL_ENABLE, fn, .message("enable event after flr"));
      expect_read(fn, REG_AQA, 32'h001F_001F, "aqa kept through the enable");
    endtask

    task test_msix();
      logic [31:0] data;
      int unsigned issued;
      test_name = "msix";
      msix_latency = 6;
      bar_write(7, 'h2010, 32'hCAFE_0001, 4'b0111);
      check_value(msix_requests, 1, "table write forwarded");
      check_value(msix_last.write, 1, "write");
      check_value(msix_last.fn, 7, "fn");
      check_value(msix_last.offset, 'h2010, "offset");
      check_value(msix_last.wdata, 32'hCAFE_0001, "wdata");
      check_value(msix_last.wstrb, 4'b0111, "wstrb");
      check(b_cycle > msix_rsp_cycle, "write response after the acknowledge");
      bar_read(7, 'h2010, data);
      check_value(data, 32'hCAFE_0001, "table read returns the stand-in data");
      check_value(msix_last.write, 0, "read request");
      bar_write(0, 'h3800, 32'h5);
      expect_read(0, 'h3800, 32'h5, "pba read");
      expect_read(0, 'h37FC, 32'h0, "last table dword");
      check_value(msix_requests, 5, "every access forwarded");

      // a register write waits behind an outstanding msix access
      msix_latency = 20;
      bar_write(8, REG_AQA, 32'h0001_0001);
      fork
        bar_write(8, 'h2000, 32'h1);
        begin
          step(3);
          expect_read(8, REG_AQA, 32'h0001_0001, "register read behind msix");
          check(r_cycle > msix_rsp_cycle, "register read completes after the msix access");
        end
      join
    endtask

    task test_fatal();
      test_name = "fatal";
      enable_function(10);
      // a fatal error of a disabled function is ignored
      @(negedge vif.clk);
      vif.fetch_fatal_valid = 1;
      vif.fetch_fatal_fn = 4'd13;
      @(negedge vif.clk);
      vif.fetch_fatal_valid = 0;
      step(3);
      expect_no_event(ctrl_events, "fatal of a disabled function");
      expect_read(13, REG_CSTS, 0, "disabled function csts");

      @(negedge vif.clk);
      vif.fetch_fatal_valid = 1;
      vif.fetch_fatal_fn = 4'd10;
      @(negedge vif.clk);
      vif.fetch_fatal_valid = 0;
      expect_event(ctrl_events, EVT_FATAL_FETCH, 10, .message("fetch fatal"));
      expect_read(10, REG_CSTS, 32'h3, "cfs set");
      check(!vif.fn_running[10], "not running with cfs");
      @(negedge vif.clk);
      vif.cq_fatal_valid = 1;
      vif.cq_fatal_fn = 4'd10;
      @(negedge vif.clk);
      vif.cq_fatal_valid = 0;
      expect_event(ctrl_events, EVT_FATAL_CQ_WRITE, 10, .message("cq fatal"));
      bar_write(10, REG_CC, cc_value(0));
      expect_event(ctrl_events, EVT_CTRL_RESET, 10, .message("reset after fatal"));
      `WAIT_FOR(!vif.fn_quiesce[10], 50, "reset done")
      expect_read(10, REG_CSTS, 0, "cfs cleared by reset");
    endtask

    task test_event_burst();
      int seen[NUM_FN];
      test_name = "event_burst";
      for (int f = 0; f < 4; f++) enable_function(f);
      ctrl_evt_mode = 2;
      abort_mode = 1;
      @(negedge vif.clk);
      vif.flr = '1;
      step(100);
      foreach (seen[f]) seen[f] = 0;
      check($countones(vif.flr_done) <= 4, "flr waits until its event is queued");
      ctrl_evt_mode = 1;
      step(300);
      while (ctrl_events.size() > 0) begin
        hal_event_t event_seen;
        event_seen = ctrl_events.pop_front();
        check_value(event_seen.kind, EVT_FLR, "flr event kind");
        seen[event_seen.fn]++;
      end
      foreach (seen[f]) check_value(seen[f], 1, $sformatf("one flr event for fn %0d", f));
      foreach (seen[f]) check_value(abort_count[f], 1, $sformatf("one abort for fn %0d", f));
      check_value(vif.flr_done, 16'hFFFF, "every flr done");
      @(negedge vif.clk);
      vif.flr = '0;
      step(3);
      check_value(vif.flr_done, '0, "done released");
    endtask

    task test_rst_mid_traffic();
      test_name = "rst_mid_traffic";
      enable_function(1, 4095, 7);
      enable_function(2, 7, 7);
      vif.fn_tags_held[2] = 3;
      bar_write(2, REG_CC, cc_value(0));

      // doorbells on every cycle, with the reset asserted between clock edges
      @(negedge vif.clk);
      for (int i = 0; i < 9; i++) begin
        vif.s_bar_awvalid = 1;
        vif.s_bar_awaddr  = bar_address(1, REG_DOORBELL_BASE);
        vif.s_bar_wvalid  = 1;
        vif.s_bar_wdata   = 32'(i + 1);
        vif.s_bar_wstrb   = 4'hF;
        vif.s_bar_arvalid = 1;
        vif.s_bar_araddr  = bar_address(1, REG_CSTS);
        @(negedge vif.clk);
      end
      #2 vif.rst_n = 0;
      for (int i = 0; i < 4; i++) begin
        @(negedge vif.clk);
        check(
            {vif.s_bar_awready, vif.s_bar_wready, vif.s_bar_arready, vif.db_ready,
               vif.qop_ready} == '0,
            "no ready while in reset");
        check(
            {vif.s_bar_bvalid, vif.s_bar_rvalid, vif.db_valid, vif.aq_cfg_valid,
               vif.msix_req_valid, vif.be_abort_valid, vif.ctrl_evt_valid, vif.q_evt_valid,
               vif.cq_head_db_valid} == '0,
            "no valid while in reset");
        check({vif.fn_running, vif.fn_quiesce, vif.fn_clear, vif.flr_done} == '0,
              "function outputs low in reset");
        check(vif.sq_valid == '0 && vif.cq_valid == '0 && vif.sq_ready == '0 && vif.cq_space == '0,
              "queue state cleared in reset");
      end
      vif.s_bar_awvalid = 0;
      vif.s_bar_wvalid  = 0;
      vif.s_bar_arvalid = 0;
      vif.fn_tags_held  = '0;
      @(posedge vif.clk);
      #1 vif.rst_n = 1;
      ctrl_events.delete();
      db_events.delete();
      model_reset();
      step(2);
      expect_read(1, REG_CSTS, 0, "csts after reset");
      expect_read(1, REG_CC, 0, "cc after reset");
      expect_read(2, REG_CC, 0, "cc of the function in reset after reset");
      for (int f = 0; f < NUM_FN; f++) check_value(vif.fn_status[f], 0, "status after reset");
      check_value(vif.fn_has_ioq, 0, "no queues after reset");
      step(5);
      expect_no_event(ctrl_events, "no event after reset");
      expect_no_event(db_events, "no doorbell event after reset");
      enable_function(1, 7, 7);
      ring(1, 0, 3, "doorbell after reset");
      check_sq_model(ADMIN_QIDX_BASE + 1, "admin sq after reset");
    endtask

    // host memory buffer accesses hold function 0's reset and no other
    task test_hmb_busy();
      int other;
      test_name = "hmb_busy";
      other = 6;
      enable_function(0);
      enable_function(other);

      vif.hmb_busy = 1;
      step(20);
      check(vif.fn_running[0], "buffer traffic leaves function 0 running");

      // controller reset of function 0
      bar_write(0, REG_CC, cc_value(0));
      step(1);
      check(vif.fn_quiesce[0], "quiesce");
      expect_event(ctrl_events, EVT_CTRL_RESET, 0, .message("reset event"));
      step(200);
      check_value(clear_count[0], 0, "no clear while the buffer is busy");
      check(vif.fn_status[0].rdy, "ready while the buffer is busy");
      expect_read(0, REG_CSTS, 1, "csts.rdy reads 1 while the buffer is busy");

      // a reset of another function is not held by the buffer
      bar_write(other, REG_CC, cc_value(0));
      expect_event(ctrl_events, EVT_CTRL_RESET, other, .message("other reset event"));
      `WAIT_FOR(!vif.fn_status[other].rdy, 50, "other function's reset ends")
      check_value(clear_count[other], 1, "other function cleared");

      @(negedge vif.clk);
      vif.hmb_busy = 0;
      `WAIT_FOR(vif.fn_clear[0], 20, "clear after the buffer drains")
      `WAIT_FOR(!vif.fn_status[0].rdy, 10, "ready falls")
      step(1);
      check_value(rdy_fall_cycle[0], clear_cycle[0] + 4, "ready falls four cycles after clear");
      expect_read(0, REG_CSTS, 0, "csts.rdy reads 0 after the buffer drains");
      check_value(clear_count[0], 1, "one clear");
      model_clear(0);
      model_clear(other);

      // flr of function 0
      enable_function(0);
      vif.hmb_busy = 1;
      @(negedge vif.clk);
      vif.flr[0] = 1;
      step(1);
      check(vif.fn_flr[0] && vif.fn_quiesce[0], "flr and quiesce");
      expect_event(ctrl_events, EVT_FLR, 0, .message("flr event"));
      step(200);
      check_value(clear_count[0], 1, "no clear in the flr while the buffer is busy");
      check(!vif.flr_done[0], "no flr done while the buffer is busy");

      @(negedge vif.clk);
      vif.hmb_busy = 0;
      `WAIT_FOR(vif.flr_done[0], 20, "flr done")
      step(1);
      check_value(flr_done_cycle[0], clear_cycle[0] + 4, "done four cycles after clear");
      check_value(clear_count[0], 2, "second clear");
      @(negedge vif.clk);
      vif.flr[0] = 0;
      step(2);
      check(!vif.flr_done[0], "done falls after flr");
      expect_no_event(ctrl_events, "no stray event");
    endtask

    task run(string name);
      apply_reset();
      unique case (name)
        "reset_values": test_reset_values();
        "enable": test_enable();
        "doorbell": test_doorbell();
        "throughput": test_throughput();
        "shutdown": test_shutdown();
        "ctrl_reset": test_ctrl_reset();
        "flr": test_flr();
        "flr_done_access": test_flr_done_access();
        "msix": test_msix();
        "fatal": test_fatal();
        "event_burst": test_event_burst();
        "rst_mid_traffic": test_rst_mid_traffic();
        "hmb_busy": test_hmb_busy();
        default: $fatal(1, "unknown test %s", name);
      endcase
      step(5);
    endtask

    task main();
      string selected;
      int seed;
      errors = 0;
      test_name = "setup";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      if (!$value$plusargs("test=%s", selected)) selected = "all";
      if (selected == "all") begin
        run("reset_values");
        run("enable");
        run("doorbell");
        run("throughput");
        run("shutdown");
        run("ctrl_reset");
        run("flr");
        run("flr_done_access");
        run("msix");
        run("fatal");
        run("event_burst");
        run("rst_mid_traffic");
        run("hmb_busy");
      end else begin
        run(selected);
      end
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $fatal(1, "TEST FAILED with %0d errors", errors);
      end
    endtask
  endclass

  hal_ctrl_tb_env env;

  initial begin
    tb_if.clk = 1'b0;
    forever #5 tb_if.clk = ~tb_if.clk;
  end



  always @(posedge tb_if.clk) begin
    tb_if.cycle <= tb_if.cycle + 1;
    if (tb_if.cycle > 200000) begin
      $fatal(1, "watchdog: test ran past 200000 cycles");
    end
  end

  hal_ctrl u_ctrl (
      .clk_i              (tb_if.clk),
      .rst_ni             (tb_if.rst_n),
      .s_bar_awvalid_i    (tb_if.s_bar_awvalid),
      .s_bar_awready_o    (tb_if.s_bar_awready),
      .s_bar_awaddr_i     (tb_if.s_bar_awaddr),
      .s_bar_awprot_i     (3'b000),
      .s_bar_wvalid_i     (tb_if.s_bar_wvalid),
      .s_bar_wready_o     (tb_if.s_bar_wready),
      .s_bar_wdata_i      (tb_if.s_bar_wdata),
      .s_bar_wstrb_i      (tb_if.s_bar_wstrb),
      .s_bar_bvalid_o     (tb_if.s_bar_bvalid),
      .s_bar_bready_i     (tb_if.s_bar_bready),
      .s_bar_bresp_o      (tb_if.s_bar_bresp),
      .s_bar_arvalid_i    (tb_if.s_bar_arvalid),
      .s_bar_arready_o    (tb_if.s_bar_arready),
      .s_bar_araddr_i     (tb_if.s_bar_araddr),
      .s_bar_arprot_i     (3'b000),
      .s_bar_rvalid_o     (tb_if.s_bar_rvalid),
      .s_bar_rready_i     (tb_if.s_bar_rready),
      .s_bar_rdata_o      (tb_if.s_bar_rdata),
      .s_bar_rresp_o      (tb_if.s_bar_rresp),
      .pcie_bme_i         (tb_if.pcie_bme),
      .flr_i              (tb_if.flr),
      .flr_done_o         (tb_if.flr_done),
      .db_valid_o         (tb_if.db_valid),
      .db_ready_i         (tb_if.db_ready),
      .db_o               (tb_if.db),
      .msix_req_valid_o   (tb_if.msix_req_valid),
      .msix_req_ready_i   (tb_if.msix_req_ready),
      .msix_req_o         (tb_if.msix_req),
      .msix_rsp_valid_i   (tb_if.msix_rsp_valid),
      .msix_rsp_rdata_i   (tb_if.msix_rsp_rdata),
      .aq_cfg_valid_o     (tb_if.aq_cfg_valid),
      .aq_cfg_o           (tb_if.aq_cfg),
      .fn_running_o       (tb_if.fn_running),
      .fn_quiesce_o       (tb_if.fn_quiesce),
      .fn_clear_o         (tb_if.fn_clear),
      .fn_flr_o           (tb_if.fn_flr),
      .cc_mps_o           (tb_if.cc_mps),
      .cc_ams_o           (tb_if.cc_ams),
      .fn_status_o        (tb_if.fn_status),
      .fn_tags_held_i     (tb_if.fn_tags_held),
      .fn_aer_held_i      (tb_if.fn_aer_held),
      .fn_fetch_busy_i    (tb_if.fn_fetch_busy),
      .fn_dma_busy_i      (tb_if.fn_dma_busy),
      .fn_msix_busy_i     (tb_if.fn_msix_busy),
      .hmb_busy_i         (tb_if.hmb_busy),
      .be_abort_valid_o   (tb_if.be_abort_valid),
      .be_abort_ready_i   (tb_if.be_abort_ready),
      .be_abort_fn_o      (tb_if.be_abort_fn),
      .shn_ack_valid_i    (tb_if.shn_ack_valid),
      .shn_ack_fn_i       (tb_if.shn_ack_fn),
      .fetch_fatal_valid_i(tb_if.fetch_fatal_valid),
      .fetch_fatal_fn_i   (tb_if.fetch_fatal_fn),
      .cq_fatal_valid_i   (tb_if.cq_fatal_valid),
      .cq_fatal_fn_i      (tb_if.cq_fatal_fn),
      .evt_valid_o        (tb_if.ctrl_evt_valid),
      .evt_ready_i        (tb_if.ctrl_evt_ready),
      .evt_o              (tb_if.ctrl_evt)
  );

  hal_qstate u_qstate (
      .clk_i             (tb_if.clk),
      .rst_ni            (tb_if.rst_n),
      .db_valid_i        (tb_if.db_valid),
      .db_ready_o        (tb_if.db_ready),
      .db_i              (tb_if.db),
      .aq_cfg_valid_i    (tb_if.aq_cfg_valid),
      .aq_cfg_i          (tb_if.aq_cfg),
      .fn_clear_i        (tb_if.fn_clear),
      .grant_i           (tb_if.grant),
      .qop_valid_i       (tb_if.qop_valid),
      .qop_ready_o       (tb_if.qop_ready),
      .qop_i             (tb_if.qop),
      .sq_valid_o        (tb_if.sq_valid),
      .cq_valid_o        (tb_if.cq_valid),
      .cq_attached_o     (tb_if.cq_attached),
      .fn_has_ioq_o      (tb_if.fn_has_ioq),
      .sq_ready_o        (tb_if.sq_ready),
      .sq_stopped_o      (tb_if.sq_stopped),
      .sq_prio_o         (tb_if.sq_prio),
      .arb_rd_valid_i    (tb_if.arb_rd_valid),
      .arb_rd_sq_i       (tb_if.arb_rd_sq),
      .arb_rd_state_o    (tb_if.arb_rd_state),
      .commit_valid_i    (tb_if.commit_valid),
      .commit_i          (tb_if.commit),
      .land_valid_i      (tb_if.land_valid),
      .land_sq_i         (tb_if.land_sq),
      .land_count_i      (tb_if.land_count),
      .cq_rd_valid_i     (tb_if.cq_rd_valid),
      .cq_rd_idx_i       (tb_if.cq_rd_idx),
      .cq_rd_state_o     (tb_if.cq_rd_state),
      .sqhd_rd_sq_i      (tb_if.sqhd_rd_sq),
      .sqhd_rd_head_o    (tb_if.sqhd_rd_head),
      .cq_wr_valid_i     (tb_if.cq_wr_valid),
      .cq_wr_idx_i       (tb_if.cq_wr_idx),
      .cq_wr_tail_i      (tb_if.cq_wr_tail),
      .cq_wr_phase_i     (tb_if.cq_wr_phase),
      .cq_head_db_valid_o(tb_if.cq_head_db_valid),
      .cq_head_db_idx_o  (tb_if.cq_head_db_idx),
      .cq_space_o        (tb_if.cq_space),
      .evt_valid_o       (tb_if.q_evt_valid),
      .evt_ready_i       (tb_if.q_evt_ready),
      .evt_o             (tb_if.q_evt)
  );

  // grants: function f owns pool queues 16f to 16f + 15 and vectors 17f to 17f + 16
  for (genvar f = 0; f < NUM_FN; f++) begin : g_grant
    assign tb_if.grant[f] = '{
            sq_count: POOL_CNT_W'(16),
            sq_base: POOL_IDX_W'(16 * f),
            cq_count: POOL_CNT_W'(16),
            cq_base: POOL_IDX_W'(16 * f),
            vec_count: VEC_CNT_W'(17),
            vec_base: VEC_W'(17 * f)
        };
  end

  initial begin
    env = new(tb_if);
    fork
      env.drive_readies();
      env.monitor();
      env.msix_standin();
    join_none
    env.main();
    $finish;
  end

endmodule
