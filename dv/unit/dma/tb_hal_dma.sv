module tb_hal_dma;
  import hal_pkg::*;

  localparam int Clients = DMA_RD_CLIENTS;
  localparam longint unsigned LineMask = 64'h3f;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  // knobs
  string scenario;
  int requests_per_client;
  int latency_min;
  int latency_max;
  int long_latency_percent;
  int ar_ready_percent;
  int aw_ready_percent;
  int w_ready_percent;
  int r_gap_percent;
  int b_gap_percent;
  int rd_req_percent;
  int wr_req_percent;
  int beat_ready_percent;
  bit interleave;
  bit errors_enabled;
  bit toggle_functions;
  bit full_chunks;
  bit small_reads;
  logic [Clients-1:0] read_clients_on;
  logic [Clients-1:0] write_clients_on;
  int stall_client;
  bit stall_until_others_done;
  bit toggle_fn0_only;
  bit urgent_single_beat;
  int reset_at;

  // dut ports
  logic m_awvalid;
  logic m_awready;
  logic [HOST_ID_W-1:0] m_awid;
  logic [HOST_ADDR_W-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [HOST_USER_W-1:0] m_awuser;
  logic m_wvalid;
  logic m_wready;
  logic [HOST_DATA_W-1:0] m_wdata;
  logic [HOST_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [HOST_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_arvalid;
  logic m_arready;
  logic [HOST_ID_W-1:0] m_arid;
  logic [HOST_ADDR_W-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [HOST_USER_W-1:0] m_aruser;
  logic m_rvalid;
  logic m_rready;
  logic [HOST_ID_W-1:0] m_rid;
  logic [HOST_DATA_W-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;

  logic [Clients-1:0] rd_req_valid;
  logic [Clients-1:0] rd_req_ready;
  hal_dma_rd_req_t [Clients-1:0] rd_req;
  logic [Clients-1:0] rd_beat_valid;
  logic [Clients-1:0] rd_beat_ready;
  hal_dma_rd_beat_t [Clients-1:0] rd_beat;
  logic [Clients-1:0] wr_req_valid;
  logic [Clients-1:0] wr_req_ready;
  hal_dma_wr_req_t [Clients-1:0] wr_req;
  logic [Clients-1:0] wr_beat_valid;
  logic [Clients-1:0] wr_beat_ready;
  hal_dma_wr_beat_t [Clients-1:0] wr_beat;
  logic [Clients-1:0] wr_rsp_valid;
  hal_dma_wr_rsp_t [Clients-1:0] wr_rsp;
  logic [NUM_FN-1:0] bme;
  logic [NUM_FN-1:0] quiesce;
  logic [NUM_FN-1:0] dma_busy;

  hal_dma u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_host_awvalid_o(m_awvalid),
      .m_host_awready_i(m_awready),
      .m_host_awid_o   (m_awid),
      .m_host_awaddr_o (m_awaddr),
      .m_host_awlen_o  (m_awlen),
      .m_host_awsize_o (m_awsize),
      .m_host_awburst_o(m_awburst),
      .m_host_awcache_o(m_awcache),
      .m_host_awprot_o (m_awprot),
      .m_host_awuser_o (m_awuser),
      .m_host_wvalid_o (m_wvalid),
      .m_host_wready_i (m_wready),
      .m_host_wdata_o  (m_wdata),
      .m_host_wstrb_o  (m_wstrb),
      .m_host_wlast_o  (m_wlast),
      .m_host_bvalid_i (m_bvalid),
      .m_host_bready_o (m_bready),
      .m_host_bid_i    (m_bid),
      .m_host_bresp_i  (m_bresp),
      .m_host_arvalid_o(m_arvalid),
      .m_host_arready_i(m_arready),
      .m_host_arid_o   (m_arid),
      .m_host_araddr_o (m_araddr),
      .m_host_arlen_o  (m_arlen),
      .m_host_arsize_o (m_arsize),
      .m_host_arburst_o(m_arburst),
      .m_host_arcache_o(m_arcache),
      .m_host_arprot_o (m_arprot),
      .m_host_aruser_o (m_aruser),
      .m_host_rvalid_i (m_rvalid),
      .m_host_rready_o (m_rready),
      .m_host_rid_i    (m_rid),
      .m_host_rdata_i  (m_rdata),
      .m_host_rresp_i  (m_rresp),
      .m_host_rlast_i  (m_rlast),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_i        (rd_req),
      .rd_beat_valid_o (rd_beat_valid),
      .rd_beat_ready_i (rd_beat_ready),
      .rd_beat_o       (rd_beat),
      .wr_req_valid_i  (wr_req_valid),
      .wr_req_ready_o  (wr_req_ready),
      .wr_req_i        (wr_req),
      .wr_beat_valid_i (wr_beat_valid),
      .wr_beat_ready_o (wr_beat_ready),
      .wr_beat_i       (wr_beat),
      .wr_rsp_valid_o  (wr_rsp_valid),
      .wr_rsp_o        (wr_rsp),
      .pcie_bme_i      (bme),
      .fn_quiesce_i    (quiesce),
      .fn_dma_busy_o   (dma_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // host memory: reads return a fixed pattern, writes land in their own map
  function automatic logic [7:0] host_byte(longint unsigned address);
    longint unsigned x;
    x = (address + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ x[15:8];
  endfunction

  function automatic logic [HOST_DATA_W-1:0] host_line(longint unsigned line_address);
    logic [HOST_DATA_W-1:0] line;
    for (int i = 0; i < 64; i++) begin
      line[i*8+:8] = host_byte(line_address + longint'(i));
    end
    return line;
  endfunction

  // slave errors hit chosen 64-byte lines
  function automatic bit error_line(longint unsigned line_address);
    longint unsigned x;
    if (!errors_enabled) begin
      return 1'b0;
    end
    x = (line_address >> 6) * 64'hD6E8_FEB8_6659_FD93;
    return x[40:35] == 6'd7;
  endfunction

  function automatic int beats_of(longint unsigned address, int length);
    return int'(((address & LineMask) + longint'(length) + 63) >> 6);
  endfunction

  function automatic bit request_errors(longint unsigned address, int length);
    longint unsigned line;
    line = address & ~LineMask;
    for (int k = 0; k < beats_of(address, length); k++) begin
      if (error_line(line + 64 * longint'(k))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int latency();
    if (chance(long_latency_percent)) begin
      return 400;
    end
    return $urandom_range(latency_max, latency_min);
  endfunction

  // a request's function sits in address bits 43:40
  function automatic int fn_of(longint unsigned address);
    return int'((address >> 40) & 64'hf);
  endfunction

  // the reset check starts after the first edge, when the flops have seen the reset
  bit clocked = 1'b0;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    clocked <= 1'b1;
  end

  // read slave
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned due;
  } burst_t;

  burst_t read_bursts[$];
  bit read_id_busy[128];
  int read_current;
  int reads_on_bus;
  int reads_on_bus_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_arready <= 1'b0;
      m_rvalid  <= 1'b0;
      read_bursts.delete();
      for (int i = 0; i < 128; i++) read_id_busy[i] = 1'b0;
      read_current = -1;
      reads_on_bus = 0;
    end else begin
      if (m_arvalid && m_arready) begin
        if (m_arsize != 3'd6 || m_arburst != 2'b01 || m_arcache != 4'b0011 || m_arprot != 3'b000)
        begin
          $error("ar attributes size %0d burst %0d cache %0h prot %0h", m_arsize, m_arburst,
                 m_arcache, m_arprot);
          errors++;
        end
        if (int'(m_aruser) != fn_of(m_araddr)) begin
          $error("aruser %0d for address %h", m_aruser, m_araddr);
          errors++;
        end
        if (read_id_busy[m_arid]) begin
          $error("arid %0d reused while outstanding", m_arid);
          errors++;
        end
        if ((m_araddr & 64'hfff) + (longint'(m_arlen) + 1) * 64 > 4096) begin
          $error("read crosses 4 KiB at %h len %0d", m_araddr, m_arlen);
          errors++;
        end
        read_id_busy[m_arid] = 1'b1;
        read_bursts.push_back('{id: int'(m_arid), addr: m_araddr, len: int'(m_arlen), beat: 0,
                              due: cycle + longint'(latency())});
        reads_on_bus++;
        if (reads_on_bus > reads_on_bus_max) reads_on_bus_max = reads_on_bus;
      end
      if (m_rvalid && m_rready) begin
        read_bursts[read_current].beat++;
        if (m_rlast) begin
          read_id_busy[read_bursts[read_current].id] = 1'b0;
          read_bursts.delete(read_current);
          reads_on_bus--;
          read_current = -1;
        end else if (interleave) begin
          read_current = -1;
        end
      end
      m_arready <= chance(ar_ready_percent);
      if (!m_rvalid || m_rready) begin
        int pick;
        int ready_count;
        pick = read_current;
        if (pick < 0) begin
          ready_count = 0;
          foreach (read_bursts[i]) begin
            if (read_bursts[i].due <= cycle) ready_count++;
          end
          if (ready_count != 0) begin
            int choice;
            choice = $urandom_range(ready_count - 1);
            foreach (read_bursts[i]) begin
              if (read_bursts[i].due <= cycle) begin
                if (choice == 0) pick = i;
                choice--;
              end
            end
          end
        end
        if (pick >= 0 && !chance(r_gap_percent)) begin
          longint unsigned line;
          line = read_bursts[pick].addr + 64 * longint'(read_bursts[pick].beat);
          read_current = pick;
          m_rvalid <= 1'b1;
          m_rid <= HOST_ID_W'(read_bursts[pick].id);
          m_rdata <= host_line(line);
          m_rresp <= error_line(line) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
          m_rlast <= read_bursts[pick].beat == read_bursts[pick].len;
        end else begin
          m_rvalid <= 1'b0;
          if (pick < 0 || interleave || read_bursts[pick].beat == 0) read_current = -1;
        end
      end
    end
  end

  // write slave
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
  } aw_t;

  typedef struct {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] strb;
    logic last;
  } w_t;

  typedef struct {
    int id;
    logic [1:0] resp;
    longint unsigned due;
  } b_t;

  aw_t aw_queue[$];
  w_t w_queue[$];
  b_t b_queue[$];
  bit write_id_busy[128];
  logic [7:0] host_written[longint unsigned];
  // bytes each client's accepted writes should leave, keyed by address
  logic [7:0] host_expected[longint unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
      m_bvalid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      // the memory check covers the traffic after the last reset
      host_written.delete();
      host_expected.delete();
      for (int i = 0; i < 128; i++) write_id_busy[i] = 1'b0;
    end else begin
      if (m_awvalid && m_awready) begin
        if (m_awsize != 3'd6 || m_awburst != 2'b01 || m_awcache != 4'b0011 || m_awprot != 3'b000)
        begin
          $error("aw attributes size %0d burst %0d cache %0h prot %0h", m_awsize, m_awburst,
                 m_awcache, m_awprot);
          errors++;
        end
        if (int'(m_awuser) != fn_of(m_awaddr)) begin
          $error("awuser %0d for address %h", m_awuser, m_awaddr);
          errors++;
        end
        if (write_id_busy[m_awid] || m_awid >= 64) begin
          $error("awid %0d reused or out of range", m_awid);
          errors++;
        end
        if ((m_awaddr & 64'hfff) + (longint'(m_awlen) + 1) * 64 > 4096) begin
          $error("write crosses 4 KiB at %h len %0d", m_awaddr, m_awlen);
          errors++;
        end
        write_id_busy[m_awid] = 1'b1;
        aw_queue.push_back('{id: int'(m_awid), addr: m_awaddr, len: int'(m_awlen)});
      end
      if (m_wvalid && m_wready) begin
        w_queue.push_back('{data: m_wdata, strb: m_wstrb, last: m_wlast});
      end
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        aw_t aw;
        bit  failed;
        aw = aw_queue.pop_front();
        failed = 1'b0;
        for (int k = 0; k <= aw.len; k++) begin
          if (error_line(aw.addr + 64 * longint'(k))) failed = 1'b1;
        end
        for (int k = 0; k <= aw.len; k++) begin
          w_t w;
          w = w_queue.pop_front();
          if (w.last != (k == aw.len)) begin
            $error("wlast %0b on beat %0d of %0d", w.last, k, aw.len + 1);
            errors++;
          end
          if (!failed) begin
            for (int i = 0; i < 64; i++) begin
              if (w.strb[i]) host_written[aw.addr+64*longint'(k)+longint'(i)] = w.data[i*8+:8];
            end
          end
        end
        b_queue.push_back('{id: aw.id, resp: failed ? 2'b10 : 2'b00,
                          due: cycle + longint'(latency())});
      end
      if (m_bvalid && m_bready) begin
        write_id_busy[m_bid] = 1'b0;
      end
      m_awready <= chance(aw_ready_percent);
      m_wready  <= chance(w_ready_percent);
      if (!m_bvalid || m_bready) begin
        int pick;
        int ready_count;
        pick = -1;
        ready_count = 0;
        foreach (b_queue[i]) begin
          if (b_queue[i].due <= cycle) ready_count++;
        end
        if (ready_count != 0 && !chance(b_gap_percent)) begin
          int choice;
          choice = $urandom_range(ready_count - 1);
          foreach (b_queue[i]) begin
            if (b_queue[i].due <= cycle) begin
              if (choice == 0) pick = i;
              choice--;
            end
          end
        end
        if (pick >= 0) begin
          m_bvalid <= 1'b1;
          m_bid <= HOST_ID_W'(b_queue[pick].id);
          m_bresp <= b_queue[pick].resp;
          b_queue.delete(pick);
        end else begin
          m_bvalid <= 1'b0;
        end
      end
    end
  end

  // read clients
  typedef struct {
    longint unsigned addr;
    int length;
    bit retired;
  } read_expect_t;

  int rd_done[Clients];
  int rd_issued[Clients];
  int wr_done[Clients];
  int wr_issued[Clients];
  longint unsigned rd_beats_seen;
  // requests of each function not yet answered, over every client
  int busy_open[NUM_FN];

  function automatic bit others_done(int client);
    for (int c = 0; c < Clients; c++) begin
      if (c == client) continue;
      if (read_clients_on[c] && rd_done[c] < requests_per_client) return 1'b0;
      if (write_clients_on[c] && wr_done[c] < requests_per_client) return 1'b0;
    end
    return 1'b1;
  endfunction

  // the buffer client issues on function 0 and keeps to the buffer unit's limits
  function automatic int pick_fn(int client, bit write);
    if (client == (write ? DMA_WR_HMB : DMA_RD_HMB)) return 0;
    return $urandom_range(NUM_FN - 1);
  endfunction

  for (genvar c = 0; c < Clients; c++) begin : g_rd
    logic req_valid;
    hal_dma_rd_req_t req;
    logic beat_ready;
    read_expect_t expect_queue[$];
    int beat_index;
    int read_limit;
    longint unsigned next_block;

    assign rd_req_valid[c] = req_valid;
    assign rd_req[c] = req;
    assign rd_beat_ready[c] = beat_ready;

    always @(posedge clk) begin
      if (!rst_n) begin
        req_valid  <= 1'b0;
        beat_ready <= 1'b0;
        expect_queue.delete();
        beat_index   = 0;
        rd_issued[c] = 0;
        rd_done[c]   = 0;
        read_limit   = c == DMA_RD_HMB ? HMB_READS : READ_SLOTS;
      end else begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          int f;
          f = int'(rd_req[c].fn);
          expect_queue.push_back('{addr: rd_req[c].addr, length: int'(rd_req[c].length),
                                 retired: !bme[f] || quiesce[f]});
          busy_open[f]++;
          rd_issued[c]++;
        end
        if (rd_beat_valid[c] && rd_beat_ready[c]) begin
          read_expect_t e;
          logic [HOST_DATA_W-1:0] want_data;
          hal_dma_resp_e want_resp;
          bit want_last;
          if (expect_queue.size() == 0) begin
            $error("read client %0d: beat without a request", c);
            errors++;
          end else begin
            e = expect_queue[0];
            want_last = beat_index == beats_of(e.addr, e.length) - 1;
            if (e.retired) begin
              want_data = '0;
              want_resp = DMA_RETIRED;
            end else begin
              want_data = host_line((e.addr & ~LineMask) + 64 * longint'(beat_index));
              want_resp = request_errors(e.addr, e.length) ? DMA_ERROR : DMA_OK;
            end
            if (rd_beat[c].data != want_data || rd_beat[c].resp != want_resp ||
                rd_beat[c].last != want_last) begin
              $error(
                  "read client %0d: beat %0d of %h+%0d resp %0d last %0b, want resp %0d last %0b%s",
                  c, beat_index, e.addr, e.length, rd_beat[c].resp, rd_beat[c].last, want_resp,
                  want_last, rd_beat[c].data != want_data ? " (data differs)" : "");
              errors++;
            end
            rd_beats_seen++;
            if (want_last) begin
              void'(expect_queue.pop_front());
              beat_index = 0;
              busy_open[fn_of(e.addr)]--;
              rd_done[c]++;
            end else begin
              beat_index++;
            end
          end
        end
        if (!rd_req_valid[c] || rd_req_ready[c]) begin
          bit may_issue;
          may_issue = read_clients_on[c] && rd_issued[c] < requests_per_client &&
              expect_queue.size() < read_limit;
          if (may_issue && chance(rd_req_percent)) begin
            longint unsigned address;
            int offset;
            int length;
            int f;
            f = pick_fn(c, 1'b0);
            next_block++;
            if (full_chunks) begin
              offset = 0;
              length = 512;
            end else if (small_reads) begin
              offset = 64 * $urandom_range(7);
              length = 64;
            end else begin
              offset = $urandom_range(511);
              length = $urandom_range(512 - offset, 1);
            end
            address = (longint'(f) << 40) | (longint'(c) << 36) | (next_block << 9) |
                longint'(offset);
            req_valid <= 1'b1;
            req <= '{addr: address, length: CHUNK_LEN_W'(length), fn: fn_t'(f)};
          end else begin
            req_valid <= 1'b0;
          end
        end
        if (stall_client != c) begin
          beat_ready <= chance(beat_ready_percent);
        end else if (stall_until_others_done) begin
          beat_ready <= others_done(c) && chance(beat_ready_percent);
        end else begin
          beat_ready <= cycle % 4000 >= 3000 && chance(beat_ready_percent);
        end
      end
    end
  end

  // write classes
  localparam int UrgentRun = 2;
  logic [Clients-1:0] urgent;

  always_comb begin
    urgent = '0;
    urgent[DMA_WR_CQ] = 1'b1;
    urgent[DMA_WR_MSIX] = 1'b1;
  end

  // write clients
  typedef struct {
    longint unsigned addr;
    int length;
    bit retired;
    bit failed;
    int fn;
  } write_expect_t;

  for (genvar c = 0; c < Clients; c++) begin : g_wr
    logic req_valid;
    hal_dma_wr_req_t req;
    logic beat_valid;
    hal_dma_wr_beat_t beat;
    write_expect_t pending[int];
    hal_dma_wr_beat_t beat_queue[$];
    int write_limit;
    longint unsigned next_block;
    int sequence_number;

    assign wr_req_valid[c] = req_valid;
    assign wr_req[c] = req;
    assign wr_beat_valid[c] = beat_valid;
    assign wr_beat[c] = beat;

    always @(posedge clk) begin
      if (!rst_n) begin
        req_valid  <= 1'b0;
        beat_valid <= 1'b0;
        pending.delete();
        beat_queue.delete();
        wr_issued[c] = 0;
        wr_done[c]   = 0;
        write_limit  = c == DMA_WR_HMB ? HMB_WRITES : WRITE_IDS;
      end else begin
        // ready only from the cycle after an accepted request until its last beat
        if (wr_beat_ready[c] && beat_queue.size() == 0) begin
          $error("client %0d wr_beat_ready with no accepted beat left", c);
        end
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          void'(beat_queue.pop_front());
        end
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          write_expect_t e;
          longint unsigned line;
          int f;
          f = int'(wr_req[c].fn);
          e = '{
              addr: wr_req[c].addr,
              length: int'(wr_req[c].length),
              retired: !bme[f] || quiesce[f],
              failed: 1'b0,
              fn: f
          };
          e.failed = !e.retired && request_errors(e.addr, e.length);
          pending[int'(wr_req[c].cookie)] = e;
          busy_open[f]++;
          wr_issued[c]++;
          line = e.addr & ~LineMask;
          for (int k = 0; k < beats_of(e.addr, e.length); k++) begin
            hal_dma_wr_beat_t b;
            for (int i = 0; i < 16; i++) b.data[i*32+:32] = $urandom();
            b.last = k == beats_of(e.addr, e.length) - 1;
            beat_queue.push_back(b);
            for (int i = 0; i < 64; i++) begin
              longint unsigned a;
              a = line + 64 * longint'(k) + longint'(i);
              if (!e.retired && !e.failed && a >= e.addr && a < e.addr + longint'(e.length)) begin
                host_expected[a] = b.data[i*8+:8];
              end
            end
          end
        end
        if (wr_rsp_valid[c]) begin
          int cookie;
          cookie = int'(wr_rsp[c].cookie);
          if (!pending.exists(cookie)) begin
            $error("write client %0d: response for unknown cookie %0d", c, cookie);
            errors++;
          end else begin
            hal_dma_resp_e want;
            want = pending[cookie].retired ? DMA_RETIRED : pending[cookie].failed ? DMA_ERROR :
                DMA_OK;
            if (wr_rsp[c].resp != want) begin
              $error("write client %0d: cookie %0d resp %0d, want %0d", c, cookie, wr_rsp[c].resp,
                     want);
              errors++;
            end
            busy_open[pending[cookie].fn]--;
            pending.delete(cookie);
            wr_done[c]++;
          end
        end
        if (beat_queue.size() != 0) begin
          beat_valid <= 1'b1;
          beat <= beat_queue[0];
        end else begin
          beat_valid <= 1'b0;
        end
        if (!wr_req_valid[c] || wr_req_ready[c]) begin
          bit may_issue;
          may_issue = write_clients_on[c] && wr_issued[c] < requests_per_client &&
              pending.size() < write_limit;
          if (may_issue && chance(wr_req_percent)) begin
            longint unsigned address;
            int offset;
            int length;
            int f;
            f = pick_fn(c, 1'b1);
            next_block++;
            sequence_number++;
            if (urgent_single_beat && urgent[c]) begin
              offset = 16 * $urandom_range(31);
              length = 16;
            end else if (full_chunks) begin
              offset = 0;
              length = 512;
            end else begin
              offset = $urandom_range(511);
              length = $urandom_range(512 - offset, 1);
            end
            address = (longint'(f) << 40) | (longint'(c) << 36) | (next_block << 9) |
                longint'(offset);
            req_valid <= 1'b1;
            req <= '{
                addr: address,
                length: CHUNK_LEN_W'(length),
                fn: fn_t'(f),
                cookie: DMA_COOKIE_W'(sequence_number)
            };
          end else begin
            req_valid <= 1'b0;
          end
        end
      end
    end
  end

  // checks
  always @(negedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NUM_FN; f++) begin
        if (dma_busy[f] != (busy_open[f] != 0)) begin
          $error("fn_dma_busy[%0d] = %0b with %0d requests open", f, dma_busy[f], busy_open[f]);
          errors++;
        end
      end
    end else if (clocked) begin
      if (rd_req_ready != '0 || wr_req_ready != '0 || wr_beat_ready != '0 || m_rready || m_bready)
      begin
        $error("a ready output is high in reset");
        errors++;
      end
    end
  end

  // cq entries and messages go ahead of bulk data, but while bulk data waits
  // at most UrgentRun of them are accepted before the next bulk write
  int urgent_run;
  int bulk_wait_writes[Clients];
  int bulk_wait_cycles[Clients];
  int bulk_wait_writes_max;
  int bulk_wait_cycles_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_run = 0;
      for (int c = 0; c < Clients; c++) begin
        bulk_wait_writes[c] = 0;
        bulk_wait_cycles[c] = 0;
      end
    end else begin
      logic [Clients-1:0] accepted;
      bit bulk_waits;
      accepted = wr_req_valid & wr_req_ready;
      bulk_waits = (wr_req_valid & ~urgent) != '0;
      if ((accepted & ~urgent) != '0) begin
        if ((wr_req_valid & urgent) != '0 && urgent_run < UrgentRun) begin
          $error("bulk write accepted after %0d urgent writes while an urgent request waits",
                 urgent_run);
          errors++;
        end
        urgent_run = 0;
      end else if ((accepted & urgent) != '0 && bulk_waits) begin
        urgent_run++;
        if (urgent_run > UrgentRun) begin
          $error("%0d urgent writes accepted while bulk data waits", urgent_run);
          errors++;
        end
      end
      for (int c = 0; c < Clients; c++) begin
        if (urgent[c] || !wr_req_valid[c]) continue;
        bulk_wait_cycles[c]++;
        if ((accepted & urgent) != '0) bulk_wait_writes[c]++;
        if (bulk_wait_writes[c] > bulk_wait_writes_max) bulk_wait_writes_max = bulk_wait_writes[c];
        if (bulk_wait_cycles[c] > bulk_wait_cycles_max) bulk_wait_cycles_max = bulk_wait_cycles[c];
        if (accepted[c]) begin
          bulk_wait_writes[c] = 0;
          bulk_wait_cycles[c] = 0;
        end
      end
    end
  end

  // bulk writes take turns: a waiting bulk client sees every other one served at most once
  int bulk_passed[Clients];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Clients; c++) bulk_passed[c] = 0;
    end else if ((wr_req_valid & wr_req_ready & ~urgent) != '0) begin
      for (int c = 0; c < Clients; c++) begin
        if (urgent[c]) continue;
        if (wr_req_ready[c]) begin
          bulk_passed[c] = 0;
        end else if (wr_req_valid[c]) begin
          bulk_passed[c]++;
          if (bulk_passed[c] > $countones(~urgent) - 1) begin
            $error("bulk write client %0d passed over %0d times", c, bulk_passed[c]);
            errors++;
          end
        end
      end
    end
  end

  // bus master enable and quiesce changes under traffic
  always @(posedge clk) begin
    if (!rst_n) begin
      bme <= '1;
      quiesce <= '0;
      for (int f = 0; f < NUM_FN; f++) busy_open[f] = 0;
    end else if (toggle_functions && cycle % 97 == 0) begin
      int f;
      f = toggle_fn0_only ? 0 : $urandom_range(NUM_FN - 1);
      if (chance(50)) bme[f] <= !bme[f];
      else quiesce[f] <= !quiesce[f];
    end
  end

  // control
  function automatic bit all_done();
    for (int c = 0; c < Clients; c++) begin
      if (read_clients_on[c] && rd_done[c] < requests_per_client) return 1'b0;
      if (write_clients_on[c] && wr_done[c] < requests_per_client) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_memory();
    int checked;
    checked = 0;
    foreach (host_written[a]) begin
      int c;
      c = int'((a >> 36) & 64'hf);
      if (c >= Clients) begin
        $error("write to unexpected address %h", a);
        errors++;
      end else if (!host_expected.exists(a) || host_expected[a] != host_written[a]) begin
        if (errors < 20) $error("host byte %h = %h is not expected", a, host_written[a]);
        errors++;
      end
      checked++;
    end
    if (checked != host_expected.size()) begin
      $error("host memory holds %0d written bytes, %0d expected", checked, host_expected.size());
      errors++;
    end
    $display("host memory: %0d written bytes checked", checked);
  endtask

  task automatic run_until_done(int limit);
    int waited;
    waited = 0;
    while (!all_done()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        string done;
        done = "";
        for (int c = 0; c < Clients; c++) begin
          done = {done, $sformatf(" %0d/%0d", rd_done[c], wr_done[c])};
        end
        $fatal(1, "watchdog: traffic not finished after %0d cycles (reads/writes done%s)", limit,
               done);
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic measure_read_rate();
    longint unsigned start_beats;
    longint unsigned start_cycle;
    real rate;
    // let the slots fill before the window opens
    repeat (1500) @(posedge clk);
    start_beats = rd_beats_seen;
    start_cycle = cycle;
    repeat (4000) @(posedge clk);
    rate = real'(rd_beats_seen - start_beats) / real'(cycle - start_cycle);
    $display("read beats per cycle at latency 400: %0.3f", rate);
    if (rate < 0.95) begin
      $error("read throughput %0.3f below one beat per cycle", rate);
      errors++;
    end
  endtask

  longint unsigned w_beats;
  always @(posedge clk) begin
    if (m_wvalid && m_wready) w_beats <= w_beats + 1;
  end

  task automatic measure_write_rate();
    longint unsigned start_beats;
    longint unsigned start_cycle;
    real rate;
    repeat (1500) @(posedge clk);
    start_beats = w_beats;
    start_cycle = cycle;
    repeat (4000) @(posedge clk);
    rate = real'(w_beats - start_beats) / real'(cycle - start_cycle);
    $display("write beats per cycle with 400-cycle responses: %0.3f", rate);
    if (rate < 0.95) begin
      $error("write throughput %0.3f below one beat per cycle", rate);
      errors++;
    end
  endtask

  // the data mover must have waited behind exactly UrgentRun urgent writes
  task automatic check_write_fair();
    $display("longest bulk write wait: %0d urgent writes, %0d cycles", bulk_wait_writes_max,
             bulk_wait_cycles_max);
    if (bulk_wait_writes_max != UrgentRun) begin
      $error("longest bulk write wait is %0d urgent writes, want %0d", bulk_wait_writes_max,
             UrgentRun);
      errors++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    cycle = 0;
    errors = 0;
    rd_beats_seen = 0;
    w_beats = 0;
    reads_on_bus_max = 0;
    requests_per_client = 400;
    latency_min = 1;
    latency_max = 60;
    long_latency_percent = 3;
    ar_ready_percent = 70;
    aw_ready_percent = 70;
    w_ready_percent = 70;
    r_gap_percent = 20;
    b_gap_percent = 20;
    rd_req_percent = 60;
    wr_req_percent = 40;
    beat_ready_percent = 75;
    interleave = 1'b1;
    errors_enabled = 1'b1;
    toggle_functions = 1'b0;
    full_chunks = 1'b0;
    small_reads = 1'b0;
    read_clients_on = '1;
    write_clients_on = '1;
    stall_client = -1;
    stall_until_others_done = 1'b0;
    toggle_fn0_only = 1'b0;
    urgent_single_beat = 1'b0;
    bulk_wait_writes_max = 0;
    bulk_wait_cycles_max = 0;
    reset_at = 0;
    case (scenario)
      "random": begin
        stall_client = DMA_RD_H2D;
      end
      "retire": begin
        toggle_functions = 1'b1;
      end
      "read_rate": begin
        requests_per_client = 1200;
        latency_min = 400;
        latency_max = 400;
        long_latency_percent = 0;
        ar_ready_percent = 100;
        r_gap_percent = 0;
        rd_req_percent = 100;
        beat_ready_percent = 100;
        errors_enabled = 1'b0;
        full_chunks = 1'b1;
        read_clients_on = Clients'(1) << DMA_RD_H2D;
        write_clients_on = '0;
      end
      "hmb_stall": begin
        // the buffer client holds its reads while the data mover keeps the read rate
        requests_per_client = 1200;
        latency_min = 400;
        latency_max = 400;
        long_latency_percent = 0;
        ar_ready_percent = 100;
        r_gap_percent = 0;
        rd_req_percent = 100;
        beat_ready_percent = 100;
        errors_enabled = 1'b0;
        full_chunks = 1'b1;
        read_clients_on = (Clients'(1) << DMA_RD_H2D) | (Clients'(1) << DMA_RD_HMB);
        write_clients_on = '0;
        stall_client = DMA_RD_HMB;
        stall_until_others_done = 1'b1;
      end
      "hmb_retire": begin
        toggle_functions = 1'b1;
        toggle_fn0_only  = 1'b1;
        rd_req_percent   = 80;
        wr_req_percent   = 60;
      end
      "read_slots": begin
        requests_per_client = 600;
        latency_min = 400;
        latency_max = 400;
        long_latency_percent = 0;
        ar_ready_percent = 100;
        r_gap_percent = 0;
        rd_req_percent = 100;
        beat_ready_percent = 100;
        small_reads = 1'b1;
        write_clients_on = '0;
      end
      "write_rate": begin
        requests_per_client = 1200;
        latency_min = 400;
        latency_max = 400;
        long_latency_percent = 0;
        aw_ready_percent = 100;
        w_ready_percent = 100;
        b_gap_percent = 0;
        wr_req_percent = 100;
        errors_enabled = 1'b0;
        full_chunks = 1'b1;
        read_clients_on = '0;
        write_clients_on = Clients'(1) << DMA_WR_D2H;
      end
      "write_fair": begin
        // both urgent clients request every cycle while the data mover streams
        requests_per_client = 1200;
        latency_min = 10;
        latency_max = 40;
        long_latency_percent = 0;
        aw_ready_percent = 100;
        w_ready_percent = 100;
        b_gap_percent = 0;
        wr_req_percent = 100;
        errors_enabled = 1'b0;
        full_chunks = 1'b1;
        urgent_single_beat = 1'b1;
        read_clients_on = '0;
        write_clients_on = (Clients'(1) << DMA_WR_CQ) | (Clients'(1) << DMA_WR_MSIX) |
            (Clients'(1) << DMA_WR_D2H);
      end
      "reset": begin
        toggle_functions = 1'b1;
        reset_at = 3000;
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      apply_reset();
      $display("reset applied in mid-traffic at cycle %0d", cycle);
    end
    fork
      begin
        if (scenario == "read_rate" || scenario == "hmb_stall") measure_read_rate();
        if (scenario == "write_rate") measure_write_rate();
      end
      run_until_done(400000);
    join
    check_memory();
    if (scenario == "read_slots") begin
      $display("largest number of reads on the bus: %0d", reads_on_bus_max);
      if (reads_on_bus_max != READ_SLOTS) begin
        $error("reads on the bus peaked at %0d, want %0d", reads_on_bus_max, READ_SLOTS);
        errors++;
      end
    end
    if (scenario == "write_fair") check_write_fair();
    for (int c = 0; c < Clients; c++) begin
      $display("client %0d: %0d reads, %0d writes", c, rd_done[c], wr_done[c]);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
