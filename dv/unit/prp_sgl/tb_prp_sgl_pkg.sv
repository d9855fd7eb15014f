package tb_prp_sgl_pkg;

  import hal_pkg::*;

  typedef struct {
    longint unsigned addr;
    int unsigned length;
  } tb_seg_t;

  typedef tb_seg_t tb_seg_q[$];

  // host memory, bytes never written read back a fixed hash of their address
  byte unsigned host_mem[longint unsigned];
  // data bytes of live commands: {tag, transfer offset}
  int unsigned data_owner[longint unsigned];
  // bytes of live lists and SGL segments
  bit list_bytes[longint unsigned];
  // bytes of live admin buffers
  bit admin_bytes[longint unsigned];
  // 512-byte blocks that answer with an error
  bit read_error_block[longint unsigned];
  bit write_error_block[longint unsigned];
  // functions whose bus master enable is clear: the dma retires their requests
  bit retired_fn[NUM_FN];
  int unsigned retired_requests;
  int unsigned write_count[longint unsigned];

  int errors;
  int unsigned seed;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic byte unsigned background(longint unsigned addr);
    longint unsigned x;
    x = addr * 64'h9E37_79B9_7F4A_7C15;
    return byte'(x >> 56);
  endfunction

  function automatic byte unsigned mem_byte(longint unsigned addr);
    return host_mem.exists(addr) ? host_mem[addr] : background(addr);
  endfunction

  function automatic longint unsigned mem_qword(longint unsigned addr);
    longint unsigned value;
    value = 0;
    for (int i = 7; i >= 0; i--) begin
      value = (value << 8) | longint'(mem_byte(addr + longint'(i)));
    end
    return value;
  endfunction

  function automatic void put_qword(longint unsigned addr, longint unsigned value);
    for (int i = 0; i < 8; i++) begin
      host_mem[addr+longint'(i)] = byte'(value >> (8 * i));
    end
  endfunction

  function automatic void put_descriptor(longint unsigned addr, longint unsigned address,
                                         int unsigned length, byte unsigned id);
    put_qword(addr, address);
    put_qword(addr + 8, {8'(id), 24'd0, 32'(length)});
  endfunction

  // device data of a read command
  function automatic byte unsigned pattern(int unsigned tag, int unsigned offset);
    return byte'((tag * 37) ^ (offset * 13) ^ (offset >> 8) ^ seed);
  endfunction

  function automatic longint unsigned page_size(int unsigned mps);
    return 64'd4096 << mps;
  endfunction

  // segments from the NVMe PRP rules: PRP1 up to its page end, then one page
  // in PRP2 or a list whose last entry in a page points to the next page
  // when more entries remain. Only PRP1 and the list pointer in PRP2 may have
  // a page offset.
  function automatic int build_prp(hal_ctx_data_t c, output tb_seg_t segs[$],
                                   output bit list_error);
    longint unsigned page;
    longint unsigned first;
    longint unsigned rest;
    longint unsigned entry_addr;
    longint unsigned entry;
    int unsigned needed;
    segs.delete();
    list_error = 0;
    page = page_size(c.mps);
    first = page - (c.dptr1 % page);
    if (c.form == FORM_PRP1 || first >= c.length) begin
      segs.push_back('{c.dptr1, c.length});
      return 0;
    end
    segs.push_back('{c.dptr1, int'(first)});
    rest = c.length - first;
    if (c.form == FORM_PRP2_PAGE) begin
      segs.push_back('{c.dptr2, int'(rest)});
      return 0;
    end
    if (c.dptr2 % 8 != 0) return SC_PRP_OFFSET_INVALID;
    needed = int'((rest + page - 1) / page);
    entry_addr = c.dptr2;
    while (needed > 0) begin
      if (read_error_block.exists(entry_addr >> 9)) list_error = 1;
      entry = mem_qword(entry_addr);
      if (entry_addr % page == page - 8 && needed > 1) begin
        if (entry % page != 0) return SC_PRP_OFFSET_INVALID;
        entry_addr = entry;
      end else begin
        if (entry % page != 0) return SC_PRP_OFFSET_INVALID;
        segs.push_back('{entry, int'((rest < page) ? rest : page)});
        rest -= (rest < page) ? rest : page;
        needed--;
        entry_addr += 8;
      end
    end
    return 0;
  endfunction

  // SGL rules: segments and last segments chain, data blocks become segments
  function automatic int build_sgl(hal_ctx_data_t c, output tb_seg_t segs[$]);
    longint unsigned seg_addr;
    int unsigned seg_len;
    bit last;
    int unsigned remaining;
    int unsigned descriptors;
    int unsigned kind;
    segs.delete();
    kind = int'(c.dptr2[63:60]);
    if ((kind != 2 && kind != 3) || c.dptr2[59:56] != 0) return SC_SGL_TYPE_INVALID;
    seg_addr = c.dptr1;
    seg_len  = c.dptr2[31:0];
    if (seg_len == 0 || seg_len % 16 != 0 || seg_addr % 16 != 0) return SC_INVALID_SGL_SEGMENT;
    last = kind == 3;
    remaining = c.length;
    descriptors = 0;
    if (remaining == 0) return 0;
    forever begin
      int unsigned count;
      bit chained;
      count   = seg_len / 16;
      chained = 0;
      for (int unsigned i = 0; i < count; i++) begin
        longint unsigned address;
        longint unsigned word;
        int unsigned length;
        int unsigned dkind;
        int unsigned subtype;
        bit final_desc;
        address = mem_qword(seg_addr + 16 * i);
        word = mem_qword(seg_addr + 16 * i + 8);
        length = word[31:0];
        dkind = int'(word[63:60]);
        subtype = int'(word[59:56]);
        final_desc = i == count - 1;
        descriptors++;
        if (descriptors > 64) return SC_INVALID_SGL_COUNT;
        if (dkind == 0 && subtype == 0) begin
          if (length != 0) begin
            int unsigned used;
            if (segs.size() == 32) return SC_INVALID_SGL_COUNT;
            used = (length < remaining) ? length : remaining;
            segs.push_back('{address, used});
            remaining -= used;
          end
          if (remaining == 0) return 0;
          if (final_desc) return last ? SC_DATA_SGL_LENGTH_INVALID : SC_INVALID_SGL_SEGMENT;
        end else if ((dkind == 2 || dkind == 3) && subtype == 0) begin
          if (!final_desc || last || length == 0 || length % 16 != 0 || address % 16 != 0) begin
            return SC_INVALID_SGL_SEGMENT;
          end
          seg_addr = address;
          seg_len = length;
          last = dkind == 3;
          chained = 1;
        end else begin
          return SC_SGL_TYPE_INVALID;
        end
      end
      if (!chained) return SC_DATA_SGL_LENGTH_INVALID;
    end
  endfunction

  // chunks: at most 512 bytes, ending at a 512-byte host boundary, a segment
  // end or the transfer end
  // a metadata chunk has the metadata buffer address and metadata offset
  typedef struct {
    longint unsigned addr;
    int unsigned offset;
    int unsigned length;
    bit meta;
  } tb_chunk_t;

  function automatic void build_chunks(tb_seg_t segs[$], output tb_chunk_t chunks[$]);
    int unsigned offset;
    chunks.delete();
    offset = 0;
    foreach (segs[s]) begin
      longint unsigned addr;
      int unsigned left;
      addr = segs[s].addr;
      left = segs[s].length;
      while (left > 0) begin
        int unsigned length;
        length = 512 - int'(addr % 512);
        if (length > left) length = left;
        chunks.push_back('{addr: addr, offset: offset, length: length, meta: 0});
        addr += length;
        offset += length;
        left -= length;
      end
    end
  endfunction

  // Host-to-device metadata: the 8-byte entries of blocks 8j to 8j + 7 are
  // read ahead of the first data chunk that holds a byte of block 8j, in
  // reads cut at 512-byte host boundaries.
  function automatic void add_meta_chunks(tb_chunk_t data[$], longint unsigned meta_addr,
                                          int unsigned block_bytes, int unsigned length,
                                          output tb_chunk_t chunks[$]);
    int unsigned blocks;
    int unsigned group;
    chunks.delete();
    blocks = length / block_bytes;
    group  = 0;
    foreach (data[i]) begin
      while (8 * group < blocks && 8 * group * block_bytes < data[i].offset + data[i].length) begin
        int unsigned first;
        int unsigned bytes;
        longint unsigned addr;
        first = 64 * group;
        bytes = (blocks - 8 * group >= 8) ? 64 : 8 * (blocks - 8 * group);
        addr  = meta_addr + first;
        while (bytes > 0) begin
          int unsigned piece;
          piece = 512 - int'(addr % 512);
          if (piece > bytes) piece = bytes;
          chunks.push_back('{addr: addr, offset: first, length: piece, meta: 1});
          addr += piece;
          first += piece;
          bytes -= piece;
        end
        group++;
      end
      chunks.push_back(data[i]);
    end
  endfunction

  // metadata of block k of a read command, as the back end returns it
  function automatic byte unsigned meta_pattern(int unsigned tag, int unsigned block, int unsigned i);
    return byte'((tag * 91) ^ (block * 7) ^ (i * 29) ^ 8'h5A ^ seed);
  endfunction

  function automatic bit block_hit(bit blocks[longint unsigned], longint unsigned addr,
                                   int unsigned length);
    for (longint unsigned b = addr >> 9; b <= (addr + length - 1) >> 9; b++) begin
      if (blocks.exists(b)) return 1;
    end
    return 0;
  endfunction

endpackage
