package hal_tb_sgl_pkg;
  import hal_pkg::*;
  import hal_tb_pkg::*;

  typedef enum int {
    SGL_FAULT_NONE,
    SGL_FAULT_TYPE,
    SGL_FAULT_SEGMENT_IN_LAST,
    SGL_FAULT_READ_ERROR
  } sgl_fault_e;

  // shape of a list: data block lengths in transfer order and the number of
  // data descriptors in each segment; no segments puts one block in the entry
  class hal_tb_sgl_shape;
    int blocks[$];
    int per_segment[$];
    sgl_fault_e fault = SGL_FAULT_NONE;
    int fault_segment;
    int fault_index;
    logic [7:0] fault_id;
    int gap_max = 96;

    function int total();
      int sum = 0;
      foreach (blocks[i]) sum += blocks[i];
      return sum;
    endfunction

    function string describe();
      string text = $sformatf("%0d blocks of %0d bytes in segments {", blocks.size(), total());
      foreach (per_segment[i]) text = {text, $sformatf("%s%0d", (i == 0) ? "" : " ", per_segment[i])};
      return {text, "}"};
    endfunction
  endclass

  // lists in host memory, every described buffer and segment surrounded by
  // guard bytes that are checked when the command is released
  class hal_tb_sgl;
    u64 next_base = 64'h0000_0300_0000_0000;
    u64 cursor;
    longint unsigned lists_built;
    longint unsigned guard_bytes_checked;
    longint unsigned guard_errors;

    static function logic [7:0] guard_byte(u64 address);
      logic [31:0] value = hash32(address ^ 64'h5A5A_3C3C_0000_0000);
      return value[7:0];
    endfunction

    static function logic [7:0] stale_byte(u64 address);
      logic [31:0] value = hash32(address ^ 64'h0F0F_9696_0000_0000);
      return value[7:0];
    endfunction

    // blocks of random lengths that add up to total
    static function void split(int total, int count, ref int lengths[$]);
      int cuts[$];
      lengths.delete();
      if (count > total) count = total;
      while (cuts.size() < count - 1) begin
        int cut = $urandom_range(total - 1, 1);
        bit seen = 0;
        foreach (cuts[i]) if (cuts[i] == cut) seen = 1;
        if (!seen) cuts.push_back(cut);
      end
      cuts.sort();
      cuts.push_back(total);
      foreach (cuts[i]) lengths.push_back(cuts[i] - ((i == 0) ? 0 : cuts[i-1]));
    endfunction

    // count descriptors spread over segments of at least one each
    static function void spread(int count, int segments, ref int per_segment[$]);
      int lengths[$];
      split(count, segments, lengths);
      per_segment = lengths;
    endfunction

    static function hal_tb_sgl_shape random_shape(int length, int extra = 0, int max_blocks = 32);
      hal_tb_sgl_shape shape = new();
      int count = $urandom_range((length < max_blocks) ? length : max_blocks, 1);
      if ($urandom_range(3) == 0) count = $urandom_range((count < 4) ? count : 4, 1);
      split(length, count, shape.blocks);
      shape.blocks[$] += extra;
      if (shape.blocks.size() == 1 && $urandom_range(2) == 0) return shape;
      spread(shape.blocks.size(), $urandom_range((shape.blocks.size() < 4) ? shape.blocks.size() : 4,
                                                 1), shape.per_segment);
      return shape;
    endfunction

    // bytes of a range a line at a time: guard bytes, stale bytes, or random
    // bytes that are also returned in order
    typedef enum int {
      FILL_GUARD,
      FILL_STALE,
      FILL_RANDOM
    } fill_e;

    static function void fill(u64 base, u64 length, fill_e kind, ref byte_q_t data);
      u64 a = base;
      while (a < base + length) begin
        u64 line = a & ~u64'(63);
        line_t value = host_memory.get_line(line);
        while (a < base + length && a < line + 64) begin
          logic [7:0] value_byte;
          case (kind)
            FILL_GUARD: value_byte = guard_byte(a);
            FILL_STALE: value_byte = stale_byte(a);
            default: begin
              value_byte = 8'($urandom());
              data.push_back(value_byte);
            end
          endcase
          value[8*(a-line)+:8] = value_byte;
          a++;
        end
        host_memory.lines[line >> 6] = value;
      end
    endfunction

    // bytes of a range that differ from the guard pattern, and the first
    static function int unguarded(u64 base, u64 length, ref u64 first);
      int count = 0;
      u64 a = base;
      while (a < base + length) begin
        u64 line = a & ~u64'(63);
        line_t value = host_memory.get_line(line);
        while (a < base + length && a < line + 64) begin
          if (value[8*(a-line)+:8] !== guard_byte(a)) begin
            if (count == 0) first = a;
            count++;
          end
          a++;
        end
      end
      return count;
    endfunction

    function void guard(hal_tb_cmd cmd, u64 base, u64 length);
      byte_q_t unused;
      if (length == 0) return;
      fill(base, length, FILL_GUARD, unused);
      cmd.guard_base.push_back(base);
      cmd.guard_len.push_back(length);
    endfunction

    // next item of the arena after a guard gap; segments are 16-byte aligned
    // and sometimes straddle a page so that the walk reads across it
    function u64 place(hal_tb_cmd cmd, u64 size, bit segment, int gap_max);
      u64 base = cursor + u64'($urandom_range(gap_max, 1));
      if (segment) begin
        base = (base + 15) & ~u64'(15);
        if (size > 16 && $urandom_range(2) == 0) begin
          u64 page = ((base >> 12) + 1) << 12;
          base = page - 16 * u64'($urandom_range(int'(size / 16) - 1, 1));
          if (base <= cursor) base += 4096;
        end
      end else if ($urandom_range(7) == 0) base = (base + 63) & ~u64'(63);
      guard(cmd, cursor, base - cursor);
      cursor = base + size;
      return base;
    endfunction

    static function hal_sgl_desc_t descriptor(logic [7:0] id, u64 address, int length);
      hal_sgl_desc_t value = '0;
      value.sgl_id = id;
      value.address = address;
      value.length = length;
      return value;
    endfunction

    // the list of shape for cmd's transfer of length bytes in direction dir
    function void build(hal_tb_cmd cmd, int length, hal_dir_e dir, hal_tb_sgl_shape shape,
                        bit random_data = 1);
      region_kind_e kind = (dir == DIR_D2H) ? RG_TO_HOST : RG_FROM_HOST;
      int segments = shape.per_segment.size();
      int items[$];
      u64 block_base[$];
      u64 segment_base[$];
      int segment_count[$];
      int remaining = length;
      int next_block = 0;
      hal_sgl_desc_t first;
      cmd.length = length;
      cmd.dir = dir;
      cmd.data.delete();
      cursor = next_base + u64'($urandom_range(1023));
      cmd.arena_base = cursor & ~u64'(63);
      guard(cmd, cmd.arena_base, cursor - cmd.arena_base);

      // descriptors per segment, the chaining descriptor included
      foreach (shape.per_segment[s])
        segment_count.push_back(shape.per_segment[s] + ((s < segments - 1) ? 1 : 0));
      foreach (shape.blocks[i]) items.push_back(i);
      foreach (segment_count[s]) items.push_back(-1 - s);
      items.shuffle();
      foreach (shape.blocks[i]) block_base.push_back(0);
      foreach (segment_count[s]) segment_base.push_back(0);
      foreach (items[k])
        if (items[k] >= 0)
          block_base[items[k]] = place(cmd, u64'(shape.blocks[items[k]]), 0, shape.gap_max);
        else
          segment_base[-1 - items[k]] = place(cmd, u64'(16 * segment_count[-1 - items[k]]), 1,
                                              shape.gap_max);
      guard(cmd, cursor, u64'($urandom_range(shape.gap_max, 1)));
      cmd.arena_size = ((cursor + 64 + 4095) & ~u64'(4095)) - cmd.arena_base;
      next_base = cmd.arena_base + cmd.arena_size + 4096;

      // data blocks: the part inside the transfer is a buffer, the rest guard
      foreach (shape.blocks[i]) begin
        int covered = (remaining < shape.blocks[i]) ? remaining : shape.blocks[i];
        u64 base = block_base[i];
        if (covered > 0) begin
          hal_tb_region region = host_memory.add(base, u64'(covered), kind, cmd.fn,
                                                 $sformatf("%s sgl block %0d", cmd.describe(), i));
          region.cmd = cmd;
          cmd.regions.push_back(region);
          cmd.data_regions.push_back(region);
          fill(base, u64'(covered), (dir == DIR_H2D && random_data) ? FILL_RANDOM : FILL_STALE,
               cmd.data);
        end
        guard(cmd, base + u64'(covered), u64'(shape.blocks[i] - covered));
        remaining -= covered;
      end

      // segments and the chain
      first = descriptor({SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS}, block_base[0], shape.blocks[0]);
      foreach (segment_count[s]) begin
        hal_tb_region region = host_memory.add(segment_base[s], u64'(16 * segment_count[s]), RG_LIST,
                                               cmd.fn, $sformatf("%s sgl segment %0d",
                                                                 cmd.describe(), s));
        logic [3:0] pointer = chain_type(shape, s);
        hal_sgl_desc_t link = descriptor({pointer, SGL_SUBTYPE_ADDRESS}, segment_base[s],
                                         16 * segment_count[s]);
        region.cmd = cmd;
        cmd.regions.push_back(region);
        if (shape.fault == SGL_FAULT_TYPE && shape.fault_segment == s - 1 &&
            shape.fault_index == shape.per_segment[s-1])
          link.sgl_id = shape.fault_id;
        if (s == 0) first = link;
        else host_memory.put_entry(segment_base[s-1] + u64'(16 * (segment_count[s-1] - 1)), link, 16);
        for (int d = 0; d < shape.per_segment[s]; d++) begin
          hal_sgl_desc_t entry = descriptor({SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS},
                                            block_base[next_block], shape.blocks[next_block]);
          if (shape.fault == SGL_FAULT_TYPE && shape.fault_segment == s && shape.fault_index == d)
            entry.sgl_id = shape.fault_id;
          host_memory.put_entry(segment_base[s] + u64'(16 * d), entry, 16);
          next_block++;
        end
      end
      if (shape.fault == SGL_FAULT_READ_ERROR)
        host_memory.read_error_lines[(segment_base[shape.fault_segment] +
                                      u64'(16 * shape.fault_index)) >> 6] = 1;
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = first;
      cmd.sqe.cdw0.psdt = 2'b01;
      predict_walk(cmd);
      lists_built++;
    endfunction

    // a failed walk must leave every data buffer untouched; run again after
    // an error is planted on a segment
    function void predict_walk(hal_tb_cmd cmd);
      hal_sgl_desc_t first = {cmd.sqe.dptr2, cmd.sqe.dptr1};
      cmd.walk_error = first.sgl_id[7:4] inside {SGL_TYPE_SEGMENT, SGL_TYPE_LAST_SEGMENT} &&
          model.sgl_walk(first, cmd.length) != STATUS_SUCCESS;
    endfunction

    // a segment is reached through a last segment descriptor when it is the
    // last; with the fault the last segment holds the link to one more
    static function logic [3:0] chain_type(hal_tb_sgl_shape shape, int segment);
      int segments = shape.per_segment.size();
      if (shape.fault == SGL_FAULT_SEGMENT_IN_LAST) begin
        if (segment == segments - 2) return SGL_TYPE_LAST_SEGMENT;
        if (segment == segments - 1) return shape.fault_id[7:4];
        return SGL_TYPE_SEGMENT;
      end
      return (segment == segments - 1) ? SGL_TYPE_LAST_SEGMENT : SGL_TYPE_SEGMENT;
    endfunction

    function void build_random(hal_tb_cmd cmd, int length, hal_dir_e dir, bit random_data = 1);
      int extra = ($urandom_range(4) == 0) ? $urandom_range(600, 1) : 0;
      build(cmd, length, dir, random_shape(length, extra), random_data);
    endfunction

    // guard bytes of a released command, then its arena is given back
    function void release_(hal_tb_cmd cmd);
      int bad = 0;
      u64 first_bad;
      if (cmd.arena_size == 0) return;
      foreach (cmd.guard_base[i]) begin
        u64 first;
        int count = unguarded(cmd.guard_base[i], u64'(cmd.guard_len[i]), first);
        if (bad == 0 && count > 0) first_bad = first;
        bad += count;
        guard_bytes_checked += u64'(cmd.guard_len[i]);
      end
      check_count++;
      if (cmd.walk_error && !cmd.expect_no_cqe && cmd.cqe.status != STATUS_SUCCESS) begin
        bit segment_lines[u64];
        foreach (cmd.regions[i])
          if (cmd.regions[i].kind == RG_LIST)
            for (u64 a = cmd.regions[i].base >> 6; a <= (cmd.regions[i].base + cmd.regions[i].size - 1) >> 6;
                 a++)
              segment_lines[a] = 1;
        foreach (cmd.data_regions[i]) begin
          hal_tb_region region = cmd.data_regions[i];
          bit shared = 0;
          // a segment read that covers a line of the buffer is not a data read
          for (u64 a = region.base >> 6; a <= (region.base + region.size - 1) >> 6; a++)
            if (segment_lines.exists(a)) shared = 1;
          tb_check((shared || region.fetch_count == 0) && region.bytes_written == 0 &&
                   region.writes_pending == 0,
                   $sformatf("%s: failed sgl walk moved data of %s", cmd.describe(), region.name));
        end
      end
      if (bad > 0) begin
        guard_errors++;
        tb_error($sformatf("%s: %0d guard bytes of its sgl list changed, the first at %h",
                           cmd.describe(), bad, first_bad));
      end
      host_memory.clear(cmd.arena_base, cmd.arena_size);
      cmd.guard_base.delete();
      cmd.guard_len.delete();
      cmd.arena_size = 0;
    endfunction
  endclass

  hal_tb_sgl sgl = new();

endpackage
