module tb_hal_tag_ctx;
  import hal_pkg::*;

  localparam longint WatchdogCycles = 400000;
  localparam int Keys = NUM_FN * 512;

  typedef enum int {
    ROUTE_DECODE,
    ROUTE_ADMIN,
    ROUTE_WALK,
    ROUTE_JOIN
  } route_e;

  logic clk;
  logic rst_n;

  hal_quota_t [NUM_FN-1:0] quota;
  logic reserve_valid;
  hal_reserve_t reserve;
  logic unreserve_valid;
  hal_reserve_t unreserve;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] slot_headroom;
  logic [NUM_FN-1:0][TAG_CNT_W-1:0] fn_tags_held;
  logic [NUM_QUEUES-1:0] sq_busy;
  logic tags_ready;
  logic tag_valid;
  logic tag_ready;
  tag_t tag;
  logic ctx_wr_valid;
  tag_t ctx_wr_tag;
  hal_ctx_t ctx_wr;
  logic [4:0] rd_valid;
  tag_t [4:0] rd_tag;
  hal_ctx_cpl_t cpl_ctx;
  hal_ctx_be_t be_ctx;
  hal_ctx_walk_t walk_ctx;
  hal_ctx_data_t h2d_ctx;
  hal_ctx_data_t d2h_ctx;
  logic [2:0] source_valid;
  logic [2:0] source_ready;
  hal_cpl_req_t [2:0] source_cpl;
  logic be_cpl_valid;
  hal_be_cpl_t be_cpl;
  // join event ports: inc, dec, be error, dma error, issue, done, h2d done
  localparam int EventInc = 0;
  localparam int EventDec = 1;
  localparam int EventBeError = 2;
  localparam int EventDmaError = 3;
  localparam int EventIssue = 4;
  localparam int EventDone = 5;
  localparam int EventH2d = 6;
  localparam int EventPorts = 7;
  // ports that can make a tag ready, in the join's order for one cycle
  localparam int FinishBe = 0;
  localparam int FinishDec = 1;
  localparam int FinishDone = 2;
  localparam int FinishH2d = 3;
  // cycles from the last event of a tag to its joined completion
  localparam int JoinLatency = 3;
  // entries of the decoder's queue at the completion merge
  localparam int DecoderQueue = 8;
  logic [EventPorts-1:0] event_valid;
  tag_t [EventPorts-1:0] event_tag;
  logic pi_err_valid;
  hal_pi_err_t pi_err;
  logic cpl_valid;
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic free_valid;
  tag_t free_tag;

  hal_tag_ctx u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .quota_i             (quota),
      .reserve_valid_i     (reserve_valid),
      .reserve_i           (reserve),
      .unreserve_valid_i   (unreserve_valid),
      .unreserve_i         (unreserve),
      .slot_headroom_o     (slot_headroom),
      .fn_tags_held_o      (fn_tags_held),
      .sq_busy_o           (sq_busy),
      .tags_ready_o        (tags_ready),
      .tag_valid_o         (tag_valid),
      .tag_ready_i         (tag_ready),
      .tag_o               (tag),
      .ctx_wr_valid_i      (ctx_wr_valid),
      .ctx_wr_tag_i        (ctx_wr_tag),
      .ctx_wr_i            (ctx_wr),
      .cpl_ctx_rd_valid_i  (rd_valid[0]),
      .cpl_ctx_rd_tag_i    (rd_tag[0]),
      .cpl_ctx_o           (cpl_ctx),
      .be_ctx_rd_valid_i   (rd_valid[1]),
      .be_ctx_rd_tag_i     (rd_tag[1]),
      .be_ctx_o            (be_ctx),
      .walk_ctx_rd_valid_i (rd_valid[2]),
      .walk_ctx_rd_tag_i   (rd_tag[2]),
      .walk_ctx_o          (walk_ctx),
      .h2d_ctx_rd_valid_i  (rd_valid[3]),
      .h2d_ctx_rd_tag_i    (rd_tag[3]),
      .h2d_ctx_o           (h2d_ctx),
      .d2h_ctx_rd_valid_i  (rd_valid[4]),
      .d2h_ctx_rd_tag_i    (rd_tag[4]),
      .d2h_ctx_o           (d2h_ctx),
      .dec_cpl_valid_i     (source_valid[ROUTE_DECODE]),
      .dec_cpl_ready_o     (source_ready[ROUTE_DECODE]),
      .dec_cpl_i           (source_cpl[ROUTE_DECODE]),
      .adm_cpl_valid_i     (source_valid[ROUTE_ADMIN]),
      .adm_cpl_ready_o     (source_ready[ROUTE_ADMIN]),
      .adm_cpl_i           (source_cpl[ROUTE_ADMIN]),
      .walk_cpl_valid_i    (source_valid[ROUTE_WALK]),
      .walk_cpl_ready_o    (source_ready[ROUTE_WALK]),
      .walk_cpl_i          (source_cpl[ROUTE_WALK]),
      .be_cpl_valid_i      (be_cpl_valid),
      .be_cpl_i            (be_cpl),
      .data_inc_valid_i    (event_valid[EventInc]),
      .data_inc_tag_i      (event_tag[EventInc]),
      .data_dec_valid_i    (event_valid[EventDec]),
      .data_dec_tag_i      (event_tag[EventDec]),
      .be_data_err_valid_i (event_valid[EventBeError]),
      .be_data_err_tag_i   (event_tag[EventBeError]),
      .dma_data_err_valid_i(event_valid[EventDmaError]),
      .dma_data_err_tag_i  (event_tag[EventDmaError]),
      .wr_issue_valid_i    (event_valid[EventIssue]),
      .wr_issue_tag_i      (event_tag[EventIssue]),
      .wr_done_valid_i     (event_valid[EventDone]),
      .wr_done_tag_i       (event_tag[EventDone]),
      .h2d_done_valid_i    (event_valid[EventH2d]),
      .h2d_done_tag_i      (event_tag[EventH2d]),
      .pi_err_valid_i      (pi_err_valid),
      .pi_err_i            (pi_err),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .free_valid_i        (free_valid),
      .free_tag_i          (free_tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state
  int tag_min[NUM_FN];
  int tag_max[NUM_FN];
  int held[NUM_FN];
  int sq_count[NUM_QUEUES];
  int reserved[Keys];
  int reserved_total;
  bit in_use[NUM_TAGS];
  bit written[NUM_TAGS];
  bit completed[NUM_TAGS];
  bit expect_pending[NUM_TAGS];
  hal_cpl_req_t expected[NUM_TAGS];
  int tag_fn[NUM_TAGS];
  int tag_sq[NUM_TAGS];
  route_e tag_route[NUM_TAGS];
  hal_ctx_t tag_ctx[NUM_TAGS];
  longint write_cycle[NUM_TAGS];
  // join plan per tag
  bit join_active[NUM_TAGS];
  int inc_left[NUM_TAGS];
  int data_open[NUM_TAGS];
  int issue_left[NUM_TAGS];
  int write_open[NUM_TAGS];
  int dec_left[NUM_TAGS];
  int done_left[NUM_TAGS];
  int packets_of[NUM_TAGS];
  int writes_of[NUM_TAGS];
  bit be_left[NUM_TAGS];
  bit h2d_left[NUM_TAGS];
  bit error_left[NUM_TAGS];
  bit error_seen[NUM_TAGS];
  int pi_left[NUM_TAGS];
  bit pi_seen[NUM_TAGS];
  logic [7:0] pi_first[NUM_TAGS];
  hal_status_t be_status[NUM_TAGS];
  logic [31:0] be_dw0[NUM_TAGS];
  longint last_event_cycle[NUM_TAGS];
  // cycle in which a joined tag became ready, and its first finishing port
  longint finish_cycle[NUM_TAGS];
  int finish_rank[NUM_TAGS];
  longint last_join_cycle;
  int last_join_rank;
  int join_order_checks;
  // completion order over all sources: the cycle a source first offered the
  // completion, or the cycle of a joined tag's last finishing event, with
  // offered completions of one cycle ahead of joined ones
  longint order_cycle[NUM_TAGS];
  int order_rank[NUM_TAGS];
  longint last_order_cycle;
  int last_order_rank;
  int last_order_tag;
  int order_checks;
  int gap_checks;
  longint offer_cycle[NUM_TAGS];
  longint cpl_cycle[NUM_TAGS];
  int join_tags[$];

  // queues between the stand-ins
  int ctx_queue[$];
  longint ctx_due[$];
  int route_queue[$];
  longint route_due[$];
  int source_queue[3][$];
  int free_queue[$];
  longint free_due[$];

  longint cycle;
  longint last_reserve_cycle;
  longint last_unreserve_cycle;
  longint last_change_cycle;
  longint last_free_cycle;
  longint tags_ready_cycle;
  int errors;
  int seed;
  string test;
  int reserve_percent;
  int unreserve_percent;
  int pop_percent;
  int cpl_ready_percent;
  int source_percent;
  int event_percent;
  int free_percent;
  int route_weight[4];
  bit traffic_on;
  bit drain;
  int completions;
  int completions_by_route[4];
  int headroom_checks;
  int read_checks;
  int popped_since_reset;
  int init_order_errors;
  bit check_init_order;
  bit [4:0] read_pending;
  tag_t [4:0] read_pending_tag;

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic int total_held();
    int total;
    total = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      total += held[f];
    end
    return total;
  endfunction

  function automatic int key_of(int fn, int sq);
    return fn * 512 + sq;
  endfunction

  // headroom from the quota rule
  function automatic int model_headroom(int fn);
    int total;
    int others;
    int room;
    int limit;
    total  = 0;
    others = 0;
    for (int g = 0; g < NUM_FN; g++) begin
      total += held[g];
      if (g != fn && tag_min[g] > held[g]) begin
        others += tag_min[g] - held[g];
      end
    end
    room  = tag_max[fn] - held[fn];
    limit = NUM_TAGS - total - others;
    if (limit < room) begin
      room = limit;
    end
    return room < 0 ? 0 : room;
  endfunction

  task automatic apply_quota();
    for (int f = 0; f < NUM_FN; f++) begin
      quota[f].tag_min = TAG_CNT_W'(tag_min[f]);
      quota[f].tag_max = TAG_CNT_W'(tag_max[f]);
      quota[f].seg_min = '0;
      quota[f].seg_max = '0;
    end
    last_change_cycle = cycle;
  endtask

  function automatic int random_sq(int fn);
    return chance(20) ? ADMIN_QIDX_BASE + fn : fn * 16 + int'($urandom % 4);
  endfunction

  // a context for a tag, shaped by its route
  function automatic hal_ctx_t make_ctx(int fn, int sq, route_e route);
    hal_ctx_t ctx;
    ctx = '0;
    ctx.cpl.fn = fn_t'(fn);
    ctx.cpl.sq = qidx_t'(sq);
    ctx.cpl.host_qid = HOST_QID_W'($urandom);
    ctx.cpl.cqidx = qidx_t'($urandom);
    ctx.cpl.cid = 16'($urandom);
    ctx.cpl.admin = sq >= ADMIN_QIDX_BASE;
    ctx.cpl.aer = ctx.cpl.admin && chance(20);
    ctx.be.fn = fn_t'(fn);
    ctx.be.opcode = 8'($urandom);
    ctx.be.nsid = $urandom;
    ctx.be.cdw10 = $urandom;
    ctx.be.cdw11 = $urandom;
    ctx.be.cdw12 = $urandom;
    ctx.be.cdw13 = $urandom;
    ctx.be.cdw14 = $urandom;
    ctx.be.cdw15 = $urandom;
    ctx.be.pi.meta = chance(50);
    ctx.be.pi.meta_host = ctx.be.pi.meta && chance(70);
    ctx.be.pi.pi_type = hal_pi_type_e'(ctx.be.pi.meta ? $urandom % 4 : 0);
    ctx.be.pi.lbads = chance(50) ? 4'd9 : 4'd12;
    ctx.be.pi.mptr = ctx.be.pi.meta_host ? {$urandom, $urandom} : '0;
    ctx.data.fn = fn_t'(fn);
    ctx.data.meta = ctx.be.pi.meta_host;
    ctx.data.meta_walk = ctx.be.pi.meta_host && chance(50);
    ctx.data.lbads = ctx.be.pi.lbads;
    ctx.data.mps = 4'($urandom % 5);
    ctx.data.dptr1 = {$urandom, $urandom};
    ctx.data.dptr2 = {$urandom, $urandom};
    if (route == ROUTE_JOIN) begin
      case ($urandom % 3)
        0: ctx.data.dir = DIR_NONE;
        1: ctx.data.dir = DIR_H2D;
        default: ctx.data.dir = DIR_D2H;
      endcase
      ctx.data.length = ctx.data.dir == DIR_NONE ? '0 : XFER_LEN_W'(512 * (1 + $urandom % 256));
      ctx.data.form   = hal_form_e'(ctx.data.dir == DIR_NONE ? 0 : 1 + $urandom % 5);
    end
    ctx.be.dir = ctx.data.dir;
    ctx.be.length = ctx.data.length;
    return ctx;
  endfunction

  function automatic hal_status_t random_status();
    hal_status_t status;
    status = '0;
    if (chance(25)) begin
      status.sct = 3'($urandom % 3);
      status.sc  = 8'(1 + $urandom % 200);
      status.dnr = 1'($urandom);
      status.crd = 2'($urandom);
    end
    return status;
  endfunction

  // join plan: packets with writes for reads, h2d done for writes
  task automatic plan_join(int t);
    int packets;
    int writes;
    packets = (tag_ctx[t].data.dir == DIR_D2H) ? int'($urandom % 4) : 0;
    writes = 1 + int'($urandom % 2);
    packets_of[t] = packets;
    writes_of[t] = writes;
    inc_left[t] = packets;
    dec_left[t] = packets;
    issue_left[t] = packets * writes;
    done_left[t] = packets * writes;
    data_open[t] = 0;
    write_open[t] = 0;
    be_left[t] = 1;
    h2d_left[t] = tag_ctx[t].data.dir == DIR_H2D && tag_ctx[t].data.length != 0;
    error_left[t] = chance(20);
    error_seen[t] = 0;
    pi_left[t] = chance(25) ? 1 + int'($urandom % 2) : 0;
    pi_seen[t] = 0;
    be_status[t] = random_status();
    be_dw0[t] = $urandom;
    join_active[t] = 1;
    join_tags.push_back(t);
  endtask

  function automatic bit completing_left(int t);
    return inc_left[t] != 0 || dec_left[t] != 0 || issue_left[t] != 0 || done_left[t] != 0 ||
        be_left[t] || h2d_left[t];
  endfunction

  // writes of a packet are issued after it was accepted and before its dec
  function automatic bit eligible(int port, int t);
    int incs;
    int issues;
    int decs;
    incs   = packets_of[t] - inc_left[t];
    issues = packets_of[t] * writes_of[t] - issue_left[t];
    decs   = packets_of[t] - dec_left[t];
    case (port)
      EventInc: return inc_left[t] != 0;
      EventDec: return data_open[t] != 0 && issues >= (decs + 1) * writes_of[t];
      EventIssue: return issue_left[t] != 0 && issues < incs * writes_of[t];
      EventDone: return write_open[t] != 0;
      EventH2d: return h2d_left[t];
      EventBeError, EventDmaError: return error_left[t] && completing_left(t);
      default: return 0;
    endcase
  endfunction

  // the last call for a tag is in the cycle its last finishing event is sent
  function automatic void note_finish(int t, int rank);
    if (finish_cycle[t] != cycle) begin
      finish_cycle[t] = cycle;
      finish_rank[t]  = rank;
    end else if (rank < finish_rank[t]) begin
      finish_rank[t] = rank;
    end
  endfunction

  task automatic send_event(int port, int t);
    event_valid[port] = 1'b1;
    event_tag[port] = tag_t'(t);
    last_event_cycle[t] = cycle;
    case (port)
      EventInc: begin
        inc_left[t]--;
        data_open[t]++;
      end
      EventDec: begin
        dec_left[t]--;
        data_open[t]--;
        note_finish(t, FinishDec);
      end
      EventIssue: begin
        issue_left[t]--;
        write_open[t]++;
      end
      EventDone: begin
        done_left[t]--;
        write_open[t]--;
        note_finish(t, FinishDone);
      end
      EventH2d: begin
        h2d_left[t] = 0;
        note_finish(t, FinishH2d);
      end
      default: begin
        error_left[t] = 0;
        error_seen[t] = 1;
      end
    endcase
  endtask

  // the guard, application tag and reference tag check errors
  function automatic logic [7:0] random_pi_sc();
    return 8'h82 + 8'($urandom % 3);
  endfunction

  task automatic send_pi(int t, logic [7:0] sc);
    pi_err_valid = 1'b1;
    pi_err = '{tag: tag_t'(t), sc: sc};
    last_event_cycle[t] = cycle;
    if (pi_left[t] != 0) begin
      pi_left[t]--;
    end
    if (!pi_seen[t]) begin
      pi_seen[t]  = 1;
      pi_first[t] = sc;
    end
  endtask

  // back-end completion after the last read packet was accepted
  function automatic bit be_eligible(int t);
    return be_left[t] && inc_left[t] == 0;
  endfunction

  task automatic drive_events();
    int count;
    int start;
    event_valid = '0;
    be_cpl_valid = 1'b0;
    pi_err_valid = 1'b0;
    count = join_tags.size();
    if (count == 0) begin
      return;
    end
    // a protection error before or beside the last other event of its tag
    if (chance(event_percent)) begin
      start = int'($urandom % count);
      for (int i = 0; i < count; i++) begin
        int t;
        t = join_tags[(start+i)%count];
        if (pi_left[t] != 0 && completing_left(t)) begin
          send_pi(t, random_pi_sc());
          break;
        end
      end
    end
    for (int port = 0; port < EventPorts; port++) begin
      if (chance(event_percent)) begin
        start = int'($urandom % count);
        for (int i = 0; i < count; i++) begin
          int t;
          t = join_tags[(start+i)%count];
          if (eligible(port, t)) begin
            send_event(port, t);
            break;
          end
        end
      end
      if (port == EventH2d && chance(event_percent)) begin
        start = int'($urandom % count);
        for (int i = 0; i < count; i++) begin
          int t;
          t = join_tags[(start+i)%count];
          if (be_eligible(t)) begin
            be_cpl_valid = 1'b1;
            be_cpl = '{tag: tag_t'(t), status: be_status[t], dw0: be_dw0[t]};
            be_left[t] = 0;
            last_event_cycle[t] = cycle;
            note_finish(t, FinishBe);
            break;
          end
        end
      end
    end
    // retire tags whose events have all been sent
    for (int i = join_tags.size() - 1; i >= 0; i--) begin
      int t;
      t = join_tags[i];
      if (!completing_left(t)) begin
        join_tags.delete(i);
      end
    end
  endtask

  // per-cycle driver at the falling edge
  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      check_outputs();
      drive_reads();
      reserve_valid = 1'b0;
      unreserve_valid = 1'b0;
      ctx_wr_valid = 1'b0;
      free_valid = 1'b0;

      // arbiter stand-in: one commit, then two cycles until it is visible
      if (!drain && cycle - last_reserve_cycle >= 2 && chance(reserve_percent)) begin
        int fn;
        fn = int'($urandom % NUM_FN);
        if (slot_headroom[fn] != 0) begin
          int count;
          int sq;
          count = 1 + int'($urandom % 8);
          if (count > int'(slot_headroom[fn])) begin
            count = int'(slot_headroom[fn]);
          end
          sq = random_sq(fn);
          reserve_valid = 1'b1;
          reserve = '{sq: qidx_t'(sq), fn: fn_t'(fn), count: PICK_CNT_W'(count)};
          held[fn] += count;
          sq_count[sq] += count;
          reserved[key_of(fn, sq)] += count;
          reserved_total += count;
          last_reserve_cycle = cycle;
          if (total_held() > NUM_TAGS) begin
            fail("reservations exceed the slots");
          end
        end
      end

      // fetch stand-in drops some reserved entries
      if (reserved_total != 0 && (drain || chance(unreserve_percent))) begin
        int key;
        int start;
        key   = -1;
        start = int'($urandom % Keys);
        for (int k = 0; k < Keys; k++) begin
          if (reserved[(start+k)%Keys] != 0) begin
            key = (start + k) % Keys;
            break;
          end
        end
        if (key >= 0) begin
          int count;
          count = 1 + int'($urandom % 8);
          if (count > reserved[key]) begin
            count = reserved[key];
          end
          unreserve_valid = 1'b1;
          unreserve = '{sq: qidx_t'(key % 512), fn: fn_t'(key / 512), count: PICK_CNT_W'(count)};
          reserved[key] -= count;
          reserved_total -= count;
          held[key/512] -= count;
          sq_count[key%512] -= count;
          last_reserve_cycle   = cycle;
          last_unreserve_cycle = cycle;
        end
      end

      tag_ready = !drain && reserved_total != 0 && chance(pop_percent);

      // decode stand-in: context write, then the route
      if (ctx_queue.size() != 0 && ctx_due[0] <= cycle) begin
        int t;
        t = ctx_queue.pop_front();
        void'(ctx_due.pop_front());
        ctx_wr_valid = 1'b1;
        ctx_wr_tag = tag_t'(t);
        ctx_wr = tag_ctx[t];
        write_cycle[t] = cycle;
        route_queue.push_back(t);
        route_due.push_back(cycle + 1 + longint'($urandom % 3));
      end
      if (route_queue.size() != 0 && route_due[0] <= cycle) begin
        int t;
        t = route_queue.pop_front();
        void'(route_due.pop_front());
        if (tag_route[t] == ROUTE_JOIN) begin
          plan_join(t);
        end else begin
          source_queue[tag_route[t]].push_back(t);
        end
      end

      // completion sources
      for (int s = 0; s < 3; s++) begin
        if (!source_valid[s] && source_queue[s].size() != 0 && chance(source_percent)) begin
          int t;
          t = source_queue[s].pop_front();
          source_valid[s] = 1'b1;
          order_cycle[t] = cycle;
          order_rank[t] = s;
          source_cpl[s] = '{tag: tag_t'(t), status: random_status(), dw0: $urandom};
        end
      end

      drive_events();

      // completion engine stand-in
      cpl_ready = chance(cpl_ready_percent);
      if (free_queue.size() != 0 && free_due[0] <= cycle && chance(free_percent)) begin
        int t;
        t = free_queue.pop_front();
        void'(free_due.pop_front());
        free_valid = 1'b1;
        free_tag   = tag_t'(t);
        held[tag_fn[t]]--;
        sq_count[tag_sq[t]]--;
        in_use[t] = 0;
        written[t] = 0;
        last_free_cycle = cycle;
      end
    end
  end

  // context read ports against the written contexts
  task automatic drive_reads();
    for (int port = 0; port < 5; port++) begin
      rd_valid[port] = 1'b0;
      if (chance(40)) begin
        int t;
        t = int'($urandom % NUM_TAGS);
        if (written[t] && write_cycle[t] < cycle) begin
          rd_valid[port] = 1'b1;
          rd_tag[port]   = tag_t'(t);
        end
      end
    end
  endtask

  task automatic check_reads();
    for (int port = 0; port < 5; port++) begin
      if (read_pending[port]) begin
        int t;
        bit match;
        t = int'(read_pending_tag[port]);
        case (port)
          0: match = cpl_ctx === tag_ctx[t].cpl;
          1: match = be_ctx === tag_ctx[t].be;
          2: match = walk_ctx.data === tag_ctx[t].data && walk_ctx.mptr === tag_ctx[t].be.pi.mptr;
          3: match = h2d_ctx === tag_ctx[t].data;
          default: match = d2h_ctx === tag_ctx[t].data;
        endcase
        read_checks++;
        if (!match) begin
          fail($sformatf("context read port %0d of tag %0d returned other data", port, t));
        end
      end
    end
  endtask

  // headroom, held counts and queue activity once the inputs have settled
  task automatic check_outputs();
    bit exact;
    bit bounded;
    if (!tags_ready || cycle - tags_ready_cycle < 4) begin
      return;
    end
    if (cycle - last_reserve_cycle < 2 || cycle - last_change_cycle < 3 ||
        cycle - last_free_cycle < 3) begin
      return;
    end
    // the headroom is exact 3 cycles after a commit and 4 after an unreserve,
    // a quota change or a free, and a commit, an unreserve or a free seen
    // earlier can only lower it
    exact = cycle - last_reserve_cycle >= 3 && cycle - last_unreserve_cycle >= 4 &&
        cycle - last_free_cycle >= 4;
    bounded = cycle - last_change_cycle >= 4;
    if (bounded) begin
      headroom_checks++;
    end
    for (int f = 0; f < NUM_FN; f++) begin
      int expected;
      int seen;
      expected = model_headroom(f);
      seen = int'(slot_headroom[f]);
      if (bounded && (exact ? seen != expected : seen > expected)) begin
        fail($sformatf(
             "function %0d headroom %0d, expected %s%0d (held %0d, min %0d, max %0d)",
             f,
             seen,
             exact ? "" : "at most ",
             expected,
             held[f],
             tag_min[f],
             tag_max[f]
             ));
      end
      if (int'(fn_tags_held[f]) != held[f]) begin
        fail($sformatf("function %0d holds %0d, expected %0d", f, fn_tags_held[f], held[f]));
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (sq_busy[q] != (sq_count[q] != 0)) begin
        fail($sformatf("queue %0d busy %0d with %0d slots", q, sq_busy[q], sq_count[q]));
      end
    end
  endtask

  // monitors at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (tags_ready && tags_ready_cycle < 0) begin
        tags_ready_cycle = cycle;
      end
      if (!tags_ready && tag_valid) begin
        fail("tag offered before the free list was loaded");
      end
      check_reads();
      read_pending <= rd_valid;
      read_pending_tag <= rd_tag;

      if (tag_valid && tag_ready) begin
        int t;
        int key;
        t = int'(tag);
        if (check_init_order && popped_since_reset < NUM_TAGS && t != popped_since_reset) begin
          init_order_errors++;
        end
        popped_since_reset++;
        if (in_use[t]) begin
          fail($sformatf("tag %0d allocated twice", t));
        end
        in_use[t] = 1;
        completed[t] = 0;
        key = -1;
        for (int k = 0; k < Keys; k++) begin
          if (reserved[k] != 0) begin
            key = k;
            if (chance(30)) begin
              break;
            end
          end
        end
        if (key < 0) begin
          fail("tag popped without a reservation");
        end else begin
          route_e route;
          int pick;
          int acc;
          reserved[key]--;
          reserved_total--;
          tag_fn[t] = key / 512;
          tag_sq[t] = key % 512;
          pick = int'($urandom % 100);
          route = ROUTE_DECODE;
          acc = 0;
          for (int r = 0; r < 4; r++) begin
            acc += route_weight[r];
            if (pick < acc) begin
              route = route_e'(r);
              break;
            end
          end
          tag_route[t] = route;
          tag_ctx[t] = make_ctx(tag_fn[t], tag_sq[t], route);
          written[t] = 1;
          write_cycle[t] = cycle + 1000000;
          ctx_queue.push_back(t);
          ctx_due.push_back(cycle + longint'($urandom % 3));
        end
      end

      for (int s = 0; s < 3; s++) begin
        if (source_valid[s] && source_ready[s]) begin
          int t;
          t = int'(source_cpl[s].tag);
          expected[t] = source_cpl[s];
          expect_pending[t] = 1;
          source_valid[s] <= 1'b0;
        end
      end

      if (cpl_valid && cpl_ready) begin
        int t;
        t = int'(cpl.tag);
        if (!in_use[t] || completed[t]) begin
          fail($sformatf("completion for tag %0d that is free or already completed", t));
        end else if (tag_route[t] == ROUTE_JOIN) begin
          hal_status_t status;
          if (error_seen[t]) begin
            status = status_generic(SC_DATA_TRANSFER_ERROR);
          end else if (pi_seen[t]) begin
            status = status_media(pi_first[t]);
          end else begin
            status = be_status[t];
          end
          if (finish_cycle[t] < last_join_cycle ||
              (finish_cycle[t] == last_join_cycle && finish_rank[t] <= last_join_rank)) begin
            fail($sformatf(
                 "tag %0d (ready in cycle %0d, port %0d) joined after a tag ready in cycle %0d, port %0d",
                 t,
                 finish_cycle[t],
                 finish_rank[t],
                 last_join_cycle,
                 last_join_rank
                 ));
          end
          last_join_cycle = finish_cycle[t];
          last_join_rank = finish_rank[t];
          join_order_checks++;
          order_cycle[t] = finish_cycle[t];
          order_rank[t] = 3 + finish_rank[t];
          if (!join_active[t] || completing_left(t)) begin
            fail($sformatf("joined completion of tag %0d before its last event", t));
          end else if (cpl.status !== status || cpl.dw0 !== be_dw0[t]) begin
            fail($sformatf(
                 "tag %0d joined status %h dw0 %h, expected %h %h",
                 t,
                 cpl.status,
                 cpl.dw0,
                 status,
                 be_dw0[t]
                 ));
          end
          join_active[t] = 0;
        end else if (!expect_pending[t]) begin
          fail($sformatf("completion for tag %0d that no source sent", t));
        end else if (cpl !== expected[t]) begin
          fail($sformatf("tag %0d completion %p, expected %p", t, cpl, expected[t]));
        end
        if (order_cycle[t] < last_order_cycle ||
            (order_cycle[t] == last_order_cycle && order_rank[t] <= last_order_rank)) begin
          fail($sformatf("tag %0d (complete in cycle %0d, rank %0d) left after tag %0d (cycle %0d, rank %0d)",
                         t, order_cycle[t], order_rank[t], last_order_tag, last_order_cycle,
                         last_order_rank));
        end
        last_order_cycle = order_cycle[t];
        last_order_rank = order_rank[t];
        last_order_tag = t;
        order_checks++;
        expect_pending[t] = 0;
        completed[t] = 1;
        cpl_cycle[t] = cycle;
        completions++;
        completions_by_route[tag_route[t]]++;
        free_queue.push_back(t);
        free_due.push_back(cycle + longint'($urandom % 20));
      end
    end
  end

  // reset and initial state of the stand-ins
  task automatic reset_all();
    rst_n = 1'b0;
    traffic_on = 0;
    drain = 0;
    reserve_valid = 1'b0;
    reserve = '0;
    unreserve_valid = 1'b0;
    unreserve = '0;
    tag_ready = 1'b0;
    ctx_wr_valid = 1'b0;
    ctx_wr_tag = '0;
    ctx_wr = '0;
    rd_valid = '0;
    rd_tag = '0;
    source_valid = '0;
    source_cpl = '0;
    be_cpl_valid = 1'b0;
    be_cpl = '0;
    event_valid = '0;
    event_tag = '0;
    pi_err_valid = 1'b0;
    pi_err = '0;
    cpl_ready = 1'b0;
    free_valid = 1'b0;
    free_tag = '0;
    read_pending = '0;
    for (int f = 0; f < NUM_FN; f++) begin
      held[f] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_count[q] = 0;
    end
    for (int k = 0; k < Keys; k++) begin
      reserved[k] = 0;
    end
    reserved_total = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      in_use[t] = 0;
      written[t] = 0;
      completed[t] = 0;
      expect_pending[t] = 0;
      join_active[t] = 0;
    end
    join_tags.delete();
    ctx_queue.delete();
    ctx_due.delete();
    route_queue.delete();
    route_due.delete();
    for (int s = 0; s < 3; s++) begin
      source_queue[s].delete();
    end
    free_queue.delete();
    free_due.delete();
    cycle = 0;
    last_reserve_cycle = -10;
    last_unreserve_cycle = -10;
    last_change_cycle = -10;
    last_free_cycle = -10;
    tags_ready_cycle = -1;
    popped_since_reset = 0;
    last_join_cycle = -1;
    last_join_rank = 0;
    last_order_cycle = -1;
    last_order_rank = 0;
    last_order_tag = -1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      finish_cycle[t] = -1;
    end
    apply_quota();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_cycles(longint count);
    longint stop;
    stop = cycle + count;
    while (cycle < stop) begin
      @(posedge clk);
    end
  endtask

  // stop new work and wait until every tag is back
  task automatic drain_all();
    longint stop;
    drain = 1;
    set_rates(0, 100, 0, 100, 100, 100, 100);
    stop = cycle + 100000;
    while (cycle < stop) begin
      int busy;
      @(posedge clk);
      busy = reserved_total + ctx_queue.size() + route_queue.size() + free_queue.size() +
          join_tags.size();
      for (int t = 0; t < NUM_TAGS; t++) begin
        busy += in_use[t];
      end
      if (busy == 0) begin
        break;
      end
    end
    run_cycles(10);
    for (int f = 0; f < NUM_FN; f++) begin
      if (held[f] != 0 || fn_tags_held[f] != 0) begin
        fail($sformatf("function %0d still holds %0d slots after the drain", f, fn_tags_held[f]));
      end
    end
    if (sq_busy != '0) begin
      fail("a queue is still busy after the drain");
    end
    drain = 0;
  endtask

  task automatic set_rates(int reserve_p, int unreserve_p, int pop_p, int ready_p, int source_p,
                           int event_p, int free_p);
    reserve_percent = reserve_p;
    unreserve_percent = unreserve_p;
    pop_percent = pop_p;
    cpl_ready_percent = ready_p;
    source_percent = source_p;
    event_percent = event_p;
    free_percent = free_p;
  endtask

  task automatic set_routes(int decode, int admin, int walk, int joined);
    route_weight[ROUTE_DECODE] = decode;
    route_weight[ROUTE_ADMIN]  = admin;
    route_weight[ROUTE_WALK]   = walk;
    route_weight[ROUTE_JOIN]   = joined;
  endtask

  task automatic wait_tags_ready();
    longint stop;
    stop = cycle + 2000;
    while (!tags_ready && cycle < stop) begin
      @(posedge clk);
    end
    if (!tags_ready) begin
      fail("free list never became ready");
    end
  endtask

  // free list: loaded in order, every tag handed out once, all return
  task automatic test_freelist();
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    set_routes(100, 0, 0, 0);
    check_init_order = 1;
    reset_all();
    wait_tags_ready();
    if (cycle < NUM_TAGS) begin
      fail($sformatf("free list ready after %0d cycles, fewer than the tags", cycle));
    end
    traffic_on = 1;
    set_rates(100, 0, 100, 100, 100, 0, 0);
    run_cycles(3000);
    if (popped_since_reset < NUM_TAGS) begin
      fail($sformatf("only %0d tags handed out with no frees", popped_since_reset));
    end
    if (init_order_errors != 0) begin
      fail("free list did not hand out 0 to 1023 in order after reset");
    end
    set_rates(60, 10, 70, 70, 80, 0, 50);
    run_cycles(40000);
    drain_all();
    popped_since_reset = 0;
    check_init_order   = 0;
    set_rates(100, 0, 100, 100, 100, 0, 0);
    run_cycles(3000);
    if (popped_since_reset < NUM_TAGS) begin
      fail("the tags did not all come back to the free list");
    end
    drain_all();
  endtask

  // quota: random minimums and maximums changing at run time
  task automatic test_quota();
    set_routes(70, 10, 10, 10);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 16;
      tag_max[f] = 200;
    end
    reset_all();
    wait_tags_ready();
    traffic_on = 1;
    for (int round = 0; round < 12; round++) begin
      int budget;
      budget = NUM_TAGS;
      for (int f = 0; f < NUM_FN; f++) begin
        tag_min[f] = chance(50) ? int'($urandom % 80) : 0;
        if (tag_min[f] > budget) begin
          tag_min[f] = budget;
        end
        budget -= tag_min[f];
        tag_max[f] = tag_min[f] + int'($urandom % 600);
      end
      apply_quota();
      set_rates(70, 10, 60, 50, 70, 60, 30);
      run_cycles(5000);
    end
    drain_all();
  endtask

  // a function holds every tag while another function's minimum is raised
  task automatic test_quota_raise();
    set_routes(100, 0, 0, 0);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = 0;
    end
    tag_max[0] = NUM_TAGS;
    reset_all();
    wait_tags_ready();
    traffic_on = 1;
    // function 0 takes every slot and keeps its completions unfreed
    set_rates(100, 0, 100, 100, 100, 0, 0);
    while (held[0] < NUM_TAGS && cycle < 20000) begin
      @(posedge clk);
    end
    set_rates(0, 0, 100, 100, 100, 0, 0);
    run_cycles(200);
    @(negedge clk);
    tag_min[1] = 100;
    tag_max[1] = NUM_TAGS;
    apply_quota();
    run_cycles(6);
    if (slot_headroom[1] != 0 || slot_headroom[0] != 0) begin
      fail($sformatf("headroom %0d and %0d with every slot held", slot_headroom[0], slot_headroom[1]
           ));
    end
    // free 50 of function 0's slots: only function 1 may take them
    set_rates(0, 0, 100, 100, 100, 0, 0);
    begin
      free_percent = 100;
      while (held[0] > NUM_TAGS - 50) begin
        @(posedge clk);
      end
      free_percent = 0;
    end
    run_cycles(6);
    if (slot_headroom[1] != 50 || slot_headroom[0] != 0) begin
      fail($sformatf(
           "after 50 frees headroom %0d and %0d, expected 0 and 50",
           slot_headroom[0],
           slot_headroom[1]
           ));
    end
    free_percent = 100;
    set_rates(100, 0, 100, 100, 100, 0, 100);
    run_cycles(4000);
    drain_all();
  endtask

  // join: every legal order of the events of one tag, ties included
  task automatic test_join_orders();
    int schedules;
    set_routes(0, 0, 0, 100);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    traffic_on = 1;
    set_rates(100, 0, 100, 100, 100, 100, 100);
    schedules = 0;
    // random plans from the traffic engine first
    run_cycles(20000);
    drain_all();
    // then directed schedules of one read and one write at cycle offsets
    traffic_on = 0;
    for (int code = 0; code < 243 * 3; code++) begin
      int offset[5];
      int error_mode;
      int value;
      value = code % 243;
      error_mode = code / 243;
      for (int i = 0; i < 5; i++) begin
        offset[i] = value % 3;
        value /= 3;
      end
      // offsets: inc, issue, dec, done, be; the write is issued after the packet
      // was accepted and before its dec, done follows the issue, be follows the packet
      if (offset[1] < offset[0] || offset[2] < offset[1] || offset[3] < offset[1] ||
          offset[4] < offset[0]) begin
        continue;
      end
      directed_read(offset, error_mode);
      schedules++;
    end
    for (int code = 0; code < 27; code++) begin
      directed_write(code % 3, (code / 3) % 3, code / 9);
      schedules++;
    end
    $display("join schedules: %0d", schedules);
  endtask

  // one tag through reserve, pop and context write, driven by hand
  task automatic start_join_tag(bit h2d, output int t);
    @(negedge clk);
    reserve_valid = 1'b1;
    reserve = '{sq: '0, fn: '0, count: PICK_CNT_W'(1)};
    held[0]++;
    sq_count[0]++;
    reserved[key_of(0, 0)]++;
    reserved_total++;
    @(negedge clk);
    reserve_valid = 1'b0;
    tag_ready = 1'b1;
    @(posedge clk);
    @(negedge clk);
    tag_ready = 1'b0;
    if (ctx_queue.size() == 0) begin
      fail("no tag popped for a directed join");
      t = 0;
      return;
    end
    t = ctx_queue.pop_front();
    void'(ctx_due.pop_front());
    tag_ctx[t].data.dir = h2d ? DIR_H2D : DIR_D2H;
    tag_ctx[t].data.length = XFER_LEN_W'(4096);
    tag_ctx[t].be.dir = tag_ctx[t].data.dir;
    tag_ctx[t].be.length = tag_ctx[t].data.length;
    tag_route[t] = ROUTE_JOIN;
    ctx_wr_valid = 1'b1;
    ctx_wr_tag = tag_t'(t);
    ctx_wr = tag_ctx[t];
    write_cycle[t] = cycle;
    @(negedge clk);
    ctx_wr_valid = 1'b0;
    inc_left[t] = 0;
    dec_left[t] = 0;
    issue_left[t] = 0;
    done_left[t] = 0;
    data_open[t] = 0;
    write_open[t] = 0;
    be_left[t] = 0;
    h2d_left[t] = 0;
    error_left[t] = 0;
    error_seen[t] = 0;
    pi_left[t] = 0;
    pi_seen[t] = 0;
    be_status[t] = random_status();
    be_dw0[t] = $urandom;
    join_active[t] = 1;
  endtask

  task automatic send_be(int t);
    be_cpl_valid = 1'b1;
    be_cpl = '{tag: tag_t'(t), status: be_status[t], dw0: be_dw0[t]};
    be_left[t] = 0;
    last_event_cycle[t] = cycle;
    note_finish(t, FinishBe);
  endtask

  // offsets of inc, issue, dec, done and be; error 1 is a dma error in the
  // first cycle, error 2 a back-end data error beside the last event
  task automatic directed_read(int offset[5], int error_mode);
    int t;
    int last;
    start_join_tag(0, t);
    packets_of[t] = 1;
    writes_of[t] = 1;
    inc_left[t] = 1;
    dec_left[t] = 1;
    issue_left[t] = 1;
    done_left[t] = 1;
    be_left[t] = 1;
    last = 0;
    for (int i = 0; i < 5; i++) begin
      last = offset[i] > last ? offset[i] : last;
    end
    for (int step = 0; step < 3; step++) begin
      event_valid  = '0;
      be_cpl_valid = 1'b0;
      if (offset[0] == step) send_event(EventInc, t);
      if (offset[1] == step) send_event(EventIssue, t);
      if (offset[2] == step) send_event(EventDec, t);
      if (offset[3] == step) send_event(EventDone, t);
      if (offset[4] == step) send_be(t);
      if ((error_mode == 1 && step == 0) || (error_mode == 2 && step == last)) begin
        error_left[t] = 1;
        send_event(error_mode == 1 ? EventDmaError : EventBeError, t);
      end
      @(negedge clk);
    end
    event_valid  = '0;
    be_cpl_valid = 1'b0;
    finish_join_tag(t);
  endtask

  task automatic directed_write(int be_offset, int h2d_offset, int error_mode);
    int t;
    start_join_tag(1, t);
    be_left[t]  = 1;
    h2d_left[t] = 1;
    for (int step = 0; step < 3; step++) begin
      event_valid  = '0;
      be_cpl_valid = 1'b0;
      if (h2d_offset == step) send_event(EventH2d, t);
      if (be_offset == step) send_be(t);
      if (error_mode != 0 && step == (error_mode == 1 ? 0 : (be_offset > h2d_offset ?
                                                             be_offset : h2d_offset))) begin
        error_left[t] = 1;
        send_event(error_mode == 1 ? EventDmaError : EventBeError, t);
      end
      @(negedge clk);
    end
    event_valid  = '0;
    be_cpl_valid = 1'b0;
    finish_join_tag(t);
  endtask

  // the completion must follow the last event within a few cycles
  task automatic finish_join_tag(int t);
    longint stop;
    cpl_ready = 1'b1;
    stop = cycle + 20;
    while (!completed[t] && cycle < stop) begin
      @(posedge clk);
    end
    if (!completed[t]) begin
      fail($sformatf("tag %0d never joined", t));
      return;
    end
    if (cycle - last_event_cycle[t] > 6) begin
      fail($sformatf(
           "tag %0d joined %0d cycles after its last event", t, cycle - last_event_cycle[t]));
    end
    @(negedge clk);
    void'(free_queue.pop_front());
    void'(free_due.pop_front());
    free_valid = 1'b1;
    free_tag   = tag_t'(t);
    held[tag_fn[t]]--;
    sq_count[tag_sq[t]]--;
    in_use[t]  = 0;
    written[t] = 0;
    @(negedge clk);
    free_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (cpl_valid) begin
      fail($sformatf("a second completion after tag %0d", t));
    end
  endtask

  // every route with back-pressure, the completion merge and the read ports
  task automatic test_traffic();
    set_routes(30, 20, 10, 40);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 8;
      tag_max[f] = 400;
    end
    reset_all();
    wait_tags_ready();
    traffic_on = 1;
    set_rates(80, 5, 80, 60, 70, 50, 60);
    run_cycles(30000);
    set_rates(90, 2, 90, 100, 100, 80, 100);
    run_cycles(20000);
    drain_all();
  endtask

  // Protection errors against the back end's status and data transfer
  // errors. The back end completes the tag in step 1, so step 2 is the cycle
  // of the pick. Bit s of pi_steps sends a protection error in step s with
  // status code 82h + s, and an error_mode of 1 or 2 sends a DMA or back-end
  // data error in error_step.
  task automatic directed_pi(int pi_steps, int error_mode, int error_step, bit be_failed);
    int t;
    start_join_tag(0, t);
    be_left[t] = 1;
    be_status[t] = be_failed ? status_generic(SC_INTERNAL_ERROR) : STATUS_SUCCESS;
    for (int step = 0; step < 3; step++) begin
      event_valid  = '0;
      be_cpl_valid = 1'b0;
      pi_err_valid = 1'b0;
      if (step == 1) send_be(t);
      if (pi_steps[step]) send_pi(t, 8'h82 + 8'(step));
      if (error_mode != 0 && step == error_step) begin
        error_left[t] = 1;
        send_event(error_mode == 1 ? EventDmaError : EventBeError, t);
      end
      @(negedge clk);
    end
    event_valid  = '0;
    be_cpl_valid = 1'b0;
    pi_err_valid = 1'b0;
    finish_join_tag(t);
  endtask

  // join: protection status precedence, then random traffic with it
  task automatic test_join_pi();
    int cases;
    set_routes(0, 0, 0, 100);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    cases = 0;
    for (int pi_steps = 0; pi_steps < 8; pi_steps++) begin
      for (int error = 0; error < 7; error++) begin
        for (int be_failed = 0; be_failed < 2; be_failed++) begin
          directed_pi(pi_steps, error == 0 ? 0 : 1 + (error - 1) / 3, (error - 1) % 3, 1'(be_failed));
          cases++;
        end
      end
    end
    $display("protection cases: %0d", cases);
    traffic_on = 1;
    set_routes(20, 10, 10, 60);
    set_rates(100, 0, 100, 80, 100, 60, 100);
    run_cycles(20000);
    drain_all();
  endtask

  // merge rate: every source busy and the completion engine always ready
  task automatic test_merge_rate();
    longint start;
    int start_count;
    set_routes(25, 25, 25, 25);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    traffic_on = 1;
    set_rates(100, 0, 100, 100, 100, 100, 100);
    run_cycles(3000);
    start = cycle;
    start_count = completions;
    run_cycles(4000);
    $display("merge: %0d completions in %0d cycles", completions - start_count, cycle - start);
    if (completions - start_count < int'(cycle - start)) begin
      fail("completions left slower than one per cycle");
    end
    drain_all();
  endtask

  // tags for the source change test, with no data, written by hand
  task automatic allocate_plain(route_e route, bit h2d, int count, ref int pool[$]);
    @(negedge clk);
    reserve_valid = 1'b1;
    reserve = '{sq: '0, fn: '0, count: PICK_CNT_W'(count)};
    held[0] += count;
    sq_count[0] += count;
    reserved[key_of(0, 0)] += count;
    reserved_total += count;
    @(negedge clk);
    reserve_valid = 1'b0;
    tag_ready = 1'b1;
    repeat (count) @(negedge clk);
    tag_ready = 1'b0;
    while (ctx_queue.size() != 0) begin
      int t;
      t = ctx_queue.pop_front();
      void'(ctx_due.pop_front());
      tag_route[t] = route;
      tag_ctx[t].data.dir = h2d ? DIR_H2D : DIR_NONE;
      tag_ctx[t].data.length = h2d ? XFER_LEN_W'(4096) : '0;
      tag_ctx[t].data.form = FORM_NONE;
      tag_ctx[t].be.dir = tag_ctx[t].data.dir;
      tag_ctx[t].be.length = tag_ctx[t].data.length;
      ctx_wr_valid = 1'b1;
      ctx_wr_tag = tag_t'(t);
      ctx_wr = tag_ctx[t];
      write_cycle[t] = cycle;
      if (route == ROUTE_JOIN) begin
        packets_of[t] = 0;
        writes_of[t] = 0;
        inc_left[t] = 0;
        dec_left[t] = 0;
        issue_left[t] = 0;
        done_left[t] = 0;
        data_open[t] = 0;
        write_open[t] = 0;
        be_left[t] = 1;
        h2d_left[t] = h2d;
        error_left[t] = 0;
        error_seen[t] = 0;
        pi_left[t] = 0;
        pi_seen[t] = 0;
        be_status[t] = random_status();
        be_dw0[t] = $urandom;
        join_active[t] = 1;
      end
      pool.push_back(t);
      @(negedge clk);
    end
    ctx_wr_valid = 1'b0;
  endtask

  // One slot every two cycles, as the decoder routes entries. A decoder slot
  // offers its completion in the slot's first cycle and, like the decoder,
  // waits while it is not taken. A back-end slot completes its tag at the
  // join so that the joined completion is valid offset cycles after the
  // slot's first cycle. Runs of each kind are 1 to 4 slots long, and the
  // first and last slots are decoder slots.
  task automatic merge_switch_pass(int offset, int slots);
    route_e kind[$];
    int slot_tag[$];
    int model_order[$];
    longint model_leave[int];
    longint model_last;
    int dec_pool[$];
    int join_pool[$];
    int dec_count;
    int join_count;
    int stalls;
    int late;
    int step;
    longint first;
    longint last;
    longint stop;

    kind.push_back(ROUTE_DECODE);
    while (kind.size() < slots - 1) begin
      route_e next;
      int run;
      next = kind[kind.size()-1] == ROUTE_DECODE ? ROUTE_JOIN : ROUTE_DECODE;
      run  = 1 + int'($urandom % 4);
      for (int i = 0; i < run && kind.size() < slots - 1; i++) begin
        kind.push_back(next);
      end
    end
    kind.push_back(ROUTE_DECODE);
    dec_count  = 0;
    join_count = 0;
    foreach (kind[i]) begin
      if (kind[i] == ROUTE_DECODE) begin
        dec_count++;
      end else begin
        join_count++;
      end
    end

    while (dec_pool.size() < dec_count) begin
      allocate_plain(ROUTE_DECODE, 0, dec_count - dec_pool.size() > 8 ? 8 : dec_count - dec_pool.size(),
                     dec_pool);
    end
    while (join_pool.size() < join_count) begin
      allocate_plain(ROUTE_JOIN, 0, join_count - join_pool.size() > 8 ? 8 :
                     join_count - join_pool.size(), join_pool);
    end
    foreach (kind[i]) begin
      slot_tag.push_back(kind[i] == ROUTE_DECODE ? dec_pool.pop_front() : join_pool.pop_front());
    end
    repeat (10) @(negedge clk);

    // the back-end completion of a slot goes out JoinLatency cycles ahead
    cpl_ready = 1'b1;
    stalls = 0;
    step = -JoinLatency;
    while (step < 2 * slots) begin
      int slot;
      @(negedge clk);
      be_cpl_valid = 1'b0;
      if (source_valid[ROUTE_DECODE]) begin
        stalls++;
        continue;
      end
      slot = step + JoinLatency - offset;
      if (slot >= 0 && slot % 2 == 0 && slot / 2 < slots && kind[slot/2] == ROUTE_JOIN) begin
        int t;
        t = slot_tag[slot/2];
        send_be(t);
        offer_cycle[t] = cycle + longint'(JoinLatency);
      end
      if (step >= 0 && step % 2 == 0 && kind[step/2] == ROUTE_DECODE) begin
        int t;
        t = slot_tag[step/2];
        source_valid[ROUTE_DECODE] = 1'b1;
        source_cpl[ROUTE_DECODE] = '{tag: tag_t'(t), status: random_status(), dw0: $urandom};
        offer_cycle[t] = cycle;
        order_cycle[t] = cycle;
        order_rank[t] = ROUTE_DECODE;
      end
      step++;
    end
    @(negedge clk);
    be_cpl_valid = 1'b0;

    stop = cycle + 100;
    while (cycle < stop && !completed[slot_tag[slots-1]]) begin
      @(posedge clk);
    end
    run_cycles(10);

    // The reference leaves every completion in completion order, one per
    // cycle, and none earlier than two cycles after its source offers it.
    // A joined slot completes in the cycle of its back-end completion, so it
    // goes ahead of a decoder slot offered one cycle later or after.
    late = 0;
    model_order = slot_tag;
    model_order.sort(x) with ({order_cycle[x], 8'(order_rank[x])});
    model_last = -1;
    foreach (model_order[i]) begin
      int t;
      longint due;
      t = model_order[i];
      due = offer_cycle[t] + 2;
      if (due <= model_last) begin
        due = model_last + 1;
      end
      model_leave[t] = due;
      model_last = due;
    end
    foreach (slot_tag[i]) begin
      int t;
      t = slot_tag[i];
      if (!completed[t]) begin
        fail($sformatf("slot %0d (tag %0d) never completed", i, t));
      end else if (cpl_cycle[t] > model_leave[t]) begin
        late++;
      end
    end
    first = cpl_cycle[slot_tag[0]];
    last  = cpl_cycle[slot_tag[slots-1]];
    $display("merge switch, offset %0d: %0d slots (%0d decoder, %0d back end) in %0d cycles, %0.4f per cycle, %0d decoder stalls, %0d late",
             offset, slots, dec_count, join_count, last - first,
             real'(slots - 1) / real'(last - first), stalls, late);
    $display("merge switch, offset %0d: reference %0d cycles from the first slot to the last",
             offset, model_leave[slot_tag[slots-1]] - model_leave[slot_tag[0]]);
    if (late != 0) begin
      fail($sformatf("offset %0d: %0d completions left later than the in-order reference",
                     offset, late));
    end
    if (stalls != 0) begin
      fail($sformatf("offset %0d: the decoder stalled %0d cycles", offset, stalls));
    end
  endtask

  // A joined tag's back-end completion and one offered completion, gap
  // cycles apart (negative: the offer first), with the output open or held
  // for hold cycles. The scoreboard checks their order.
  task automatic merge_gap_pass(route_e route, int gap, int hold);
    int join_pool[$];
    int offer_pool[$];
    int join_tag;
    int offer_tag;
    longint stop;

    allocate_plain(ROUTE_JOIN, 0, 1, join_pool);
    allocate_plain(route, 0, 1, offer_pool);
    join_tag  = join_pool.pop_front();
    offer_tag = offer_pool.pop_front();
    repeat (4) @(negedge clk);

    cpl_ready = hold == 0;
    for (int step = (gap < 0 ? gap : 0); step <= (gap > 0 ? gap : 0); step++) begin
      be_cpl_valid = 1'b0;
      if (step == 0) begin
        send_be(join_tag);
      end
      if (step == gap) begin
        source_valid[route] = 1'b1;
        source_cpl[route] = '{tag: tag_t'(offer_tag), status: random_status(), dw0: $urandom};
        order_cycle[offer_tag] = cycle;
        order_rank[offer_tag] = route;
      end
      @(negedge clk);
    end
    be_cpl_valid = 1'b0;
    repeat (hold) @(negedge clk);
    cpl_ready = 1'b1;

    stop = cycle + 60;
    while (cycle < stop && !(completed[join_tag] && completed[offer_tag])) begin
      @(posedge clk);
    end
    if (!completed[join_tag] || !completed[offer_tag]) begin
      fail($sformatf("route %0d gap %0d hold %0d: a completion is missing", route, gap, hold));
    end
    gap_checks++;
    traffic_on = 1;
    drain_all();
    traffic_on = 0;
  endtask

  // one-cycle steps between a joined and an offered completion
  task automatic test_merge_gap();
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    run_cycles(10);
    gap_checks = 0;
    for (int route = ROUTE_DECODE; route <= ROUTE_WALK; route++) begin
      for (int gap = -2; gap <= 3; gap++) begin
        merge_gap_pass(route_e'(route), gap, 0);
        merge_gap_pass(route_e'(route), gap, 8);
      end
    end
    $display("merge gap cases: %0d", gap_checks);
    if (gap_checks != 36) begin
      fail($sformatf("%0d of 36 merge gap cases ran", gap_checks));
    end
  endtask

  // merge across changes of source between the decoder and the join
  task automatic test_merge_switch();
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    run_cycles(10);
    for (int offset = 0; offset < 4; offset++) begin
      merge_switch_pass(offset, 400);
      traffic_on = 1;
      drain_all();
      traffic_on = 0;
    end
  endtask

  // one finishing event of a directed tag
  task automatic send_finish(int rank, int t);
    case (rank)
      FinishBe: send_be(t);
      FinishDec: send_event(EventDec, t);
      FinishDone: send_event(EventDone, t);
      default: send_event(EventH2d, t);
    endcase
  endtask

  // Events that leave a tag one finishing event short of ready. Role 4 is a
  // host-to-device tag that gets its back-end completion and its done in the
  // same cycle.
  task automatic prepare_finish(int t, int role);
    for (int step = 0; step < 3; step++) begin
      event_valid  = '0;
      be_cpl_valid = 1'b0;
      if (step == 0 && (role == FinishDec || role == FinishDone)) begin
        packets_of[t] = 1;
        writes_of[t] = role == FinishDone ? 1 : 0;
        inc_left[t] = 1;
        dec_left[t] = 1;
        issue_left[t] = writes_of[t];
        done_left[t] = writes_of[t];
        send_event(EventInc, t);
      end
      if (step == 1 && role == FinishDone) begin
        send_event(EventIssue, t);
      end
      if (step == 2) begin
        if (role == FinishDone) begin
          send_event(EventDec, t);
        end
        if (role != FinishBe && role != 4) begin
          send_be(t);
        end
        if (role == FinishBe && h2d_left[t]) begin
          send_event(EventH2d, t);
        end
      end
      @(negedge clk);
    end
    event_valid  = '0;
    be_cpl_valid = 1'b0;
  endtask

  // Tags of random roles become ready in random order, up to ports_max in a
  // cycle, with gaps of up to gap_max cycles. With hold, the completion
  // engine is stopped until hold cycles after the last one. Without hold and
  // gaps, one joined completion must leave in every cycle.
  task automatic join_order_pass(int count, int ports_max, int gap_max, int hold);
    int plain[$];
    int h2d[$];
    int pending[4][$];
    bit both[int];
    int tags[$];
    int first_ready;
    longint first;
    longint last;
    longint stop;

    while (plain.size() < count - count / 3) begin
      allocate_plain(ROUTE_JOIN, 0, count - count / 3 - plain.size() > 8 ? 8 :
                     count - count / 3 - plain.size(), plain);
    end
    while (h2d.size() < count / 3) begin
      allocate_plain(ROUTE_JOIN, 1, count / 3 - h2d.size() > 8 ? 8 : count / 3 - h2d.size(), h2d);
    end
    cpl_ready = hold == 0;
    foreach (plain[i]) begin
      int role;
      role = int'($urandom % 3);
      prepare_finish(plain[i], role);
      both[plain[i]] = 0;
      pending[role].push_back(plain[i]);
      tags.push_back(plain[i]);
    end
    foreach (h2d[i]) begin
      int role;
      role = int'($urandom % 3);
      role = role == 0 ? FinishBe : role == 1 ? FinishH2d : 4;
      prepare_finish(h2d[i], role);
      both[h2d[i]] = role == 4;
      pending[role == 4 ? FinishBe : role].push_back(h2d[i]);
      tags.push_back(h2d[i]);
    end
    for (int rank = 0; rank < 4; rank++) begin
      pending[rank].shuffle();
    end
    repeat (4) @(negedge clk);

    first_ready = -1;
    while (pending[0].size() + pending[1].size() + pending[2].size() + pending[3].size() != 0) begin
      bit [3:0] used;
      int budget;
      int start;
      used   = '0;
      budget = 1 + int'($urandom % ports_max);
      start  = int'($urandom % 4);
      event_valid = '0;
      be_cpl_valid = 1'b0;
      for (int i = 0; i < 4 && budget != 0; i++) begin
        int rank;
        int t;
        rank = (start + i) % 4;
        if (used[rank] || pending[rank].size() == 0) begin
          continue;
        end
        t = pending[rank][0];
        if (both[t] && used[FinishH2d]) begin
          continue;
        end
        void'(pending[rank].pop_front());
        send_finish(rank, t);
        used[rank] = 1'b1;
        if (both[t]) begin
          send_finish(FinishH2d, t);
          used[FinishH2d] = 1'b1;
        end
        budget--;
      end
      if (first_ready < 0) begin
        first_ready = int'(cycle);
      end
      @(negedge clk);
      event_valid  = '0;
      be_cpl_valid = 1'b0;
      repeat (int'($urandom % gap_max)) @(negedge clk);
    end

    if (hold != 0) begin
      repeat (hold) @(negedge clk);
      foreach (tags[i]) begin
        if (completed[tags[i]]) begin
          fail($sformatf("tag %0d completed while the completion engine was stopped", tags[i]));
        end
      end
      cpl_ready = 1'b1;
    end
    stop = cycle + 2 * count + 100;
    while (cycle < stop) begin
      bit done;
      @(posedge clk);
      done = 1;
      foreach (tags[i]) begin
        done &= completed[tags[i]];
      end
      if (done) begin
        break;
      end
    end

    first = -1;
    last  = -1;
    foreach (tags[i]) begin
      int t;
      t = tags[i];
      if (!completed[t]) begin
        fail($sformatf("tag %0d never completed", t));
      end else begin
        first = (first < 0 || cpl_cycle[t] < first) ? cpl_cycle[t] : first;
        last  = cpl_cycle[t] > last ? cpl_cycle[t] : last;
      end
    end
    $display("join order: %0d tags, up to %0d a cycle, gaps up to %0d, hold %0d: first %0d cycles after the first ready, %0d cycles for all",
             count, ports_max, gap_max, hold, first - first_ready, last - first + 1);
    if (hold == 0 && gap_max == 1 && last - first + 1 != longint'(count)) begin
      fail($sformatf("%0d joined completions took %0d cycles", count, last - first + 1));
    end
    traffic_on = 1;
    drain_all();
    traffic_on = 0;
  endtask

  // joined completions leave in the order their tags became ready
  task automatic test_ready_order();
    set_routes(0, 0, 0, 100);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    // random traffic with the completion engine stopped, then released
    traffic_on = 1;
    for (int round = 0; round < 4; round++) begin
      set_rates(100, 0, 100, 0, 100, 100, 100);
      run_cycles(1500);
      set_rates(100, 0, 100, round % 2 == 0 ? 100 : 30, 100, 100, 100);
      run_cycles(1500);
    end
    drain_all();
    traffic_on = 0;
    join_order_pass(26, 1, 12, 300);
    join_order_pass(200, 4, 6, 300);
    join_order_pass(200, 4, 1, 0);
    join_order_pass(100, 1, 1, 0);
    $display("join order checks: %0d", join_order_checks);
    if (join_order_checks == 0) begin
      fail("no joined completion was checked");
    end
  endtask

  // random traffic of every route with the completion engine stopped for
  // long runs, so that ranks and joined counts wrap
  task automatic test_merge_hold();
    set_routes(25, 25, 25, 25);
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    traffic_on = 1;
    for (int round = 0; round < 40; round++) begin
      set_rates(100, 0, 100, 0, 100, 100, 100);
      run_cycles(longint'(50 + $urandom % 800));
      set_rates(100, 0, 100, round % 3 == 0 ? 50 : 100, 100, 100, 100);
      run_cycles(longint'(100 + $urandom % 600));
    end
    drain_all();
  endtask

  // Class code offers a completion through this process, because Verilator
  // rejects a blocking write to source_valid from a class beside the
  // monitor's nonblocking clear.
  event offer_request;
  route_e offer_request_route;
  int offer_request_tag;

  always @(offer_request) begin
    source_valid[offer_request_route] = 1'b1;
    source_cpl[offer_request_route] = '{
        tag: tag_t'(offer_request_tag),
        status: random_status(),
        dw0: $urandom
    };
    order_cycle[offer_request_tag] = cycle;
    order_rank[offer_request_tag] = offer_request_route;
  end

  // Joined completions in bursts beside a decoder completion every 2 cycles.
  // A burst is a run of back-to-back back-end completions, or one to four
  // cycles in each of which two to four tags finish through be_cpl, data_dec,
  // wr_done and h2d_done. The decoder holds an offer that is not taken, and
  // its later offers move with it. The reference merges every completion in
  // completion order, one per cycle, and counts the decoder completions that
  // wait in the merge when the decoder is held.
  class merge_burst_test;

    int offers;
    longint start;
    longint next_offer;
    int offered;
    int waiting;
    int next_event;
    int event_step[$];
    int event_port[$];
    int event_tag[$];
    int decoder_tags[$];
    int joined_tags[$];
    int port_tags[4][$];
    longint offer_at[int];
    longint accept_at[int];
    longint finish_at[int];
    int finish_port[int];
    bit finishing[longint];
    longint take_at[int];
    int stalls;
    int unfit;
    int peak;
    int last_entry;
    int held_offers;
    int late;
    int early;

    function new(int count);
      offers = count;
    endfunction

    // bursts with gaps of up to 63 cycles over span cycles
    function void plan(int span);
      int step;
      event_step.delete();
      event_port.delete();
      step = 8;
      while (step < span) begin
        bit run;
        int length;
        run = $urandom % 2 == 0;
        length = 1 + int'($urandom % (run ? 36 : 4));
        for (int i = 0; i < length; i++) begin
          add_cycle(step + i, run ? 1 : 2 + int'($urandom % 3));
        end
        step += length + int'($urandom % 64);
      end
    endfunction

    // count tags finishing in one cycle, each on its own port
    function void add_cycle(int step, int count);
      int ports[$];
      ports = '{FinishBe, FinishDec, FinishDone, FinishH2d};
      if (count > 1) begin
        ports.shuffle();
      end
      for (int i = 0; i < count; i++) begin
        event_step.push_back(step);
        event_port.push_back(ports[i]);
      end
    endfunction

    task automatic allocate(route_e route, bit h2d, int count, output int tags[$]);
      int pool[$];
      while (pool.size() < count) begin
        allocate_plain(route, h2d, count - pool.size() > 8 ? 8 : count - pool.size(), pool);
      end
      tags = pool;
    endtask

    // tags one finishing event short of ready, by the port that finishes them
    task automatic prepare();
      int counts[4];
      counts = '{default: 0};
      foreach (event_port[i]) begin
        counts[event_port[i]]++;
      end
      allocate(ROUTE_DECODE, 0, offers, decoder_tags);
      for (int port = 0; port < 4; port++) begin
        allocate(ROUTE_JOIN, port == FinishH2d, counts[port], port_tags[port]);
        for (int i = 0; i < port_tags[port].size() && port != FinishBe; i++) begin
          prepare_finish(port_tags[port][i], port);
        end
      end
      event_tag.delete();
      joined_tags.delete();
      foreach (event_port[i]) begin
        event_tag.push_back(port_tags[event_port[i]].pop_front());
        joined_tags.push_back(event_tag[i]);
      end
    endtask

    // one cycle of the decoder and the back end
    task automatic drive();
      be_cpl_valid = 1'b0;
      event_valid  = '0;
      if (waiting >= 0 && source_valid[ROUTE_DECODE]) begin
        stalls++;
      end else if (waiting >= 0) begin
        accept_at[waiting] = cycle - 1;
        next_offer = cycle + 1;
        waiting = -1;
      end
      while (next_event < event_step.size() && start + longint'(event_step[next_event]) == cycle) begin
        int t;
        t = event_tag[next_event];
        send_finish(event_port[next_event], t);
        finish_at[t] = cycle;
        finish_port[t] = event_port[next_event];
        finishing[cycle] = 1;
        next_event++;
      end
      if (waiting < 0 && offered < offers && cycle >= next_offer) begin
        offer(decoder_tags[offered]);
      end
    endtask

    task automatic offer(int t);
      offer_request_route = ROUTE_DECODE;
      offer_request_tag = t;
      ->offer_request;
      offer_at[t] = cycle;
      waiting = t;
      offered++;
      next_offer = cycle + 2;
    endtask

    task automatic run();
      longint stop;
      cpl_ready = 1'b1;
      offered = 0;
      waiting = -1;
      next_event = 0;
      stalls = 0;
      @(negedge clk);
      start = cycle;
      next_offer = cycle;
      while (offered < offers || waiting >= 0 || next_event < event_step.size()) begin
        drive();
        @(negedge clk);
      end
      be_cpl_valid = 1'b0;
      event_valid  = '0;
      stop = cycle + longint'(2 * (offers + joined_tags.size()) + 100);
      while (cycle < stop && !all_completed()) begin
        @(posedge clk);
      end
      run_cycles(4);
    endtask

    function bit all_completed();
      foreach (decoder_tags[i]) begin
        if (!completed[decoder_tags[i]]) return 0;
      end
      foreach (joined_tags[i]) begin
        if (!completed[joined_tags[i]]) return 0;
      end
      return 1;
    endfunction

    // Earliest cycle the merge can take a completion. A joined completion
    // comes JoinLatency cycles after its last event. A decoder completion
    // that was held waits in its queue from the cycle after it was taken in.
    // One that is offered after every earlier completion has left, and with
    // no finishing event in the cycle before, goes straight to the output.
    function longint ready_at(int t, longint previous);
      if (finish_at.exists(t)) begin
        return finish_at[t] + longint'(JoinLatency);
      end
      if (accept_at[t] > offer_at[t]) begin
        return accept_at[t] + 1;
      end
      if (previous < offer_at[t] && !finishing.exists(offer_at[t] - 1)) begin
        return offer_at[t];
      end
      return offer_at[t] + 1;
    endfunction

    // in-order reference: offered completions of a cycle ahead of joined
    // ones, and joined ones of a cycle in port order
    function void reference();
      longint keys[$];
      int tag_of[longint];
      longint previous;
      foreach (decoder_tags[i]) begin
        keys.push_back(offer_at[decoder_tags[i]] * 8);
        tag_of[keys[keys.size()-1]] = decoder_tags[i];
      end
      foreach (joined_tags[i]) begin
        int t;
        t = joined_tags[i];
        keys.push_back(finish_at[t] * 8 + longint'(3 + finish_port[t]));
        tag_of[keys[keys.size()-1]] = t;
      end
      keys.sort();
      previous = -1;
      foreach (keys[i]) begin
        int t;
        longint ready;
        t = tag_of[keys[i]];
        ready = ready_at(t, previous);
        take_at[t] = ready > previous ? ready : previous + 1;
        previous = take_at[t];
      end
    endfunction

    // decoder completions taken in before cycle x and still in the merge
    function int queued_at(longint x);
      int count;
      count = 0;
      foreach (decoder_tags[i]) begin
        int t;
        t = decoder_tags[i];
        count += int'(accept_at[t] < x && take_at[t] >= x);
      end
      return count;
    endfunction

    // a held cycle is unfit while fewer than DecoderQueue completions wait
    function void check_stalls();
      foreach (decoder_tags[i]) begin
        int t;
        int queued;
        t = decoder_tags[i];
        queued = queued_at(accept_at[t]);
        peak = queued > peak ? queued : peak;
        last_entry += int'(queued == DecoderQueue - 1 && take_at[t] > accept_at[t]);
        held_offers += int'(accept_at[t] > offer_at[t]);
        for (longint x = offer_at[t]; x < accept_at[t]; x++) begin
          unfit += int'(queued_at(x) < DecoderQueue);
        end
      end
    endfunction

    function void check_leave(int t);
      if (!completed[t]) begin
        fail($sformatf("tag %0d never completed", t));
      end else if (cpl_cycle[t] > take_at[t] + 2) begin
        late++;
      end else if (cpl_cycle[t] < take_at[t] + 2) begin
        early++;
      end
    endfunction

    task automatic pass(int number);
      int unfit_before;
      int late_before;
      offer_at.delete();
      accept_at.delete();
      finish_at.delete();
      finish_port.delete();
      finishing.delete();
      take_at.delete();
      plan(2 * offers);
      prepare();
      repeat (10) @(negedge clk);
      run();
      unfit_before = unfit;
      late_before = late;
      reference();
      check_stalls();
      foreach (decoder_tags[i]) check_leave(decoder_tags[i]);
      foreach (joined_tags[i]) check_leave(joined_tags[i]);
      report(number, unfit - unfit_before, late - late_before);
      traffic_on = 1;
      drain_all();
      traffic_on = 0;
    endtask

    function void report(int number, int pass_unfit, int pass_late);
      longint first;
      longint last;
      first = offer_at[decoder_tags[0]];
      last  = offer_at[decoder_tags[offers-1]];
      $display("merge burst %0d: %0d decoder and %0d joined completions, decoder at %0.4f per cycle, %0d held cycles, %0d of them with fewer than %0d waiting, %0d late",
               number, offers, joined_tags.size(), real'(offers - 1) / real'(last - first),
               stalls, pass_unfit, DecoderQueue, pass_late);
      if (pass_unfit != 0) begin
        fail($sformatf("pass %0d: the decoder was held %0d cycles while its completions fit %0d entries",
                       number, pass_unfit, DecoderQueue));
      end
      if (pass_late != 0) begin
        fail($sformatf("pass %0d: %0d completions left later than the in-order reference",
                       number, pass_late));
      end
    endfunction

    task automatic test();
      peak = 0;
      last_entry = 0;
      held_offers = 0;
      unfit = 0;
      late = 0;
      early = 0;
      for (int number = 0; number < 3; number++) begin
        pass(number);
      end
      $display("merge burst: up to %0d decoder completions waiting at an offer, %0d offers into the last entry, %0d held offers, %0d completions earlier than the reference",
               peak, last_entry, held_offers, early);
      if (last_entry == 0) begin
        fail($sformatf("no decoder completion was taken into entry %0d", DecoderQueue));
      end
      if (early != 0) begin
        fail($sformatf("%0d completions left earlier than the in-order reference allows", early));
      end
    endtask

  endclass

  task automatic test_merge_burst();
    merge_burst_test burst;
    check_init_order = 0;
    for (int f = 0; f < NUM_FN; f++) begin
      tag_min[f] = 0;
      tag_max[f] = NUM_TAGS;
    end
    reset_all();
    wait_tags_ready();
    run_cycles(10);
    burst = new(300);
    burst.test();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "traffic";
    end
    void'($urandom(seed));
    errors = 0;
    completions = 0;
    headroom_checks = 0;
    read_checks = 0;
    init_order_errors = 0;
    join_order_checks = 0;
    order_checks = 0;
    check_init_order = 0;
    case (test)
      "freelist": test_freelist();
      "quota": test_quota();
      "quota_raise": test_quota_raise();
      "join_orders": test_join_orders();
      "ready_order": test_ready_order();
      "join_pi": test_join_pi();
      "traffic": test_traffic();
      "merge_rate": test_merge_rate();
      "merge_switch": test_merge_switch();
      "merge_gap": test_merge_gap();
      "merge_hold": test_merge_hold();
      "merge_burst": test_merge_burst();
      default: $fatal(1, "unknown test %s", test);
    endcase
    $display("completions %0d (decode %0d, admin %0d, walk %0d, join %0d)", completions,
             completions_by_route[ROUTE_DECODE], completions_by_route[ROUTE_ADMIN],
             completions_by_route[ROUTE_WALK], completions_by_route[ROUTE_JOIN]);
    $display("headroom checks %0d, context reads checked %0d, order checks %0d", headroom_checks,
             read_checks, order_checks);
    if (completions != order_checks) begin
      fail($sformatf("%0d completions, %0d order checks", completions, order_checks));
    end
    if (errors == 0 && completions > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // watchdog
  initial begin
    wait (cycle > WatchdogCycles);
    $error("TEST FAILED: watchdog after %0d cycles", cycle);
    $finish;
  end

endmodule
