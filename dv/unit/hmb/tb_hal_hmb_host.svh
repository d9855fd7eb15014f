  // dma responder: reads and writes of client 4 against the host memory

  typedef struct {
    longint addr;
    int length;
    int beats;
    longint due;
    bit retired;
    bit error;
  } dma_job_t;

  dma_job_t rd_jobs[$];
  dma_job_t wr_open[$];
  dma_job_t wr_done[$];
  logic [DMA_COOKIE_W-1:0] wr_open_cookie[$];
  logic [DMA_COOKIE_W-1:0] wr_done_cookie[$];
  byte unsigned wr_open_data[$][$];
  byte unsigned wr_done_data[$][$];
  byte unsigned no_bytes[$];
  int rd_beat_index;
  int wr_beat_index;
  int reads_on_host;
  int writes_on_host;
  int max_reads_on_host;
  int max_writes_on_host;
  int dma_reads;
  int dma_writes;
  longint last_rd_accept;
  longint last_rd_first_beat;

  function automatic int beats_of(longint addr, int length);
    return int'(((addr & 511) + length - 1) >> 6) - int'((addr & 511) >> 6) + 1;
  endfunction

  function automatic bit in_error(longint addr);
    return addr >= error_low && addr < error_high;
  endfunction

  function automatic dma_job_t make_job(longint addr, int length, int low, int high);
    dma_job_t job;
    job.addr = addr;
    job.length = length;
    job.beats = beats_of(addr, length);
    job.retired = !bme || fn_reset;
    job.error = in_error(addr);
    job.due = cycle + pick(low, high);
    return job;
  endfunction

  // read requests and beats
  bit rd_beat_taken;

  always @(posedge clk) begin
    rd_beat_taken = rst_n && rd_beat_valid && rd_beat_ready;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      if ((rd_req.addr & 511) + rd_req.length > 512 || rd_req.length == 0) fail("dma read block");
      check_region(rd_req.addr, int'(rd_req.length));
      rd_jobs.push_back(make_job(rd_req.addr, int'(rd_req.length), rd_latency_min,
                                 rd_latency_max));
      dma_reads++;
      last_rd_accept = cycle;
      if (!rd_jobs[$].retired) reads_on_host++;
      if (reads_on_host > max_reads_on_host) max_reads_on_host = reads_on_host;
    end
    if (rst_n && rd_beat_valid && rd_beat_ready) begin
      if (rd_beat_index == 0) last_rd_first_beat = cycle;
      if (rd_beat.last) begin
        if (!rd_jobs[0].retired) reads_on_host--;
        void'(rd_jobs.pop_front());
        rd_beat_index = 0;
      end else begin
        rd_beat_index++;
      end
    end
  end

  function automatic hal_dma_rd_beat_t make_beat(dma_job_t job, int index);
    hal_dma_rd_beat_t beat;
    longint base;
    base = (job.addr & ~longint'(63)) + 64 * index;
    beat.last = index == job.beats - 1;
    beat.resp = job.retired ? DMA_RETIRED : (job.error ? DMA_ERROR : DMA_OK);
    for (int i = 0; i < 64; i++) beat.data[8*i+:8] = job.retired ? 8'h00 : host_byte(base + i);
    return beat;
  endfunction

  always @(negedge clk) begin
    rd_req_ready <= chance(dma_ready_percent);
    if (!rst_n) begin
      rd_beat_valid <= 1'b0;
      rd_beat <= '0;
    end else if (!rd_beat_valid || rd_beat_taken) begin
      if (rd_jobs.size() != 0 && rd_jobs[0].due <= cycle && chance(beat_ready_percent)) begin
        rd_beat_valid <= 1'b1;
        rd_beat <= make_beat(rd_jobs[0], rd_beat_index);
      end else begin
        rd_beat_valid <= 1'b0;
      end
    end
  end

  // write requests, beats and responses, which may come back in any order
  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if ((wr_req.addr & 511) + wr_req.length > 512 || wr_req.length == 0) fail("dma write block");
      check_region(wr_req.addr, int'(wr_req.length));
      wr_open.push_back(make_job(wr_req.addr, int'(wr_req.length), wr_latency_min,
                                 wr_latency_max));
      wr_open_cookie.push_back(wr_req.cookie);
      wr_open_data.push_back(no_bytes);
      dma_writes++;
      if (!wr_open[$].retired) writes_on_host++;
      if (writes_on_host > max_writes_on_host) max_writes_on_host = writes_on_host;
    end
    if (rst_n && wr_beat_valid && wr_beat_ready) take_write_beat();
  end

  task automatic take_write_beat();
    for (int i = 0; i < 64; i++) wr_open_data[0].push_back(wr_beat.data[8*i+:8]);
    wr_beat_index++;
    if (wr_beat.last != (wr_beat_index == wr_open[0].beats)) fail("dma write last");
    if (wr_beat_index == wr_open[0].beats) begin
      wr_beat_index = 0;
      if (wr_open[0].retired || wr_open[0].due <= cycle) wr_open[0].due = cycle + 1;
      wr_done.push_back(wr_open.pop_front());
      wr_done_cookie.push_back(wr_open_cookie.pop_front());
      wr_done_data.push_back(wr_open_data.pop_front());
    end
  endtask

  task automatic land_write(int index);
    dma_job_t job;
    longint base;
    job  = wr_done[index];
    base = job.addr & ~longint'(63);
    if (job.retired || job.error) return;
    for (longint a = job.addr; a < job.addr + job.length; a++) begin
      int lane;
      lane = int'(a - base);
      host_mem[a] = wr_done_data[index][lane];
    end
  endtask

  function automatic int due_write();
    int found;
    found = -1;
    foreach (wr_done[i]) begin
      if (wr_done[i].due <= cycle && (found < 0 || chance(50))) found = i;
    end
    return found;
  endfunction

  always @(negedge clk) begin
    int index;
    wr_req_ready  <= chance(dma_ready_percent) && wr_open.size() == 0;
    wr_beat_ready <= wr_open.size() != 0 && chance(beat_ready_percent);
    index = due_write();
    if (rst_n && index >= 0) begin
      land_write(index);
      wr_rsp_valid <= 1'b1;
      wr_rsp.cookie <= wr_done_cookie[index];
      wr_rsp.resp <= wr_done[index].retired ? DMA_RETIRED :
          (wr_done[index].error ? DMA_ERROR : DMA_OK);
      if (!wr_done[index].retired) writes_on_host--;
      wr_done.delete(index);
      wr_done_cookie.delete(index);
      wr_done_data.delete(index);
    end else begin
      wr_rsp_valid <= 1'b0;
    end
  end

  function automatic bit host_quiet();
    return rd_jobs.size() == 0 && wr_open.size() == 0 && wr_done.size() == 0;
  endfunction
