module hal_seg_store
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input hal_quota_t [NUM_FN-1:0] quota_i,
    input logic       [NUM_FN-1:0] fn_quiesce_i,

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

  typedef logic [SEG_SLOT_W-1:0] slot_t;
  typedef logic [SEG_SLOT_CNT_W-1:0] slot_count_t;
  typedef logic [NUM_SEG_SLOTS-1:0] slot_mask_t;

  slot_mask_t busy_q;
  fn_t [NUM_SEG_SLOTS-1:0] owner_q;
  tag_t [NUM_SEG_SLOTS-1:0] slot_tag_q;
  slot_count_t [NUM_FN-1:0] held_q;
  logic [NUM_FN-1:0] quiesce_q;
  logic [NUM_FN-1:0] reclaim;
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

  logic  reuse_hit;
  slot_t reuse_slot;

  assign h2d_lookup_hit_o = lookup_hit(busy_q, slot_tag_q, h2d_lookup_tag_i);
  assign h2d_lookup_slot_o = lookup_slot(busy_q, slot_tag_q, h2d_lookup_tag_i);
  assign d2h_lookup_hit_o = lookup_hit(busy_q, slot_tag_q, d2h_lookup_tag_i);
  assign d2h_lookup_slot_o = lookup_slot(busy_q, slot_tag_q, d2h_lookup_tag_i);
  assign reuse_hit = reuse_valid_i && lookup_hit(busy_q, slot_tag_q, reuse_tag_i);
  assign reuse_slot = lookup_slot(busy_q, slot_tag_q, reuse_tag_i);

  // first free slot
  always_comb begin
    alloc_slot_o = '0;
    for (int s = NUM_SEG_SLOTS - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        alloc_slot_o = slot_t'(s);
      end
    end
  end

  // a quiesce that ends returns every slot its function still holds
  assign reclaim = quiesce_q & ~fn_quiesce_i;

  slot_mask_t free_mask;
  slot_mask_t reclaim_mask;
  slot_mask_t alloc_mask;

  always_comb begin
    free_mask = '0;
    free_mask[walk_free_slot_i] |= walk_free_valid_i;
    free_mask[h2d_free_slot_i] |= h2d_free_valid_i;
    free_mask[d2h_free_slot_i] |= d2h_free_valid_i;
    free_mask[reuse_slot] |= reuse_hit;
    free_mask &= busy_q;
    for (int unsigned s = 0; s < NUM_SEG_SLOTS; s++) begin
      reclaim_mask[s] = busy_q[s] && reclaim[owner_q[s]];
    end
    alloc_mask = '0;
    alloc_mask[alloc_slot_o] = alloc_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      quiesce_q <= '0;
    end else begin
      busy_q <= (busy_q & ~free_mask & ~reclaim_mask) | alloc_mask;
      quiesce_q <= fn_quiesce_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      owner_q[alloc_slot_o] <= alloc_fn_i;
      slot_tag_q[alloc_slot_o] <= alloc_tag_i;
    end
  end

  // held counts per function
  for (genvar f = 0; f < NUM_FN; f++) begin : g_held
    slot_count_t released;

    always_comb begin
      released = '0;
      for (int unsigned s = 0; s < NUM_SEG_SLOTS; s++) begin
        released += slot_count_t'(free_mask[s] && owner_q[s] == fn_t'(f));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[f] <= '0;
      end else begin
        held_q[f] <= (reclaim[f] ? '0 : held_q[f] - released) +
            slot_count_t'(alloc_valid_i && alloc_fn_i == fn_t'(f));
      end
    end
  end

  // allocation rule, registered from the held counts
  slot_count_t free_count;
  slot_count_t unused_reserved;

  always_comb begin
    free_count = '0;
    for (int unsigned s = 0; s < NUM_SEG_SLOTS; s++) begin
      free_count += slot_count_t'(!busy_q[s]);
    end
    unused_reserved = '0;
    for (int unsigned f = 0; f < NUM_FN; f++) begin
      if (held_q[f] < quota_i[f].seg_min) begin
        unused_reserved += quota_i[f].seg_min - held_q[f];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FN; f++) begin
        allowed_q[f] <= free_count != '0 && !alloc_valid_i &&
            (held_q[f] < quota_i[f].seg_min ||
             (held_q[f] < quota_i[f].seg_max && free_count > unused_reserved));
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
  for (genvar f = 0; f < NUM_FN; f++) begin : g_checks
    `HAL_ASSERT(held_range_a, held_q[f] <= slot_count_t'(NUM_SEG_SLOTS))
  end
  `HAL_ASSERT(alloc_free_a, alloc_valid_i |-> !busy_q[alloc_slot_o])
  `HAL_ASSERT(alloc_allowed_a, alloc_valid_i |-> allowed_q[alloc_fn_i])
  `HAL_ASSERT(walk_free_busy_a, walk_free_valid_i |-> busy_q[walk_free_slot_i])
  `HAL_ASSERT(h2d_free_busy_a, h2d_free_valid_i |-> busy_q[h2d_free_slot_i])
  `HAL_ASSERT(d2h_free_busy_a, d2h_free_valid_i |-> busy_q[d2h_free_slot_i])
  `HAL_ASSERT(alloc_unique_tag_a, alloc_valid_i |-> !lookup_hit(busy_q, slot_tag_q, alloc_tag_i))
  `HAL_ASSERT(
      free_distinct_a,
      32'(walk_free_valid_i) + 32'(h2d_free_valid_i) + 32'(d2h_free_valid_i) + 32'(reuse_hit) == 32'($countones
      (free_mask)) || reclaim != '0)
  `HAL_ASSERT(
      held_matches_a,
      32'(free_count) + 32'(held_q[0]) + 32'(held_q[1]) + 32'(held_q[2]) + 32'(held_q[3]) + 32'(held_q[4]) + 32'(held_q[5]) + 32'(held_q[6]) + 32'(held_q[7]) + 32'(held_q[8]) + 32'(held_q[9]) + 32'(held_q[10]) + 32'(held_q[11]) + 32'(held_q[12]) + 32'(held_q[13]) + 32'(held_q[14]) + 32'(held_q[15]) == NUM_SEG_SLOTS)
  `HAL_ASSERT_KNOWN(alloc_known_a, alloc_valid_i)
  `HAL_ASSERT_KNOWN(read_known_a, {h2d_read_valid_i, d2h_read_valid_i, walk_write_valid_i})

endmodule
