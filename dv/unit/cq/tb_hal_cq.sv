module tb_hal_cq;
  import hal_pkg::*;

  localparam int NumCq = 6;
  localparam int NumSq = 8;
  localparam int MaxEntries = 4096;
  localparam longint unsigned HostBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned CqStride = 64'h0000_0000_0010_0000;

  // expected entry, from the completion as it was accepted
  typedef struct {
    tag_t tag;
    logic [15:0] cid;
    logic [15:0] sqid;
    hal_status_t status;
    logic [31:0] dw0;
    int sq;
    qptr_t sq_head;
    longint accepted;
    longint sq_head_full;
  } expect_t;

  typedef struct {
    longint due;
    tag_t tag;
    hal_dma_resp_e resp;
    haddr_t addr;
    hal_cqe_t cqe;
  } write_t;

  logic clk;
  logic rst_n;

  logic cpl_valid;
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic ctx_rd_valid;
  tag_t ctx_rd_tag;
  hal_ctx_cpl_t ctx;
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
  logic wr_req_valid;
  logic wr_req_ready;
  hal_dma_wr_req_t wr_req;
  logic wr_beat_valid;
  logic wr_beat_ready;
  hal_dma_wr_beat_t wr_beat;
  logic wr_rsp_valid;
  hal_dma_wr_rsp_t wr_rsp;
  logic free_valid;
  tag_t free_tag;
  logic irq_valid;
  logic irq_ready;
  hal_irq_event_t irq;
  logic [NUM_FN-1:0] pcie_bme;
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0] fn_clear;
  logic fatal_valid;
  fn_t fatal_fn;

  hal_cq dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cpl_valid_i       (cpl_valid),
      .cpl_ready_o       (cpl_ready),
      .cpl_i             (cpl),
      .ctx_rd_valid_o    (ctx_rd_valid),
      .ctx_rd_tag_o      (ctx_rd_tag),
      .ctx_i             (ctx),
      .cq_rd_valid_o     (cq_rd_valid),
      .cq_rd_idx_o       (cq_rd_idx),
      .cq_rd_state_i     (cq_rd_state),
      .sqhd_rd_sq_o      (sqhd_rd_sq),
      .sqhd_rd_head_i    (sqhd_rd_head),
      .cq_wr_valid_o     (cq_wr_valid),
      .cq_wr_idx_o       (cq_wr_idx),
      .cq_wr_tail_o      (cq_wr_tail),
      .cq_wr_phase_o     (cq_wr_phase),
      .cq_head_db_valid_i(cq_head_db_valid),
      .cq_head_db_idx_i  (cq_head_db_idx),
      .cq_space_i        (cq_space),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_beat_valid_o   (wr_beat_valid),
      .wr_beat_ready_i   (wr_beat_ready),
      .wr_beat_o         (wr_beat),
      .wr_rsp_valid_i    (wr_rsp_valid),
      .wr_rsp_i          (wr_rsp),
      .free_valid_o      (free_valid),
      .free_tag_o        (free_tag),
      .irq_valid_o       (irq_valid),
      .irq_ready_i       (irq_ready),
      .irq_o             (irq),
      .pcie_bme_i        (pcie_bme),
      .fn_quiesce_i      (fn_quiesce),
      .fn_clear_i        (fn_clear),
      .fatal_valid_o     (fatal_valid),
      .fatal_fn_o        (fatal_fn)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // configuration
  string test_name;
  int seed;
  longint cycle;
  longint watchdog;
  int errors;

  qidx_t cq_qidx[NumCq] = '{
      qidx_t'(5),
      qidx_t'(40),
      qidx_t'(100),
      qidx_t'(255),
      qidx_t'(256),
      qidx_t'(258)
  };
  fn_t cq_fn[NumCq] = '{fn_t'(0), fn_t'(1), fn_t'(2), fn_t'(3), fn_t'(0), fn_t'(2)};
  vec_t cq_vector[NumCq] = '{vec_t'(3), vec_t'(20), vec_t'(30), vec_t'(50), vec_t'(0), vec_t'(31)};
  logic cq_ien[NumCq] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1};
  qptr_t cq_size[NumCq];
  int sq_cq[NumSq] = '{0, 0, 1, 2, 3, 3, 4, 5};

  // knobs set by the test sequence
  int consume_percent[NumCq];
  int ring_percent[NumCq];
  int cpl_gap_percent;
  int req_ready_percent;
  int beat_ready_percent;
  int irq_ready_percent;
  int latency_min;
  int latency_max;
  int error_percent;
  int error_cq;
  int post_bound;
  int sq_weight[NumSq];

  // queue state model
  qptr_t q_tail[NumCq];
  qptr_t write_slot[NumCq];
  bit order_check;
  int order_faults;
  qptr_t q_head[NumCq];
  logic q_phase[NumCq];
  qptr_t sq_head[NumSq];
  longint sq_head_full[NumSq];
  longint write_head[NUM_TAGS];
  logic db_now;
  int db_cq;
  qptr_t db_value;

  // host memory and driver
  hal_cqe_t host_entry[NumCq][MaxEntries];
  bit host_unread[NumCq][MaxEntries];
  longint host_write_head[NumCq][MaxEntries];
  qptr_t host_head[NumCq];
  logic host_phase[NumCq];
  qptr_t host_rung[NumCq];
  bit hole[NumCq][MaxEntries];
  bit cq_dead[NumCq];
  int force_db_cq;
  expect_t expected[NumCq][$];

  // tags and dma
  hal_ctx_cpl_t ctx_mem[NUM_TAGS];
  bit held[NUM_TAGS];
  bit acked[NUM_TAGS];
  bit writing[NUM_TAGS];
  bit retired[NUM_TAGS];
  haddr_t retired_addr[NUM_TAGS];
  hal_cqe_t retired_cqe[NUM_TAGS];
  longint accept_cycle[NUM_TAGS];
  int irq_credit[NumCq];
  int irq_seen[NumCq];
  int ok_count[NumCq];
  int held_count[NUM_FN];
  int held_all;
  bit late_completions;
  int dropped;
  int to_issue[$];
  int issued;
  int posted;
  int rewrites;
  int parked_hint;
  int fatal_seen;
  hal_dma_wr_req_t req_queue[$];
  bit req_retire_queue[$];
  write_t pending[$];

  // scripted completions and doorbells, by the cycle they are taken
  longint script_at[$];
  int script_sq[$];
  tag_t script_tags[$];
  bit scripted[NUM_TAGS];
  longint scripted_at[NUM_TAGS];
  int late_accepts;
  longint db_script_at[$];
  int db_script_cq[$];
  longint db_land_cycle;
  int latency_script[$];
  int consume_limit[NumCq];
  bit irq_driven[NumCq];
  bit service[NumCq];

  // what the ports showed for each tag
  tag_t ctx_tag;
  int read_count[NUM_TAGS];
  longint first_read_cycle[NUM_TAGS];
  bit first_read_full[NUM_TAGS];
  longint last_read_cycle[NUM_TAGS];
  longint req_cycle[NUM_TAGS];
  int posted_cq[NumCq];
  int rd_on_write;

  function automatic int cq_of(qidx_t q);
    for (int k = 0; k < NumCq; k++) begin
      if (cq_qidx[k] == q) return k;
    end
    return -1;
  endfunction

  function automatic qptr_t advance(qptr_t value, qptr_t size);
    return (value == size) ? qptr_t'(0) : value + qptr_t'(1);
  endfunction

  function automatic int distance(qptr_t from, qptr_t to);
    return (int'(to) - int'(from) + MaxEntries) % MaxEntries;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    $error("[%0d] %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // a new completion on sq s, with its context
  task automatic present(int s, bit from_script, longint at);
    tag_t t;
    int k;
    hal_ctx_cpl_t c;
    hal_cpl_req_t r;
    do t = tag_t'($urandom); while (held[t]);
    k = sq_cq[s];
    // a function in reset fetches nothing, so only commands it already held
    // complete for a while after the reset starts
    if (fn_quiesce[cq_fn[k]] && !late_completions) begin
      s = 0;
      k = sq_cq[0];
    end
    c.fn = cq_fn[k];
    c.sq = qidx_t'(s + 10);
    c.host_qid = (cq_qidx[k] >= ADMIN_QIDX_BASE) ? '0 : HOST_QID_W'(s + 1);
    c.cqidx = cq_qidx[k];
    c.cid = 16'($urandom);
    c.admin = cq_qidx[k] >= ADMIN_QIDX_BASE;
    c.aer = 1'b0;
    ctx_mem[t] = c;
    held[t] = 1'b1;
    acked[t] = 1'b0;
    held_count[c.fn]++;
    held_all++;
    scripted[t] = from_script;
    scripted_at[t] = at;
    read_count[t] = 0;
    req_cycle[t] = -1;
    r.tag = t;
    r.status = chance(90) ? STATUS_SUCCESS : status_generic(8'($urandom_range(1, 20)));
    r.dw0 = $urandom;
    cpl_valid <= 1'b1;
    cpl <= r;
  endtask

  // the cycle model of everything around the engine
  always @(posedge clk) begin
    hal_cq_state_t state;
    int k;
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // context read port
      if (ctx_rd_valid) begin
        if (!held[ctx_rd_tag]) fail($sformatf("context read of free tag %0d", ctx_rd_tag));
        ctx <= ctx_mem[ctx_rd_tag];
        ctx_tag <= ctx_rd_tag;
      end

      // cq state read, with the updates of this cycle
      if (cq_rd_valid) begin
        k = cq_of(cq_rd_idx);
        if (k < 0) begin
          fail($sformatf("cq read of unknown queue %0d", cq_rd_idx));
        end else begin
          state = '0;
          state.base = page_addr_t'((HostBase + CqStride * k) >> MIN_PAGE_SHIFT);
          state.size = cq_size[k];
          state.tail = (cq_wr_valid && cq_wr_idx == cq_rd_idx) ? cq_wr_tail : q_tail[k];
          state.phase = (cq_wr_valid && cq_wr_idx == cq_rd_idx) ? cq_wr_phase : q_phase[k];
          state.head = (db_now && db_cq == k) ? db_value : q_head[k];
          state.ien = cq_ien[k];
          state.vector = cq_vector[k];
          state.fn = cq_fn[k];
          state.valid = 1'b1;
          cq_rd_state <= state;
          if (read_count[ctx_tag] == 0) begin
            first_read_cycle[ctx_tag] = cycle;
            first_read_full[ctx_tag]  = advance(state.tail, state.size) == state.head;
          end
          read_count[ctx_tag]++;
          last_read_cycle[ctx_tag] = cycle;
          if (cq_wr_valid && cq_wr_idx == cq_rd_idx) rd_on_write++;
        end
      end
      begin
        int s;
        s = int'(sqhd_rd_sq) - 10;
        sqhd_rd_head <= (s >= 0 && s < NumSq) ? sq_head[s] : '0;
      end

      // tail writes, checked against the host's view
      if (cq_wr_valid) begin
        k = cq_of(cq_wr_idx);
        if (k < 0) begin
          fail("tail write to unknown queue");
        end else begin
          if (cq_wr_tail != advance(q_tail[k], cq_size[k])) fail("tail does not advance by one");
          if (cq_wr_phase != (q_phase[k] ^ (q_tail[k] == cq_size[k])))
            fail("phase does not follow wrap");
          if (advance(q_tail[k], cq_size[k]) == (db_now && db_cq == k ? db_value : q_head[k]))
            fail($sformatf("cq %0d posted while full", k));
          q_tail[k]  = cq_wr_tail;
          q_phase[k] = cq_wr_phase;
          posted++;
          posted_cq[k]++;
        end
      end
      if (db_now) begin
        q_head[db_cq] = db_value;
      end
      cq_head_db_valid <= db_now;
      cq_head_db_idx   <= db_now ? cq_qidx[db_cq] : '0;
      begin
        logic [NUM_QUEUES-1:0] space;
        space = '0;
        for (int q = 0; q < NumCq; q++) begin
          space[cq_qidx[q]] = advance(q_tail[q], cq_size[q]) != q_head[q];
        end
        cq_space <= space;
      end

      // sq heads land over time
      for (int s = 0; s < NumSq; s++) begin
        if (chance(20)) begin
          sq_head[s] = sq_head[s] + qptr_t'(1);
          sq_head_full[s]++;
        end
      end

      // completions
      if (cpl_valid && cpl_ready) begin
        expect_t e;
        hal_ctx_cpl_t c;
        c = ctx_mem[cpl.tag];
        k = cq_of(c.cqidx);
        e.tag = cpl.tag;
        e.cid = c.cid;
        e.sqid = 16'(c.host_qid);
        e.status = cpl.status;
        e.dw0 = cpl.dw0;
        e.sq = int'(c.sq) - 10;
        e.sq_head = sq_head[e.sq];
        e.sq_head_full = sq_head_full[e.sq];
        e.accepted = cycle;
        accept_cycle[cpl.tag] = cycle;
        if (scripted[cpl.tag]) begin
          script_tags.push_back(cpl.tag);
          if (cycle != scripted_at[cpl.tag]) late_accepts++;
        end
        if (!fn_quiesce[c.fn]) expected[k].push_back(e);
        issued++;
      end
      if (!cpl_valid || cpl_ready) begin
        cpl_valid <= 1'b0;
        if (to_issue.size() != 0 && !chance(cpl_gap_percent) && held_all < NUM_TAGS - 8) begin
          present(to_issue.pop_front(), 1'b0, 0);
        end else if (to_issue.size() == 0 && script_at.size() != 0 && script_at[0] <= cycle + 1) begin
          present(script_sq.pop_front(), 1'b1, script_at.pop_front());
        end
      end

      // dma write path: request, then its beat
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.length != CHUNK_LEN_W'(CQE_BYTES)) fail("entry write is not 16 bytes");
        if (wr_req.addr[3:0] != 4'h0) fail("entry write is not 16-byte aligned");
        if (writing[tag_t'(wr_req.cookie)]) fail("second write of a tag in flight");
        writing[tag_t'(wr_req.cookie)] = 1'b1;
        if (req_cycle[tag_t'(wr_req.cookie)] < 0) req_cycle[tag_t'(wr_req.cookie)] = cycle;
        write_head[tag_t'(wr_req.cookie)] = sq_head_full[int'(ctx_mem[tag_t'(wr_req.cookie)].sq) - 10];
        req_queue.push_back(wr_req);
        // the dma decides to retire a request in the cycle it accepts it
        req_retire_queue.push_back(!pcie_bme[wr_req.fn] || fn_quiesce[wr_req.fn]);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        write_t w;
        hal_dma_wr_req_t r;
        bit retire_now;
        if (req_queue.size() == 0) begin
          fail("beat without request");
        end else begin
          r = req_queue.pop_front();
          retire_now = req_retire_queue.pop_front();
          if (!wr_beat.last) fail("single beat without last");
          w.tag  = tag_t'(r.cookie);
          w.addr = r.addr;
          w.cqe  = hal_cqe_t'(wr_beat.data[128*r.addr[5:4]+:128]);
          if (latency_script.size() != 0) w.due = cycle + longint'(latency_script.pop_front());
          else w.due = cycle + longint'($urandom_range(latency_min, latency_max));
          k = (r.addr >= HostBase) ? int'((r.addr - HostBase) / CqStride) : -1;
          if (k < 0 || k >= NumCq) fail("write outside every cq");
          if (r.fn != ctx_mem[w.tag].fn) fail("write carries the wrong function");
          if (retire_now) begin
            w.resp = DMA_RETIRED;
          end else if (k == error_cq && chance(error_percent)) begin
            w.resp = DMA_ERROR;
          end else begin
            w.resp = DMA_OK;
          end
          // entries that reach the host land in slot order
          if (order_check && w.resp != DMA_RETIRED && k >= 0 && k < NumCq) begin
            int slot;
            slot = int'((r.addr - HostBase - CqStride * k) >> 4);
            if (slot != int'(write_slot[k])) begin
              fail($sformatf("cq %0d entry written to slot %0d, expected slot %0d", k, slot,
                             write_slot[k]));
              order_faults++;
            end
            write_slot[k] = advance(qptr_t'(slot), cq_size[k]);
          end
          if (retired[w.tag]) begin
            if (w.addr != retired_addr[w.tag] || w.cqe != retired_cqe[w.tag])
              fail($sformatf("tag %0d rewritten with another entry", w.tag));
            retired[w.tag] = 1'b0;
            rewrites++;
          end
          pending.push_back(w);
        end
      end

      // write responses, one per cycle, the first one due
      wr_rsp_valid <= 1'b0;
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= cycle) begin
          write_t w;
          int slot;
          w = pending[i];
          pending.delete(i);
          wr_rsp_valid <= 1'b1;
          wr_rsp <= '{cookie: DMA_COOKIE_W'(w.tag), resp: w.resp};
          writing[w.tag] = 1'b0;
          k = int'((w.addr - HostBase) / CqStride);
          slot = int'((w.addr - HostBase - CqStride * k) >> 4);
          if (w.resp == DMA_OK) begin
            if (host_unread[k][slot])
              fail($sformatf("cq %0d slot %0d overwritten before read", k, slot));
            host_entry[k][slot] = w.cqe;
            host_unread[k][slot] = 1'b1;
            host_write_head[k][slot] = write_head[w.tag];
            acked[w.tag] = 1'b1;
            irq_credit[k]++;
            ok_count[k]++;
          end else if (w.resp == DMA_ERROR) begin
            acked[w.tag]  = 1'b1;
            hole[k][slot] = 1'b1;
            for (int e = 0; e < expected[k].size(); e++) begin
              if (expected[k][e].tag == w.tag) begin
                expected[k].delete(e);
                break;
              end
            end
          end else begin
            retired[w.tag] = 1'b1;
            retired_addr[w.tag] = w.addr;
            retired_cqe[w.tag] = w.cqe;
          end
          break;
        end
      end

      // freed tags
      if (free_valid) begin
        hal_ctx_cpl_t c;
        c = ctx_mem[free_tag];
        if (!held[free_tag]) fail($sformatf("tag %0d freed twice", free_tag));
        else if (!acked[free_tag] && !fn_quiesce[c.fn])
          fail($sformatf(
               "tag %0d of function %0d cq %0d freed before its write was answered",
               free_tag,
               c.fn,
               c.cqidx
               ));
        else if (writing[free_tag])
          fail($sformatf("tag %0d freed with a write in flight", free_tag));
        if (!acked[free_tag]) dropped++;
        retired[free_tag] = 1'b0;
        held[free_tag] = 1'b0;
        held_count[c.fn]--;
        held_all--;
      end

      // interrupt events
      if (irq_valid && irq_ready) begin
        k = cq_of(irq.cqidx);
        if (k < 0) begin
          fail("interrupt event for unknown cq");
        end else begin
          if (irq_credit[k] == 0)
            fail($sformatf("interrupt on cq %0d before an acknowledged entry", k));
          else irq_credit[k]--;
          if (irq.fn != cq_fn[k] || irq.vector != cq_vector[k] || irq.ien != cq_ien[k] ||
              irq.admin != (cq_qidx[k] >= ADMIN_QIDX_BASE))
            fail("interrupt event fields differ from the cq");
          irq_seen[k]++;
          if (irq_driven[k]) service[k] = 1'b1;
        end
      end
      if (fatal_valid) begin
        fatal_seen++;
        if (fatal_fn != cq_fn[error_cq]) fail("fatal event for the wrong function");
      end

      // host reads entries by phase and rings head doorbells
      db_now = 1'b0;
      for (int q = 0; q < NumCq; q++) begin
        bit may_read;
        may_read = irq_driven[q] ? service[q] : chance(consume_percent[q]);
        if (may_read && !cq_dead[q] && consume_limit[q] != 0) begin
          if (hole[q][host_head[q]]) begin
            // the slot whose write failed keeps its old entry, so mark it read
            hole[q][host_head[q]] = 1'b0;
            host_entry[q][host_head[q]].phase = host_phase[q];
            host_phase[q] ^= (host_head[q] == cq_size[q]);
            host_head[q] = advance(host_head[q], cq_size[q]);
            if (consume_limit[q] > 0) consume_limit[q]--;
          end else if (host_entry[q][host_head[q]].phase == host_phase[q]) begin
            hal_cqe_t got;
            expect_t  e;
            got = host_entry[q][host_head[q]];
            if (!host_unread[q][host_head[q]]) fail("entry with new phase that was never written");
            if (expected[q].size() == 0) begin
              fail($sformatf("cq %0d has an entry nobody expects", q));
            end else begin
              e = expected[q].pop_front();
              if (got.cid != e.cid || got.sqid != e.sqid || got.status != e.status ||
                  got.dw0 != e.dw0 || got.dw1 != '0)
                fail($sformatf(
                     "cq %0d slot %0d: entry cid %h sqid %0d, expected cid %h sqid %0d",
                     q,
                     host_head[q],
                     got.cid,
                     got.sqid,
                     e.cid,
                     e.sqid
                     ));
              // the head reported lies between the heads at acceptance and at the write
              if ((host_write_head[q][host_head[q]] - e.sq_head_full < MaxEntries && distance(
                      e.sq_head, qptr_t'(got.sqhd)
                  ) > host_write_head[q][host_head[q]] - e.sq_head_full) ||
                      got.sqhd[15:QPTR_W] != '0)
                fail($sformatf(
                     "sq head %0d outside the landed range from %0d over %0d (tag %0d sq %0d)",
                     got.sqhd,
                     e.sq_head,
                     host_write_head[q][host_head[q]] - e.sq_head_full,
                     e.tag,
                     e.sq
                     ));
            end
            host_unread[q][host_head[q]] = 1'b0;
            host_phase[q] ^= (host_head[q] == cq_size[q]);
            host_head[q] = advance(host_head[q], cq_size[q]);
            if (consume_limit[q] > 0) consume_limit[q]--;
          end else if (irq_driven[q]) begin
            // the service routine ends at the first entry with the old phase
            service[q] = 1'b0;
            if (host_rung[q] != host_head[q]) force_db_cq = q;
          end
        end
      end
      if (db_script_at.size() != 0 && db_script_at[0] <= cycle) fail("doorbell script fell behind");
      if (db_script_at.size() != 0 && db_script_at[0] == cycle + 1) begin
        void'(db_script_at.pop_front());
        db_now = 1'b1;
        db_cq = db_script_cq.pop_front();
        db_value = host_head[db_cq];
        host_rung[db_cq] = host_head[db_cq];
        db_land_cycle = cycle + 1;
      end
      for (int q = 0; q < NumCq; q++) begin
        if (!db_now && host_rung[q] != host_head[q] && (chance(
                ring_percent[q]
            ) || force_db_cq == q)) begin
          db_now = 1'b1;
          db_cq = q;
          db_value = host_head[q];
          host_rung[q] = host_head[q];
          if (force_db_cq == q) force_db_cq = -1;
        end
      end

      // back-pressure
      wr_req_ready <= chance(req_ready_percent);
      wr_beat_ready <= chance(beat_ready_percent);
      irq_ready <= chance(irq_ready_percent);

      if (cycle > watchdog) $fatal(1, "watchdog: test %s did not finish", test_name);
    end
  end

  // post latency of cqs that are not full, for the no-blocking check
  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready && post_bound > 0) begin
      int k;
      k = int'((wr_req.addr - HostBase) / CqStride);
      if (k != 0 && cycle - accept_cycle[tag_t'(wr_req.cookie)] > post_bound)
        fail($sformatf(
             "cq %0d entry waited %0d cycles behind a full cq",
             k,
             cycle - accept_cycle[tag_t'(wr_req.cookie)]
             ));
    end
  end

  task automatic defaults();
    for (int k = 0; k < NumCq; k++) begin
      cq_size[k] = qptr_t'(63);
      consume_percent[k] = 50;
      ring_percent[k] = 30;
    end
    for (int s = 0; s < NumSq; s++) sq_weight[s] = 1;
    cpl_gap_percent = 30;
    req_ready_percent = 70;
    beat_ready_percent = 70;
    irq_ready_percent = 70;
    latency_min = 5;
    latency_max = 60;
    error_percent = 0;
    error_cq = 1;
    post_bound = 0;
  endtask

  task automatic reset_cq_model(int k);
    q_tail[k] = '0;
    write_slot[k] = '0;
    q_head[k] = '0;
    q_phase[k] = 1'b1;
    host_head[k] = '0;
    host_rung[k] = '0;
    host_phase[k] = 1'b1;
    for (int i = 0; i < MaxEntries; i++) begin
      hole[k][i] = 1'b0;
      host_entry[k][i] = '0;
      host_unread[k][i] = 1'b0;
    end
    expected[k].delete();
  endtask

  task automatic issue(int count, int only_sq = -1);
    int total;
    total = 0;
    for (int s = 0; s < NumSq; s++) total += sq_weight[s];
    for (int i = 0; i < count; i++) begin
      int s;
      if (only_sq >= 0) begin
        s = only_sq;
      end else begin
        int pick;
        pick = $urandom % total;
        s = 0;
        while (pick >= sq_weight[s]) begin
          pick -= sq_weight[s];
          s++;
        end
      end
      to_issue.push_back(s);
    end
  endtask

  function automatic int expected_total();
    int n;
    n = 0;
    for (int k = 0; k < NumCq; k++) n += expected[k].size();
    return n;
  endfunction

  function automatic int held_total();
    return held_all;
  endfunction

  task automatic drain_all();
    while (to_issue.size() != 0 || cpl_valid || expected_total() != 0 || held_total() != 0 ||
           pending.size() != 0) begin
      @(negedge clk);
    end
    repeat (100) @(negedge clk);
  endtask

  task automatic check_interrupts();
    for (int k = 0; k < NumCq; k++) begin
      if (irq_seen[k] != ok_count[k])
        fail(
            $sformatf(
            "cq %0d: %0d interrupt events for %0d acknowledged entries", k, irq_seen[k], ok_count[k]
            ));
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // tests

  task automatic test_basic();
    issue(3000);
    drain_all();
    check_interrupts();
  endtask

  task automatic test_shared_fill();
    // four sqs of one function share a cq of eight entries that the host reads slowly
    cq_size[0] = qptr_t'(7);
    reset_cq_model(0);
    sq_cq[1] = 0;
    sq_cq[2] = 0;
    sq_cq[3] = 0;
    sq_weight[0] = 4;
    sq_weight[1] = 4;
    sq_weight[2] = 4;
    sq_weight[3] = 4;
    consume_percent[0] = 4;
    ring_percent[0] = 20;
    issue(2000);
    drain_all();
    check_interrupts();
  endtask

  task automatic test_full_no_block();
    // cq 0 stays full for a while; every other cq keeps posting within the bound
    cq_size[0] = qptr_t'(3);
    reset_cq_model(0);
    for (int k = 1; k < NumCq; k++) begin
      consume_percent[k] = 100;
      ring_percent[k] = 100;
    end
    consume_percent[0] = 0;
    req_ready_percent = 100;
    beat_ready_percent = 100;
    cpl_gap_percent = 50;
    post_bound = 40;
    sq_weight[0] = 6;
    issue(1000);
    wait_cycles(6000);
    post_bound = 0;
    consume_percent[0] = 60;
    drain_all();
    check_interrupts();
  endtask

  task automatic test_back_to_back();
    longint start;
    longint stop;
    cq_size[0] = qptr_t'(1023);
    reset_cq_model(0);
    cpl_gap_percent = 0;
    req_ready_percent = 100;
    beat_ready_percent = 100;
    irq_ready_percent = 100;
    consume_percent[0] = 100;
    ring_percent[0] = 50;
    latency_min = 20;
    latency_max = 20;
    wait_cycles(2);
    start = cycle;
    issue(1000, 0);
    while (to_issue.size() != 0 || cpl_valid) @(negedge clk);
    stop = cycle;
    if (stop - start > 2100)
      fail($sformatf("1000 completions to one cq took %0d cycles", stop - start));
    $display("back_to_back: 1000 completions accepted in %0d cycles", stop - start);
    drain_all();
    check_interrupts();
  endtask

  // scripted stimulus: a completion taken in cycle at, a head doorbell landing in cycle at
  task automatic schedule(int sq, longint at);
    script_at.push_back(at);
    script_sq.push_back(sq);
  endtask

  task automatic ring_at(int k, longint at);
    db_script_at.push_back(at);
    db_script_cq.push_back(k);
  endtask

  // the tag of the next scripted completion that was taken
  task automatic next_script_tag(output tag_t t);
    longint start;
    start = cycle;
    while (script_tags.size() == 0) begin
      @(negedge clk);
      if (cycle - start > 200) $fatal(1, "scripted completion never taken");
    end
    t = script_tags.pop_front();
  endtask

  task automatic wait_acked(int k, int count, string what);
    longint start;
    start = cycle;
    while (ok_count[k] < count) begin
      @(negedge clk);
      if (cycle - start > 300) begin
        fail($sformatf(
             "%s: cq %0d has %0d acknowledged entries, expected %0d", what, k, ok_count[k], count));
        break;
      end
    end
  endtask

  task automatic wait_consumed(int k, string what);
    longint start;
    start = cycle;
    while (consume_limit[k] > 0) begin
      @(negedge clk);
      if (cycle - start > 100) begin
        fail($sformatf("%s: host could not read cq %0d", what, k));
        break;
      end
    end
  endtask

  // every completion posted, answered and read by the host, within limit cycles
  task automatic settle(int limit, string what);
    longint start;
    start = cycle;
    while (to_issue.size() != 0 || script_at.size() != 0 || cpl_valid || expected_total() != 0 ||
           held_total() != 0 || pending.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: not settled after %0d cycles", what, limit));
        break;
      end
    end
  endtask

  task automatic directed_defaults();
    cpl_gap_percent = 0;
    req_ready_percent = 100;
    beat_ready_percent = 100;
    irq_ready_percent = 100;
    latency_min = 2;
    latency_max = 2;
  endtask

  task automatic check_script_timing();
    if (late_accepts != 0)
      fail($sformatf("%0d scripted completions were not taken in their cycle", late_accepts));
  endtask

  task automatic test_post_gap_of_one();
    // three completions to one cq of five entries with every pair of gaps from 0 to 3 cycles.
    // gaps 0 and 1 make the third read its tail in the cycle the second is written.
    int reads_before;
    cq_size[0] = qptr_t'(4);
    reset_cq_model(0);
    directed_defaults();
    consume_percent[0] = 100;
    ring_percent[0] = 100;
    reads_before = rd_on_write;
    for (int first = 0; first < 4; first++) begin
      for (int second = 0; second < 4; second++) begin
        longint at;
        at = cycle + 4;
        schedule(0, at);
        schedule(0, at + 1 + first);
        schedule(0, at + 2 + first + second);
        settle(300, $sformatf("gaps %0d and %0d", first, second));
        script_tags.delete();
      end
    end
    check_script_timing();
    if (rd_on_write == reads_before) fail("no cq read met a tail write to the same cq");
    $display("post_gap_of_one: %0d reads in the cycle of a tail write", rd_on_write - reads_before);
    drain_all();
    check_interrupts();
  endtask

  task automatic test_park_order();
    // a cq of four holds three entries and the host has read one. d and e come
    // back to back, and the head doorbell lands at every offset around them.
    int hits;
    cq_size[0] = qptr_t'(3);
    reset_cq_model(0);
    directed_defaults();
    ring_percent[0] = 0;
    consume_percent[0] = 100;
    hits = 0;
    for (int offset = 0; offset < 7; offset++) begin
      longint at;
      tag_t d;
      tag_t e;
      int acked_before;
      consume_limit[0] = 0;
      acked_before = ok_count[0];
      for (int i = 0; i < 3; i++) schedule(0, cycle + 3 + i);
      wait_acked(0, acked_before + 3, "park_order fill");
      script_tags.delete();
      consume_limit[0] = 1;
      wait_consumed(0, "park_order");
      at = cycle + 4;
      schedule(0, at);
      schedule(0, at + 1);
      ring_at(0, at + offset);
      next_script_tag(d);
      next_script_tag(e);
      wait_cycles(60);
      if (first_read_full[d] && !first_read_full[e]) hits++;
      if (req_cycle[d] < 0) fail($sformatf("offset %0d: d not posted after the doorbell", offset));
      if (req_cycle[e] >= 0)
        fail($sformatf("offset %0d: e posted into a cq that only had room for d", offset));
      consume_limit[0] = -1;
      ring_percent[0]  = 100;
      settle(400, $sformatf("park_order offset %0d", offset));
      ring_percent[0] = 0;
    end
    check_script_timing();
    if (hits == 0) fail("no offset had d find the cq full and e find room");
    $display("park_order: %0d offsets with d full and e not", hits);
    drain_all();
    check_interrupts();
  endtask

  task automatic test_head_db_park();
    // a cq of four holds three entries that the host has read without ringing.
    // a completion comes, and the head doorbell lands at every offset from two
    // cycles before it to eight after, across its head read and its park.
    bit seen_offset[int];
    cq_size[0] = qptr_t'(3);
    reset_cq_model(0);
    directed_defaults();
    ring_percent[0] = 0;
    consume_percent[0] = 100;
    for (int offset = -2; offset <= 8; offset++) begin
      longint at;
      tag_t x;
      int acked_before;
      consume_limit[0] = 0;
      acked_before = ok_count[0];
      for (int i = 0; i < 3; i++) schedule(0, cycle + 3 + i);
      wait_acked(0, acked_before + 3, "head_db_park fill");
      script_tags.delete();
      consume_limit[0] = 3;
      wait_consumed(0, "head_db_park");
      at = cycle + 6;
      schedule(0, at);
      ring_at(0, at + offset);
      next_script_tag(x);
      while (req_cycle[x] < 0) begin
        @(negedge clk);
        if (cycle - (at + offset) > 200) begin
          fail($sformatf("offset %0d: parked entry not posted after the head doorbell", offset));
          break;
        end
      end
      seen_offset[int'(db_land_cycle-first_read_cycle[x])] = 1'b1;
      $display(
          "head_db_park: doorbell %0d cycles after the head read, %s, entry issued %0d cycles after it",
          db_land_cycle - first_read_cycle[x], first_read_full[x] ? "parked" : "not parked",
          req_cycle[x] - db_land_cycle);
      consume_limit[0] = -1;
      ring_percent[0]  = 100;
      settle(400, $sformatf("head_db_park offset %0d", offset));
      ring_percent[0] = 0;
    end
    check_script_timing();
    for (int o = -1; o <= 3; o++) begin
      if (!seen_offset.exists(o))
        fail($sformatf("no doorbell landed %0d cycles after the head read", o));
    end
    drain_all();
    check_interrupts();
  endtask

  task automatic test_drain_finds_full();
    // a cq of two entries. two completions park on it while it is full, and
    // one entry is freed: exactly one is posted, the other waits for the next
    // doorbell. then the second completion comes at every offset around the
    // drain of the first.
    bit hit;
    cq_size[0] = qptr_t'(1);
    reset_cq_model(0);
    directed_defaults();
    ring_percent[0] = 0;
    consume_percent[0] = 100;
    hit = 1'b0;
    for (int offset = -3; offset <= 8; offset++) begin
      longint at;
      tag_t held_entry;
      tag_t b;
      tag_t c;
      int acked_before;
      int posted_before;
      consume_limit[0] = 0;
      acked_before = ok_count[0];
      schedule(0, cycle + 3);
      next_script_tag(held_entry);
      wait_acked(0, acked_before + 1, "drain_finds_full fill");
      posted_before = posted_cq[0];
      schedule(0, cycle + 3);
      next_script_tag(b);
      wait_cycles(20);
      if (req_cycle[b] >= 0) fail($sformatf("offset %0d: b posted into a full cq", offset));
      consume_limit[0] = 1;
      wait_consumed(0, "drain_finds_full");
      at = cycle + 4;
      ring_at(0, at);
      schedule(0, at + offset);
      next_script_tag(c);
      wait_cycles(60);
      if (posted_cq[0] != posted_before + 1)
        fail($sformatf(
             "offset %0d: %0d entries posted on one free slot", offset, posted_cq[0] - posted_before
             ));
      if (req_cycle[b] < 0) fail($sformatf("offset %0d: b not posted", offset));
      if (req_cycle[c] >= 0) fail($sformatf("offset %0d: c posted into a full cq", offset));
      if (read_count[b] > 1 && first_read_cycle[c] >= last_read_cycle[b] - 1 &&
          first_read_cycle[c] <= last_read_cycle[b] + 3)
        hit = 1'b1;
      // c waits for the next doorbell and is then posted once
      consume_limit[0] = 1;
      wait_consumed(0, "drain_finds_full second");
      wait_cycles(30);
      if (req_cycle[c] >= 0) fail($sformatf("offset %0d: c posted before its doorbell", offset));
      ring_at(0, cycle + 3);
      wait_cycles(60);
      if (req_cycle[c] < 0) fail($sformatf("offset %0d: c not posted after the doorbell", offset));
      if (posted_cq[0] != posted_before + 2)
        fail($sformatf(
             "offset %0d: %0d entries posted for two completions",
             offset,
             posted_cq[0] - posted_before
             ));
      consume_limit[0] = -1;
      ring_percent[0]  = 100;
      settle(400, $sformatf("drain_finds_full offset %0d", offset));
      ring_percent[0] = 0;
    end
    check_script_timing();
    if (!hit) fail("no completion was read while the drain ahead of it was in flight");
    drain_all();
    check_interrupts();
  endtask

  task automatic test_irq_after_write_ack();
    // an interrupt-driven host on cq 0. back-to-back entries get write
    // latencies that make later entries answer first.
    int latencies[6][3] = '{
        '{40, 5, 0},
        '{5, 40, 0},
        '{20, 20, 0},
        '{30, 1, 0},
        '{50, 30, 2},
        '{1, 60, 30}
    };
    int counts[6] = '{2, 2, 2, 2, 3, 3};
    cq_size[0] = qptr_t'(7);
    reset_cq_model(0);
    directed_defaults();
    ring_percent[0] = 0;
    irq_driven[0]   = 1'b1;
    for (int round = 0; round < 6; round++) begin
      longint at;
      at = cycle + 4;
      for (int i = 0; i < counts[round]; i++) begin
        latency_script.push_back(latencies[round][i]);
        schedule(0, at + i);
      end
      settle(400, $sformatf("irq_after_write_ack round %0d", round));
      script_tags.delete();
      if (latency_script.size() != 0) fail("entry writes fewer than scripted");
    end
    check_script_timing();
    irq_driven[0] = 1'b0;
    drain_all();
    check_interrupts();
  endtask

  task automatic test_bme_retire();
    // a slow dma keeps entries queued, so a clear finds some to retire
    sq_weight[2] = 3;
    sq_weight[4] = 3;
    req_ready_percent = 30;
    latency_min = 20;
    latency_max = 200;
    issue(2500);
    wait_cycles(1500);
    pcie_bme[1] <= 1'b0;
    pcie_bme[3] <= 1'b0;
    wait_cycles(700);
    pcie_bme[1] <= 1'b1;
    wait_cycles(300);
    pcie_bme[3] <= 1'b1;
    wait_cycles(500);
    pcie_bme[1] <= 1'b0;
    wait_cycles(3);
    pcie_bme[1] <= 1'b1;
    drain_all();
    if (rewrites == 0) fail("no entry was retired and rewritten");
    $display("bme_retire: %0d entries rewritten", rewrites);
    check_interrupts();
  endtask

  task automatic test_bme_rewrite_order();
    // three entries of cq 1 wait at the dma when bus master enable of
    // function 1 is cleared, and the first is retired. two more completions of
    // the cq come at every offset around its return and must reach the host
    // after the three.
    int rewrites_before;
    int round_start;
    directed_defaults();
    consume_percent[1] = 100;
    ring_percent[1] = 100;
    rewrites_before = rewrites;
    for (int offset = -3; offset < 8; offset++) begin
      longint at;
      round_start = rewrites;
      req_ready_percent = 0;
      at = cycle + 4;
      schedule(2, at);
      schedule(2, at + 1);
      schedule(2, at + 2);
      wait_cycles(14);
      pcie_bme[1] <= 1'b0;
      wait_cycles(2);
      req_ready_percent = 100;
      wait_cycles(30);
      at = cycle + 6;
      schedule(2, at + longint'(offset));
      schedule(2, at + longint'(offset) + 1);
      wait_cycles(6);
      pcie_bme[1] <= 1'b1;
      settle(600, $sformatf("offset %0d", offset));
      script_tags.delete();
      if (rewrites == round_start) fail($sformatf("offset %0d: no entry was retired", offset));
    end
    $display("bme_rewrite_order: %0d entries rewritten, %0d out of order",
             rewrites - rewrites_before, order_faults);
    drain_all();
    check_interrupts();
  endtask

  task automatic test_bme_short_clear();
    // bus master enable of function 1 or 3 is cleared for 1, 2, 3 or 5 cycles
    // at random points while both keep their cqs busy
    int lengths[4] = '{1, 2, 3, 5};
    int clears[4] = '{0, 0, 0, 0};
    sq_weight[2] = 4;
    sq_weight[4] = 3;
    sq_weight[5] = 3;
    cq_size[1] = qptr_t'(15);
    reset_cq_model(1);
    cpl_gap_percent = 10;
    req_ready_percent = 80;
    beat_ready_percent = 60;
    latency_min = 5;
    latency_max = 80;
    issue(4000);
    while (to_issue.size() > 200) begin
      int pick;
      int f;
      wait_cycles($urandom_range(5, 40));
      pick = $urandom_range(0, 3);
      f = chance(50) ? 1 : 3;
      pcie_bme[f] <= 1'b0;
      wait_cycles(lengths[pick]);
      pcie_bme[f] <= 1'b1;
      clears[pick]++;
    end
    drain_all();
    if (rewrites == 0) fail("no entry was retired and rewritten");
    for (int i = 0; i < 4; i++) begin
      if (clears[i] == 0) fail($sformatf("no clear of %0d cycles", lengths[i]));
    end
    $display("bme_short_clear: %0d, %0d, %0d and %0d clears of 1, 2, 3 and 5 cycles, %0d entries rewritten",
             clears[0], clears[1], clears[2], clears[3], rewrites);
    check_interrupts();
  endtask

  task automatic test_quiesce();
    // function 2 parks entries behind a slow cq and has writes retired when
    // its reset starts; every tag it holds must come back without a post
    cq_size[2] = qptr_t'(7);
    reset_cq_model(2);
    consume_percent[2] = 3;
    sq_weight[3] = 4;
    latency_min = 20;
    latency_max = 120;
    issue(3000);
    wait_cycles(2000);
    pcie_bme[2] <= 1'b0;
    wait_cycles(100);
    fn_quiesce[2] <= 1'b1;
    late_completions = 1'b1;
    cq_dead[2] = 1'b1;
    cq_dead[5] = 1'b1;
    wait_cycles(1);
    expected[2].delete();
    expected[5].delete();
    wait_cycles(50);
    pcie_bme[2] <= 1'b1;
    wait_cycles(250);
    late_completions = 1'b0;
    wait_cycles(1000);
    while (held_count[2] != 0) @(negedge clk);
    wait_cycles(5);
    fn_clear[2] <= 1'b1;
    wait_cycles(1);
    fn_clear[2]   <= 1'b0;
    fn_quiesce[2] <= 1'b0;
    reset_cq_model(2);
    reset_cq_model(5);
    irq_credit[2] = 0;
    irq_credit[5] = 0;
    cq_dead[2] = 1'b0;
    cq_dead[5] = 1'b0;
    consume_percent[2] = 50;
    issue(1000);
    drain_all();
    if (dropped == 0) fail("no completion was dropped by the reset");
    $display("quiesce: %0d tags freed without a post", dropped);
    for (int k = 0; k < NumCq; k++) begin
      if (k != 2 && k != 5 && irq_seen[k] != ok_count[k]) fail("interrupt count differs");
    end
  endtask

  task automatic test_write_error();
    error_cq = 1;
    error_percent = 2;
    issue(1500);
    wait_cycles(3000);
    error_percent = 0;
    drain_all();
    if (fatal_seen == 0) fail("no fatal event after a write error");
    $display("write_error: %0d fatal events", fatal_seen);
  endtask

  task automatic test_stress();
    for (int k = 0; k < NumCq; k++) begin
      cq_size[k] = qptr_t'($urandom_range(2, 40));
      reset_cq_model(k);
      consume_percent[k] = $urandom_range(5, 80);
      ring_percent[k] = $urandom_range(5, 80);
    end
    irq_ready_percent = 30;
    latency_max = 150;
    issue(5000);
    for (int i = 0; i < 8; i++) begin
      wait_cycles($urandom_range(500, 1500));
      pcie_bme[3] <= 1'b0;
      wait_cycles($urandom_range(1, 300));
      pcie_bme[3] <= 1'b1;
    end
    drain_all();
    check_interrupts();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watchdog = 400000;
    errors   = 0;
    defaults();
    for (int k = 0; k < NumCq; k++) begin
      reset_cq_model(k);
      irq_credit[k] = 0;
      irq_seen[k] = 0;
      ok_count[k] = 0;
      cq_dead[k] = 1'b0;
      consume_limit[k] = -1;
      irq_driven[k] = 1'b0;
      service[k] = 1'b0;
      posted_cq[k] = 0;
    end
    for (int s = 0; s < NumSq; s++) begin
      sq_head[s] = qptr_t'($urandom);
      sq_head_full[s] = 0;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      held[t] = 1'b0;
      acked[t] = 1'b0;
      writing[t] = 1'b0;
      retired[t] = 1'b0;
      scripted[t] = 1'b0;
      read_count[t] = 0;
      req_cycle[t] = -1;
    end
    late_accepts = 0;
    order_check = 1'b1;
    order_faults = 0;
    rd_on_write = 0;
    db_land_cycle = -1;
    ctx_tag = '0;
    for (int f = 0; f < NUM_FN; f++) held_count[f] = 0;
    held_all = 0;
    late_completions = 1'b0;
    dropped = 0;
    issued = 0;
    posted = 0;
    rewrites = 0;
    fatal_seen = 0;
    force_db_cq = -1;
    db_now = 1'b0;
    db_cq = 0;
    db_value = '0;
    rst_n = 1'b0;
    cpl_valid = 1'b0;
    cpl = '0;
    ctx = '0;
    cq_rd_state = '0;
    sqhd_rd_head = '0;
    cq_head_db_valid = 1'b0;
    cq_head_db_idx = '0;
    cq_space = '0;
    wr_req_ready = 1'b0;
    wr_beat_ready = 1'b0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    irq_ready = 1'b0;
    pcie_bme = '1;
    fn_quiesce = '0;
    fn_clear = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "basic": test_basic();
      "shared_fill": test_shared_fill();
      "full_no_block": test_full_no_block();
      "back_to_back": test_back_to_back();
      "head_db_park": test_head_db_park();
      "post_gap_of_one": test_post_gap_of_one();
      "park_order": test_park_order();
      "drain_finds_full": test_drain_finds_full();
      "irq_after_write_ack": test_irq_after_write_ack();
      "bme_retire": test_bme_retire();
      "bme_rewrite_order": test_bme_rewrite_order();
      "bme_short_clear": test_bme_short_clear();
      "quiesce": test_quiesce();
      "write_error": test_write_error();
      "stress": test_stress();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("test %s: %0d completions, %0d posts", test_name, issued, posted);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "test %s failed with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
