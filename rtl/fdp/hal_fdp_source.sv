module hal_fdp_source
  import hal_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                live_i,
    input  logic                                job_valid_i,
    output logic                                job_ready_o,
    input  hal_fdp_job_t                        job_i,
    output logic         [1:0][FDP_GROUP_W-1:0] read_group_o,
    output logic         [1:0][    RUHID_W-1:0] read_ruhid_o,
    input  logic         [1:0][   EARUTR_W-1:0] read_earutr_i,
    input  logic         [1:0][    RUAMW_W-1:0] read_ruamw_i,
    output logic                                rd_valid_o,
    input  logic                                rd_ready_i,
    output hal_be_beat_t                        rd_o,
    output logic                                cpl_valid_o,
    input  logic                                cpl_ready_i,
    output hal_be_cpl_t                         cpl_o
);

  `include "hal_assert.svh"

  localparam int unsigned JobDepth = 2;
  localparam int unsigned CplDepth = 8;
  localparam int unsigned PendingWidth = $clog2(CplDepth + 1);
  localparam int unsigned GroupCountWidth = 3;
  localparam int unsigned RemainWidth = XFER_LEN_W;
  localparam int unsigned DescriptorsWidth = $clog2(FDP_GROUPS * FDP_NS_HANDLES + 1);
  localparam int unsigned ContentBytes = 16;
  localparam int unsigned NruhsdWidth = 16;
  localparam int unsigned NruhsdLsb = 8 * FDP_HEADER_BYTES - NruhsdWidth;
  localparam int unsigned RuhidFieldWidth = 16;
  localparam int unsigned SlotBytes = BEAT_BYTES / 2;

  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [RemainWidth-1:0] remain_t;
  typedef logic [$clog2(BEATS_PER_CHUNK)-1:0] beat_index_t;

  // reclaim group and placement handle of one descriptor; the group count
  // runs past the last group and stops there
  typedef struct packed {
    logic [GroupCountWidth-1:0] group;
    logic [PH_W-1:0] handle;
  } position_t;

  // one descriptor of a beat, without its status
  typedef struct packed {
    logic valid;
    logic [FDP_GROUP_W-1:0] group;
    logic [RUHID_W-1:0] ruhid;
    logic [PID_W-1:0] pid;
  } slot_t;

  // everything of a beat but the status values
  typedef struct packed {
    logic header;
    logic [NruhsdWidth-1:0] descriptors;
    slot_t [1:0] slot;
    logic [HOST_STRB_W-1:0] keep;
    tag_t tag;
    logic [XFER_OFF_W-1:0] offset;
    logic packet_last;
    logic job_last;
  } beat_info_t;

  typedef struct packed {
    hal_be_beat_t beat;
    logic job_last;
  } out_beat_t;

  function automatic position_t advance_two(position_t position, logic [NPH_W-1:0] nph);
    position_t next;
    logic [NPH_W-1:0] handle_two;
    next = position;
    handle_two = NPH_W'(position.handle) + NPH_W'(2);
    if (32'(position.group) < FDP_GROUPS) begin
      if (nph == NPH_W'(1)) begin
        next.group  = position.group + GroupCountWidth'(2);
        next.handle = '0;
      end else if (handle_two < nph) begin
        next.handle = position.handle + PH_W'(2);
      end else if (handle_two == nph) begin
        next.group  = position.group + GroupCountWidth'(1);
        next.handle = '0;
      end else begin
        next.group  = position.group + GroupCountWidth'(1);
        next.handle = PH_W'(1);
      end
    end
    return next;
  endfunction

  // job queue
  logic jobs_valid;
  logic jobs_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the function of a job is not needed here
  hal_fdp_job_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load;

  hal_fifo #(
      .data_t(hal_fdp_job_t),
      .DEPTH (JobDepth)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i && live_i),
      .in_ready_o (jobs_ready),
      .in_data_i  (job_i),
      .out_valid_o(jobs_valid),
      .out_ready_i(load),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the ready output tells a full queue
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign job_ready_o = jobs_ready && live_i;

  // current job and its walk
  logic job_valid_q;
  tag_t tag_q;
  logic [NRG_W-1:0] nrg_q;
  logic [RGIF_W-1:0] rgif_q;
  logic [NPH_W-1:0] nph_q;
  logic [FDP_NS_HANDLES-1:0][RUHID_W-1:0] ruhid_q;
  logic [DescriptorsWidth-1:0] descriptors_q;
  remain_t remain_q;
  logic first_q;
  position_t even_q;
  position_t odd_q;
  beat_index_t beat_index_q;
  logic [XFER_OFF_W-1:0] packet_offset_q;
  pending_t pending_q;

  logic advance;
  logic job_last;
  logic issue;
  logic cpl_pop;

  assign job_last = remain_q <= remain_t'(BEAT_BYTES);
  assign issue = job_valid_q && advance && (!job_last || pending_q != pending_t'(CplDepth));
  assign load = jobs_valid && (!job_valid_q || (issue && job_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      tag_q <= '0;
      nrg_q <= '0;
      rgif_q <= '0;
      nph_q <= '0;
      ruhid_q <= '0;
      descriptors_q <= '0;
      remain_q <= '0;
      first_q <= 1'b0;
      even_q <= '0;
      odd_q <= '0;
      beat_index_q <= '0;
      packet_offset_q <= '0;
    end else if (load) begin
      job_valid_q <= 1'b1;
      tag_q <= head.tag;
      nrg_q <= head.copy.nrg;
      rgif_q <= head.copy.rgif;
      nph_q <= head.copy.row.nph;
      ruhid_q <= head.copy.row.ruhid;
      descriptors_q <= DescriptorsWidth'(head.copy.nrg) * DescriptorsWidth'(head.copy.row.nph);
      remain_q <= head.length;
      first_q <= 1'b1;
      even_q <= '0;
      if (head.copy.row.nph == NPH_W'(1)) begin
        odd_q <= '{group: GroupCountWidth'(1), handle: '0};
      end else begin
        odd_q <= '{group: '0, handle: PH_W'(1)};
      end
      beat_index_q <= '0;
      packet_offset_q <= '0;
    end else if (issue) begin
      job_valid_q <= !job_last;
      remain_q <= remain_q - remain_t'(BEAT_BYTES);
      first_q <= 1'b0;
      even_q <= advance_two(even_q, nph_q);
      odd_q <= advance_two(odd_q, nph_q);
      beat_index_q <= beat_index_q + beat_index_t'(1);
      if (beat_index_q == '1) begin
        packet_offset_q <= packet_offset_q + XFER_OFF_W'(CHUNK_BYTES);
      end
    end
  end

  // completions owed for last beats issued, so the queue below never fills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + pending_t'(issue && job_last) - pending_t'(cpl_pop);
    end
  end

  // beat of the next issue
  function automatic slot_t make_slot(position_t position, logic [NRG_W-1:0] nrg,
                                      logic [NPH_W-1:0] nph, logic [RGIF_W-1:0] rgif,
                                      logic [FDP_NS_HANDLES-1:0][RUHID_W-1:0] ruhid);
    slot_t slot;
    slot.valid = NRG_W'(position.group) < nrg && NPH_W'(position.handle) < nph;
    slot.group = position.group[FDP_GROUP_W-1:0];
    slot.ruhid = ruhid[position.handle];
    slot.pid   = PID_W'({PID_W'(position.group), PID_W'(0)} >> rgif) | PID_W'(position.handle);
    return slot;
  endfunction

  beat_info_t issue_info;

  always_comb begin
    issue_info.header = first_q;
    issue_info.descriptors = NruhsdWidth'(descriptors_q);
    issue_info.slot[0] = make_slot(even_q, nrg_q, nph_q, rgif_q, ruhid_q);
    issue_info.slot[1] = make_slot(odd_q, nrg_q, nph_q, rgif_q, ruhid_q);
    for (int unsigned lane = 0; lane < HOST_STRB_W; lane++) begin
      issue_info.keep[lane] = !job_last || remain_t'(lane) < remain_q;
    end
    issue_info.tag = tag_q;
    issue_info.offset = packet_offset_q;
    issue_info.packet_last = job_last || beat_index_q == '1;
    issue_info.job_last = job_last;
  end

  // pipeline: address, status read, format into the skid stage. Every
  // stage holds while the skid register is full.
  logic address_valid_q;
  beat_info_t address_q;
  logic read_valid_q;
  beat_info_t read_q;
  logic [1:0][EARUTR_W-1:0] earutr_q;
  logic [1:0][RUAMW_W-1:0] ruamw_q;
  logic out_valid_q;
  out_beat_t out_q;
  logic skid_valid_q;
  out_beat_t skid_q;

  assign advance = !skid_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_valid_q <= 1'b0;
      address_q <= '0;
      read_valid_q <= 1'b0;
      read_q <= '0;
    end else if (advance) begin
      address_valid_q <= issue;
      if (issue) begin
        address_q <= issue_info;
      end
      read_valid_q <= address_valid_q;
      if (address_valid_q) begin
        read_q <= address_q;
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_read
    assign read_group_o[p] = address_q.slot[p].group;
    assign read_ruhid_o[p] = address_q.slot[p].ruhid;
  end

  always_ff @(posedge clk_i) begin
    if (advance && address_valid_q) begin
      earutr_q <= read_earutr_i;
      ruamw_q  <= read_ruamw_i;
    end
  end

  // format: header in lanes 0 to 15, the content of descriptor 2b in lanes
  // 16 to 31 and of descriptor 2b + 1 in lanes 48 to 63, cut at the keep
  out_beat_t formed;

  logic [BEAT_BYTES*8-1:0] formed_data;

  always_comb begin
    formed_data = '0;
    if (read_q.header) begin
      formed_data[NruhsdLsb+:NruhsdWidth] = read_q.descriptors;
    end
    for (int unsigned p = 0; p < 2; p++) begin
      if (read_q.slot[p].valid) begin
        formed_data[8*(SlotBytes*p+ContentBytes)+:8*ContentBytes] = {
          ruamw_q[p], earutr_q[p], RuhidFieldWidth'(read_q.slot[p].ruhid), read_q.slot[p].pid
        };
      end
    end
    for (int unsigned lane = 0; lane < HOST_STRB_W; lane++) begin
      if (!read_q.keep[lane]) begin
        formed_data[8*lane+:8] = '0;
      end
    end
    formed.beat = '{
        data: formed_data,
        keep: read_q.keep,
        tag: read_q.tag,
        offset: read_q.offset,
        poison: 1'b0,
        last: read_q.packet_last,
        meta_valid: 1'b0,
        meta: '0,
        meta_chunk: 1'b0,
        no_write: 1'b0
    };
    formed.job_last = read_q.job_last;
  end

  // skid stage
  logic formed_valid;
  logic out_free;

  assign formed_valid = read_valid_q && advance;
  assign out_free = !out_valid_q || rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || formed_valid;
      skid_valid_q <= 1'b0;
    end else if (formed_valid) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_q <= skid_q;
      end else if (formed_valid) begin
        out_q <= formed;
      end
    end
    if (!out_free && formed_valid) begin
      skid_q <= formed;
    end
  end

  assign rd_valid_o = out_valid_q;
  assign rd_o = out_q.beat;

  // completions, one per job after its last beat
  logic cpl_push;
  logic cpl_room;
  tag_t cpl_tag;

  assign cpl_push = rd_valid_o && rd_ready_i && out_q.job_last;
  assign cpl_pop  = cpl_valid_o && cpl_ready_i;

  hal_fifo #(
      .data_t(tag_t),
      .DEPTH (CplDepth)
  ) u_completions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_room),
      .in_data_i  (out_q.beat.tag),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      // the pending count bounds the queue
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cpl_o = '{tag: cpl_tag, status: STATUS_SUCCESS, dw0: '0};

`ifndef SYNTHESIS
  // packet rules at the output, for the checks only
  logic in_job_q;
  logic [XFER_OFF_W-1:0] expect_offset_q;
  logic [$clog2(BEATS_PER_CHUNK+1)-1:0] packet_beats_q;
  tag_t job_tag_q;
  logic [PendingWidth:0] owed_q;
  logic [XFER_OFF_W:0] beat_count_q;
  logic rd_take;

  assign rd_take = rd_valid_o && rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
      expect_offset_q <= '0;
      packet_beats_q <= '0;
      job_tag_q <= '0;
      owed_q <= '0;
    end else begin
      if (rd_take) begin
        job_tag_q <= rd_o.tag;
        in_job_q <= !out_q.job_last;
        packet_beats_q <= rd_o.last ? '0 : packet_beats_q + 1'b1;
        if (out_q.job_last) begin
          expect_offset_q <= '0;
        end else if (rd_o.last) begin
          expect_offset_q <= expect_offset_q + XFER_OFF_W'(CHUNK_BYTES);
        end
      end
      owed_q <= owed_q + (PendingWidth + 1)'(cpl_push) - (PendingWidth + 1)'(cpl_pop);
    end
  end

  // beats issued in the current job, to check the walk of the descriptors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (load) begin
      beat_count_q <= '0;
    end else if (issue) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  logic [XFER_OFF_W+1:0] even_index;
  assign even_index = (XFER_OFF_W + 2)'(even_q.group) * (XFER_OFF_W + 2)'(nph_q) +
      (XFER_OFF_W + 2)'(even_q.handle);
`endif

  `HAL_ASSERT(rd_stable_a, rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_o))
  `HAL_ASSERT(cpl_stable_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  `HAL_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `HAL_ASSERT(
      job_length_a,
      job_valid_i |-> job_i.length != '0 && job_i.length[1:0] == '0 && 32'(job_i.length) <= MDTS_BYTES)
  `HAL_ASSERT(job_handles_a, job_valid_i |-> 32'(job_i.copy.row.nph) <= FDP_NS_HANDLES)
  `HAL_ASSERT(job_groups_a, job_valid_i |-> 32'(job_i.copy.nrg) <= FDP_GROUPS)
  `HAL_ASSERT(cpl_room_a, cpl_push |-> cpl_room)
  `HAL_ASSERT(pending_range_a, 32'(pending_q) <= CplDepth)
  `HAL_ASSERT(skid_only_when_out_a, skid_valid_q |-> out_valid_q)
  `HAL_ASSERT(job_last_ends_packet_a, rd_valid_o && out_q.job_last |-> rd_o.last)
  `HAL_ASSERT(packet_offset_a, rd_take |-> rd_o.offset == expect_offset_q)
  `HAL_ASSERT(
      packet_size_a,
      rd_take && rd_o.last && !out_q.job_last |-> 32'(packet_beats_q) == BEATS_PER_CHUNK - 1)
  `HAL_ASSERT(packet_limit_a, rd_take |-> 32'(packet_beats_q) < BEATS_PER_CHUNK)
  `HAL_ASSERT(tag_within_job_a, rd_take && in_job_q |-> rd_o.tag == job_tag_q)
  `HAL_ASSERT(full_keep_inside_a, rd_valid_o && !out_q.job_last |-> rd_o.keep == '1)
  `HAL_ASSERT(poison_clear_a, rd_valid_o |-> !rd_o.poison)
  `HAL_ASSERT(cpl_after_last_beat_a, cpl_valid_o |-> owed_q != '0)
  `HAL_ASSERT(
      walk_position_a,
      issue && NRG_W'(even_q.group) < nrg_q |-> even_index == (XFER_OFF_W + 2)'(beat_count_q) * 2)
  `HAL_ASSERT_KNOWN(job_ready_known_a, job_ready_o)
  `HAL_ASSERT_KNOWN(job_valid_known_a, job_valid_i)
  `HAL_ASSERT_KNOWN(rd_valid_known_a, rd_valid_o)
  `HAL_ASSERT_KNOWN(rd_ready_known_a, rd_ready_i)
  `HAL_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `HAL_ASSERT_KNOWN(cpl_ready_known_a, cpl_ready_i)
  `HAL_ASSERT(rd_payload_known_a, rd_valid_o |-> !$isunknown(rd_o))
  `HAL_COVER(skid_used_c, skid_valid_q)
  `HAL_COVER(job_after_job_c, load && job_valid_q)
  `HAL_COVER(pending_full_c, job_valid_q && job_last && pending_q == pending_t'(CplDepth))

endmodule
