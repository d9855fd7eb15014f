module tb_hal_prp_sgl;

  import hal_pkg::*;
  import tb_prp_sgl_pkg::*;

  localparam int InitialCredits = 12;

  logic clk;
  logic rst_n;
  longint cycle = 0;
  longint watchdog_limit;
  string test_name;
  int ready_percent;
  int max_latency;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= #1 cycle + 1;

  // dut signals
  logic walk_valid;
  logic walk_ready;
  hal_tag_msg_t walk;
  logic walk_ctx_rd_valid;
  tag_t walk_ctx_rd_tag;
  hal_ctx_walk_t walk_ctx;
  logic h2d_ctx_rd_valid;
  tag_t h2d_ctx_rd_tag;
  hal_ctx_data_t h2d_ctx;
  logic d2h_ctx_rd_valid;
  tag_t d2h_ctx_rd_tag;
  hal_ctx_data_t d2h_ctx;
  hal_quota_t [NUM_FN-1:0] quota;
  logic disp_valid;
  logic disp_ready;
  hal_disp_t disp;
  logic walk_cpl_valid;
  logic walk_cpl_ready;
  hal_cpl_req_t walk_cpl;
  logic [2:0] rd_req_valid;
  logic [2:0] rd_req_ready;
  hal_dma_rd_req_t rd_req[3];
  logic [2:0] rd_beat_valid;
  logic [2:0] rd_beat_ready;
  hal_dma_rd_beat_t rd_beat[3];
  logic [1:0] wr_req_valid;
  logic [1:0] wr_req_ready;
  hal_dma_wr_req_t wr_req[2];
  logic [1:0] wr_beat_valid;
  logic [1:0] wr_beat_ready;
  hal_dma_wr_beat_t wr_beat[2];
  logic [1:0] wr_rsp_valid;
  hal_dma_wr_rsp_t wr_rsp[2];
  logic h2d_start_valid;
  hal_h2d_start_t h2d_start;
  logic h2d_abort_valid;
  tag_t h2d_abort_tag;
  logic credit_valid;
  logic [BE_CREDIT_W-1:0] credit_count;
  logic be_wr_valid;
  logic be_wr_ready;
  hal_be_beat_t be_wr;
  logic be_rd_valid;
  logic be_rd_ready;
  hal_be_beat_t be_rd;
  logic meta_wr_valid;
  logic meta_wr_ready;
  hal_pi_meta_wr_t meta_wr;
  logic [NUM_FN-1:0] fn_h2d_busy;
  logic data_dec_valid;
  tag_t data_dec_tag;
  logic data_err_valid;
  tag_t data_err_tag;
  logic wr_issue_valid;
  tag_t wr_issue_tag;
  logic wr_done_valid;
  tag_t wr_done_tag;
  logic h2d_done_valid;
  tag_t h2d_done_tag;
  logic move_req_valid;
  logic move_req_ready;
  hal_move_req_t move_req;
  logic move_done_valid;
  logic move_done_error;
  logic buf_rd_valid;
  logic [5:0] buf_rd_row;
  logic [HOST_DATA_W-1:0] buf_rd_data;
  logic buf_wr_valid;
  logic [5:0] buf_wr_row;
  logic [HOST_DATA_W-1:0] buf_wr_data;
  logic [NUM_FN-1:0] fn_quiesce;
  logic [NUM_FN-1:0] pcie_bme;
  logic free_valid;
  tag_t free_tag;

  hal_prp_sgl u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .walk_valid_i        (walk_valid),
      .walk_ready_o        (walk_ready),
      .walk_i              (walk),
      .walk_ctx_rd_valid_o (walk_ctx_rd_valid),
      .walk_ctx_rd_tag_o   (walk_ctx_rd_tag),
      .walk_ctx_i          (walk_ctx),
      .h2d_ctx_rd_valid_o  (h2d_ctx_rd_valid),
      .h2d_ctx_rd_tag_o    (h2d_ctx_rd_tag),
      .h2d_ctx_i           (h2d_ctx),
      .d2h_ctx_rd_valid_o  (d2h_ctx_rd_valid),
      .d2h_ctx_rd_tag_o    (d2h_ctx_rd_tag),
      .d2h_ctx_i           (d2h_ctx),
      .quota_i             (quota),
      .disp_valid_o        (disp_valid),
      .disp_ready_i        (disp_ready),
      .disp_o              (disp),
      .walk_cpl_valid_o    (walk_cpl_valid),
      .walk_cpl_ready_i    (walk_cpl_ready),
      .walk_cpl_o          (walk_cpl),
      .walk_rd_req_valid_o (rd_req_valid[0]),
      .walk_rd_req_ready_i (rd_req_ready[0]),
      .walk_rd_req_o       (rd_req[0]),
      .walk_rd_beat_valid_i(rd_beat_valid[0]),
      .walk_rd_beat_ready_o(rd_beat_ready[0]),
      .walk_rd_beat_i      (rd_beat[0]),
      .h2d_rd_req_valid_o  (rd_req_valid[1]),
      .h2d_rd_req_ready_i  (rd_req_ready[1]),
      .h2d_rd_req_o        (rd_req[1]),
      .h2d_rd_beat_valid_i (rd_beat_valid[1]),
      .h2d_rd_beat_ready_o (rd_beat_ready[1]),
      .h2d_rd_beat_i       (rd_beat[1]),
      .adm_rd_req_valid_o  (rd_req_valid[2]),
      .adm_rd_req_ready_i  (rd_req_ready[2]),
      .adm_rd_req_o        (rd_req[2]),
      .adm_rd_beat_valid_i (rd_beat_valid[2]),
      .adm_rd_beat_ready_o (rd_beat_ready[2]),
      .adm_rd_beat_i       (rd_beat[2]),
      .d2h_wr_req_valid_o  (wr_req_valid[0]),
      .d2h_wr_req_ready_i  (wr_req_ready[0]),
      .d2h_wr_req_o        (wr_req[0]),
      .d2h_wr_beat_valid_o (wr_beat_valid[0]),
      .d2h_wr_beat_ready_i (wr_beat_ready[0]),
      .d2h_wr_beat_o       (wr_beat[0]),
      .d2h_wr_rsp_valid_i  (wr_rsp_valid[0]),
      .d2h_wr_rsp_i        (wr_rsp[0]),
      .adm_wr_req_valid_o  (wr_req_valid[1]),
      .adm_wr_req_ready_i  (wr_req_ready[1]),
      .adm_wr_req_o        (wr_req[1]),
      .adm_wr_beat_valid_o (wr_beat_valid[1]),
      .adm_wr_beat_ready_i (wr_beat_ready[1]),
      .adm_wr_beat_o       (wr_beat[1]),
      .adm_wr_rsp_valid_i  (wr_rsp_valid[1]),
      .adm_wr_rsp_i        (wr_rsp[1]),
      .h2d_start_valid_i   (h2d_start_valid),
      .h2d_start_i         (h2d_start),
      .h2d_abort_valid_i   (h2d_abort_valid),
      .h2d_abort_tag_i     (h2d_abort_tag),
      .credit_valid_i      (credit_valid),
      .credit_count_i      (credit_count),
      .wr_beat_valid_o     (be_wr_valid),
      .wr_beat_ready_i     (be_wr_ready),
      .wr_beat_o           (be_wr),
      .rd_beat_valid_i     (be_rd_valid),
      .rd_beat_ready_o     (be_rd_ready),
      .rd_beat_i           (be_rd),
      .meta_wr_valid_i     (meta_wr_valid),
      .meta_wr_ready_o     (meta_wr_ready),
      .meta_wr_i           (meta_wr),
      .fn_h2d_busy_o       (fn_h2d_busy),
      .data_dec_valid_o    (data_dec_valid),
      .data_dec_tag_o      (data_dec_tag),
      .data_err_valid_o    (data_err_valid),
      .data_err_tag_o      (data_err_tag),
      .wr_issue_valid_o    (wr_issue_valid),
      .wr_issue_tag_o      (wr_issue_tag),
      .wr_done_valid_o     (wr_done_valid),
      .wr_done_tag_o       (wr_done_tag),
      .h2d_done_valid_o    (h2d_done_valid),
      .h2d_done_tag_o      (h2d_done_tag),
      .move_req_valid_i    (move_req_valid),
      .move_req_ready_o    (move_req_ready),
      .move_req_i          (move_req),
      .move_done_valid_o   (move_done_valid),
      .move_done_error_o   (move_done_error),
      .buf_rd_valid_o      (buf_rd_valid),
      .buf_rd_row_o        (buf_rd_row),
      .buf_rd_data_i       (buf_rd_data),
      .buf_wr_valid_o      (buf_wr_valid),
      .buf_wr_row_o        (buf_wr_row),
      .buf_wr_data_o       (buf_wr_data),
      .fn_quiesce_i        (fn_quiesce),
      .pcie_bme_i          (pcie_bme),
      .free_valid_i        (free_valid),
      .free_tag_i          (free_tag)
  );

  // host memory clients
  for (genvar c = 0; c < 3; c++) begin : g_read
    tb_dma_read #(
        .CLIENT(c)
    ) u_read (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .req_valid_i    (rd_req_valid[c]),
        .req_ready_o    (rd_req_ready[c]),
        .req_i          (rd_req[c]),
        .beat_valid_o   (rd_beat_valid[c]),
        .beat_ready_i   (rd_beat_ready[c]),
        .beat_o         (rd_beat[c]),
        .ready_percent_i(ready_percent),
        .max_latency_i  (max_latency)
    );
  end

  // device-to-host writes can be held apart from the other ports
  bit d2h_hold;

  for (genvar c = 0; c < 2; c++) begin : g_write
    tb_dma_write #(
        .ADMIN(c == 1)
    ) u_write (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .req_valid_i    (wr_req_valid[c]),
        .req_ready_o    (wr_req_ready[c]),
        .req_i          (wr_req[c]),
        .beat_valid_i   (wr_beat_valid[c]),
        .beat_ready_o   (wr_beat_ready[c]),
        .beat_i         (wr_beat[c]),
        .rsp_valid_o    (wr_rsp_valid[c]),
        .rsp_o          (wr_rsp[c]),
        .ready_percent_i(c == 0 && d2h_hold ? 0 : ready_percent),
        .max_latency_i  (max_latency)
    );
  end

  // command context, three read ports with one cycle of latency
  hal_ctx_data_t ctx_mem[NUM_TAGS];
  haddr_t mptr_mem[NUM_TAGS];

  always @(posedge clk) begin
    if (walk_ctx_rd_valid) walk_ctx <= #1 '{data: ctx_mem[walk_ctx_rd_tag], mptr: mptr_mem[walk_ctx_rd_tag]};
    if (h2d_ctx_rd_valid) h2d_ctx <= #1 ctx_mem[h2d_ctx_rd_tag];
    if (d2h_ctx_rd_valid) d2h_ctx <= #1 ctx_mem[d2h_ctx_rd_tag];
  end

  // admin buffer rows
  logic [HOST_DATA_W-1:0] buf_mem[64];

  always @(posedge clk) begin
    if (buf_rd_valid) buf_rd_data <= #1 buf_mem[buf_rd_row];
    if (buf_wr_valid) buf_mem[buf_wr_row] <= #1 buf_wr_data;
  end

  // per-tag bookkeeping
  tb_chunk_t chunks[NUM_TAGS][$];
  tb_seg_t segs[NUM_TAGS][$];
  int next_chunk[NUM_TAGS];
  int packet_bytes[NUM_TAGS];
  int disp_seen[NUM_TAGS];
  hal_disp_t disp_last[NUM_TAGS];
  longint unsigned meta_expected[NUM_TAGS];
  int cpl_seen[NUM_TAGS];
  hal_status_t cpl_status[NUM_TAGS];
  int done_seen[NUM_TAGS];
  int dec_seen[NUM_TAGS];
  int issue_seen[NUM_TAGS];
  int wr_done_seen[NUM_TAGS];
  int err_seen[NUM_TAGS];
  int packets_sent[NUM_TAGS];
  int poisoned[NUM_TAGS];
  bit tag_busy[NUM_TAGS];
  int read_next[NUM_TAGS];
  int read_packet_max[NUM_TAGS];
  int read_stop[NUM_TAGS];
  bit read_ended[NUM_TAGS];
  bit free_sent[NUM_TAGS];
  // commands of the function whose bus master enable is cleared under them
  bit bme_tag[NUM_TAGS];
  int bme_fn = -1;
  int bme_walk_errors;
  int bme_poisoned;
  // metadata buffer of a command and the first transfer offset of its beats
  // that hal_pi marks not to be written
  longint unsigned meta_base[NUM_TAGS];
  int no_write_from[NUM_TAGS];
  int meta_writes_due[NUM_TAGS];
  int meta_writes_issued[NUM_TAGS];
  int meta_write_packet[NUM_TAGS][$];
  int dec_packets[NUM_TAGS];
  int meta_beats_seen;
  int meta_poisoned_seen;
  int meta_writes_seen;
  int no_write_beats_seen;
  int read_active[$];
  int commands_done;
  int credits_returned;
  longint unsigned next_page;

  // walk results
  always @(posedge clk) begin
    disp_ready <= #1 $urandom_range(99) < 80;
    walk_cpl_ready <= #1 $urandom_range(99) < 80;
    if (rst_n) begin
      if (disp_valid && disp_ready) begin
        disp_seen[disp.tag]++;
        disp_last[disp.tag] = disp;
      end
      if (walk_cpl_valid && walk_cpl_ready) begin
        cpl_seen[walk_cpl.tag]++;
        cpl_status[walk_cpl.tag] = walk_cpl.status;
      end
      if (h2d_done_valid) done_seen[h2d_done_tag]++;
      if (data_dec_valid) dec_seen[data_dec_tag]++;
      if (wr_issue_valid) issue_seen[wr_issue_tag]++;
      if (wr_done_valid) wr_done_seen[wr_done_tag]++;
      if (data_err_valid) err_seen[data_err_tag]++;
    end
  end

  // write packets against the reference chunks. the ports are not watched
  // in reset, because a reset that starts low without an edge reaches the
  // asynchronous flops only at the first clock edge
  int credit_due[$];

  always @(posedge clk) begin
    be_wr_ready <= #1 $urandom_range(99) < ready_percent;
    if (rst_n && be_wr_valid && be_wr_ready) begin
      int t;
      tb_chunk_t c;
      t = int'(be_wr.tag);
      if (!tag_busy[t] || next_chunk[t] >= chunks[t].size()) begin
        fail($sformatf("unexpected packet beat of tag %0d", t));
      end else begin
        c = chunks[t][next_chunk[t]];
        if (be_wr.meta_chunk) meta_beats_seen++;
        if (be_wr.meta_chunk && be_wr.poison) meta_poisoned_seen++;
        if (be_wr.meta_chunk != c.meta || (c.meta && !be_wr.last)) begin
          fail($sformatf("tag %0d beat at offset %0d: metadata flag %0d last %0d, expected %0d",
                         t, c.offset, be_wr.meta_chunk, be_wr.last, c.meta));
        end
        if (be_wr.offset != XFER_OFF_W'(c.offset)) begin
          fail($sformatf("tag %0d packet offset %0d, expected %0d", t, be_wr.offset, c.offset));
        end
        for (int l = 0; l < 64; l++) begin
          int x;
          bit in_chunk;
          x = (c.offset & ~63) + packet_bytes[t] + l;
          in_chunk = x >= c.offset && x < c.offset + c.length;
          if (be_wr.keep[l] != in_chunk) begin
            fail($sformatf("tag %0d keep lane %0d at offset %0d", t, l, x));
            break;
          end
          if (in_chunk && !be_wr.poison && be_wr.data[l*8+:8] != mem_byte(
                  c.addr + longint'(x - int'(c.offset))
              )) begin
            fail($sformatf("tag %0d data at offset %0d", t, x));
            break;
          end
        end
        if (be_wr.poison != block_hit(
                read_error_block, c.addr, c.length
            ) && !(bme_tag[t] && be_wr.poison)) begin
          fail($sformatf("tag %0d poison %0d at offset %0d", t, be_wr.poison, c.offset));
        end
        packet_bytes[t] += 64;
        if (be_wr.last) begin
          if (packet_bytes[t] != ((c.offset % 64 + c.length + 63) / 64) * 64) begin
            fail($sformatf("tag %0d packet at %0d has the wrong beat count", t, c.offset));
          end
          if (be_wr.poison) poisoned[t]++;
          if (be_wr.poison && bme_tag[t]) bme_poisoned++;
          packet_bytes[t] = 0;
          next_chunk[t]++;
          // a metadata chunk never becomes a packet, so it returns no credit
          if (!c.meta) credit_due.push_back(int'(cycle) + 1 + $urandom_range(20));
        end
      end
    end
  end

  // credits come back one per packet, sometimes several in one event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid <= #1 1'b0;
      credit_count <= #1'0;
    end else begin
      int due;
      due = 0;
      while (credit_due.size() != 0 && credit_due[0] <= int'(cycle) && due < 3) begin
        void'(credit_due.pop_front());
        due++;
      end
      credit_valid <= #1 due != 0;
      credit_count <= #1 BE_CREDIT_W'(due);
      credits_returned += due;
    end
  end

  // request queues toward the dut
  hal_tag_msg_t walk_queue[$];
  hal_h2d_start_t start_queue[$];
  tag_t abort_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid <= #1 1'b0;
      h2d_start_valid <= #1 1'b0;
      h2d_abort_valid <= #1 1'b0;
    end else begin
      if (walk_valid && walk_ready) walk_valid <= 1'b0;
      if (!walk_valid || walk_ready) begin
        if (walk_queue.size() != 0 && $urandom_range(3) != 0) begin
          walk_valid <= #1 1'b1;
          walk <= #1 walk_queue.pop_front();
        end
      end
      h2d_start_valid <= #1 1'b0;
      if (start_queue.size() != 0 && $urandom_range(3) != 0) begin
        h2d_start_valid <= #1 1'b1;
        h2d_start <= #1 start_queue.pop_front();
      end
      h2d_abort_valid <= #1 1'b0;
      if (abort_queue.size() != 0) begin
        h2d_abort_valid <= #1 1'b1;
        h2d_abort_tag   <= #1 abort_queue.pop_front();
      end
    end
  end

  // tag frees, one per cycle as from the completion queue
  tag_t free_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= #1 1'b0;
      free_tag   <= #1'0;
    end else begin
      free_valid <= #1 1'b0;
      if (free_queue.size() != 0 && $urandom_range(1) != 0) begin
        free_valid <= #1 1'b1;
        free_tag   <= #1 free_queue[0];
        free_sent[free_queue.pop_front()] = 1;
      end
    end
  end

  function automatic bit slot_held(int tag);
    for (int s = 0; s < NUM_SEG_SLOTS; s++) begin
      if (u_dut.u_seg_store.busy_q[s] && u_dut.u_seg_store.slot_tag_q[s] == tag_t'(tag)) return 1;
    end
    return 0;
  endfunction

  // read packets, interleaved between tags
  hal_be_beat_t read_beats[$];
  int read_beat_metas[$];
  hal_pi_meta_wr_t meta_pending[$];
  hal_pi_meta_wr_t meta_ready[$];
  int beats_left[NUM_TAGS];

  // a gathered metadata write of blocks first to first + count - 1
  function automatic hal_pi_meta_wr_t meta_write(int tag, int first, int count);
    hal_pi_meta_wr_t w;
    longint unsigned start;
    w = '0;
    start = meta_base[tag] + 8 * first;
    w.tag = tag_t'(tag);
    w.addr = start;
    w.length = META_LEN_W'(8 * count);
    for (int b = 0; b < count; b++) begin
      for (int i = 0; i < 8; i++) begin
        int lane;
        lane = int'(start % 64) + 8 * b + i;
        w.data[lane/64][(lane%64)*8+:8] = meta_pattern(tag, first + b, i);
      end
    end
    return w;
  endfunction

  // Metadata of the blocks that end in a packet is gathered as hal_pi does:
  // a write closes after eight blocks, at a 512-byte host boundary of the
  // metadata buffer and at the packet's end, and goes out with the beat
  // that closes it.
  function automatic void queue_packet(int tag, int offset, int length);
    int beats;
    int block_bytes;
    int first;
    int count;
    bit meta;
    beats = (offset % 64 + length + 63) / 64;
    meta = ctx_mem[tag].meta;
    block_bytes = 1 << ctx_mem[tag].lbads;
    count = 0;
    first = 0;
    for (int j = 0; j < beats; j++) begin
      hal_be_beat_t beat;
      int closed;
      int base;
      beat = '0;
      beat.tag = tag_t'(tag);
      beat.offset = XFER_OFF_W'(offset);
      beat.last = j == beats - 1;
      base = (offset & ~63) + 64 * j;
      beat.no_write = no_write_from[tag] >= 0 && base >= no_write_from[tag];
      for (int l = 0; l < 64; l++) begin
        int x;
        x = base + l;
        beat.keep[l] = x >= offset && x < offset + length;
        beat.data[l*8+:8] = beat.keep[l] ? pattern(tag, x) : 8'hEE;
      end
      closed = 0;
      if (meta && (base + 64) % block_bytes == 0) begin
        int block;
        block = (base + 64) / block_bytes - 1;
        if (count == 0) first = block;
        count++;
        if (count == 8 || (meta_base[tag] + 8 * (block + 1)) % 512 == 0) begin
          meta_pending.push_back(meta_write(tag, first, count));
          meta_write_packet[tag].push_back(packets_sent[tag]);
          closed++;
          count = 0;
        end
      end
      if (meta && beat.last && count != 0) begin
        meta_pending.push_back(meta_write(tag, first, count));
        meta_write_packet[tag].push_back(packets_sent[tag]);
        closed++;
        count = 0;
      end
      meta_writes_due[tag] += closed;
      read_beats.push_back(beat);
      read_beat_metas.push_back(closed);
      beats_left[tag]++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_rd_valid <= #1 1'b0;
      be_rd <= #1'0;
    end else begin
      if (be_rd_valid && be_rd_ready) begin
        if (be_rd.no_write) no_write_beats_seen++;
        beats_left[be_rd.tag]--;
        void'(read_beats.pop_front());
        void'(read_beat_metas.pop_front());
      end
      if (meta_wr_valid && meta_wr_ready) void'(meta_ready.pop_front());
      if (read_beats.size() == 0 && read_active.size() != 0) begin
        int pick;
        int t;
        int length;
        int left;
        pick = $urandom_range(read_active.size() - 1);
        t = read_active[pick];
        left = int'(ctx_mem[t].length) - read_next[t];
        length = 512 * (1 + $urandom_range(read_packet_max[t] - 1));
        // be_port drops the rest of a tag's data from its first dropped packet
        if ((read_stop[t] >= 0 && packets_sent[t] >= read_stop[t]) ||
            (bme_tag[t] && retired_fn[ctx_mem[t].fn])) begin
          // the back end ends the command here, or be_port drops the rest
          read_active.delete(pick);
          read_ended[t] = 1;
        end else begin
          if (length >= left) begin
            length = left;
            read_active.delete(pick);
            read_ended[t] = 1;
          end
          packets_sent[t]++;
          queue_packet(t, read_next[t], length);
          read_next[t] += length;
        end
      end
      // a beat is offered with the metadata writes it closes, and the next
      // beat waits until they are taken, as hal_pi holds its stream
      if (be_rd_valid && !be_rd_ready) begin
        be_rd_valid <= #1 1'b1;
      end else if (read_beats.size() != 0 && meta_ready.size() == 0 &&
                   $urandom_range(99) < ready_percent) begin
        be_rd_valid <= #1 1'b1;
        be_rd <= #1 read_beats[0];
        repeat (read_beat_metas[0]) meta_ready.push_back(meta_pending.pop_front());
        read_beat_metas[0] = 0;
      end else begin
        // the payload is undefined between beats, as an empty read buffer leaves it
        be_rd_valid <= #1 1'b0;
        be_rd <= #1'x;
      end
      meta_wr_valid <= #1 meta_ready.size() != 0;
      if (meta_ready.size() != 0) meta_wr <= #1 meta_ready[0];
    end
  end

  // Metadata writes are seen on the write port in the order they were
  // offered, and each must be there before the data count of its packet
  // goes down.
  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_req_valid[0] && wr_req_ready[0] && data_owner.exists(wr_req[0].addr) &&
          data_owner[wr_req[0].addr][19]) begin
        int t;
        t = int'(wr_req[0].cookie);
        meta_writes_issued[t]++;
        meta_writes_seen++;
      end
      if (data_dec_valid) begin
        int t;
        int packet;
        t = int'(data_dec_tag);
        dec_packets[t]++;
        packet = dec_packets[t];
        for (int i = meta_writes_issued[t]; i < meta_write_packet[t].size(); i++) begin
          if (meta_write_packet[t][i] <= packet) begin
            fail($sformatf("tag %0d packet %0d counted down before its metadata write %0d", t,
                           packet, i));
            break;
          end
        end
      end
    end
  end

  // buffers
  function automatic longint unsigned alloc_pages(int count, int mps);
    longint unsigned base;
    base = (next_page + page_size(mps) - 1) & ~(page_size(mps) - 1);
    next_page = base + page_size(mps) * (count + $urandom_range(2));
    return base;
  endfunction

  function automatic void mark_data(int tag, bit write);
    foreach (segs[tag][s]) begin
      int offset;
      offset = 0;
      for (int i = 0; i < s; i++) offset += segs[tag][i].length;
      for (int unsigned b = 0; b < segs[tag][s].length; b++) begin
        longint unsigned a;
        a = segs[tag][s].addr + b;
        if (data_owner.exists(a)) fail($sformatf("test buffers overlap at %h", a));
        data_owner[a] = (tag << 20) | (offset + b);
        if (write) host_mem[a] = byte'($urandom);
      end
    end
  endfunction

  function automatic void release_data(int tag);
    foreach (segs[tag][s]) begin
      for (int unsigned b = 0; b < segs[tag][s].length; b++) begin
        void'(data_owner.delete(segs[tag][s].addr + b));
      end
    end
  endfunction

  // metadata buffer bytes carry bit 19 in their owner entry
  function automatic int tag_meta_bytes(int tag);
    return 8 * (int'(ctx_mem[tag].length) >> ctx_mem[tag].lbads);
  endfunction

  function automatic void mark_meta(int tag, bit write);
    for (int i = 0; i < tag_meta_bytes(tag); i++) begin
      longint unsigned a;
      a = meta_base[tag] + i;
      if (data_owner.exists(a)) fail($sformatf("metadata buffer overlaps at %h", a));
      data_owner[a] = (tag << 20) | (1 << 19) | i;
      if (write) host_mem[a] = byte'($urandom);
    end
  endfunction

  function automatic void release_meta(int tag);
    for (int i = 0; i < tag_meta_bytes(tag); i++) void'(data_owner.delete(meta_base[tag] + i));
  endfunction

  function automatic void check_meta_written(int tag);
    for (int i = 0; i < tag_meta_bytes(tag); i++) begin
      longint unsigned a;
      a = meta_base[tag] + i;
      if (mem_byte(a) != meta_pattern(tag, i / 8, i % 8) || !write_count.exists(a) ||
          write_count[a] != 1) begin
        fail($sformatf("tag %0d metadata byte %0d (%h)", tag, i, a));
        return;
      end
    end
    if (meta_writes_issued[tag] != meta_writes_due[tag]) begin
      fail($sformatf("tag %0d %0d metadata writes issued, %0d due", tag, meta_writes_issued[tag],
                     meta_writes_due[tag]));
    end
  endfunction

  function automatic void mark_list(longint unsigned addr, int bytes);
    for (int b = 0; b < bytes; b++) list_bytes[addr+b] = 1;
  endfunction

  // a PRP buffer with a list that starts at list_offset in its page
  function automatic hal_ctx_data_t prp_buffer(int fn, bit write, int length, int mps,
                                               int prp1_offset, int list_offset);
    hal_ctx_data_t   c;
    longint unsigned page;
    longint unsigned first;
    c = '0;
    page = page_size(mps);
    c.fn = fn_t'(fn);
    c.dir = write ? DIR_H2D : DIR_D2H;
    c.mps = 4'(mps);
    c.length = XFER_LEN_W'(length);
    c.dptr1 = alloc_pages(1, mps) + prp1_offset;
    first = page - prp1_offset;
    if (length <= first) begin
      c.form = FORM_PRP1;
    end else if (length - first <= page) begin
      c.form  = FORM_PRP2_PAGE;
      c.dptr2 = alloc_pages(1, mps);
    end else begin
      longint unsigned entry;
      int needed;
      c.form  = FORM_PRP_LIST;
      needed  = int'((length - first + page - 1) / page);
      entry   = alloc_pages(1, mps) + list_offset;
      c.dptr2 = entry;
      while (needed > 0) begin
        mark_list(entry, 8);
        if (entry % page == page - 8 && needed > 1) begin
          longint unsigned next;
          next = alloc_pages(1, mps);
          put_qword(entry, next);
          entry = next;
        end else begin
          put_qword(entry, alloc_pages(1, mps));
          entry += 8;
          needed--;
        end
      end
    end
    return c;
  endfunction

  // an SGL with blocks data blocks spread over segments of at most per_segment
  function automatic hal_ctx_data_t sgl_buffer(int fn, bit write, int length, int blocks,
                                               int per_segment);
    hal_ctx_data_t c;
    longint unsigned seg_addr;
    int left;
    int made;
    c = '0;
    c.fn = fn_t'(fn);
    c.dir = write ? DIR_H2D : DIR_D2H;
    c.length = XFER_LEN_W'(length);
    c.form = FORM_SGL_WALK;
    left = length;
    made = 0;
    seg_addr = alloc_pages(1, 0) + 16 * $urandom_range(8);
    begin
      int in_segment;
      bit last;
      in_segment = (blocks - made <= per_segment) ? blocks - made : per_segment - 1;
      last = blocks - made <= per_segment;
      c.dptr1 = seg_addr;
      c.dptr2 = {4'(last ? 3 : 2), 28'd0, 32'((in_segment + (last ? 0 : 1)) * 16)};
    end
    while (made < blocks) begin
      int in_segment;
      bit last;
      last = blocks - made <= per_segment;
      in_segment = last ? blocks - made : per_segment - 1;
      for (int i = 0; i < in_segment; i++) begin
        int length_block;
        longint unsigned data;
        length_block = (made == blocks - 1) ? left : 1 + $urandom_range(left / (blocks - made));
        if (length_block > left) length_block = left;
        begin
          int start;
          start = $urandom_range(4000);
          data  = alloc_pages((start + length_block + 4095) / 4096, 0) + start;
        end
        put_descriptor(seg_addr + 16 * i, data, length_block, 8'h00);
        left -= length_block;
        made++;
      end
      mark_list(seg_addr, 16 * (in_segment + (last ? 0 : 1)));
      if (!last) begin
        longint unsigned next;
        int next_count;
        bit next_last;
        next = alloc_pages(1, 0) + 16 * $urandom_range(8);
        next_last = blocks - made <= per_segment;
        next_count = next_last ? blocks - made : per_segment;
        put_descriptor(seg_addr + 16 * in_segment, next, 16 * next_count,
                       next_last ? 8'h30 : 8'h20);
        seg_addr = next;
      end
    end
    return c;
  endfunction

  function automatic bit is_walk(hal_ctx_data_t c);
    return c.form == FORM_PRP_LIST || c.form == FORM_SGL_WALK || c.meta_walk;
  endfunction

  // the metadata descriptor at mptr: one data block of 8 bytes per logical block
  function automatic int expected_meta(int tag);
    longint unsigned mptr;
    longint unsigned word;
    longint unsigned needed;
    mptr = mptr_mem[tag];
    meta_expected[tag] = 0;
    if (!ctx_mem[tag].meta_walk) return 0;
    if (block_hit(read_error_block, mptr, 16)) return SC_DATA_TRANSFER_ERROR;
    word = mem_qword(mptr + 8);
    needed = (longint'(ctx_mem[tag].length) >> ctx_mem[tag].lbads) * 8;
    if (word[63:56] != 8'h00) return SC_SGL_TYPE_INVALID;
    if (longint'(word[31:0]) < needed) return SC_METADATA_SGL_LENGTH_INVALID;
    meta_expected[tag] = mem_qword(mptr);
    return 0;
  endfunction

  // expected walk result from the reference rules
  function automatic int expected_status(int tag);
    int status;
    bit list_error;
    tb_seg_t found[$];
    list_error = 0;
    if (ctx_mem[tag].form == FORM_SGL_WALK) begin
      status = build_sgl(ctx_mem[tag], found);
    end else if (ctx_mem[tag].form == FORM_SGL_BLOCK) begin
      found.delete();
      found.push_back('{ctx_mem[tag].dptr1, int'(ctx_mem[tag].length)});
      status = 0;
    end else begin
      status = build_prp(ctx_mem[tag], found, list_error);
    end
    if (list_error) status = SC_DATA_TRANSFER_ERROR;
    segs[tag] = found;
    // a metadata descriptor error comes before any error of the data walk
    begin
      int meta_status;
      meta_status = expected_meta(tag);
      if (meta_status != 0) status = meta_status;
    end
    return status;
  endfunction

  function automatic void check_read_data(int tag);
    int offset;
    bit write_error;
    offset = 0;
    write_error = 0;
    foreach (segs[tag][s]) begin
      write_error |= block_hit(write_error_block, segs[tag][s].addr, segs[tag][s].length);
      for (int unsigned b = 0; b < segs[tag][s].length; b++) begin
        longint unsigned a;
        a = segs[tag][s].addr + b;
        if (mem_byte(
                a
            ) != pattern(
                tag, offset
            ) || !write_count.exists(
                a
            ) || write_count[a] != 1) begin
          fail($sformatf("tag %0d host byte at offset %0d (%h)", tag, offset, a));
          break;
        end
        offset++;
      end
    end
    if (write_error != (err_seen[tag] != 0)) begin
      fail($sformatf("tag %0d write error %0d reported %0d", tag, write_error, err_seen[tag]));
    end
  endfunction

  // bytes of the packets sent before an early end, and nothing beyond them
  function automatic void check_partial_data(int tag, int sent);
    int offset;
    offset = 0;
    foreach (segs[tag][s]) begin
      for (int unsigned b = 0; b < segs[tag][s].length; b++) begin
        longint unsigned a;
        bit written;
        a = segs[tag][s].addr + b;
        written = write_count.exists(a) && write_count[a] != 0;
        if (offset < sent && (mem_byte(
                a
            ) != pattern(
                tag, offset
            ) || !written || write_count[a] != 1)) begin
          fail($sformatf("tag %0d host byte at offset %0d (%h)", tag, offset, a));
          return;
        end
        if (offset >= sent && written) begin
          fail($sformatf("tag %0d byte at offset %0d written after the end", tag, offset));
          return;
        end
        offset++;
      end
    end
  endfunction

  // one command through walk, data and completion; each worker has its own
  // static copy of the task because forked automatic frames are not
  // reliable in every simulator
  typedef struct {
    hal_ctx_data_t ctx;
    longint unsigned mptr;
    int packet_max;
    int abort_after;
    int stop_after;
    longint unsigned meta_addr;
    int no_write_from;
  } job_t;

  localparam int Workers = 12;

  job_t jobs[$];
  int free_tags[$];
  int running;

  for (genvar w = 0; w < Workers; w++) begin : g_worker
    task run_command(int tag, hal_ctx_data_t c, longint unsigned mptr, int packet_max,
                     int abort_after, int stop_after, longint unsigned meta_addr, int no_write);
      int status;
      bit write;
      write = c.dir == DIR_H2D;
      ctx_mem[tag] = c;
      mptr_mem[tag] = mptr;
      tag_busy[tag] = 1;
      no_write_from[tag] = no_write;
      meta_writes_due[tag] = 0;
      meta_writes_issued[tag] = 0;
      meta_write_packet[tag].delete();
      dec_packets[tag] = 0;
      status = expected_status(tag);
      // a walked metadata address replaces the one given
      if (c.meta_walk) meta_addr = meta_expected[tag];
      meta_base[tag] = meta_addr;
      build_chunks(segs[tag], chunks[tag]);
      if (write && c.meta) begin
        tb_chunk_t data[$];
        data = chunks[tag];
        add_meta_chunks(data, meta_addr, 1 << c.lbads, c.length, chunks[tag]);
      end
      next_chunk[tag] = 0;
      packet_bytes[tag] = 0;
      disp_seen[tag] = 0;
      cpl_seen[tag] = 0;
      done_seen[tag] = 0;
      dec_seen[tag] = 0;
      issue_seen[tag] = 0;
      wr_done_seen[tag] = 0;
      err_seen[tag] = 0;
      packets_sent[tag] = 0;
      poisoned[tag] = 0;
      read_next[tag] = 0;
      read_packet_max[tag] = packet_max;
      read_stop[tag] = stop_after;
      read_ended[tag] = 0;
      free_sent[tag] = 0;
      bme_tag[tag] = int'(c.fn) == bme_fn;
      if (status == 0) mark_data(tag, write);
      if (status == 0 && c.meta) mark_meta(tag, write);

      if (is_walk(c)) begin
        walk_queue.push_back('{tag: tag_t'(tag), fn: c.fn});
        wait (disp_seen[tag] + cpl_seen[tag] != 0);
        if (status != 0) begin
          if (cpl_seen[tag] != 1 || disp_seen[tag] != 0 || cpl_status[tag].sc != 8'(status) ||
                cpl_status[tag].sct != SCT_GENERIC) begin
            fail($sformatf(
                 "tag %0d walk: status %h expected %h (disp %0d)",
                 tag,
                 cpl_status[tag].sc,
                 status,
                 disp_seen[tag]
                 ));
          end
        end else if (disp_seen[tag] != 1 || cpl_seen[tag] != 0) begin
          if (!bme_tag[tag] || cpl_status[tag].sc != SC_DATA_TRANSFER_ERROR)
            fail($sformatf("tag %0d walk should dispatch, got status %h", tag, cpl_status[tag].sc));
          else bme_walk_errors++;
          status = -1;
        end else if (disp_last[tag].meta_valid != c.meta_walk ||
                     disp_last[tag].meta_addr != haddr_t'(meta_expected[tag])) begin
          fail($sformatf("tag %0d dispatch metadata %0d %h, expected %0d %h", tag,
                         disp_last[tag].meta_valid, disp_last[tag].meta_addr, c.meta_walk,
                         meta_expected[tag]));
        end
      end

      if (status == 0) begin
        if (write) begin
          start_queue.push_back('{tag: tag_t'(tag), fn: c.fn, meta_addr: meta_addr});
          if (abort_after >= 0) begin
            wait (next_chunk[tag] >= abort_after);
            abort_queue.push_back(tag_t'(tag));
          end
          wait (done_seen[tag] != 0);
          repeat (5) @(posedge clk);
          if (done_seen[tag] != 1)
            fail($sformatf("tag %0d h2d_done count %0d", tag, done_seen[tag]));
          if (abort_after < 0 && next_chunk[tag] != chunks[tag].size()) begin
            fail($sformatf(
                 "tag %0d got %0d of %0d packets", tag, next_chunk[tag], chunks[tag].size()));
          end
          if (abort_after >= 0 && next_chunk[tag] > chunks[tag].size()) fail("abort packet count");
          if ((poisoned[tag] != 0) != (err_seen[tag] != 0)) begin
            fail($sformatf("tag %0d poisoned %0d data errors %0d", tag, poisoned[tag], err_seen[tag]
                 ));
          end
        end else begin
          read_active.push_back(tag);
          wait (read_ended[tag]);
          wait (dec_seen[tag] == packets_sent[tag] && issue_seen[tag] == wr_done_seen[tag] &&
                  beats_left[tag] == 0);
          repeat (5) @(posedge clk);
          if (dec_seen[tag] != packets_sent[tag] || issue_seen[tag] != wr_done_seen[tag]) begin
            fail($sformatf(
                 "tag %0d events: dec %0d packets %0d issue %0d done %0d",
                 tag,
                 dec_seen[tag],
                 packets_sent[tag],
                 issue_seen[tag],
                 wr_done_seen[tag]
                 ));
          end
          if (bme_tag[tag]) begin
            // host bytes of retired writes are not written
          end else if (no_write >= 0) begin
            check_partial_data(tag, no_write < read_next[tag] ? no_write : read_next[tag]);
          end else if (read_next[tag] == int'(c.length)) begin
            check_read_data(tag);
          end else begin
            check_partial_data(tag, read_next[tag]);
          end
          if (c.meta && !bme_tag[tag] && read_next[tag] == int'(c.length)) check_meta_written(tag);
        end
      end
      free_queue.push_back(tag_t'(tag));
      wait (free_sent[tag]);
      repeat (3) @(posedge clk);
      if (slot_held(tag)) fail($sformatf("tag %0d still holds a segment slot after its free", tag));
      release_data(tag);
      if (status == 0 && c.meta) release_meta(tag);
      tag_busy[tag] = 0;
      commands_done++;
    endtask

    initial begin
      int   tag;
      job_t job;
      forever begin
        wait (jobs.size() != 0 && free_tags.size() != 0);
        job = jobs.pop_front();
        tag = free_tags.pop_front();
        run_command(tag, job.ctx, job.mptr, job.packet_max, job.abort_after, job.stop_after,
                    job.meta_addr, job.no_write_from);
        free_tags.push_back(tag);
        running--;
      end
    end
  end

  task automatic launch(hal_ctx_data_t c, int packet_max = 8, int abort_after = -1,
                        int stop_after = -1, longint unsigned mptr = 0,
                        longint unsigned meta_addr = 0, int no_write_from = -1);
    wait (running < Workers);
    running++;
    jobs.push_back('{ctx: c, mptr: mptr, packet_max: packet_max, abort_after: abort_after,
                   stop_after: stop_after, meta_addr: meta_addr, no_write_from: no_write_from});
  endtask

  task automatic drain();
    wait (running == 0);
    repeat (50) @(posedge clk);
  endtask

  // scenarios
  task automatic prp_sweep(int mps, int step, int per_size);
    longint unsigned page;
    page = page_size(mps);
    for (int length = 512; length <= MDTS_BYTES; length += step) begin
      for (int k = 0; k < per_size; k++) begin
        int prp1_offset;
        int list_offset;
        case ($urandom_range(
            3
        ))
          0: prp1_offset = 0;
          1: prp1_offset = 'h100;
          2: prp1_offset = int'(page) - 4 * (1 + $urandom_range(3));
          default: prp1_offset = 4 * $urandom_range(int'(page) / 4 - 1);
        endcase
        list_offset = ($urandom_range(1) == 0) ? int'(page) - 8 * (1 + $urandom_range(6)) :
            8 * $urandom_range(int'(page) / 8 - 1);
        launch(prp_buffer(
               $urandom_range(NUM_FN - 1), $urandom_range(1), length, mps, prp1_offset, list_offset
               ));
      end
    end
    drain();
  endtask

  task automatic dr10();
    for (int i = 0; i < 5; i++) begin
      launch(prp_buffer(i, 0, 4096, 0, 'h100, 0), 1);
    end
    drain();
  endtask

  task automatic abort_test();
    for (int i = 0; i < 6; i++) begin
      launch(prp_buffer(i, 1, 65536, 0, 'h200 * i, 'h80), 8, 3 + 5 * i);
      launch(prp_buffer(i + 6, 1, 16384, 0, 'h40, 0));
    end
    drain();
    // the recovered credits must carry a full transfer again
    launch(prp_buffer(1, 1, MDTS_BYTES, 0, 'h300, 'hFF8));
    drain();
  endtask

  task automatic poison_test();
    hal_ctx_data_t c;
    for (int i = 0; i < 8; i++) begin
      c = prp_buffer(i, 1, 8192 + 4096 * i, 0, 'h100, 0);
      read_error_block[(c.dptr1+'h400)>>9] = 1;
      launch(c);
      c = prp_buffer(i, 0, 8192 + 4096 * i, 0, 'h100, 0);
      write_error_block[(c.dptr1+'h600)>>9] = 1;
      launch(c);
    end
    drain();
  endtask

  task automatic walk_error_test();
    hal_ctx_data_t c;
    // list entry with an offset
    c = prp_buffer(2, 1, 32768, 0, 'h100, 'h10);
    put_qword(c.dptr2 + 8, mem_qword(c.dptr2 + 8) + 'h200);
    launch(c);
    // misaligned chain pointer
    c = prp_buffer(3, 0, 65536, 0, 0, 'hFF0);
    put_qword(c.dptr2 + 8, mem_qword(c.dptr2 + 8) + 4);
    launch(c);
    // list read error
    c = prp_buffer(4, 0, 65536, 0, 'h20, 'h100);
    read_error_block[c.dptr2>>9] = 1;
    launch(c);
    // misaligned list pointer
    c = prp_buffer(5, 1, 16384, 0, 0, 'h100);
    c.dptr2 += 4;
    mark_list(c.dptr2, 8 * 4);
    launch(c);
    drain();
  endtask

  // A list whose first page holds n - 1 data entries and then the chain
  // pointer, at offset 8k of the next list page. Only the entries that the
  // rules let a walk read are list bytes, so a read at a misaligned chain
  // pointer fails the access check.
  function automatic hal_ctx_data_t chain_buffer(int fn, bit write, int length, int mps, int n,
                                                 int k);
    hal_ctx_data_t   c;
    longint unsigned page;
    longint unsigned next;
    int needed;
    c = '0;
    page = page_size(mps);
    c.fn = fn_t'(fn);
    c.dir = write ? DIR_H2D : DIR_D2H;
    c.mps = 4'(mps);
    c.length = XFER_LEN_W'(length);
    c.form = FORM_PRP_LIST;
    c.dptr1 = alloc_pages(1, mps);
    c.dptr2 = alloc_pages(1, mps) + page - 8 * n;
    needed = int'((length - page + page - 1) / page);
    mark_list(c.dptr2, 8 * n);
    for (int i = 0; i < n - 1; i++) put_qword(c.dptr2 + 8 * i, alloc_pages(1, mps));
    next = alloc_pages(1, mps) + 8 * k;
    put_qword(c.dptr2 + 8 * (n - 1), next);
    for (int i = n - 1; i < needed; i++) begin
      put_qword(next, alloc_pages(1, mps));
      if (k == 0) mark_list(next, 8);
      next += 8;
    end
    return c;
  endfunction

  // 128 KiB transfers whose chain pointer has page offset 8k, at page sizes
  // of 4, 8 and 16 KiB; k = 0 is the good chain
  task automatic chain_offset_test();
    int count;
    count = 0;
    for (int mps = 0; mps <= 2; mps++) begin
      int needed;
      needed = int'(MDTS_BYTES / page_size(mps)) - 1;
      for (int n = 1; n <= 8 && n < needed; n++) begin
        for (int k = 0; k <= 16; k++) begin
          launch(chain_buffer(count % NUM_FN, count % 2, MDTS_BYTES, mps, n, k));
          count++;
        end
      end
    end
    drain();
  endtask

  // Firmware moves of a 4-page command whose list holds one data entry and
  // then the chain pointer at page offset 8k. The move in the data entry's
  // page passes, the move in the page behind the chain fails without
  // reading it.
  task automatic admin_chain_test();
    int tag;
    tag = 950;
    for (int mps = 0; mps <= 2; mps += 2) begin
      for (int k = 0; k <= 16; k++) begin
        for (int to_host = 0; to_host <= 1; to_host++) begin
          hal_ctx_data_t c;
          int page;
          page = int'(page_size(mps));
          c = chain_buffer(0, !to_host, 4 * page, mps, 2, k);
          admin_move_ctx(tag, c, page, 4096, $urandom_range(63));
          admin_move_ctx(tag, c, 2 * page, 4096, $urandom_range(63));
          tag++;
        end
      end
    end
  endtask

  task automatic sgl_test();
    hal_ctx_data_t c;
    for (int i = 0; i < 24; i++) begin
      int blocks;
      blocks = 1 + $urandom_range(31);
      launch(sgl_buffer(
             i % NUM_FN, i % 2, 512 * (1 + $urandom_range(255)), blocks, 2 + $urandom_range(8)));
    end
    // bit bucket
    c = sgl_buffer(1, 0, 8192, 4, 8);
    put_descriptor(c.dptr1 + 16, mem_qword(c.dptr1 + 16), 100, 8'h10);
    launch(c);
    // more than 32 data blocks
    c = sgl_buffer(2, 1, 65536, 33, 40);
    launch(c);
    // blocks shorter than the transfer
    c = sgl_buffer(3, 0, 8192, 3, 8);
    c.length = 9216;
    launch(c);
    // segment length not a multiple of 16
    c = sgl_buffer(4, 1, 8192, 6, 3);
    put_descriptor(c.dptr1 + 32, mem_qword(c.dptr1 + 32), 40, 8'h30);
    launch(c);
    // first descriptor of an unknown type
    c = sgl_buffer(5, 0, 4096, 2, 4);
    c.dptr2[63:56] = 8'h70;
    launch(c);
    // segment and last segment links with subtypes 1 and 2
    c = sgl_buffer(6, 1, 4096, 4, 2);
    put_qword(c.dptr1 + 24, mem_qword(c.dptr1 + 24) | (64'h1 << 56));
    launch(c);
    c = sgl_buffer(7, 0, 4096, 3, 2);
    put_qword(c.dptr1 + 24, mem_qword(c.dptr1 + 24) | (64'h2 << 56));
    launch(c);
    // first descriptor with subtype 1
    c = sgl_buffer(8, 0, 4096, 2, 4);
    c.dptr2[59:56] = 4'h1;
    launch(c);
    drain();
  endtask

  // a metadata descriptor at a 16-byte aligned mptr; the buffer it names is
  // 8-byte aligned here, because this testbench forms hal_pi's metadata
  // writes whole, and the top-level tests take buffers at any byte
  function automatic longint unsigned meta_descriptor(longint unsigned length, logic [7:0] id);
    longint unsigned mptr;
    mptr = alloc_pages(1, 0) + 16 * $urandom_range(255);
    put_descriptor(mptr, alloc_pages(2, 0) + 8 * $urandom_range(511), length, id);
    mark_list(mptr, 16);
    return mptr;
  endfunction

  function automatic hal_ctx_data_t with_meta(hal_ctx_data_t c, int lbads);
    hal_ctx_data_t result;
    result = c;
    result.meta = 1'b1;
    result.meta_walk = 1'b1;
    result.lbads = 4'(lbads);
    return result;
  endfunction

  // one sgl data block at any byte address
  function automatic hal_ctx_data_t sgl_block(int fn, bit write, int length);
    hal_ctx_data_t c;
    c = '0;
    c.fn = fn_t'(fn);
    c.dir = write ? DIR_H2D : DIR_D2H;
    c.length = XFER_LEN_W'(length);
    c.form = FORM_SGL_BLOCK;
    c.dptr1 = alloc_pages((length + 8191) / 4096, 0) + $urandom_range(4095);
    c.dptr2 = {8'h00, 24'd0, 32'(length)};
    return c;
  endfunction

  function automatic longint unsigned walk_meta_bytes(hal_ctx_data_t c);
    return (longint'(c.length) >> c.lbads) * 8;
  endfunction

  task automatic meta_test();
    hal_ctx_data_t c;
    longint unsigned mptr;
    // good descriptors ahead of a single data block and of a walked sgl
    for (int i = 0; i < 16; i++) begin
      int lbads;
      lbads = (i % 3 == 0) ? 12 : 9;
      c = with_meta(sgl_block(i % NUM_FN, i % 2, (1 + $urandom_range(31)) << lbads), lbads);
      launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c) + 8 * $urandom_range(1), 8'h00));
      c = with_meta(sgl_buffer((i + 5) % NUM_FN, i % 2, (1 + $urandom_range(31)) << lbads,
                               1 + $urandom_range(12), 2 + $urandom_range(6)), lbads);
      launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h00));
    end
    // segment and last segment types, subtype 1 and a bit bucket
    c = with_meta(sgl_block(1, 0, 8192), 9);
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h20));
    c = with_meta(sgl_block(2, 1, 8192), 9);
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h30));
    c = with_meta(sgl_buffer(3, 0, 8192, 4, 3), 9);
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h01));
    c = with_meta(sgl_buffer(4, 1, 16384, 4, 8), 12);
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h10));
    // one byte short
    c = with_meta(sgl_block(5, 0, 4096), 9);
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c) - 1, 8'h00));
    c = with_meta(sgl_buffer(6, 1, 65536, 8, 4), 12);
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c) - 1, 8'h00));
    // read error on the descriptor
    c = with_meta(sgl_block(7, 1, 4096), 12);
    mptr = meta_descriptor(walk_meta_bytes(c), 8'h00);
    read_error_block[mptr>>9] = 1;
    launch(c, 8, -1, -1, mptr);
    c = with_meta(sgl_buffer(8, 0, 8192, 3, 8), 9);
    mptr = meta_descriptor(walk_meta_bytes(c), 8'h00);
    read_error_block[mptr>>9] = 1;
    launch(c, 8, -1, -1, mptr);
    // the metadata error comes before the data walk's own errors
    c = with_meta(sgl_buffer(9, 0, 8192, 3, 8), 9);
    c.dptr2[63:56] = 8'h70;
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h20));
    c = with_meta(sgl_buffer(10, 1, 8192, 3, 8), 9);
    c.length = 9216;
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c) - 8, 8'h00));
    // a good descriptor, then the data walk's error
    c = with_meta(sgl_buffer(11, 0, 8192, 3, 8), 9);
    c.dptr2[63:56] = 8'h70;
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h00));
    c = with_meta(sgl_buffer(12, 1, 8192, 3, 8), 9);
    c.length = 9216;
    launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h00));
    // metadata on the namespace but not walked: the walk and its dispatch are unchanged
    for (int i = 0; i < 6; i++) begin
      c = sgl_buffer(i, i % 2, 4096 * (1 + i), 2 + i, 3);
      c.meta = 1'b1;
      c.lbads = 4'd9;
      launch(.c(c), .mptr(meta_descriptor(walk_meta_bytes(c), 8'h70)),
             .meta_addr(meta_buffer(int'(walk_meta_bytes(c)), 8)));
    end
    drain();
    // slots: one slot for function 13, which single blocks with metadata never hold
    quota[13].seg_max = 1;
    for (int i = 0; i < 6; i++) begin
      c = with_meta(sgl_block(13, i % 2, 4096), 9);
      launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h00));
      c = with_meta(sgl_buffer(13, i % 2, 8192, 3, 4), 9);
      launch(c, 8, -1, -1, meta_descriptor(walk_meta_bytes(c), 8'h00));
    end
    drain();
    quota[13].seg_max = 7'(NUM_SEG_SLOTS);
  endtask

  // A move of length bytes from cmd_offset of the command's data. The move
  // must fail when the reference rules end the list before its last byte,
  // and such a move that starts beyond the good part must touch no data.
  task automatic admin_move_ctx(int tag, hal_ctx_data_t c, int cmd_offset, int length,
                                int buf_row);
    tb_seg_t found[$];
    bit list_error;
    bit to_host;
    bit expect_error;
    int status;
    int covered;
    longint unsigned addr_of[int];
    int offset;
    logic [HOST_DATA_W-1:0] expected_rows[64];
    to_host = c.dir == DIR_D2H;
    ctx_mem[tag] = c;
    status = build_prp(c, found, list_error);
    offset = 0;
    foreach (found[s]) begin
      for (int unsigned b = 0; b < found[s].length; b++) begin
        addr_of[offset] = found[s].addr + b;
        offset++;
      end
    end
    covered = offset;
    expect_error = status != 0 && cmd_offset + length > covered;
    for (int r = 0; r < 64; r++) begin
      for (int l = 0; l < 64; l++) buf_mem[r][l*8+:8] = $urandom;
      expected_rows[r] = buf_mem[r];
    end
    if (!expect_error) begin
      for (int i = 0; i < length; i++) begin
        admin_bytes[addr_of[cmd_offset+i]] = 1;
        if (!to_host) host_mem[addr_of[cmd_offset+i]] = byte'($urandom);
      end
    end
    move_req.tag = tag_t'(tag);
    move_req.dir = to_host ? MOVE_TO_HOST : MOVE_FROM_HOST;
    move_req.buffer = MOVE_BUF_MAILBOX;
    move_req.total = c.length;
    move_req.cmd_offset = XFER_OFF_W'(cmd_offset);
    move_req.length = 13'(length);
    move_req.buf_row = 6'(buf_row);
    @(negedge clk);
    move_req_valid = 1'b1;
    while (!move_req_ready) @(negedge clk);
    @(negedge clk);
    move_req_valid = 1'b0;
    while (!move_done_valid) @(negedge clk);
    if (move_done_error != expect_error) begin
      fail($sformatf("admin move %0d error %0d, expected %0d", tag, move_done_error, expect_error));
    end
    if (expect_error) begin
      if (cmd_offset >= covered && !to_host) begin
        for (int r = 0; r < 64; r++) begin
          if (buf_mem[r] != expected_rows[r]) begin
            fail($sformatf("admin move %0d wrote buffer row %0d after a list error", tag, r));
            break;
          end
        end
      end
    end else begin
      for (int i = 0; i < length; i++) begin
        int row;
        row = (buf_row + i / 64) % 64;
        if (to_host) begin
          if (mem_byte(addr_of[cmd_offset+i]) != expected_rows[row][(i%64)*8+:8]) begin
            fail($sformatf("admin move %0d host byte %0d", tag, i));
            break;
          end
        end else if (buf_mem[row][(i%64)*8+:8] != mem_byte(addr_of[cmd_offset+i])) begin
          fail($sformatf("admin move %0d buffer byte %0d", tag, i));
          break;
        end
      end
      for (int i = 0; i < length; i++) void'(admin_bytes.delete(addr_of[cmd_offset+i]));
    end
    @(posedge clk);
  endtask

  task automatic admin_move(int tag, bit to_host, int total, int cmd_offset, int length,
                            int buf_row, int prp1_offset, int list_offset);
    admin_move_ctx(tag, prp_buffer(0, !to_host, total, 0, prp1_offset, list_offset), cmd_offset,
                   length, buf_row);
  endtask

  task automatic admin_test();
    admin_move(900, 1, 4096, 0, 4096, 0, 0, 0);
    admin_move(901, 1, 4096, 0, 4096, 5, 'h100, 0);
    admin_move(902, 0, 4096, 0, 4096, 0, 'h100, 0);
    admin_move(903, 0, 16384, 4096, 4096, 3, 'h340, 'h20);
    admin_move(904, 1, 16384, 8000, 4096, 60, 'h340, 'hFF8);
    admin_move(905, 0, 65536, 20000, 3000, 17, 'h8, 'hFF0);
    admin_move(906, 1, 8192, 100, 777, 9, 'h1F0, 0);
    admin_move(907, 0, 8192, 5000, 1, 63, 'h3, 0);
    for (int i = 0; i < 12; i++) begin
      int total;
      int cmd_offset;
      int length;
      total  = 4096 * (1 + $urandom_range(15));
      length = 1 + $urandom_range(4095);
      if (length > total) length = total;
      cmd_offset = $urandom_range(total - length);
      admin_move(910 + i, $urandom_range(1), total, cmd_offset, length, $urandom_range(63),
                 4 * $urandom_range(1023), 8 * $urandom_range(511));
    end
  endtask

  task automatic quota_test();
    // one slot for function 3: its walks take turns
    quota[3].seg_max = 1;
    quota[3].seg_min = 0;
    quota[7].seg_min = 8;
    for (int i = 0; i < 6; i++) begin
      launch(prp_buffer(3, i % 2, 65536, 0, 'h100, 0));
      launch(prp_buffer(7, i % 2, 32768, 0, 0, 'h800));
    end
    drain();
  endtask

  task automatic slot_release_test();
    // one slot for function 9, so each walk waits for the slot of the one before
    quota[9].seg_max = 1;
    // a walked read that the back end ends after two packets
    launch(prp_buffer(9, 0, 65536, 0, 'h100, 0), 4, -1, 2);
    // a walked read whose data be_port drops whole
    launch(prp_buffer(9, 0, 32768, 0, 0, 'h800), 4, -1, 0);
    launch(sgl_buffer(9, 0, 24576, 6, 4), 2, -1, 1);
    launch(prp_buffer(9, 0, 16384, 0, 'h40, 0), 4);
    launch(prp_buffer(9, 1, 16384, 0, 'h40, 0), 4);
    drain();
    // the same with every function sharing the slots
    quota[9].seg_max = 7'(NUM_SEG_SLOTS);
    for (int i = 0; i < 24; i++) begin
      launch(prp_buffer(i % NUM_FN, 0, 32768 + 4096 * (i % 5), 0, 'h200, 'h10), 4, -1,
             (i % 3 == 2) ? -1 : $urandom_range(3));
    end
    drain();
  endtask

  // bus master enable of function 5 cleared under 128 KiB list transfers and
  // set again, while function 6 runs; then function 5 runs clean transfers
  task automatic bme_clear_test();
    int unsigned retired_before;
    retired_before = retired_requests;
    bme_walk_errors = 0;
    bme_poisoned = 0;
    bme_fn = 5;
    for (int i = 0; i < 8; i++) begin
      launch(prp_buffer(5, i % 2, 131072, 0, 'h200, 0), 8);
      launch(prp_buffer(6, i % 2, 65536, 0, 'h100, 0), 8);
    end
    repeat (1500) @(posedge clk);
    retired_fn[5] = 1;
    for (int i = 0; i < 4; i++) launch(prp_buffer(5, i % 2, 131072, 0, 'h40, 'h100), 8);
    repeat (4000) @(posedge clk);
    retired_fn[5] = 0;
    drain();
    bme_fn = -1;
    $display("function 5: %0d requests retired, %0d walks ended, %0d packets poisoned",
             retired_requests - retired_before, bme_walk_errors, bme_poisoned);
    if (bme_walk_errors == 0 || bme_poisoned == 0) fail("the clear hit no walk or no write");
    for (int i = 0; i < 4; i++) launch(prp_buffer(5, i % 2, 131072, 0, 'h200, 0), 8);
    drain();
  endtask

  // device-to-host rate with every port ready: beats taken per cycle of
  // offered read data, eight tags in 512-byte packets
  localparam int RateTags = 8;

  bit rate_window;
  longint rate_beats;
  longint rate_cycles;

  always @(posedge clk) begin
    if (rate_window && be_rd_valid) begin
      rate_cycles++;
      if (be_rd_ready) rate_beats++;
    end
  end

  // one Last Segment of data blocks at host_offset in their pages, whole beats long
  function automatic hal_ctx_data_t sgl_rate_buffer(int fn, int length, int host_offset);
    hal_ctx_data_t c;
    longint unsigned list;
    int left;
    int blocks;
    c = '0;
    c.fn = fn_t'(fn);
    c.dir = DIR_D2H;
    c.length = XFER_LEN_W'(length);
    c.form = FORM_SGL_WALK;
    list = alloc_pages(1, 0);
    left = length;
    blocks = 0;
    while (left > 0) begin
      int block;
      longint unsigned data;
      block = 64 * (1 + $urandom_range((4096 - host_offset) / 64 - 1));
      if (block > left || blocks == 31) block = left;
      data = alloc_pages((host_offset + block + 4095) / 4096, 0) + host_offset;
      put_descriptor(list + 16 * blocks, data, block, 8'h00);
      left -= block;
      blocks++;
    end
    mark_list(list, 16 * blocks);
    c.dptr1 = list;
    c.dptr2 = {4'd3, 28'd0, 32'(16 * blocks)};
    return c;
  endfunction

  task automatic d2h_rate_run(bit sgl, int host_offset, string label);
    rate_beats  = 0;
    rate_cycles = 0;
    rate_window = 1;
    for (int i = 0; i < RateTags; i++) begin
      hal_ctx_data_t c;
      if (sgl) c = sgl_rate_buffer(i, 32768, host_offset);
      else c = prp_buffer(i, 0, 32768, 0, host_offset, 0);
      launch(c, 1);
    end
    drain();
    rate_window = 0;
    if (rate_cycles == 0) begin
      fail("no read data offered");
    end else begin
      $display("d2h rate %s: %0d beats in %0d cycles, %0d.%02d beats per cycle", label, rate_beats,
               rate_cycles, rate_beats / rate_cycles, (100 * rate_beats / rate_cycles) % 100);
      if (100 * rate_beats < 95 * rate_cycles) fail($sformatf("d2h rate %s below 0.95", label));
    end
  endtask

  task automatic d2h_rate_test();
    ready_percent = 100;
    max_latency   = 4;
    d2h_rate_run(0, 0, "PRP offset 0");
    d2h_rate_run(0, 'h100, "PRP offset 100h");
    d2h_rate_run(1, 0, "SGL offset 0");
    d2h_rate_run(1, 'h100, "SGL offset 100h");
    // short transfers at any offset: one-beat packets between the packets of
    // other tags, and beats that hold bytes of two chunks
    ready_percent = 85;
    for (int i = 0; i < 64; i++) begin
      hal_ctx_data_t c;
      c = prp_buffer(i % NUM_FN, 0, 64 * (1 + $urandom_range(23)), 0, 4 * $urandom_range(1023), 0);
      launch(c, 2);
    end
    drain();
  endtask

  // one-beat reads of twelve tags while the host writes are held: the chunk
  // buffers fill, the stream stage stops and the packets behind it wait in
  // the packet list until every entry is taken
  bit flight_full_seen;

  always @(posedge clk) begin
    if (u_dut.u_d2h.u_setup.flight_valid_q == '1) flight_full_seen <= 1'b1;
  end

  task automatic flight_full_test();
    flight_full_seen = 1'b0;
    d2h_hold = 1'b1;
    for (int i = 0; i < 12; i++) launch(prp_buffer(i, 0, 64, 0, 'h100 + 64 * i, 0), 1);
    repeat (1500) @(posedge clk);
    if (!flight_full_seen) fail("the packet list never held four packets");
    d2h_hold = 1'b0;
    drain();
  endtask

  // Metadata buffer of a command, sometimes just short of a 512-byte host
  // boundary so that a group is read in two pieces. Reads take dword
  // alignment. Gathered writes never split an 8-byte entry, so the buffers
  // of reads are 8-byte aligned.
  function automatic longint unsigned meta_buffer(int bytes, int align);
    longint unsigned base;
    base = alloc_pages((bytes + 1024 + 4095) / 4096, 0);
    case ($urandom_range(2))
      0: return base + align * $urandom_range(1024 / align - 1);
      1: return base + 512 - 8 * (1 + $urandom_range(7));
      default: return base;
    endcase
  endfunction

  function automatic hal_ctx_data_t meta_ctx(hal_ctx_data_t c, int lbads);
    c.meta  = 1'b1;
    c.lbads = 4'(lbads);
    return c;
  endfunction

  task automatic launch_meta(hal_ctx_data_t c, int lbads, int packet_max = 8);
    hal_ctx_data_t m;
    m = meta_ctx(c, lbads);
    launch(.c(m), .packet_max(packet_max),
           .meta_addr(meta_buffer(8 * (int'(m.length) >> lbads), m.dir == DIR_H2D ? 4 : 8)));
  endtask

  // Writes of both block sizes with metadata. PRP1 offset 100h puts the
  // start of block 8j inside a chunk that also ends block 8j - 1, and with
  // 4 KiB blocks the 36 KiB write crosses the 32 KiB edge of its first group.
  task automatic meta_h2d_test();
    launch_meta(prp_buffer(1, 1, 8192, 0, 'h100, 0), LBADS_512);
    launch_meta(prp_buffer(2, 1, 36864, 0, 'h100, 'h40), LBADS_4K);
    launch_meta(prp_buffer(3, 1, 36864, 0, 0, 0), LBADS_4K);
    launch_meta(prp_buffer(4, 1, MDTS_BYTES, 0, 'h100, 'h200), LBADS_512);
    launch_meta(prp_buffer(5, 1, MDTS_BYTES, 0, 'h100, 'hFF8), LBADS_4K);
    for (int i = 0; i < 24; i++) begin
      int lbads;
      int blocks;
      int offset;
      lbads  = (i % 2 == 0) ? LBADS_512 : LBADS_4K;
      blocks = 1 + $urandom_range((lbads == LBADS_512) ? 63 : 11);
      offset = (i % 3 == 0) ? 'h100 : 4 * $urandom_range(1023);
      launch_meta(prp_buffer(i % NUM_FN, 1, blocks << lbads, 0, offset, 8 * $urandom_range(511)),
                  lbads);
    end
    for (int i = 0; i < 6; i++) begin
      launch_meta(sgl_buffer(i, 1, 512 * (1 + $urandom_range(63)), 1 + $urandom_range(7), 4),
                  LBADS_512);
    end
    // writes without metadata beside them
    for (int i = 0; i < 6; i++) launch(prp_buffer(8 + i, 1, 16384, 0, 'h100, 0));
    drain();
    $display("metadata beats %0d", meta_beats_seen);
    if (meta_beats_seen == 0) fail("no metadata beat seen");
  endtask

  // a failed metadata read poisons its beat and reports a data error
  task automatic meta_read_error_test();
    for (int i = 0; i < 6; i++) begin
      hal_ctx_data_t c;
      longint unsigned meta;
      int lbads;
      lbads = (i % 2 == 0) ? LBADS_512 : LBADS_4K;
      c = meta_ctx(prp_buffer(i, 1, (i % 2 == 0) ? 16384 : 65536, 0, 'h100, 0), lbads);
      meta = meta_buffer(8 * (int'(c.length) >> lbads), 4);
      read_error_block[(meta+64*(i/2))>>9] = 1;
      launch(.c(c), .meta_addr(meta));
    end
    drain();
    $display("metadata beats %0d, poisoned %0d", meta_beats_seen, meta_poisoned_seen);
    if (meta_poisoned_seen == 0) fail("no poisoned metadata beat seen");
  endtask

  // Reads whose beats from a given offset on are marked not to be written:
  // at a packet start, inside a chunk, and in a later packet of the tag.
  task automatic no_write_test();
    launch(.c(prp_buffer(1, 0, 4096, 0, 'h100, 0)), .packet_max(8), .no_write_from(512));
    launch(.c(prp_buffer(2, 0, 4096, 0, 'h100, 0)), .packet_max(1), .no_write_from(1024));
    launch(.c(prp_buffer(3, 0, 16384, 0, 'h100, 0)), .packet_max(2), .no_write_from(5120 + 192));
    launch(.c(prp_buffer(4, 0, 65536, 0, 'h40, 'h100)), .packet_max(4), .no_write_from(0));
    launch(.c(sgl_buffer(5, 0, 24576, 6, 4)), .packet_max(2), .no_write_from(8192 + 64));
    for (int i = 0; i < 24; i++) begin
      int length;
      length = 512 * (1 + $urandom_range(63));
      launch(.c(prp_buffer(i % NUM_FN, 0, length, 0, 4 * $urandom_range(1023), 8 * $urandom_range(
             511))), .packet_max(1 + $urandom_range(7)),
             .no_write_from(64 * $urandom_range(length / 64)));
    end
    drain();
    $display("unwritten beats %0d", no_write_beats_seen);
    if (no_write_beats_seen == 0) fail("no unwritten beat seen");
  endtask

  // reads with gathered metadata writes, in packets of any length
  task automatic meta_d2h_test();
    launch_meta(prp_buffer(1, 0, 8192, 0, 'h100, 0), LBADS_512, 16);
    launch_meta(prp_buffer(2, 0, 65536, 0, 0, 'h100), LBADS_4K, 3);
    launch_meta(prp_buffer(3, 0, MDTS_BYTES, 0, 'h100, 'h40), LBADS_512, 16);
    for (int i = 0; i < 24; i++) begin
      int lbads;
      int blocks;
      lbads  = (i % 2 == 0) ? LBADS_512 : LBADS_4K;
      blocks = 1 + $urandom_range((lbads == LBADS_512) ? 63 : 11);
      launch_meta(prp_buffer(i % NUM_FN, 0, blocks << lbads, 0, 4 * $urandom_range(1023),
                             8 * $urandom_range(511)), lbads, 1 + $urandom_range(15));
    end
    for (int i = 0; i < 6; i++) launch(prp_buffer(8 + i, 0, 16384, 0, 'h100, 0), 4);
    drain();
    $display("metadata writes %0d", meta_writes_seen);
    if (meta_writes_seen == 0) fail("no metadata write seen");
  endtask

  // end of test checks
  task automatic final_checks();
    if (u_dut.u_seg_store.busy_q != '0) fail("segment slots still held");
    if (u_dut.u_h2d.credit_q != InitialCredits) begin
      fail($sformatf("credit count %0d, expected %0d", u_dut.u_h2d.credit_q, InitialCredits));
    end
    if (fn_h2d_busy != '0) fail("h2d busy at the end");
    foreach (write_count[a]) begin
      if (write_count[a] > 1) begin
        fail($sformatf("host byte %h written %0d times", a, write_count[a]));
        break;
      end
    end
  endtask

  initial begin
    int unsigned seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("cycles=%d", watchdog_limit)) watchdog_limit = 4000000;
    void'($urandom(seed_value));
    seed = seed_value;
    ready_percent = 85;
    max_latency = 40;
    next_page = 64'h0000_0012_3400_0000;
    quota = '0;
    for (int f = 0; f < NUM_FN; f++) quota[f].seg_max = 7'(NUM_SEG_SLOTS);
    fn_quiesce = '0;
    pcie_bme = '1;
    d2h_hold = 1'b0;
    meta_wr_valid = 1'b0;
    meta_wr = '0;
    move_req_valid = 1'b0;
    move_req = '0;
    for (int t = 0; t < 512; t++) free_tags.push_back(t * 2 + 1);
    for (int t = 0; t < NUM_TAGS; t++) no_write_from[t] = -1;
    meta_beats_seen = 0;
    meta_poisoned_seen = 0;
    meta_writes_seen = 0;
    no_write_beats_seen = 0;
    running = 0;
    rst_n   = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= #1 1'b1;
    @(posedge clk);
    credit_due.push_back(0);
    repeat (InitialCredits - 1) credit_due.push_back(0);
    credits_returned = -InitialCredits;
    repeat (10) @(posedge clk);

    if (test_name == "all" || test_name == "prp_sweep") prp_sweep(0, 4096 + 512, 2);
    if (test_name == "all" || test_name == "prp_small") prp_sweep(0, 512, 1);
    if (test_name == "all" || test_name == "page16k") prp_sweep(2, 8192 + 1536, 2);
    if (test_name == "all" || test_name == "dr10") dr10();
    if (test_name == "all" || test_name == "abort") abort_test();
    if (test_name == "all" || test_name == "poison") poison_test();
    if (test_name == "all" || test_name == "walk_errors") walk_error_test();
    if (test_name == "all" || test_name == "chain_offset") chain_offset_test();
    if (test_name == "all" || test_name == "sgl") sgl_test();
    if (test_name == "all" || test_name == "meta") meta_test();
    if (test_name == "all" || test_name == "admin") admin_test();
    if (test_name == "all" || test_name == "admin_chain") admin_chain_test();
    if (test_name == "all" || test_name == "quota") quota_test();
    if (test_name == "all" || test_name == "slot_release") slot_release_test();
    if (test_name == "all" || test_name == "d2h_rate") d2h_rate_test();
    if (test_name == "all" || test_name == "bme_clear") bme_clear_test();
    if (test_name == "all" || test_name == "flight_full") flight_full_test();
    if (test_name == "all" || test_name == "meta_h2d") meta_h2d_test();
    if (test_name == "all" || test_name == "meta_read_error") meta_read_error_test();
    if (test_name == "all" || test_name == "no_write") no_write_test();
    if (test_name == "all" || test_name == "meta_d2h") meta_d2h_test();

    final_checks();
    if (errors == 0 && (commands_done > 0 || test_name == "admin" || test_name == "admin_chain")) begin
      $display("commands %0d, cycles %0d", commands_done, cycle);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d commands", errors, commands_done);
    end
    $finish;
  end

  initial begin
    wait (rst_n === 1'b1);
    while (cycle < watchdog_limit) @(posedge clk);
    $display("walks %p", u_dut.u_walk.walk_q);
    $display("h2d fetch %0d d2h beats %0d", u_dut.u_h2d.fetch_q, u_dut.u_d2h.beat_fill);
    $display("d2h open %0d chunk %0d to %0d position %0d busy %b rdv %0d staged %0d",
             u_dut.u_d2h.chunk_open_q, u_dut.u_d2h.chunk_start_q, u_dut.u_d2h.chunk_end_q,
             u_dut.u_d2h.position_q, u_dut.u_d2h.buffer_busy_q, be_rd_valid,
             u_dut.u_d2h.staged_valid);
    $fatal(1, "watchdog: %0d cycles, %0d commands done, %0d running", cycle, commands_done,
           running);
  end

endmodule
