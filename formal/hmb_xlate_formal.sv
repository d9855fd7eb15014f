module hmb_xlate_formal
  import hal_pkg::*;
  import hal_hmb_pkg::*;
#(
    parameter int unsigned DESCS = 4,
    localparam int unsigned IndexWidth = $clog2(DESCS),
    localparam int unsigned CountWidth = $clog2(DESCS + 1)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             req_valid_i,
    input hal_hmb_req_t                     req_i,
    input logic                             out_ready_i,
    input logic                             start_i,
    input logic                             load_valid_i,
    input hmb_host_page_t                   load_page_i,
    input logic           [HMB_BSIZE_W-1:0] load_size_i,
    input logic           [  HMB_MPS_W-1:0] mps_i,
    input logic                             commit_i,
    input logic                             disable_i,
    input logic                             released_i
);

  localparam hmb_sum_t OffsetGranules = hmb_sum_t'(1) << HMB_GRANULE_W;
  // the table's running sum saturates from this value on
  localparam hmb_sum_t RunLimit = OffsetGranules << 1;
  localparam hmb_sum_t EntryGranules = hmb_sum_t'(1) << (HMB_BSIZE_W + MPSMAX);

  logic req_ready;
  logic out_valid;
  hmb_access_t out;
  logic stale;
  hmb_sum_t table_sum;
  hmb_desc_t table_desc;
  hmb_granule_t [DESCS-1:0] table_start;
  hmb_host_page_t [DESCS-1:0] table_bias;

  // the environment: loads in list order, a commit only with the pipeline empty
  logic [CountWidth-1:0] loaded_q;
  logic [CountWidth-1:0] count_q;
  logic enabled_q;
  logic epoch_q;
  logic [HMB_MPS_W-1:0] mps_q;
  hmb_sum_t hsize_q;

  // reference descriptors, kept apart from the table
  hmb_host_page_t [DESCS-1:0] ref_stage_page_q;
  hmb_sum_t [DESCS-1:0] ref_stage_start_q;
  hmb_sum_t [DESCS-1:0] ref_stage_size_q;
  hmb_sum_t ref_stage_sum_q;
  hmb_host_page_t [DESCS-1:0] ref_page_q;
  hmb_sum_t [DESCS-1:0] ref_start_q;
  hmb_sum_t [DESCS-1:0] ref_size_q;
  hmb_sum_t load_granules;

  assign load_granules = hmb_sum_t'(load_size_i) << mps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
      count_q <= '0;
      enabled_q <= 1'b0;
      epoch_q <= 1'b0;
      hsize_q <= '0;
      ref_stage_sum_q <= '0;
      ref_stage_page_q <= '0;
      ref_stage_start_q <= '0;
      ref_stage_size_q <= '0;
      ref_page_q <= '0;
      ref_start_q <= '0;
      ref_size_q <= '0;
    end else begin
      if (start_i) begin
        loaded_q <= '0;
        ref_stage_sum_q <= '0;
      end else if (load_valid_i) begin
        loaded_q <= loaded_q + CountWidth'(1);
        ref_stage_sum_q <= ref_stage_sum_q + load_granules;
        ref_stage_page_q[IndexWidth'(loaded_q)] <= load_page_i;
        ref_stage_start_q[IndexWidth'(loaded_q)] <= ref_stage_sum_q;
        ref_stage_size_q[IndexWidth'(loaded_q)] <= load_granules;
      end
      if (disable_i) begin
        enabled_q <= 1'b0;
      end
      if (commit_i) begin
        count_q <= loaded_q;
        enabled_q <= 1'b1;
        epoch_q <= !epoch_q;
        hsize_q <= ref_stage_sum_q;
        ref_page_q <= ref_stage_page_q;
        ref_start_q <= ref_stage_start_q;
        ref_size_q <= ref_stage_size_q;
      end
    end
  end

  // the page size is fixed for the run
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mps_q <= mps_i;
    end
  end

  hal_hmb_table #(
      .DESCS(DESCS)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .load_valid_i   (load_valid_i),
      .load_index_i   (IndexWidth'(loaded_q)),
      .load_page_i    (load_page_i),
      .load_size_i    (load_size_i),
      .load_granules_i(load_granules),
      .sum_o          (table_sum),
      .commit_i       (commit_i),
      .read_index_i   ('0),
      .read_desc_o    (table_desc),
      .start_o        (table_start),
      .bias_o         (table_bias)
  );

  hal_hmb_xlate #(
      .DESCS(DESCS)
  ) u_xlate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_i      (req_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out),
      .stale_o    (stale),
      .live_o     (),
      .reset_i    (1'b0),
      .enabled_i  (enabled_q),
      .released_i (released_i),
      .epoch_i    (epoch_q),
      .hsize_i    (hsize_q),
      .count_i    (count_q),
      .start_i    (table_start),
      .bias_i     (table_bias)
  );

  logic legal_mps;
  logic legal_load;
  logic legal_commit;

  assign legal_mps = 32'(mps_q) <= MPSMAX;
  assign legal_load = !load_valid_i ||
      (!start_i && !commit_i && 32'(loaded_q) < DESCS && load_size_i != '0);
  assign legal_commit = !commit_i || (!start_i && !load_valid_i && loaded_q != '0 && !enabled_q &&
      !stale && !disable_i && ref_stage_sum_q <= OffsetGranules);

  // the descriptor that holds an offset, from the reference
  function automatic logic holds(hmb_granule_t granule, int unsigned d);
    return CountWidth'(d) < count_q && hmb_sum_t'(granule) >= ref_start_q[d] &&
        hmb_sum_t'(granule) < ref_start_q[d] + ref_size_q[d];
  endfunction

  function automatic logic lands(hmb_granule_t granule, hmb_host_page_t page, int unsigned d);
    return holds(granule, d) &&
        page == ref_page_q[d] + hmb_host_page_t'(hmb_sum_t'(granule) - ref_start_q[d]);
  endfunction

  function automatic logic translated(logic [HMB_OFF_W-1:0] offset, haddr_t addr);
    logic found;
    found = 1'b0;
    for (int unsigned d = 0; d < DESCS; d++) begin
      found |= lands(offset[HMB_OFF_W-1:MIN_PAGE_SHIFT], addr[HOST_ADDR_W-1:MIN_PAGE_SHIFT], d);
    end
    return found && addr[MIN_PAGE_SHIFT-1:0] == offset[MIN_PAGE_SHIFT-1:0];
  endfunction

  // the property, and the invariants that make it inductive
  logic in_descriptor;
  logic table_matches;
  logic stage_matches;
  logic s2_matches;
  logic s3_matches;
  logic s4_matches;
  logic out_matches;
  hmb_host_page_t s3_page;

  // stage 3 holds the bias, the page follows in stage 4
  assign s3_page = u_xlate.s3_bias_q +
      hmb_host_page_t'(u_xlate.s3_q.offset[HMB_OFF_W-1:MIN_PAGE_SHIFT]);

  assign in_descriptor = !(out_valid && !out.disabled && !out.out_of_range && out.epoch == epoch_q) ||
      translated(
      out.offset, out.addr
  );

  always_comb begin
    table_matches = hsize_q <= OffsetGranules && 32'(count_q) <= DESCS &&
        (!enabled_q || count_q != '0) &&
        (hsize_q == (count_q == '0 ? '0 : ref_start_q[IndexWidth'(count_q - 1'b1)] +
        ref_size_q[IndexWidth'(count_q - 1'b1)]));
    stage_matches = table_sum == (ref_stage_sum_q < RunLimit ? ref_stage_sum_q : '1) &&
        32'(loaded_q) <= DESCS;
    for (int unsigned d = 0; d < DESCS; d++) begin
      if (CountWidth'(d) < count_q) begin
        table_matches &= table_start[d] == hmb_granule_t'(ref_start_q[d]) &&
            table_bias[d] == ref_page_q[d] - hmb_host_page_t'(ref_start_q[d]) &&
            ref_size_q[d] != '0 && ref_size_q[d] <= OffsetGranules &&
            ref_start_q[d] < OffsetGranules &&
            (d == 0 ? ref_start_q[d] == '0 :
            ref_start_q[d] == ref_start_q[(d+DESCS-1)%DESCS] + ref_size_q[(d+DESCS-1)%DESCS]);
      end
      if (CountWidth'(d) < loaded_q) begin
        stage_matches &= (ref_stage_start_q[d] >= RunLimit ||
            u_table.stage_start_q[d] == hmb_granule_t'(ref_stage_start_q[d]) &&
            u_table.stage_bias_q[d] == ref_stage_page_q[d] -
            hmb_host_page_t'(hmb_granule_t'(ref_stage_start_q[d]))) &&
            ref_stage_size_q[d] != '0 &&
            ref_stage_size_q[d] < EntryGranules && ref_stage_start_q[d] < EntryGranules * DESCS &&
            (d == 0 ? ref_stage_start_q[d] == '0 :
            ref_stage_start_q[d] == ref_stage_start_q[(d+DESCS-1)%DESCS] +
            ref_stage_size_q[(d+DESCS-1)%DESCS]);
      end
    end
    stage_matches &= loaded_q == '0 ? ref_stage_sum_q == '0 : ref_stage_sum_q ==
        ref_stage_start_q[IndexWidth'(loaded_q - 1'b1)] + ref_stage_size_q[IndexWidth'(loaded_q - 1'b1)];
  end

  // a request that passed the enable check saw the table it is translated with
  always_comb begin
    logic [DESCS-1:0] above;
    for (int unsigned d = 0; d < DESCS; d++) begin
      above[d] = CountWidth'(d) < count_q &&
          u_xlate.s2_q.offset[HMB_OFF_W-1:MIN_PAGE_SHIFT] >= hmb_granule_t'(ref_start_q[d]);
    end
    s2_matches = !(u_xlate.s2_valid_q && !u_xlate.s2_disabled_q && u_xlate.s2_epoch_q == epoch_q) ||
        (u_xlate.s2_above_q == above && count_q != '0 && (u_xlate.s2_out_of_range_q ||
        hmb_sum_t'(u_xlate.s2_q.offset[HMB_OFF_W-1:MIN_PAGE_SHIFT]) < hsize_q));
    s3_matches = !(u_xlate.s3_valid_q && !u_xlate.s3_disabled_q && u_xlate.s3_epoch_q == epoch_q) ||
        ((u_xlate.s3_out_of_range_q ||
        translated(u_xlate.s3_q.offset, {s3_page, u_xlate.s3_q.offset[MIN_PAGE_SHIFT-1:0]})));
    s4_matches = !(u_xlate.s4_valid_q && !u_xlate.s4_disabled_q && u_xlate.s4_epoch_q == epoch_q) ||
        ((u_xlate.s4_out_of_range_q ||
        translated(u_xlate.s4_q.offset, {u_xlate.s4_page, u_xlate.s4_q.offset[MIN_PAGE_SHIFT-1:0]}))
        );
    out_matches = !(u_xlate.s1_valid_q && u_xlate.s1_enabled_q && u_xlate.s1_epoch_q == epoch_q) ||
        count_q != '0;
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (legal_mps);
      assume (legal_load);
      assume (legal_commit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (in_descriptor);
      assert (table_matches);
      assert (stage_matches);
      assert (s2_matches);
      assert (s3_matches);
      assert (s4_matches);
      assert (out_matches);
    end
  end
`else
  legal_mps_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) legal_mps);
  legal_load_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) legal_load);
  legal_commit_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni) legal_commit);

  in_descriptor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_descriptor);
  table_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_matches);
  stage_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_matches);
  s2_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_matches);
  s3_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_matches);
  s4_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_matches);
  out_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_matches);
`endif

endmodule
