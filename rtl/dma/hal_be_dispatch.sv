module hal_be_dispatch
  import hal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // commands ready for the back end
    input  logic         dec_disp_valid_i,
    output logic         dec_disp_ready_o,
    input  hal_tag_msg_t dec_disp_i,
    input  logic         walk_disp_valid_i,
    output logic         walk_disp_ready_o,
    input  hal_disp_t    walk_disp_i,

    // context read
    output logic        ctx_rd_valid_o,
    output tag_t        ctx_rd_tag_o,
    input  hal_ctx_be_t ctx_i,

    // back-end commands
    output logic        be_cmd_valid_o,
    input  logic        be_cmd_ready_i,
    output hal_be_cmd_t be_cmd_o,

    output logic           h2d_start_valid_o,
    output hal_h2d_start_t h2d_start_o,

    // command fields of the protection checks, at every send
    output logic        pi_cmd_valid_o,
    output hal_pi_cmd_t pi_cmd_o,

    // ruh status jobs for the placement unit
    output logic         fdp_job_valid_o,
    input  logic         fdp_job_ready_i,
    output hal_fdp_job_t fdp_job_o,

    // translation rows of ruh update commands
    output logic               row_valid_o,
    input  logic               row_ready_i,
    output hal_fdp_xlate_row_t row_o,

    // function abort
    input  logic              abort_valid_i,
    output logic              abort_ready_o,
    input  fn_t               abort_fn_i,
    input  logic [NUM_FN-1:0] fn_h2d_busy_i,
    input  logic [NUM_FN-1:0] fn_quiesce_i,

    // read data limit
    input logic [NUM_FN-1:0][BE_RD_LIMIT_W-1:0] rd_limit_i,

    // per-tag record of a command sent to the back end
    output logic                                    record_valid_o,
    output tag_t                                    record_tag_o,
    output fn_t                                     record_fn_o,
    output logic                                    record_h2d_o,
    output logic                                    record_job_o,
    output logic [XFER_LEN_W-$clog2(CHUNK_BYTES):0] record_units_o,

    // queued commands dropped by a function reset, announced a cycle ahead
    output logic drop_pick_o,
    output logic drop_valid_o,
    output tag_t drop_tag_o,

    // read data returned by completions
    input logic                                    release_valid_i,
    input fn_t                                     release_fn_i,
    input logic [XFER_LEN_W-$clog2(CHUNK_BYTES):0] release_units_i,

    // write stream occupancy
    input logic [1:0] stream_count_i,
    input logic       stream_pop_i
);

  `include "hal_assert.svh"

  localparam int unsigned UnitWidth = XFER_LEN_W - $clog2(CHUNK_BYTES) + 1;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1);
  localparam int unsigned JobDepth = 2;

  typedef logic [UnitWidth-1:0] units_t;
  typedef logic [TAG_CNT_W-1:0] count_t;
  typedef logic [CmdCountWidth-1:0] cmd_count_t;

  typedef struct packed {
    hal_be_cmd_t cmd;
    logic        h2d;
    haddr_t      meta_addr;
  } cmd_entry_t;

  // metadata address that the walker read from the descriptor at mptr
  typedef struct packed {
    logic   valid;
    haddr_t addr;
  } walk_meta_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // intake, one append per cycle
  logic walk_first_q;
  logic take_walk;
  logic append_fire;
  hal_tag_msg_t append;

  assign take_walk = walk_disp_valid_i && (!dec_disp_valid_i || walk_first_q);
  assign append_fire = running_q && (dec_disp_valid_i || walk_disp_valid_i);
  assign append = take_walk ? '{tag: walk_disp_i.tag, fn: walk_disp_i.fn} : dec_disp_i;
  assign dec_disp_ready_o = running_q && !take_walk;
  assign walk_disp_ready_o = running_q && take_walk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_first_q <= 1'b0;
    end else if (append_fire && dec_disp_valid_i && walk_disp_valid_i) begin
      walk_first_q <= !walk_first_q;
    end
  end

  // per-function lists linked through the tags
  tag_t [NUM_FN-1:0] head_q;
  tag_t [NUM_FN-1:0] tail_q;
  count_t [NUM_FN-1:0] count_q;
  tag_t next_tag;
  tag_t s2_next_q;

  logic s1_valid_q;
  fn_t s1_fn_q;
  tag_t s1_tag_q;
  logic s1_drop_q;
  logic s1_link_q;
  tag_t s1_link_tag_q;
  logic s1_wait_job_q;
  logic s1_wait_row_q;
  logic s2_valid_q;
  fn_t s2_fn_q;
  tag_t s2_tag_q;
  logic s2_drop_q;
  logic s1_job;
  logic s1_update;
  logic s1_append_link;
  logic s2_job_q;
  logic s2_update_q;
  logic s2_wait_job_q;
  logic s2_wait_row_q;
  logic s2_pop;
  logic s2_send;
  logic s2_block;

  logic pick_fire;
  fn_t pick_fn;
  tag_t pick_tag;
  logic pick_second;
  logic pick_link;

  // The next pointer is read with the context, so that the pointer is in a
  // register when its command reaches the send stage and the function can be
  // picked again there. An append in the read cycle or the cycle after writes
  // the pointer too late, so its tag is forwarded.
  hal_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_next (
      .clk_i          (clk_i),
      .read_enable_i  (pick_fire),
      .read_address_i (pick_tag),
      .read_data_o    (next_tag),
      .write_enable_i (append_fire && count_q[append.fn] != '0),
      .write_address_i(tail_q[append.fn]),
      .write_data_i   (append.tag)
  );

  // Written at every append, so a decoder dispatch clears what an earlier
  // command of the tag left, and read with the context.
  walk_meta_t append_meta;
  walk_meta_t s1_meta;

  assign append_meta = '{
          valid: take_walk && walk_disp_i.meta_valid,
          addr: take_walk ? walk_disp_i.meta_addr : '0
      };

  hal_ram_1r1w #(
      .WIDTH($bits(walk_meta_t)),
      .DEPTH(NUM_TAGS)
  ) u_walk_meta (
      .clk_i          (clk_i),
      .read_enable_i  (pick_fire),
      .read_address_i (pick_tag),
      .read_data_o    (s1_meta),
      .write_enable_i (append_fire),
      .write_address_i(append.tag),
      .write_data_i   (append_meta)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        logic appended;
        logic popped;
        appended = append_fire && append.fn == fn_t'(f);
        popped   = s2_pop && s2_fn_q == fn_t'(f);
        count_q[f] <= count_q[f] + count_t'(appended) - count_t'(popped);
        if (appended) begin
          tail_q[f] <= append.tag;
        end
        if (popped && count_q[f] == count_t'(1)) begin
          if (appended) begin
            head_q[f] <= append.tag;
          end
        end else if (popped) begin
          head_q[f] <= s2_next_q;
        end else if (appended && count_q[f] == '0) begin
          head_q[f] <= append.tag;
        end
      end
    end
  end

  // read data outstanding per function, in 512-byte units
  units_t [NUM_FN-1:0] rd_room;
  logic [NUM_FN-1:0] rd_unlimited;
  logic [NUM_FN-1:0] rd_idle;
  units_t [NUM_FN-1:0] need_q;
  logic [NUM_FN-1:0] need_known_q;
  logic [NUM_FN-1:0] wait_job_q;
  logic [NUM_FN-1:0] wait_row_q;
  units_t s1_units;
  units_t s1_need;
  units_t s2_need_q;
  logic s2_fits_q;
  logic sent_valid_q;
  fn_t sent_fn_q;
  units_t sent_units_q;
  units_t s1_sent_units;
  units_t s1_room;
  logic s1_idle;

  function automatic logic fits(units_t need, units_t room, logic unlimited, logic idle);
    return unlimited || idle || need <= room;
  endfunction

  hal_be_read_limit u_read_limit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_limit_i     (rd_limit_i),
      .send_valid_i   (s2_send),
      .send_fn_i      (s2_fn_q),
      .send_units_i   (s2_need_q),
      .release_valid_i(release_valid_i),
      .release_fn_i   (release_fn_i),
      .release_units_i(release_units_i),
      .room_o         (rd_room),
      .unlimited_o    (rd_unlimited),
      .idle_o         (rd_idle)
  );

  // The room seen in the context stage counts the sends up to two cycles
  // before, and a function can send in the cycle just before, so the units of
  // that send are taken off here. Completions only make the room larger.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= 1'b0;
      sent_fn_q <= '0;
      sent_units_q <= '0;
    end else begin
      sent_valid_q <= s2_send;
      sent_fn_q <= s2_fn_q;
      sent_units_q <= s2_need_q;
    end
  end

  assign s1_sent_units = (sent_valid_q && sent_fn_q == s1_fn_q) ? sent_units_q : '0;
  assign s1_room = rd_room[s1_fn_q] > s1_sent_units ? rd_room[s1_fn_q] - s1_sent_units : '0;
  assign s1_idle = rd_idle[s1_fn_q] && s1_sent_units == '0;

  // A blocked head waits for room in the limit, the job queue or the table.
  // It keeps a wait for the queue or the table from the first time it finds
  // no place there within its limit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      need_known_q <= '0;
      wait_job_q <= '0;
      wait_row_q <= '0;
    end else if (s2_pop) begin
      need_known_q[s2_fn_q] <= 1'b0;
      wait_job_q[s2_fn_q]   <= 1'b0;
      wait_row_q[s2_fn_q]   <= 1'b0;
    end else if (s2_block) begin
      need_q[s2_fn_q] <= s2_need_q;
      need_known_q[s2_fn_q] <= 1'b1;
      wait_job_q[s2_fn_q] <= s2_job_q && (s2_fits_q || wait_job_q[s2_fn_q]);
      wait_row_q[s2_fn_q] <= s2_update_q && (s2_fits_q || wait_row_q[s2_fn_q]);
    end
  end

  // pick a function
  logic [NUM_FN-1:0] in_s1;
  logic [NUM_FN-1:0] in_s2;
  logic [NUM_FN-1:0] busy;
  logic [NUM_FN-1:0] listed;
  logic [NUM_FN-1:0] limit_ok;
  logic [NUM_FN-1:0] pick_request;
  logic [NUM_FN-1:0] pick_grant;
  logic [NUM_FN-1:0] wait_request;
  logic [NUM_FN-1:0] wait_grant;
  logic [NUM_FN-1:0] grant;
  fn_t wait_fn;
  logic pick_any;
  logic wait_any;
  logic pick_drop;
  logic abort_hold;
  cmd_count_t cmd_count;
  logic cmd_space;
  logic job_push_ready;
  logic job_credit;
  logic row_credit;

  assign cmd_space = 32'(cmd_count) + 32'(s1_valid_q && !s1_drop_q) +
      32'(s2_valid_q && !s2_drop_q) < CmdDepth;

  // a dropped host-to-device command still needs its start, so that the mover
  // discards it and reports it done; these wait here for a free start cycle
  localparam int unsigned DropStartDepth = 4;
  logic drop_start_push;
  logic drop_start_ready;
  logic drop_start_valid;
  logic drop_start_pop;
  hal_h2d_start_t drop_start;
  logic [$clog2(DropStartDepth+1)-1:0] drop_start_count;
  logic drop_space;

  assign drop_space = 32'(drop_start_count) + 32'(s1_valid_q && s1_drop_q) +
      32'(s2_valid_q && s2_drop_q) < DropStartDepth;

  // one waiting command of each kind is in flight at a time, so the place it
  // was picked for is still free when it reaches the send stage
  assign job_credit = job_push_ready && !(s1_valid_q && s1_wait_job_q) &&
      !(s2_valid_q && s2_wait_job_q);
  assign row_credit = row_ready_i && !(s1_valid_q && s1_wait_row_q) &&
      !(s2_valid_q && s2_wait_row_q);

  // A function whose command is in the send stage can be picked again for the
  // next command on its list. If that command blocks, the new pick is dropped
  // in the context stage.
  for (genvar f = 0; f < NUM_FN; f++) begin : g_pick
    logic waits;
    assign in_s1[f] = s1_valid_q && s1_fn_q == fn_t'(f);
    assign in_s2[f] = s2_valid_q && s2_fn_q == fn_t'(f);
    assign busy[f] = in_s1[f] || in_s2[f];
    assign listed[f] = running_q && !in_s1[f] &&
        (in_s2[f] ? count_q[f] > count_t'(1) : count_q[f] != '0);
    assign waits = !in_s2[f] && (wait_job_q[f] || wait_row_q[f]);
    assign limit_ok[f] = in_s2[f] || !need_known_q[f] ||
        fits(need_q[f], rd_room[f], rd_unlimited[f], rd_idle[f]);
    assign pick_request[f] = listed[f] &&
        (fn_quiesce_i[f] ? drop_space : cmd_space && !abort_hold && !waits && limit_ok[f]);
    assign wait_request[f] = listed[f] && waits && !fn_quiesce_i[f] && cmd_space &&
        !abort_hold && limit_ok[f] && (!wait_job_q[f] || job_credit) &&
        (!wait_row_q[f] || row_credit);
  end

  // Freed places go to the waiting functions first, round robin among those
  // waiting for the same kind of place. Each kind has its own pointer, so that
  // picks for the other kind cannot move a function ahead twice.
  logic [NUM_FN-1:0] wait_job_request;
  logic [NUM_FN-1:0] wait_row_request;
  logic [NUM_FN-1:0] wait_job_grant;
  logic [NUM_FN-1:0] wait_row_grant;
  fn_t wait_job_fn;
  fn_t wait_row_fn;
  logic wait_job_any;
  logic wait_row_any;

  assign wait_job_request = wait_request & wait_job_q;
  assign wait_row_request = wait_request & wait_row_q;

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_wait_job_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (wait_job_request),
      .advance_i    (1'b1),
      .grant_o      (wait_job_grant),
      .grant_index_o(wait_job_fn),
      .grant_valid_o(wait_job_any)
  );

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_wait_row_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (wait_row_request),
      .advance_i    (!wait_job_any),
      .grant_o      (wait_row_grant),
      .grant_index_o(wait_row_fn),
      .grant_valid_o(wait_row_any)
  );

  // with one job pick in flight at a time, job picks come at most every third
  // cycle and the rows cannot starve behind them
  assign wait_any = wait_job_any || wait_row_any;
  assign wait_grant = wait_job_any ? wait_job_grant : wait_row_grant;
  assign wait_fn = wait_job_any ? wait_job_fn : wait_row_fn;

  fn_t any_fn;

  hal_rr_arb #(
      .N(NUM_FN)
  ) u_pick_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pick_request),
      .advance_i    (!wait_any),
      .grant_o      (pick_grant),
      .grant_index_o(any_fn),
      .grant_valid_o(pick_any)
  );

  assign pick_fire = wait_any || pick_any;
  assign pick_fn = wait_any ? wait_fn : any_fn;
  assign grant = wait_any ? wait_grant : pick_grant;
  tag_t [NUM_FN-1:0] candidate_tag;

  for (genvar f = 0; f < NUM_FN; f++) begin : g_candidate
    assign candidate_tag[f] = in_s2[f] ? s2_next_q : head_q[f];
  end

  always_comb begin
    pick_tag = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      pick_tag |= grant[f] ? candidate_tag[f] : '0;
    end
  end

  assign pick_second = |(grant & in_s2);
  assign pick_drop = fn_quiesce_i[pick_fn];
  assign pick_link = append_fire && append.fn == pick_fn &&
      count_q[pick_fn] == (pick_second ? count_t'(2) : count_t'(1));
  assign ctx_rd_valid_o = pick_fire;
  assign ctx_rd_tag_o = pick_tag;
  assign drop_pick_o = s1_valid_q && s1_drop_q;
  assign s1_append_link = append_fire && append.fn == s1_fn_q && count_q[s1_fn_q] == count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_fn_q <= '0;
      s1_tag_q <= '0;
      s1_drop_q <= 1'b0;
      s1_link_q <= 1'b0;
      s1_link_tag_q <= '0;
      s1_wait_job_q <= 1'b0;
      s1_wait_row_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_fn_q <= '0;
      s2_tag_q <= '0;
      s2_drop_q <= 1'b0;
      s2_fits_q <= 1'b0;
      s2_job_q <= 1'b0;
      s2_update_q <= 1'b0;
      s2_wait_job_q <= 1'b0;
      s2_wait_row_q <= 1'b0;
      s2_next_q <= '0;
    end else begin
      s1_valid_q <= pick_fire && !(pick_second && s2_block);
      if (pick_fire) begin
        s1_fn_q <= pick_fn;
        s1_tag_q <= pick_tag;
        s1_drop_q <= pick_drop;
        s1_link_q <= pick_link;
        s1_link_tag_q <= append.tag;
        s1_wait_job_q <= wait_job_any;
        s1_wait_row_q <= wait_row_any && !wait_job_any;
      end
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_fn_q <= s1_fn_q;
        s2_tag_q <= s1_tag_q;
        s2_drop_q <= s1_drop_q;
        s2_fits_q <= s1_drop_q || fits(s1_need, s1_room, rd_unlimited[s1_fn_q], s1_idle);
        s2_job_q <= s1_job;
        s2_update_q <= s1_update;
        s2_wait_job_q <= s1_wait_job_q;
        s2_wait_row_q <= s1_wait_row_q;
        if (s1_append_link) begin
          s2_next_q <= append.tag;
        end else if (s1_link_q) begin
          s2_next_q <= s1_link_tag_q;
        end else begin
          s2_next_q <= next_tag;
        end
      end
    end
  end

  // The context comes late from the RAM macro, so it is registered with its
  // read units and its kind before the limit check and the count update use
  // it. A status job counts against the read limit like a Read.
  hal_ctx_be_t s2_ctx_q;
  walk_meta_t s2_meta_q;
  logic s2_h2d;

  assign s1_units = units_t'(ctx_i.length >> $clog2(
      CHUNK_BYTES
  )) + units_t'(ctx_i.length[$clog2(
      CHUNK_BYTES
  )-1:0] != '0);
  assign s1_job = ctx_i.opcode == OPC_IO_MGMT_RECV && ctx_i.dir == DIR_D2H && ctx_i.length != '0;
  assign s1_update = ctx_i.opcode == OPC_IO_MGMT_SEND && ctx_i.dir == DIR_H2D && ctx_i.length != '0;
  assign s1_need = (ctx_i.opcode == OPC_IO_READ || s1_job) ? s1_units : '0;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctx_q  <= ctx_i;
      s2_meta_q <= s1_meta;
      s2_need_q <= s1_need;
    end
  end

  // check the limit and the room for a job or a row, and send
  logic s2_lba;
  logic s2_room;
  logic s2_be_send;
  logic job_push;
  hal_be_cmd_t s2_cmd;

  assign s2_h2d = s2_ctx_q.dir == DIR_H2D && s2_ctx_q.length != '0;
  // while functions wait for the job queue or the table, only they take places there
  logic job_place;
  logic row_place;

  assign job_place = job_push_ready && (s2_wait_job_q || wait_job_q == '0);
  assign row_place = row_ready_i && (s2_wait_row_q || wait_row_q == '0);
  assign s2_room = s2_drop_q || ((!s2_job_q || job_place) && (!s2_update_q || row_place));
  assign s2_pop = s2_valid_q && s2_fits_q && s2_room;
  assign s2_send = s2_pop && !s2_drop_q;
  assign s2_be_send = s2_send && !s2_job_q;
  assign s2_block = s2_valid_q && !(s2_fits_q && s2_room);
  assign s2_lba = s2_ctx_q.opcode == OPC_IO_READ || s2_ctx_q.opcode == OPC_IO_WRITE ||
      s2_ctx_q.opcode == OPC_IO_WRITE_ZEROES;

  always_comb begin
    s2_cmd = '0;
    s2_cmd.kind = BE_CMD_IO;
    s2_cmd.tag = s2_tag_q;
    s2_cmd.fn = s2_fn_q;
    s2_cmd.opcode = s2_ctx_q.opcode;
    s2_cmd.nsid = s2_ctx_q.nsid;
    s2_cmd.slba = s2_lba ? {s2_ctx_q.cdw11, s2_ctx_q.cdw10} : '0;
    s2_cmd.nlb = s2_lba ? s2_ctx_q.cdw12[15:0] : '0;
    s2_cmd.length = s2_ctx_q.length;
    s2_cmd.cdw10 = s2_ctx_q.cdw10;
    s2_cmd.cdw11 = s2_ctx_q.cdw11;
    s2_cmd.cdw12 = s2_ctx_q.cdw12;
    s2_cmd.cdw13 = s2_ctx_q.cdw13;
    s2_cmd.cdw14 = s2_ctx_q.cdw14;
    s2_cmd.cdw15 = s2_ctx_q.cdw15;
    s2_cmd.place = s2_ctx_q.place;
  end

  // protection fields, for the back end and the placement unit alike
  haddr_t s2_meta_addr;

  assign s2_meta_addr = s2_meta_q.valid ? s2_meta_q.addr : s2_ctx_q.pi.mptr;

  always_comb begin
    pi_cmd_o = '0;
    pi_cmd_o.tag = s2_tag_q;
    pi_cmd_o.fn = s2_fn_q;
    if (s2_lba) begin
      pi_cmd_o.meta = s2_ctx_q.pi.meta;
      pi_cmd_o.meta_host = s2_ctx_q.pi.meta_host;
      pi_cmd_o.pi_type = s2_ctx_q.pi.pi_type;
    end else begin
      pi_cmd_o.pi_type = PI_NONE;
    end
    pi_cmd_o.prinfo = hal_prinfo_t'(s2_ctx_q.cdw12[29:26]);
    pi_cmd_o.lbads = s2_ctx_q.pi.lbads;
    pi_cmd_o.ilbrt = s2_ctx_q.cdw14;
    pi_cmd_o.lbat = s2_ctx_q.cdw15[15:0];
    pi_cmd_o.lbatm = s2_ctx_q.cdw15[31:16];
    pi_cmd_o.meta_addr = s2_meta_addr;
  end

  assign pi_cmd_valid_o = s2_send;

  assign record_valid_o = s2_send;
  assign record_tag_o = s2_tag_q;
  assign record_fn_o = s2_fn_q;
  assign record_h2d_o = s2_h2d;
  assign record_job_o = s2_job_q;
  assign record_units_o = s2_need_q;

  assign drop_valid_o = s2_valid_q && s2_drop_q;
  assign drop_tag_o = s2_tag_q;

  // status jobs go to the placement unit instead of the back end
  assign job_push = s2_send && s2_job_q;

  hal_fifo #(
      .data_t(hal_fdp_job_t),
      .DEPTH (JobDepth)
  ) u_job (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_push),
      .in_ready_o (job_push_ready),
      .in_data_i  ('{tag: s2_tag_q, fn: s2_fn_q, length: s2_ctx_q.length, copy: s2_ctx_q.fdp}),
      .out_valid_o(fdp_job_valid_o),
      .out_ready_i(fdp_job_ready_i),
      .out_data_o (fdp_job_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // the send waits on in_ready, the occupancy is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // an update's row is in the table before the back end can take its command
  assign row_valid_o = s2_send && s2_update_q;
  assign row_o = '{tag: s2_tag_q, copy: s2_ctx_q.fdp};

  // function abort
  fn_t abort_fn;
  logic [NUM_FN-1:0] fn_drained;
  logic abort_push;
  logic cmd_push;
  logic cmd_push_ready;
  cmd_entry_t cmd_push_entry;
  cmd_entry_t cmd_entry;

  for (genvar f = 0; f < NUM_FN; f++) begin : g_drained
    assign fn_drained[f] = count_q[f] == '0 && !busy[f];
  end

  hal_be_abort u_abort (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_valid_i (abort_valid_i),
      .abort_ready_o (abort_ready_o),
      .abort_fn_i    (abort_fn_i),
      .fn_drained_i  (fn_drained),
      .fn_h2d_busy_i (fn_h2d_busy_i),
      .stream_count_i(stream_count_i),
      .stream_pop_i  (stream_pop_i),
      .picked_send_i ((s1_valid_q && !s1_drop_q) || (s2_valid_q && !s2_drop_q)),
      .cmd_ready_i   (cmd_push_ready),
      .cmd_sent_i    (be_cmd_valid_o && be_cmd_ready_i && be_cmd_o.kind == BE_CMD_ABORT_FN),
      .hold_o        (abort_hold),
      .push_o        (abort_push),
      .fn_o          (abort_fn)
  );

  // command queue to the back end
  always_comb begin
    cmd_push_entry = '0;
    if (s2_be_send) begin
      cmd_push_entry.cmd = s2_cmd;
      cmd_push_entry.h2d = record_h2d_o;
      cmd_push_entry.meta_addr = s2_meta_addr;
    end else begin
      cmd_push_entry.cmd.kind = BE_CMD_ABORT_FN;
      cmd_push_entry.cmd.fn   = abort_fn;
    end
  end

  assign cmd_push = s2_be_send || abort_push;

  hal_fifo #(
      .data_t(cmd_entry_t),
      .DEPTH (CmdDepth)
  ) u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_push_ready),
      .in_data_i  (cmd_push_entry),
      .out_valid_o(be_cmd_valid_o),
      .out_ready_i(be_cmd_ready_i),
      .out_data_o (cmd_entry),
      .count_o    (cmd_count)
  );

  assign be_cmd_o = cmd_entry.cmd;

  logic normal_start;

  assign drop_start_push = s2_valid_q && s2_drop_q && s2_h2d;
  assign normal_start = be_cmd_valid_o && be_cmd_ready_i && cmd_entry.h2d;
  assign drop_start_pop = drop_start_valid && !normal_start;

  hal_fifo #(
      .data_t(hal_h2d_start_t),
      .DEPTH (DropStartDepth)
  ) u_drop_start (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drop_start_push),
      .in_ready_o (drop_start_ready),
      .in_data_i  ('{tag: s2_tag_q, fn: s2_fn_q, meta_addr: s2_meta_addr}),
      .out_valid_o(drop_start_valid),
      .out_ready_i(drop_start_pop),
      .out_data_o (drop_start),
      .count_o    (drop_start_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h2d_start_valid_o <= 1'b0;
    end else begin
      h2d_start_valid_o <= normal_start || drop_start_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (normal_start) begin
      h2d_start_o <= '{
          tag: cmd_entry.cmd.tag,
          fn: cmd_entry.cmd.fn,
          meta_addr: cmd_entry.meta_addr
      };
    end else if (drop_start_pop) begin
      h2d_start_o <= drop_start;
    end
  end

  // assertion state: tags waiting in the lists
  logic [NUM_TAGS-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (append_fire) begin
        queued_q[append.tag] <= 1'b1;
      end
      if (s2_pop) begin
        queued_q[s2_tag_q] <= 1'b0;
      end
    end
  end

  `HAL_ASSERT(pick_onehot_a, pick_fire |-> grant == NUM_FN'(1) << pick_fn)
  `HAL_ASSERT(pick_second_a, pick_fire && pick_second |-> count_q[pick_fn] > count_t'(1))
  `HAL_ASSERT(wait_job_place_a,
              s2_valid_q && s2_wait_job_q && s2_fits_q && !s2_drop_q |-> job_push_ready)
  `HAL_ASSERT(wait_row_place_a,
              s2_valid_q && s2_wait_row_q && s2_fits_q && !s2_drop_q |-> row_ready_i)
  `HAL_ASSERT(wait_kind_a, s2_valid_q && s2_wait_job_q |-> s2_job_q)
  `HAL_ASSERT(wait_pick_job_a, s2_valid_q && !s2_drop_q |-> s2_wait_job_q == wait_job_q[s2_fn_q])
  `HAL_ASSERT(wait_pick_row_a, s2_valid_q && !s2_drop_q |-> s2_wait_row_q == wait_row_q[s2_fn_q])
  `HAL_ASSERT(wait_one_kind_a, (wait_job_q & wait_row_q) == '0)
  `HAL_ASSERT(append_new_tag_a, append_fire |-> !queued_q[append.tag])
  `HAL_ASSERT(pop_queued_tag_a, s2_pop |-> queued_q[s2_tag_q])
  `HAL_ASSERT(ctx_fn_a, s2_send |-> s2_ctx_q.fn == s2_fn_q)
  `HAL_ASSERT(cmd_no_overflow_a, cmd_push |-> cmd_push_ready)
  `HAL_ASSERT(one_push_a, !(s2_send && abort_push))
  `HAL_ASSERT(job_no_overflow_a, job_push |-> job_push_ready)
  `HAL_ASSERT(row_no_overflow_a, row_valid_o |-> row_ready_i)
  `HAL_ASSERT(job_kind_a, s2_send && s2_job_q |-> s2_ctx_q.opcode == OPC_IO_MGMT_RECV && !s2_h2d)
  `HAL_ASSERT(update_kind_a,
              s2_send && s2_update_q |-> s2_ctx_q.opcode == OPC_IO_MGMT_SEND && s2_h2d)
  `HAL_ASSERT(job_stable_a, fdp_job_valid_o && !fdp_job_ready_i |=> fdp_job_valid_o && $stable
                            (fdp_job_o))
  `HAL_ASSERT(dec_stable_a, dec_disp_valid_i && !dec_disp_ready_o |=> dec_disp_valid_i && $stable
                            (dec_disp_i))
  `HAL_ASSERT(walk_stable_a,
              walk_disp_valid_i && !walk_disp_ready_o |=> walk_disp_valid_i && $stable(walk_disp_i))
  `HAL_ASSERT(cmd_stable_a, be_cmd_valid_o && !be_cmd_ready_i |=> be_cmd_valid_o && $stable
                            (be_cmd_o))
  `HAL_ASSERT_KNOWN(cmd_valid_known_a, be_cmd_valid_o)
  `HAL_ASSERT_KNOWN(ctx_rd_valid_known_a, ctx_rd_valid_o)
  `HAL_ASSERT_KNOWN(h2d_start_known_a, h2d_start_valid_o)
  `HAL_ASSERT_KNOWN(pi_cmd_known_a, pi_cmd_valid_o)
  `HAL_ASSERT(pi_cmd_send_a, pi_cmd_valid_o |-> record_valid_o && pi_cmd_o.tag == record_tag_o)
  for (genvar f = 0; f < NUM_FN; f++) begin : g_checks
    `HAL_ASSERT(count_range_a, 32'(count_q[f]) <= NUM_TAGS)
  end
  `HAL_COVER(blocked_c, s2_block)
  `HAL_COVER(job_wait_c, s2_block && s2_job_q && s2_fits_q)
  `HAL_COVER(row_wait_c, s2_block && s2_update_q && s2_fits_q)
  `HAL_COVER(drop_c, drop_valid_o)
  `HAL_COVER(second_pick_c, pick_fire && pick_second && !s2_block)
  `HAL_COVER(second_pick_dropped_c, pick_fire && pick_second && s2_block)
  `HAL_COVER(wait_pick_c, wait_any && pick_any)
  `HAL_COVER(place_kept_c, s2_valid_q && !s2_wait_job_q && s2_job_q && job_push_ready && !job_place)
  `HAL_COVER(drop_start_c, drop_start_push)
  `HAL_ASSERT(drop_start_room_a, drop_start_push |-> drop_start_ready)

endmodule
