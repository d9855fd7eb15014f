module tb_hal_msix;
  import hal_pkg::*;

  localparam int TickCycles = 360;

  typedef struct {
    longint cycle;
    haddr_t addr;
    logic [31:0] data;
    vec_t vector;
    fn_t fn;
  } message_t;

  logic clk;
  logic rst_n;

  logic bar_req_valid;
  logic bar_req_ready;
  hal_msix_bar_req_t bar_req;
  logic bar_rsp_valid;
  logic [31:0] bar_rsp_rdata;
  logic irq_valid;
  logic irq_ready;
  hal_irq_event_t irq;
  hal_grant_t [NUM_FN-1:0] grant;
  hal_coalesce_t [NUM_FN-1:0] coalesce;
  logic [NUM_VECTORS-1:0] vector_cd;
  logic us_tick;
  logic [NUM_FN-1:0] msix_en;
  logic [NUM_FN-1:0] msix_fmask;
  logic [NUM_FN-1:0] bme;
  logic [NUM_FN-1:0] fn_clear;
  logic [NUM_FN-1:0] fn_flr;
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0] fn_busy;
  logic wr_req_valid;
  logic wr_req_ready;
  hal_dma_wr_req_t wr_req;
  logic wr_beat_valid;
  logic wr_beat_ready;
  hal_dma_wr_beat_t wr_beat;
  logic wr_rsp_valid;
  hal_dma_wr_rsp_t wr_rsp;
  logic evt_valid;
  logic evt_ready;
  hal_event_t evt;

  hal_msix dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bar_req_valid_i  (bar_req_valid),
      .bar_req_ready_o  (bar_req_ready),
      .bar_req_i        (bar_req),
      .bar_rsp_valid_o  (bar_rsp_valid),
      .bar_rsp_rdata_o  (bar_rsp_rdata),
      .irq_valid_i      (irq_valid),
      .irq_ready_o      (irq_ready),
      .irq_i            (irq),
      .grant_i          (grant),
      .coalesce_i       (coalesce),
      .vector_cd_i      (vector_cd),
      .us_tick_i        (us_tick),
      .pcie_msix_en_i   (msix_en),
      .pcie_msix_fmask_i(msix_fmask),
      .pcie_bme_i       (bme),
      .fn_clear_i       (fn_clear),
      .fn_flr_i         (fn_flr),
      .fn_quiesce_i     (fn_quiesce),
      .fn_busy_o        (fn_busy),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_ready_i   (wr_req_ready),
      .wr_req_o         (wr_req),
      .wr_beat_valid_o  (wr_beat_valid),
      .wr_beat_ready_i  (wr_beat_ready),
      .wr_beat_o        (wr_beat),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_i         (wr_rsp),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready),
      .evt_o            (evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  string test_name;
  int seed;
  longint cycle;
  int errors;
  int req_ready_percent;
  bit error_next;
  bit request_waiting;
  hal_irq_event_t events[$];
  hal_dma_wr_req_t requests[$];
  message_t messages[$];
  int responses_due[$];
  hal_dma_wr_rsp_t responses[$];
  hal_event_t fw_events[$];

  task automatic fail(string message);
    $error("[%0d] %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // expected table contents of a global vector
  function automatic haddr_t vector_address(int v);
    return 64'h0000_0001_FEE0_0000 + 64'(v) * 64'h40 + 64'(v % 4) * 4;
  endfunction

  function automatic logic [31:0] vector_data(int v);
    return 32'hA500_0000 + 32'(v);
  endfunction

  // the model of the dma, the tick and the event source
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle   <= cycle + 1;
      us_tick <= (cycle % TickCycles) == TickCycles - 1;

      if (irq_valid && irq_ready) void'(events.pop_front());
      irq_valid <= 1'b0;
      if (events.size() != 0 && !(irq_valid && irq_ready && events.size() == 0)) begin
        irq_valid <= 1'b1;
        irq <= events[0];
      end

      // a request first shown while its function is in reset is a message the reset should drop
      if (wr_req_valid && !request_waiting && fn_quiesce[wr_req.fn])
        fail($sformatf("message of vector %0d offered during a reset", wr_req.cookie[VEC_W-1:0]));
      request_waiting <= wr_req_valid && !wr_req_ready;
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.length != CHUNK_LEN_W'(4)) fail("message is not 4 bytes");
        if (wr_req.addr[1:0] != 2'b00) fail("message address not dword aligned");
        requests.push_back(wr_req);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        hal_dma_wr_req_t r;
        message_t m;
        hal_dma_wr_rsp_t rsp;
        r = requests.pop_front();
        m.cycle = cycle;
        m.addr = r.addr;
        m.data = wr_beat.data[32*r.addr[5:2]+:32];
        m.vector = vec_t'(r.cookie[VEC_W-1:0]);
        m.fn = r.fn;
        rsp.cookie = r.cookie;
        if (!bme[r.fn] || fn_quiesce[r.fn]) begin
          rsp.resp = DMA_RETIRED;
        end else if (error_next) begin
          rsp.resp   = DMA_ERROR;
          error_next = 1'b0;
        end else begin
          rsp.resp = DMA_OK;
          messages.push_back(m);
        end
        responses.push_back(rsp);
        responses_due.push_back(int'(cycle) + 10);
      end
      wr_rsp_valid <= 1'b0;
      if (responses.size() != 0 && responses_due[0] <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp <= responses.pop_front();
        void'(responses_due.pop_front());
      end
      if (evt_valid && evt_ready) fw_events.push_back(evt);

      wr_req_ready <= chance(req_ready_percent);
      wr_beat_ready <= chance(80);
      evt_ready <= chance(50);
    end
  end

  task automatic bar(input bit write, input int fn, input int offset, input logic [31:0] wdata,
                     input logic [3:0] wstrb, output logic [31:0] rdata);
    @(negedge clk);
    bar_req_valid = 1'b1;
    bar_req = '{
        write: write,
        fn: fn_t'(fn),
        offset: BAR_OFF_W'(offset),
        wdata: wdata,
        wstrb: wstrb
    };
    @(posedge clk);
    while (!bar_req_ready) @(posedge clk);
    @(negedge clk);
    bar_req_valid = 1'b0;
    while (!bar_rsp_valid) @(posedge clk);
    rdata = bar_rsp_rdata;
    @(negedge clk);
  endtask

  task automatic bar_write(int fn, int offset, logic [31:0] wdata, logic [3:0] wstrb = 4'hF);
    logic [31:0] unused;
    bar(1'b1, fn, offset, wdata, wstrb, unused);
  endtask

  task automatic bar_read(int fn, int offset, output logic [31:0] rdata);
    bar(1'b0, fn, offset, '0, '0, rdata);
  endtask

  task automatic check_read(int fn, int offset, logic [31:0] expected, string what);
    logic [31:0] value;
    bar_read(fn, offset, value);
    if (value !== expected) fail($sformatf("%s: read %h, expected %h", what, value, expected));
  endtask

  // program function f's local vector v, unmasked or not
  task automatic set_entry(int fn, int v, bit masked);
    int global_vector;
    haddr_t a;
    global_vector = int'(grant[fn].vec_base) + v;
    a = vector_address(global_vector);
    bar_write(fn, 'h2000 + 16 * v, a[31:0]);
    bar_write(fn, 'h2000 + 16 * v + 4, a[63:32]);
    bar_write(fn, 'h2000 + 16 * v + 8, vector_data(global_vector));
    bar_write(fn, 'h2000 + 16 * v + 12, 32'(masked));
  endtask

  task automatic event_on(int fn, int v, bit admin = 1'b0, bit ien = 1'b1);
    hal_irq_event_t e;
    e.fn = fn_t'(fn);
    e.cqidx = admin ? qidx_t'(ADMIN_QIDX_BASE + fn) : qidx_t'(7);
    e.vector = vec_t'(int'(grant[fn].vec_base) + v);
    e.ien = ien;
    e.admin = admin;
    @(negedge clk);
    events.push_back(e);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // exactly count messages for this vector arrive within the window, checked
  task automatic expect_messages(int fn, int v, int count, int window, string what);
    int global_vector;
    int seen;
    global_vector = int'(grant[fn].vec_base) + v;
    wait_cycles(window);
    seen = 0;
    while (messages.size() != 0) begin
      message_t m;
      m = messages.pop_front();
      if (int'(m.vector) != global_vector) begin
        fail($sformatf("%s: message for vector %0d", what, m.vector));
      end else begin
        if (m.addr != vector_address(global_vector) || m.data != vector_data(global_vector))
          fail($sformatf("%s: message to %h data %h", what, m.addr, m.data));
        if (m.fn != fn_t'(fn)) fail($sformatf("%s: message of function %0d", what, m.fn));
        seen++;
      end
    end
    if (seen != count) fail($sformatf("%s: %0d messages, expected %0d", what, seen, count));
  endtask

  task automatic check_pending(int fn, int v, bit expected, string what);
    logic [31:0] value;
    bar_read(fn, 'h3800 + 4 * (v / 32), value);
    if (value[v%32] !== expected)
      fail($sformatf("%s: pending bit %0d reads %0b", what, v, value[v%32]));
  endtask

  // tests

  task automatic test_bar_table();
    logic [31:0] value;
    // every mask bit is set after reset, and the pba is clear
    for (int v = 0; v < 40; v++) check_read(1, 'h2000 + 16 * v + 12, 32'h1, "mask after reset");
    check_read(1, 'h3800, '0, "pba after reset");
    for (int v = 0; v < 40; v++) set_entry(1, v, v % 2);
    for (int v = 0; v < 40; v++) begin
      haddr_t a;
      a = vector_address(10 + v);
      check_read(1, 'h2000 + 16 * v, a[31:0], "address low");
      check_read(1, 'h2000 + 16 * v + 4, a[63:32], "address high");
      check_read(1, 'h2000 + 16 * v + 8, vector_data(10 + v), "data");
      check_read(1, 'h2000 + 16 * v + 12, 32'(v % 2), "vector control");
    end
    // byte strobes
    bar_write(1, 'h2000 + 16 * 3 + 8, 32'h1122_3344, 4'b0101);
    check_read(1, 'h2000 + 16 * 3 + 8, (vector_data(13) & 32'hFF00_FF00) | 32'h0022_0044,
               "strobes");
    // beyond the grant: reads 0, writes ignored, and no other vector changes
    bar_write(1, 'h2000 + 16 * 40 + 8, 32'hDEAD_BEEF);
    bar_write(1, 'h2000 + 16 * 40 + 12, 32'h0);
    check_read(1, 'h2000 + 16 * 40 + 8, '0, "entry beyond the grant");
    check_read(1, 'h2000 + 16 * 40 + 12, '0, "control beyond the grant");
    check_read(2, 'h2000 + 8, '0, "next function's first data");
    check_read(2, 'h2000 + 12, 32'h1, "next function's first mask");
    check_read(0, 'h2000 + 16 * 8 + 8, '0, "function 0 beyond its grant");
    // function 0 sees its own vectors 0 to 7 only
    set_entry(0, 7, 1'b0);
    check_read(0, 'h2000 + 16 * 7 + 8, vector_data(7), "function 0 data");
    check_read(1, 'h2000 + 8, vector_data(10), "function 1 vector 0 kept");
    // the pba is read only
    bar_write(1, 'h3800, 32'hFFFF_FFFF);
    check_read(1, 'h3800, '0, "pba after a write");
    check_read(1, 'h3804, '0, "pba dword 1");
    bar_read(1, 'h3808, value);
    if (value != 0) fail("pba beyond the grant");
  endtask

  task automatic test_vector_mask();
    set_entry(1, 5, 1'b1);
    event_on(1, 5, 1'b1);
    expect_messages(1, 5, 0, 200, "masked vector");
    check_pending(1, 5, 1'b1, "masked vector fired");
    bar_write(1, 'h2000 + 16 * 5 + 12, 32'h0);
    expect_messages(1, 5, 1, 200, "unmasked vector");
    check_pending(1, 5, 1'b0, "sent on unmask");
    // an unmasked vector fires at once and leaves no pending bit
    event_on(1, 5, 1'b1);
    expect_messages(1, 5, 1, 200, "unmasked event");
    check_pending(1, 5, 1'b0, "unmasked event");
    // interrupts disabled on the cq
    event_on(1, 5, 1'b1, 1'b0);
    expect_messages(1, 5, 0, 200, "interrupts disabled");
  endtask

  task automatic test_function_mask();
    set_entry(1, 33, 1'b0);
    // function mask, msi-x disable and bus master enable all hold the message
    for (int which = 0; which < 3; which++) begin
      @(negedge clk);
      case (which)
        0: msix_fmask[1] = 1'b1;
        1: msix_en[1] = 1'b0;
        default: bme[1] = 1'b0;
      endcase
      event_on(1, 33, 1'b1);
      expect_messages(1, 33, 0, 200, $sformatf("blocked by condition %0d", which));
      check_pending(1, 33, 1'b1, $sformatf("pending under condition %0d", which));
      @(negedge clk);
      msix_fmask[1] = 1'b0;
      msix_en[1] = 1'b1;
      bme[1] = 1'b1;
      expect_messages(1, 33, 1, 200, $sformatf("released from condition %0d", which));
      check_pending(1, 33, 1'b0, $sformatf("pending cleared after condition %0d", which));
    end
    // another function's state does not hold this one
    @(negedge clk);
    msix_fmask[0] = 1'b1;
    event_on(1, 33, 1'b1);
    expect_messages(1, 33, 1, 200, "other function masked");
    msix_fmask[0] = 1'b0;
  endtask

  task automatic test_coalesce_count();
    set_entry(1, 6, 1'b0);
    coalesce[1] = '{time_100us: 8'd5, threshold: 8'd7};
    for (int i = 0; i < 7; i++) event_on(1, 6);
    expect_messages(1, 6, 0, 100, "seven of eight");
    event_on(1, 6);
    expect_messages(1, 6, 1, 100, "eighth entry");
    for (int i = 0; i < 16; i++) event_on(1, 6);
    expect_messages(1, 6, 2, 100, "two groups of eight");
    // the admin cq is exempt
    event_on(1, 6, 1'b1);
    expect_messages(1, 6, 1, 100, "admin cq");
    // a vector with coalescing disabled fires at once
    vector_cd[16] = 1'b1;
    event_on(1, 6);
    expect_messages(1, 6, 1, 100, "coalescing disabled for the vector");
    vector_cd[16] = 1'b0;
    // either field zero disables coalescing
    coalesce[1]   = '{time_100us: 8'd0, threshold: 8'd7};
    event_on(1, 6);
    expect_messages(1, 6, 1, 100, "time zero");
    coalesce[1] = '{time_100us: 8'd5, threshold: 8'd0};
    event_on(1, 6);
    expect_messages(1, 6, 1, 100, "threshold zero");
  endtask

  task automatic test_coalesce_time();
    set_entry(1, 7, 1'b0);
    coalesce[1] = '{time_100us: 8'd1, threshold: 8'd200};
    for (int round = 0; round < 4; round++) begin
      longint start;
      longint fired;
      int period;
      period = 100 * (round % 2 + 1);
      coalesce[1].time_100us = 8'(round % 2 + 1);
      wait_cycles($urandom_range(0, TickCycles));
      start = cycle;
      event_on(1, 7);
      event_on(1, 7);
      while (messages.size() == 0) begin
        @(negedge clk);
        if (cycle - start > longint'(period + 5) * TickCycles) break;
      end
      fired = messages.size() != 0 ? messages[0].cycle : -1;
      expect_messages(1, 7, 1, 10, $sformatf("time round %0d", round));
      // within 2 us of the programmed time
      if (fired < start + longint'(period - 2) * TickCycles ||
          fired > start + longint'(period + 2) * TickCycles)
        fail($sformatf(
             "round %0d: fired %0d cycles after the first entry, programmed %0d us",
             round,
             fired - start,
             period
             ));
      else
        $display("coalesce_time: %0d us programmed, fired after %0d cycles", period, fired - start);
    end
  endtask

  task automatic test_retire();
    set_entry(1, 8, 1'b0);
    req_ready_percent = 0;
    event_on(1, 8, 1'b1);
    wait_cycles(20);
    @(negedge clk);
    bme[1] = 1'b0;
    wait_cycles(5);
    req_ready_percent = 100;
    expect_messages(1, 8, 0, 100, "retired message");
    check_pending(1, 8, 1'b1, "retired message pending");
    @(negedge clk);
    bme[1] = 1'b1;
    expect_messages(1, 8, 1, 100, "message sent again");
    check_pending(1, 8, 1'b0, "pending cleared after resend");
    // a message retired by a reset of the function is not sent again
    req_ready_percent = 0;
    event_on(1, 8, 1'b1);
    wait_cycles(20);
    @(negedge clk);
    fn_quiesce[1] = 1'b1;
    wait_cycles(5);
    req_ready_percent = 100;
    expect_messages(1, 8, 0, 200, "retired by reset");
    @(negedge clk);
    fn_quiesce[1] = 1'b0;
    expect_messages(1, 8, 0, 200, "not resent after a reset retire");
    check_pending(1, 8, 1'b0, "nothing owed after a reset retire");
  endtask

  task automatic test_write_error();
    set_entry(2, 1, 1'b0);
    error_next = 1'b1;
    event_on(2, 1, 1'b1);
    wait_cycles(200);
    if (fw_events.size() != 1) begin
      fail($sformatf("%0d firmware events after a failed message", fw_events.size()));
    end else begin
      hal_event_t e;
      e = fw_events.pop_front();
      if (e.kind != EVT_MSIX_WRITE_ERROR || e.fn != fn_t'(2) || e.arg0 != 16'(101))
        fail($sformatf("event kind %0d fn %0d arg0 %0d", e.kind, e.fn, e.arg0));
    end
    expect_messages(2, 1, 0, 10, "failed message");
  endtask

  task automatic test_flr();
    set_entry(1, 2, 1'b0);
    set_entry(1, 3, 1'b1);
    set_entry(0, 1, 1'b0);
    coalesce[1] = '{time_100us: 8'd5, threshold: 8'd7};
    event_on(1, 3, 1'b1);
    event_on(1, 2);
    wait_cycles(50);
    check_pending(1, 3, 1'b1, "pending before reset");
    // a controller reset keeps the masks but drops pending and coalescing state
    @(negedge clk);
    fn_clear[1] = 1'b1;
    @(negedge clk);
    fn_clear[1] = 1'b0;
    check_pending(1, 3, 1'b0, "pending after controller reset");
    check_read(1, 'h2000 + 16 * 2 + 12, 32'h0, "mask kept by controller reset");
    for (int i = 0; i < 7; i++) event_on(1, 2);
    expect_messages(1, 2, 0, 100, "count restarted");
    event_on(1, 2);
    expect_messages(1, 2, 1, 100, "count restarted, eighth entry");
    // an flr sets every mask bit of the function only
    event_on(1, 3, 1'b1);
    wait_cycles(20);
    check_pending(1, 3, 1'b1, "pending before flr");
    @(negedge clk);
    fn_clear[1] = 1'b1;
    fn_flr[1]   = 1'b1;
    @(negedge clk);
    fn_clear[1] = 1'b0;
    fn_flr[1]   = 1'b0;
    for (int v = 0; v < 40; v++) check_read(1, 'h2000 + 16 * v + 12, 32'h1, "mask after flr");
    check_pending(1, 3, 1'b0, "pending after flr");
    check_read(0, 'h2000 + 16 * 1 + 12, 32'h0, "other function's mask after flr");
    event_on(0, 1, 1'b1);
    expect_messages(0, 1, 1, 100, "other function after flr");
  endtask

  // functions reset in the same cycle are cleared one after the other
  task automatic test_flr_pair();
    set_entry(0, 1, 1'b0);
    set_entry(2, 2, 1'b0);
    set_entry(3, 5, 1'b1);
    set_entry(1, 0, 1'b0);
    event_on(3, 5, 1'b1);
    wait_cycles(20);
    check_pending(3, 5, 1'b1, "pending before flr");
    @(negedge clk);
    fn_clear[0] = 1'b1;
    fn_clear[2] = 1'b1;
    fn_clear[3] = 1'b1;
    fn_flr[0]   = 1'b1;
    fn_flr[2]   = 1'b1;
    @(negedge clk);
    fn_clear = '0;
    fn_flr   = '0;
    wait_cycles(4);
    check_read(0, 'h2000 + 16 * 1 + 12, 32'h1, "mask of function 0 after flr");
    check_read(2, 'h2000 + 16 * 2 + 12, 32'h1, "mask of function 2 after flr");
    check_read(3, 'h2000 + 16 * 5 + 12, 32'h1, "mask kept by controller reset");
    check_pending(3, 5, 1'b0, "pending after controller reset");
    check_read(1, 'h2000 + 16 * 0 + 12, 32'h0, "mask of function 1 untouched");
    event_on(1, 0, 1'b1);
    expect_messages(1, 0, 1, 100, "other function after the resets");
  endtask

  task automatic test_quiesce();
    int sent;
    set_entry(1, 2, 1'b0);
    set_entry(1, 3, 1'b1);
    set_entry(1, 4, 1'b0);
    set_entry(1, 5, 1'b0);
    set_entry(0, 1, 1'b0);
    coalesce[1] = '{time_100us: 8'd5, threshold: 8'd7};
    // vector 2 aggregates, vector 3 is masked and pending
    for (int i = 0; i < 4; i++) event_on(1, 2);
    event_on(1, 3, 1'b1);
    wait_cycles(20);
    check_pending(1, 3, 1'b1, "masked vector before the reset");
    // vectors 4 and 5 fire while the dma takes nothing, so one request is shown
    // to the dma and the other waits behind it
    req_ready_percent = 0;
    event_on(1, 4, 1'b1);
    event_on(1, 5, 1'b1);
    wait_cycles(20);
    @(negedge clk);
    fn_quiesce[1] = 1'b1;
    // events of the function in reset are dropped, other functions go on
    event_on(1, 2, 1'b1);
    event_on(0, 1, 1'b1);
    wait_cycles(5);
    req_ready_percent = 100;
    wait_cycles(100);
    sent = 0;
    while (messages.size() != 0) begin
      message_t m;
      m = messages.pop_front();
      if (m.fn == fn_t'(1))
        fail($sformatf("message of vector %0d sent during the reset", m.vector));
      else if (int'(m.vector) == 1) sent++;
    end
    if (sent != 1) fail($sformatf("%0d messages of function 0 during the reset", sent));
    check_pending(1, 3, 1'b0, "masked vector dropped by the reset");
    bar_write(1, 'h2000 + 16 * 3 + 12, 32'h0);
    expect_messages(1, 3, 0, 100, "unmasked after the reset");
    // the controller clears the function and the reset ends
    @(negedge clk);
    fn_clear[1] = 1'b1;
    @(negedge clk);
    fn_clear[1]   = 1'b0;
    fn_quiesce[1] = 1'b0;
    expect_messages(1, 4, 0, 200, "retired message after the reset");
    for (int v = 2; v < 6; v++) check_pending(1, v, 1'b0, "pending after the reset");
    // the aggregation restarted: seven entries stay quiet, the eighth fires
    for (int i = 0; i < 7; i++) event_on(1, 2);
    expect_messages(1, 2, 0, 100, "count restarted");
    event_on(1, 2);
    expect_messages(1, 2, 1, 100, "count restarted, eighth entry");
    event_on(1, 5, 1'b1);
    expect_messages(1, 5, 1, 100, "vector after the reset");
  endtask

  // a reset that starts one cycle later on each pass, so that one start
  // meets the message at its mask check on the way out
  task automatic test_quiesce_sweep();
    int sent;
    set_entry(1, 4, 1'b0);
    sent = 0;
    for (int delay = 0; delay < 24; delay++) begin
      event_on(1, 4, 1'b1);
      wait_cycles(delay);
      fn_quiesce[1] = 1'b1;
      wait_cycles(50);
      end_reset(1, "reset in the sweep");
      check_pending(1, 4, 1'b0, "pending after a reset in the sweep");
      wait_cycles(100);
      if (messages.size() > 1)
        fail($sformatf("%0d messages for one event, reset %0d cycles after it", messages.size(), delay));
      sent += messages.size();
      messages.delete();
    end
    if (sent == 0 || sent == 24) fail($sformatf("the sweep sent %0d of 24 messages", sent));
    event_on(1, 4, 1'b1);
    expect_messages(1, 4, 1, 100, "vector after the sweep");
  endtask

  // the first events of vectors never used before, while function 0 is in reset
  task automatic test_first_event();
    set_entry(1, 9, 1'b0);
    set_entry(1, 10, 1'b0);
    set_entry(2, 2, 1'b0);
    @(negedge clk);
    fn_quiesce[0] = 1'b1;
    coalesce[1]   = '{time_100us: 8'd0, threshold: 8'd3};
    event_on(1, 9);
    expect_messages(1, 9, 1, 100, "first event at time zero");
    event_on(2, 2, 1'b1);
    expect_messages(2, 2, 1, 100, "first event of the admin cq");
    coalesce[1] = '{time_100us: 8'd5, threshold: 8'd1};
    event_on(1, 10);
    expect_messages(1, 10, 0, 100, "first event aggregated");
    event_on(1, 10);
    expect_messages(1, 10, 1, 100, "second event reaches the threshold");
    @(negedge clk);
    fn_quiesce[0] = 1'b0;
  endtask

  // the controller's side of a reset: it ends once no message of the function
  // waits in the block or at the dma
  task automatic end_reset(int fn, string what);
    int waited;
    waited = 0;
    while ((fn_busy[fn] || requests.size() != 0 || responses.size() != 0) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 1000) fail($sformatf("%s: the function stays busy", what));
    fn_clear[fn] = 1'b1;
    @(negedge clk);
    fn_clear[fn]   = 1'b0;
    fn_quiesce[fn] = 1'b0;
  endtask

  // a message waiting for a stalled dma holds the end of its function's reset
  task automatic test_reset_wait();
    haddr_t fresh;
    bit held;
    set_entry(1, 4, 1'b0);
    set_entry(1, 5, 1'b0);
    set_entry(0, 1, 1'b0);
    req_ready_percent = 0;
    event_on(1, 4, 1'b1);
    wait_cycles(20);
    if (!(wr_req_valid && wr_req.fn == fn_t'(1))) fail("message of function 1 not offered");
    if (!fn_busy[1]) fail("function 1 not busy with its message offered");
    @(negedge clk);
    fn_quiesce[1] = 1'b1;
    held = 1'b1;
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      held &= fn_busy[1];
    end
    if (!held) fail("function 1 idle while its message waits for the dma");
    req_ready_percent = 100;
    end_reset(1, "offered message");
    // the new driver programs another address, and nothing goes to either
    fresh = 64'h0000_0002_0000_1000;
    bar_write(1, 'h2000 + 16 * 4, fresh[31:0]);
    bar_write(1, 'h2000 + 16 * 4 + 4, fresh[63:32]);
    expect_messages(1, 4, 0, 200, "offered message after the reset");
    check_pending(1, 4, 1'b0, "offered message not pending after the reset");

    // a message queued behind another function's message is dropped, so the
    // reset ends while the dma still stalls on the other message
    req_ready_percent = 0;
    event_on(0, 1, 1'b1);
    wait_cycles(20);
    event_on(1, 5, 1'b1);
    wait_cycles(20);
    if (!(wr_req_valid && wr_req.fn == fn_t'(0))) fail("message of function 0 not offered");
    if (!fn_busy[1]) fail("function 1 not busy with its message queued");
    @(negedge clk);
    fn_quiesce[1] = 1'b1;
    wait_cycles(3);
    if (fn_busy[1]) fail("function 1 busy with its queued message dropped");
    end_reset(1, "queued message");
    if (!(wr_req_valid && wr_req.fn == fn_t'(0)))
      fail("message of function 0 not offered after the reset");
    req_ready_percent = 100;
    expect_messages(0, 1, 1, 200, "other function's message");
    check_pending(1, 5, 1'b0, "queued message not pending after the reset");
    event_on(1, 5, 1'b1);
    expect_messages(1, 5, 1, 200, "vector after the reset");
  endtask

  // entry events of one vector around the cycle in which the sweep fires it.
  // the coalescing time and sweep position are read from the design only to
  // place the events; the messages are checked against the coalescing rules.
  localparam int SweepVectors = 272;
  localparam int Burst = 8;

  task automatic test_sweep_event();
    int global_vector;
    int deadline;
    int distance;
    bit aligned;
    longint first;
    longint burst_start;
    longint burst_end;
    set_entry(1, 11, 1'b0);
    global_vector = int'(grant[1].vec_base) + 11;
    coalesce[1] = '{time_100us: 8'd1, threshold: 8'd31};
    aligned = 1'b0;
    for (int round = 0; round < 4 && !aligned; round++) begin
      while (cycle % TickCycles != 100 + 60 * round) @(negedge clk);
      deadline = int'(dut.u_coalesce.now_q) + 100;
      first = cycle;
      event_on(1, 11);
      while (int'(dut.u_coalesce.now_q) != deadline) @(negedge clk);
      distance = (global_vector - int'(dut.u_coalesce.sweep_q) + SweepVectors) % SweepVectors;
      aligned  = distance > Burst;
      if (aligned) begin
        while (int'(dut.u_coalesce.sweep_q) != global_vector - Burst / 2) @(negedge clk);
        burst_start = cycle;
        repeat (Burst) event_on(1, 11);
        burst_end = cycle;
      end
      wait_cycles(400);
      if (messages.size() != 1) begin
        fail($sformatf("round %0d: %0d messages at the deadline", round, messages.size()));
      end else if (messages[0].cycle < first + 98 * TickCycles ||
                   messages[0].cycle > first + 102 * TickCycles) begin
        fail($sformatf(
             "round %0d: fired %0d cycles after the first entry", round, messages[0].cycle - first
             ));
      end
      expect_messages(1, 11, 1, 0, $sformatf("round %0d deadline", round));
      if (aligned) begin
        // the events after the fire start a new aggregation
        while (messages.size() == 0 && cycle < burst_end + 103 * TickCycles) @(negedge clk);
        if (messages.size() != 1 || messages[0].cycle < burst_start + 98 * TickCycles ||
            messages[0].cycle > burst_end + 102 * TickCycles) begin
          fail($sformatf(
               "burst: %0d messages, first %0d cycles after the burst",
               messages.size(),
               messages.size() != 0 ? messages[0].cycle - burst_start : -1
               ));
        end
        expect_messages(1, 11, 1, 20 * TickCycles, "burst after the fire");
      end
    end
    if (!aligned) fail("no round placed the events on the sweep");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bar_table";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    req_ready_percent = 70;
    error_next = 1'b0;
    request_waiting = 1'b0;
    fn_quiesce = '0;
    rst_n = 1'b0;
    bar_req_valid = 1'b0;
    bar_req = '0;
    irq_valid = 1'b0;
    irq = '0;
    grant = '0;
    grant[0].vec_base = vec_t'(0);
    grant[0].vec_count = VEC_CNT_W'(8);
    grant[1].vec_base = vec_t'(10);
    grant[1].vec_count = VEC_CNT_W'(40);
    grant[2].vec_base = vec_t'(100);
    grant[2].vec_count = VEC_CNT_W'(3);
    grant[3].vec_base = vec_t'(200);
    grant[3].vec_count = VEC_CNT_W'(72);
    coalesce = '0;
    vector_cd = '0;
    us_tick = 1'b0;
    msix_en = '1;
    msix_fmask = '0;
    bme = '1;
    fn_clear = '0;
    fn_flr = '0;
    wr_req_ready = 1'b0;
    wr_beat_ready = 1'b0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    evt_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fork
      begin
        case (test_name)
          "bar_table": test_bar_table();
          "vector_mask": test_vector_mask();
          "function_mask": test_function_mask();
          "coalesce_count": test_coalesce_count();
          "coalesce_time": test_coalesce_time();
          "retire": test_retire();
          "write_error": test_write_error();
          "flr": test_flr();
          "flr_pair": test_flr_pair();
          "quiesce": test_quiesce();
          "quiesce_sweep": test_quiesce_sweep();
          "reset_wait": test_reset_wait();
          "first_event": test_first_event();
          "sweep_event": test_sweep_event();
          default: $fatal(1, "unknown test %s", test_name);
        endcase
      end
      begin
        repeat (400000) @(negedge clk);
        $fatal(1, "watchdog: test %s did not finish", test_name);
      end
    join_any
    disable fork;

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "test %s failed with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
