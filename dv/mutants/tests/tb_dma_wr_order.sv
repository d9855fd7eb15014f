module tb_dma_wr_order;

  import hal_pkg::*;

  localparam int Requests = 300;
  localparam int CycleLimit = 40000;
  localparam int First = DMA_WR_D2H;
  localparam int Second = DMA_WR_ADMIN;

  logic clk;
  logic rst_n;

  logic awvalid;
  logic awready;
  logic [HOST_ID_W-1:0] awid;
  logic [HOST_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [HOST_USER_W-1:0] awuser;
  logic wvalid;
  logic wready;
  logic [HOST_DATA_W-1:0] wdata;
  logic [HOST_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [HOST_ID_W-1:0] bid;
  logic [DMA_WR_CLIENTS-1:0] req_valid;
  logic [DMA_WR_CLIENTS-1:0] req_ready;
  hal_dma_wr_req_t [DMA_WR_CLIENTS-1:0] req;
  logic [DMA_WR_CLIENTS-1:0] beat_valid;
  logic [DMA_WR_CLIENTS-1:0] beat_ready;
  hal_dma_wr_beat_t [DMA_WR_CLIENTS-1:0] beat;
  logic [DMA_WR_CLIENTS-1:0] rsp_valid;
  hal_dma_wr_rsp_t [DMA_WR_CLIENTS-1:0] rsp;
  logic [NUM_FN-1:0] fn_busy;

  hal_dma_wr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_host_awvalid_o(awvalid),
      .m_host_awready_i(awready),
      .m_host_awid_o   (awid),
      .m_host_awaddr_o (awaddr),
      .m_host_awlen_o  (awlen),
      .m_host_awsize_o (awsize),
      .m_host_awburst_o(awburst),
      .m_host_awcache_o(awcache),
      .m_host_awprot_o (awprot),
      .m_host_awuser_o (awuser),
      .m_host_wvalid_o (wvalid),
      .m_host_wready_i (wready),
      .m_host_wdata_o  (wdata),
      .m_host_wstrb_o  (wstrb),
      .m_host_wlast_o  (wlast),
      .m_host_bvalid_i (bvalid),
      .m_host_bready_o (bready),
      .m_host_bid_i    (bid),
      .m_host_bresp_i  (2'b00),
      .wr_req_valid_i  (req_valid),
      .wr_req_ready_o  (req_ready),
      .wr_req_i        (req),
      .wr_beat_valid_i (beat_valid),
      .wr_beat_ready_o (beat_ready),
      .wr_beat_i       (beat),
      .wr_rsp_valid_o  (rsp_valid),
      .wr_rsp_o        (rsp),
      .pcie_bme_i      ('1),
      .fn_quiesce_i    ('0),
      .fn_busy_o       (fn_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int cycle;
  int accepted;
  int responses;
  int last_client;
  int issued[DMA_WR_CLIENTS];
  int beats_left[DMA_WR_CLIENTS][$];
  int beat_index[DMA_WR_CLIENTS];
  int cookies[DMA_WR_CLIENTS][$];
  int aw_beats[$];
  bit w_lasts[$];
  int w_seen;
  int b_ids[$];
  int b_due[$];

  // a bulk request of 1 to 8 beats, aligned to its chunk
  function automatic hal_dma_wr_req_t next_request(int client);
    hal_dma_wr_req_t value;
    value = '0;
    value.addr = haddr_t'(64'h8000_0000 + 64'(client) * 64'h100_0000 + 64'(issued[client]) * 512);
    value.length = CHUNK_LEN_W'(64 * $urandom_range(8, 1));
    value.fn = '0;
    value.cookie = DMA_COOKIE_W'(client * 4096 + issued[client]);
    return value;
  endfunction

  always_comb begin
    for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
      beat_valid[c] = beats_left[c].size() != 0;
      beat[c].data = {HOST_DATA_W / 32{32'(c * 1000 + beat_index[c])}};
      beat[c].last = beats_left[c].size() != 0 && beats_left[c][0] == 1;
    end
  end

  // host side: random AW and W stalls, B in AW order after a short delay
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (awvalid && awready) begin
        aw_beats.push_back(int'(awlen) + 1);
        b_ids.push_back(int'(awid));
        b_due.push_back(-1);
      end
      // AXI lets W beats come ahead of their AW, so each is checked once its AW is in
      if (wvalid && wready) begin
        w_lasts.push_back(wlast);
      end
      while (aw_beats.size() != 0 && w_lasts.size() != 0) begin
        bit last;
        last = w_lasts.pop_front();
        w_seen++;
        if (last != (w_seen == aw_beats[0])) begin
          $error("WLAST after %0d beats of a %0d-beat burst", w_seen, aw_beats[0]);
          errors++;
        end
        if (last) begin
          void'(aw_beats.pop_front());
          w_seen = 0;
          foreach (b_due[i]) begin
            if (b_due[i] < 0) begin
              b_due[i] = cycle + $urandom_range(12, 2);
              break;
            end
          end
        end
      end
      if (bvalid && bready) begin
        void'(b_ids.pop_front());
        void'(b_due.pop_front());
      end
      bvalid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] >= 0 && b_due[0] <= cycle) begin
        bvalid <= 1'b1;
        bid <= HOST_ID_W'(b_ids[0]);
      end
      awready <= $urandom_range(99, 0) < 70;
      wready <= $urandom_range(99, 0) < 55;
    end
  end

  // clients: both bulk clients always request, so accepts must alternate
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          accepted++;
          if (last_client == c) begin
            $error("request %0d: client %0d served twice in a row with client %0d waiting",
                   accepted, c, c == First ? Second : First);
            errors++;
          end
          last_client = c;
          beats_left[c].push_back(int'(req[c].length) / 64);
          cookies[c].push_back(int'(req[c].cookie));
          issued[c]++;
          req[c] <= next_request(c);
          if (issued[First] + issued[Second] >= Requests) req_valid[c] <= 1'b0;
        end
        if (beat_valid[c] && beat_ready[c]) begin
          beat_index[c]++;
          if (beats_left[c][0] == 1) void'(beats_left[c].pop_front());
          else beats_left[c][0]--;
        end
        if (rsp_valid[c]) begin
          responses++;
          if (cookies[c].size() == 0 || int'(rsp[c].cookie) != cookies[c][0]) begin
            $error("client %0d: response cookie %0h out of order", c, rsp[c].cookie);
            errors++;
          end else begin
            void'(cookies[c].pop_front());
          end
        end
      end
    end else begin
      req_valid <= '0;
      req_valid[First] <= 1'b1;
      req_valid[Second] <= 1'b1;
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    accepted = 0;
    responses = 0;
    last_client = -1;
    w_seen = 0;
    issued = '{default: 0};
    beat_index = '{default: 0};
    for (int c = 0; c < DMA_WR_CLIENTS; c++) req[c] = next_request(c);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while ((req_valid != '0 || responses < accepted) && cycle < CycleLimit) @(posedge clk);
    if (cycle >= CycleLimit) begin
      $fatal(1, "watchdog: %0d of %0d responses in %0d cycles", responses, accepted, cycle);
    end
    $display("%0d requests, %0d responses in %0d cycles", accepted, responses, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
