module tb_hmb_xlate_formal;
  import hal_pkg::*;
  import hal_hmb_pkg::*;

  localparam int unsigned Descs = 4;

  logic clk;
  logic rst_n;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic req_valid;
  hal_hmb_req_t req;
  logic out_ready;
  logic start;
  logic load_valid;
  hmb_host_page_t load_page;
  logic [HMB_BSIZE_W-1:0] load_size;
  logic [HMB_MPS_W-1:0] mps;
  logic commit;
  logic disable_buffer;
  logic released;

  hmb_xlate_formal #(
      .DESCS(Descs)
  ) u_formal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_i       (req),
      .out_ready_i (out_ready),
      .start_i     (start),
      .load_valid_i(load_valid),
      .load_page_i (load_page),
      .load_size_i (load_size),
      .mps_i       (mps),
      .commit_i    (commit),
      .disable_i   (disable_buffer),
      .released_i  (released)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // table loads and commits follow the environment rules of the proof
  int loads;
  int commits;
  int translated;
  longint buffer_bytes;

  function automatic hal_hmb_req_t make_request();
    hal_hmb_req_t value;
    longint limit;
    value = hal_hmb_req_t'({$urandom, $urandom, $urandom});
    limit = buffer_bytes == 0 ? 64'd4096 : buffer_bytes + 4096;
    if (chance(90)) begin
      value.offset = HMB_OFF_W'({$urandom, $urandom} % limit);
      value.length = CHUNK_LEN_W'(1 + $urandom % (512 - value.offset[8:0]));
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      out_ready <= 1'b0;
      start <= 1'b0;
      load_valid <= 1'b0;
      commit <= 1'b0;
      disable_buffer <= 1'b0;
      released <= 1'b0;
    end else begin
      if (!req_valid || u_formal.req_ready) begin
        req_valid <= chance(60);
        req <= make_request();
      end
      out_ready <= chance(70);
      released  <= chance(5);
      if (u_formal.out_valid && out_ready && !u_formal.out.disabled &&
          !u_formal.out.out_of_range) begin
        translated++;
      end
      start <= 1'b0;
      load_valid <= 1'b0;
      commit <= 1'b0;
      disable_buffer <= 1'b0;
      if (u_formal.enabled_q) begin
        disable_buffer <= chance(1);
      end else if (!load_valid && !start && !commit && (u_formal.loaded_q == 0 || (chance(
              30
          ) && u_formal.loaded_q < Descs))) begin
        if (u_formal.loaded_q == 0 && !load_valid && !start && chance(50)) begin
          start <= 1'b1;
        end else if (!start) begin
          load_valid <= 1'b1;
          load_page  <= hmb_host_page_t'({$urandom, $urandom});
          load_size  <= HMB_BSIZE_W'(1 + $urandom % 3);
          loads++;
        end
      end else if (!load_valid && !start && !commit && !u_formal.stale && chance(20)) begin
        commit <= 1'b1;
        commits++;
        buffer_bytes = longint'(u_formal.ref_stage_sum_q) << MIN_PAGE_SHIFT;
      end
      if (commit) begin
        start <= 1'b1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    loads = 0;
    commits = 0;
    translated = 0;
    buffer_bytes = 0;
    req = '0;
    load_page = '0;
    load_size = '0;
    mps = 4'($urandom % (MPSMAX + 1));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    $display("loads %0d, commits %0d, translated requests %0d", loads, commits, translated);
    if (commits < 10 || translated < cycles / 20) begin
      $error("stimulus exercised too little of the translation");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
