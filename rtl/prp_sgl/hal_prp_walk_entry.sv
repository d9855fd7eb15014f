module hal_prp_walk_entry
  import hal_pkg::*;
  import hal_prp_sgl_pkg::*;
(
    input walk_t walk_i,
    input logic [63:0] prp_entry_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // reserved descriptor bits
    input hal_sgl_desc_t descriptor_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic error_i,
    input logic skip_i,

    output walk_t walk_o,
    output logic  store_o,
    output seg_t  store_seg_o
);

  `include "hal_assert.svh"

  localparam int unsigned MaxDescriptors = 64;
  localparam logic [SEG_NUM_W:0] MaxEntries = (SEG_NUM_W + 1)'(SEGS_PER_SLOT);

  logic sgl;

  assign sgl = walk_i.form == FORM_SGL_WALK;

  always_comb begin
    logic [PAGE_W-1:0] page;
    logic [PAGE_W-1:0] entry_page_offset;
    logic [PAGE_W-1:0] page_entries;
    logic chain;
    logic [SEG_NUM_W:0] region_entries;
    seg_len_t block_length;
    logic covers;
    logic last_in_segment;
    logic [3:0] kind;

    walk_o = walk_i;
    store_o = 1'b0;
    store_seg_o = '0;
    page = page_bytes(walk_i.mps);
    entry_page_offset = PAGE_W'(prp_entry_i) & (page - PAGE_W'(1));
    page_entries = page >> 3;
    chain = walk_i.entries_left > (SEG_NUM_W + 1)'(1) && walk_i.page_entries_left == PAGE_W'(1);
    region_entries = '0;
    block_length = '0;
    covers = 1'b0;
    last_in_segment = walk_i.segment_left == 32'd16;
    kind = descriptor_i.sgl_id[7:4];

    if (error_i) begin
      if (walk_o.error == '0) begin
        walk_o.error = SC_DATA_TRANSFER_ERROR;
      end
    end else if (skip_i) begin
      store_o = 1'b0;
    end else if (walk_i.meta_read) begin
      // the metadata buffer is one data block of 8 bytes per logical block
      if (descriptor_i.sgl_id != {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS}) begin
        walk_o.error = SC_SGL_TYPE_INVALID;
      end else if (descriptor_i.length < 32'(walk_i.meta_length)) begin
        walk_o.error = SC_METADATA_SGL_LENGTH_INVALID;
      end else begin
        walk_o.meta_valid = 1'b1;
        walk_o.meta_addr  = descriptor_i.address;
      end
    end else if (!sgl) begin
      // a chain pointer starts a page like a data entry
      if (entry_page_offset != '0) begin
        walk_o.error = SC_PRP_OFFSET_INVALID;
      end else if (chain) begin
        region_entries = (PAGE_W'(walk_i.entries_left) < page_entries) ?
            walk_i.entries_left : (SEG_NUM_W + 1)'(page_entries);
        walk_o.read_addr = prp_entry_i;
        walk_o.read_left = 32'(region_entries) << 3;
        walk_o.page_entries_left = page_entries;
      end else begin
        store_o = 1'b1;
        store_seg_o.addr = prp_entry_i;
        store_seg_o.length = min_len(walk_i.remaining, seg_len_t'(page));
        walk_o.remaining = walk_i.remaining - store_seg_o.length;
        walk_o.entries_left = walk_i.entries_left - (SEG_NUM_W + 1)'(1);
        walk_o.page_entries_left = walk_i.page_entries_left - PAGE_W'(1);
        walk_o.stored = walk_i.stored + (SEG_NUM_W + 1)'(1);
        walk_o.finished = walk_o.entries_left == '0;
      end
    end else begin
      walk_o.segment_left = walk_i.segment_left - 32'd16;
      walk_o.descriptors  = walk_i.descriptors + 8'd1;
      if (32'(walk_i.descriptors) >= MaxDescriptors) begin
        walk_o.error = SC_INVALID_SGL_COUNT;
      end else if (kind == SGL_TYPE_DATA_BLOCK && descriptor_i.sgl_id[3:0] == SGL_SUBTYPE_ADDRESS) begin
        // the block reaches the transfer end, taken from the compare rather
        // than from the remaining count after the subtract
        covers = descriptor_i.length >= 32'(walk_i.remaining);
        block_length = covers ? walk_i.remaining : seg_len_t'(descriptor_i.length);
        if (block_length != '0) begin
          if (walk_i.stored == MaxEntries) begin
            walk_o.error = SC_INVALID_SGL_COUNT;
          end else begin
            store_o = 1'b1;
            store_seg_o.addr = descriptor_i.address;
            store_seg_o.length = block_length;
            walk_o.stored = walk_i.stored + (SEG_NUM_W + 1)'(1);
            walk_o.remaining = walk_i.remaining - block_length;
          end
        end
        walk_o.finished = covers && walk_o.error == '0;
        if (last_in_segment && !walk_o.finished && walk_o.error == '0) begin
          walk_o.error = walk_i.last_segment ? SC_DATA_SGL_LENGTH_INVALID : SC_INVALID_SGL_SEGMENT;
        end
      end else if ((kind == SGL_TYPE_SEGMENT || kind == SGL_TYPE_LAST_SEGMENT) &&
                   descriptor_i.sgl_id[3:0] == SGL_SUBTYPE_ADDRESS) begin
        if (!last_in_segment || walk_i.last_segment || descriptor_i.length == '0 ||
            descriptor_i.length[3:0] != '0 || descriptor_i.address[3:0] != '0) begin
          walk_o.error = SC_INVALID_SGL_SEGMENT;
        end else begin
          walk_o.read_addr = descriptor_i.address;
          walk_o.read_left = descriptor_i.length;
          walk_o.segment_left = descriptor_i.length;
          walk_o.last_segment = kind == SGL_TYPE_LAST_SEGMENT;
        end
      end else begin
        walk_o.error = SC_SGL_TYPE_INVALID;
      end
    end
  end


  `HAL_ASSERT_INIT(entry_count_fits_a, SEGS_PER_SLOT < 2 ** (SEG_NUM_W + 1))
  `HAL_ASSERT_INIT(descriptor_count_fits_a, MaxDescriptors < 2 ** 8)

endmodule
