module hal_seg_store
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input hal_quota_t [NUM_FN-1:0] quota_i,

    // allocation
    output logic [    NUM_FN-1:0] alloc_allowed_o,
    input  logic                  alloc_valid_i,
    input  fn_t                   alloc_fn_i,
    input  tag_t                  alloc_tag_i,
    output logic [SEG_SLOT_W-1:0] alloc_slot_o,

    // frees
    input logic                  walk_free_valid_i,
    input logic [SEG_SLOT_W-1:0] walk_free_slot_i,
    input logic                  h2d_free_valid_i,
    input logic [SEG_SLOT_W-1:0] h2d_free_slot_i,
    input logic                  d2h_free_valid_i,
    input logic [SEG_SLOT_W-1:0] d2h_free_slot_i,
    input logic                  reuse_valid_i,
    input tag_t                  reuse_tag_i,
    input logic                  tag_free_valid_i,
    input tag_t                  tag_free_tag_i,

    // tag lookups
    input  tag_t                  h2d_lookup_tag_i,
    output logic                  h2d_lookup_hit_o,
    output logic [SEG_SLOT_W-1:0] h2d_lookup_slot_o,
    input  tag_t                  d2h_lookup_tag_i,
    output logic                  d2h_lookup_hit_o,
    output logic [SEG_SLOT_W-1:0] d2h_lookup_slot_o,

    // segment memory
    input  logic                      walk_write_valid_i,
    output logic                      walk_write_ready_o,
    input  logic [SEG_RAM_ADDR_W-1:0] walk_write_row_i,
    input  seg_t                      walk_write_seg_i,
    input  logic                      h2d_read_valid_i,
    output logic                      h2d_read_ready_o,
    input  logic [SEG_RAM_ADDR_W-1:0] h2d_read_row_i,
    output logic                      h2d_read_data_valid_o,
    input  logic                      d2h_read_valid_i,
    output logic                      d2h_read_ready_o,
    input  logic [SEG_RAM_ADDR_W-1:0] d2h_read_row_i,
    output logic                      d2h_read_data_valid_o,
    output seg_t                      read_seg_o
);

  `include "hal_assert.svh"

  localparam int unsigned FreeSources = 5;
  localparam int unsigned ReserveW = SEG_SLOT_CNT_W + $clog2(NUM_FN);

  typedef logic [SEG_SLOT_W-1:0] slot_t;
  typedef logic [SEG_SLOT_CNT_W-1:0] slot_count_t;
  typedef logic [NUM_SEG_SLOTS-1:0] slot_mask_t;
  typedef logic [ReserveW-1:0] reserve_t;

  slot_mask_t busy_q;
  fn_t [NUM_SEG_SLOTS-1:0] owner_q;
  tag_t [NUM_SEG_SLOTS-1:0] slot_tag_q;
  slot_count_t [NUM_FN-1:0] held_q;
  slot_count_t free_count_q;
  logic [NUM_FN-1:0] allowed_q;

  // tag lookups over the slot owners
  function automatic logic lookup_hit(slot_mask_t busy, tag_t [NUM_SEG_SLOTS-1:0] tags, tag_t tag);
    logic hit;
    hit = 1'b0;
    for (int unsigned s = 0; s < NUM_SEG_SLOTS; s++) begin
      hit |= busy[s] && tags[s] == tag;
    end
    return hit;
  endfunction

  function automatic slot_t lookup_slot(slot_mask_t busy, tag_t [NUM_SEG_SLOTS-1:0] tags,
                                        tag_t tag);
    slot_t slot;
    slot = '0;
    for (int unsigned s = 0; s < NUM_SEG_SLOTS; s++) begin
      slot |= (busy[s] && tags[s] == tag) ? slot_t'(s) : '0;
    end
    return slot;
  endfunction

  assign h2d_lookup_hit_o  = lookup_hit(busy_q, slot_tag_q, h2d_lookup_tag_i);
  assign h2d_lookup_slot_o = lookup_slot(busy_q, slot_tag_q, h2d_lookup_tag_i);
  assign d2h_lookup_hit_o  = lookup_hit(busy_q, slot_tag_q, d2h_lookup_tag_i);
  assign d2h_lookup_slot_o = lookup_slot(busy_q, slot_tag_q, d2h_lookup_tag_i);

  // every release is registered before it acts, so a slot stays busy one
  // cycle after its free. A tag is freed before it can be walked again and a
  // walk starts at least a cycle after it arrives, so the registered lookup
  // still finds only the stale slot.
  logic  reuse_valid_q;
  tag_t  reuse_tag_q;
  logic  tag_free_valid_q;
  tag_t  tag_free_tag_q;
  logic  walk_free_valid_q;
  slot_t walk_free_slot_q;
  logic  h2d_free_valid_q;
  slot_t h2d_free_slot_q;
  logic  d2h_free_valid_q;
  slot_t d2h_free_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reuse_valid_q <= 1'b0;
      reuse_tag_q <= '0;
      tag_free_valid_q <= 1'b0;
      tag_free_tag_q <= '0;
      walk_free_valid_q <= 1'b0;
      walk_free_slot_q <= '0;
      h2d_free_valid_q <= 1'b0;
      h2d_free_slot_q <= '0;
      d2h_free_valid_q <= 1'b0;
      d2h_free_slot_q <= '0;
    end else begin
      reuse_valid_q <= reuse_valid_i;
      reuse_tag_q <= reuse_tag_i;
      tag_free_valid_q <= tag_free_valid_i;
      tag_free_tag_q <= tag_free_tag_i;
      walk_free_valid_q <= walk_free_valid_i;
      walk_free_slot_q <= walk_free_slot_i;
      h2d_free_valid_q <= h2d_free_valid_i;
      h2d_free_slot_q <= h2d_free_slot_i;
      d2h_free_valid_q <= d2h_free_valid_i;
      d2h_free_slot_q <= d2h_free_slot_i;
    end
  end

  // first free slot
  always_comb begin
    alloc_slot_o = '0;
    for (int s = NUM_SEG_SLOTS - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        alloc_slot_o = slot_t'(s);
      end
    end
  end

  // release sources, the counts see each slot once
  logic [FreeSources-1:0] source_valid;
  slot_t [FreeSources-1:0] source_slot;
  logic [FreeSources-1:0] release_valid;
  slot_mask_t free_mask;
  slot_mask_t alloc_mask;

  assign source_valid = {
    tag_free_valid_q && lookup_hit(busy_q, slot_tag_q, tag_free_tag_q),
    reuse_valid_q && lookup_hit(busy_q, slot_tag_q, reuse_tag_q),
    d2h_free_valid_q,
    h2d_free_valid_q,
    walk_free_valid_q
  };
  assign source_slot = {
    lookup_slot(busy_q, slot_tag_q, tag_free_tag_q),
    lookup_slot(busy_q, slot_tag_q, reuse_tag_q),
    d2h_free_slot_q,
    h2d_free_slot_q,
    walk_free_slot_q
  };

  always_comb begin
    for (int unsigned k = 0; k < FreeSources; k++) begin
      release_valid[k] = source_valid[k] && busy_q[source_slot[k]];
      for (int unsigned j = 0; j < k; j++) begin
        if (source_valid[j] && source_slot[j] == source_slot[k]) begin
          release_valid[k] = 1'b0;
        end
      end
    end
  end

  // flat decodes, one compare per slot and source
  always_comb begin
    for (int unsigned s = 0; s < NUM_SEG_SLOTS; s++) begin
      free_mask[s] = 1'b0;
      for (int unsigned k = 0; k < FreeSources; k++) begin
        free_mask[s] |= source_valid[k] && source_slot[k] == slot_t'(s);
      end
      free_mask[s] &= busy_q[s];
      alloc_mask[s] = alloc_valid_i && alloc_slot_o == slot_t'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~free_mask) | alloc_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      owner_q[alloc_slot_o] <= alloc_fn_i;
      slot_tag_q[alloc_slot_o] <= alloc_tag_i;
    end
  end

  // counts follow the slot bits one cycle late, with the owner of each
  // release registered, so a count is never below the slots really held.
  logic [FreeSources-1:0] released_q;
  fn_t  [FreeSources-1:0] released_fn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
      released_fn_q <= '0;
    end else begin
      released_q <= release_valid;
      for (int unsigned k = 0; k < FreeSources; k++) begin
        released_fn_q[k] <= owner_q[source_slot[k]];
      end
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_held
    logic [2:0] returned;

    always_comb begin
      returned = '0;
      for (int unsigned k = 0; k < FreeSources; k++) begin
        returned += 3'(released_q[k] && released_fn_q[k] == fn_t'(f));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[f] <= '0;
      end else begin
        held_q[f] <= held_q[f] - slot_count_t'(returned) +
            slot_count_t'(alloc_valid_i && alloc_fn_i == fn_t'(f));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= slot_count_t'(NUM_SEG_SLOTS);
    end else begin
      free_count_q <= free_count_q + slot_count_t'($countones(released_q)) -
          slot_count_t'(alloc_valid_i);
    end
  end

  // allocation rule. The unused minimums and the free count are registered
  // together, and the free count drops by an allocation in the same cycle, so
  // the margin between them is never above the true one.
  reserve_t unused_reserved;
  reserve_t unused_reserved_q;
  slot_count_t available_q;

  always_comb begin
    unused_reserved = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (held_q[f] < quota_i[f].seg_min) begin
        unused_reserved += reserve_t'(quota_i[f].seg_min) - reserve_t'(held_q[f]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_reserved_q <= '0;
      available_q <= '0;
      allowed_q <= '0;
    end else begin
      unused_reserved_q <= unused_reserved;
      available_q <= free_count_q - slot_count_t'(alloc_valid_i);
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        allowed_q[f] <= free_count_q != '0 && !alloc_valid_i &&
            (held_q[f] < quota_i[f].seg_min ||
             (held_q[f] < quota_i[f].seg_max && reserve_t'(available_q) > unused_reserved_q));
      end
    end
  end

  assign alloc_allowed_o = allowed_q;

  // segment memory port, reads ahead of walker writes
  logic ram_enable;
  logic ram_write;
  logic [SEG_RAM_ADDR_W-1:0] ram_row;
  seg_row_t write_row;
  /* verilator lint_off UNUSEDSIGNAL */
  // padding of the row
  seg_row_t read_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic h2d_grant;
  logic d2h_grant;
  logic h2d_pending_q;
  logic d2h_pending_q;

  assign d2h_grant = d2h_read_valid_i;
  assign h2d_grant = h2d_read_valid_i && !d2h_read_valid_i;
  assign d2h_read_ready_o = d2h_grant;
  assign h2d_read_ready_o = h2d_grant;
  assign walk_write_ready_o = !d2h_read_valid_i && !h2d_read_valid_i;

  assign ram_enable = d2h_read_valid_i || h2d_read_valid_i || walk_write_valid_i;
  assign ram_write = !d2h_read_valid_i && !h2d_read_valid_i;
  assign ram_row = d2h_grant ? d2h_read_row_i : (h2d_grant ? h2d_read_row_i : walk_write_row_i);
  assign write_row = '{pad: '0, seg: walk_write_seg_i};

  hal_ram_1p #(
      .WIDTH(SEG_RAM_W),
      .DEPTH(SEG_RAM_DEPTH)
  ) u_segments (
      .clk_i       (clk_i),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .address_i   (ram_row),
      .write_data_i(write_row),
      .read_data_o (read_row)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h2d_pending_q <= 1'b0;
      d2h_pending_q <= 1'b0;
    end else begin
      h2d_pending_q <= h2d_grant;
      d2h_pending_q <= d2h_grant;
    end
  end

  assign h2d_read_data_valid_o = h2d_pending_q;
  assign d2h_read_data_valid_o = d2h_pending_q;
  assign read_seg_o = read_row.seg;

  // invariants
  logic [31:0] held_total;

  always_comb begin
    held_total = 32'(free_count_q);
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      held_total += 32'(held_q[f]);
    end
  end

  for (genvar f = 0; f < NUM_FN; f++) begin : g_checks
    `HAL_ASSERT(held_range_a, held_q[f] <= slot_count_t'(NUM_SEG_SLOTS))
  end
  `HAL_ASSERT(alloc_free_a, alloc_valid_i |-> !busy_q[alloc_slot_o])
  `HAL_ASSERT(alloc_allowed_a, alloc_valid_i |-> allowed_q[alloc_fn_i])
  `HAL_ASSERT(walk_free_busy_a, walk_free_valid_i |-> busy_q[walk_free_slot_i])
  `HAL_ASSERT(h2d_free_busy_a, h2d_free_valid_i |-> busy_q[h2d_free_slot_i])
  `HAL_ASSERT(d2h_free_busy_a, d2h_free_valid_i |-> busy_q[d2h_free_slot_i])
  `HAL_ASSERT(alloc_unique_tag_a, alloc_valid_i |-> !lookup_hit(busy_q & ~free_mask, slot_tag_q,
                                                                alloc_tag_i))
  `HAL_ASSERT(walk_h2d_distinct_a,
              walk_free_valid_i && h2d_free_valid_i |-> walk_free_slot_i != h2d_free_slot_i)
  `HAL_ASSERT(walk_d2h_distinct_a,
              walk_free_valid_i && d2h_free_valid_i |-> walk_free_slot_i != d2h_free_slot_i)
  `HAL_ASSERT(h2d_d2h_distinct_a,
              h2d_free_valid_i && d2h_free_valid_i |-> h2d_free_slot_i != d2h_free_slot_i)
  `HAL_ASSERT(held_matches_a, held_total == NUM_SEG_SLOTS)
  `HAL_ASSERT(free_count_a, 32'(free_count_q) <= 32'($countones(~busy_q)))
  `HAL_ASSERT_KNOWN(alloc_known_a, alloc_valid_i)
  `HAL_ASSERT_KNOWN(release_known_a, {tag_free_valid_i, reuse_valid_i})
  `HAL_ASSERT_KNOWN(read_known_a, {h2d_read_valid_i, d2h_read_valid_i, walk_write_valid_i})

endmodule
