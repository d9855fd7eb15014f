module tb_merge_formal;

  localparam int unsigned TagBits = 4;
  localparam int unsigned OffsetBits = 16;
  localparam int unsigned Tags = 1 << TagBits;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [OffsetBits-1:0] offset_t;

  logic clk;
  logic rst_n;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic a_valid;
  logic a_ready;
  tag_t a_tag;
  offset_t a_offset;
  logic a_last;
  logic b_valid;
  logic b_ready;
  tag_t b_tag;
  offset_t b_offset;
  logic b_last;
  logic out_ready;
  logic [Tags-1:0] b_tags;
  logic restart_valid;
  tag_t restart_tag;

  be_merge_formal #(
      .TAG_BITS   (TagBits),
      .OFFSET_BITS(OffsetBits)
  ) u_merge (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .a_valid_i      (a_valid),
      .a_ready_o      (a_ready),
      .a_tag_i        (a_tag),
      .a_offset_i     (a_offset),
      .a_last_i       (a_last),
      .b_valid_i      (b_valid),
      .b_ready_o      (b_ready),
      .b_tag_i        (b_tag),
      .b_offset_i     (b_offset),
      .b_last_i       (b_last),
      .out_ready_i    (out_ready),
      .b_tags_i       (b_tags),
      .restart_valid_i(restart_valid),
      .restart_tag_i  (restart_tag)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // next packet offset of every tag, and the packet each source is sending
  offset_t next_offset[Tags];
  int beats_left[2];
  bit open[2];
  tag_t packet_tag[2];
  int gap_percent[2];
  int transfers;
  int switches;
  bit last_b;

  function automatic tag_t pick_tag(bit source_b);
    tag_t tag;
    do begin
      tag = tag_t'($urandom);
    end while (b_tags[tag] != source_b);
    return tag;
  endfunction

  // a beat is presented until it is taken, packets stay whole
  task automatic source_step(int s, bit taken);
    bit valid;
    valid = s == 0 ? a_valid : b_valid;
    if (taken) begin
      beats_left[s]--;
      if (beats_left[s] == 0) begin
        open[s] = 1'b0;
      end
    end
    if (valid && !taken) begin
      return;
    end
    if (!open[s] && chance(70)) begin
      tag_t tag;
      tag = pick_tag(s == 1);
      packet_tag[s] = tag;
      beats_left[s] = chance(30) ? 1 : 1 + $urandom_range(7);
      open[s] = 1'b1;
      if (s == 0) begin
        a_offset <= next_offset[tag];
      end else begin
        b_offset <= next_offset[tag];
      end
      next_offset[tag] += offset_t'(1 + $urandom_range(3));
    end
    valid = open[s] && !chance(gap_percent[s]);
    if (s == 0) begin
      a_valid <= valid;
      a_tag   <= packet_tag[s];
      a_last  <= beats_left[s] == 1;
    end else begin
      b_valid <= valid;
      b_tag   <= packet_tag[s];
      b_last  <= beats_left[s] == 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      out_ready <= 1'b0;
      restart_valid <= 1'b0;
      open = '{default: 1'b0};
    end else begin
      bit a_taken;
      bit b_taken;
      a_taken = a_valid && a_ready;
      b_taken = b_valid && b_ready;
      if (a_taken || b_taken) begin
        transfers++;
        if (b_taken != last_b) switches++;
        last_b = b_taken;
      end
      source_step(0, a_taken);
      source_step(1, b_taken);
      out_ready <= chance(75);

      // a tag starts over only while no packet of it is open or presented
      restart_valid <= 1'b0;
      if (chance(2)) begin
        tag_t tag;
        tag = tag_t'($urandom);
        if (!(open[0] && packet_tag[0] == tag) && !(open[1] && packet_tag[1] == tag)) begin
          restart_valid <= 1'b1;
          restart_tag   <= tag;
          next_offset[tag] = offset_t'($urandom_range(3));
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    b_tags = Tags'($urandom);
    if (b_tags == '0 || b_tags == '1) begin
      b_tags = Tags'(16'h5a5a);
    end
    for (int t = 0; t < Tags; t++) begin
      next_offset[t] = '0;
    end
    gap_percent[0] = 10;
    gap_percent[1] = 30;
    transfers = 0;
    switches = 0;
    last_b = 1'b0;
    a_tag = '0;
    a_offset = '0;
    a_last = 1'b0;
    b_tag = '0;
    b_offset = '0;
    b_last = 1'b0;
    restart_tag = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      // phases of steady, bursty and one-sided traffic
      gap_percent[0] = phase == 2 ? 80 : 10 * phase;
      gap_percent[1] = phase == 3 ? 90 : 30 - 10 * phase;
      repeat (cycles / 4) @(posedge clk);
    end
    $display("merged transfers %0d, source changes %0d", transfers, switches);
    if (transfers < cycles / 4 || switches < cycles / 100) begin
      $error("stimulus moved too little data through the merge");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
