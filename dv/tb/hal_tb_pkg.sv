package hal_tb_pkg;
  import hal_pkg::*;

  typedef logic [HOST_DATA_W-1:0] line_t;
  typedef longint unsigned u64;
  typedef logic [7:0] byte_q_t[$];

  typedef class hal_tb_cmd;
  typedef class hal_tb_sq;
  typedef class hal_tb_cq;

  // reporting

  longint unsigned cycle;
  int unsigned error_count;
  int unsigned check_count;
  int unsigned verbose;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= 40) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic void tb_check(bit condition, string message);
    check_count++;
    if (!condition) tb_error(message);
  endfunction

  function automatic void tb_note(string message);
    $display("note: cycle %0d: %s", cycle, message);
  endfunction

  function automatic void tb_debug(string message);
    if (verbose > 0) $display("debug: cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [31:0] hash32(u64 value);
    logic [63:0] x;
    x = value ^ 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 31);
    return x[31:0];
  endfunction

  function automatic logic [15:0] status_word(hal_status_t status);
    return {1'b0, status};
  endfunction

  function automatic int vector_key(int fn, int vector);
    return fn * 1024 + vector;
  endfunction

  // dw0 of a back-end completion, a pure function of the opcode and of
  // cdw10 and cdw11 as the back end receives them
  function automatic logic [31:0] be_dw0(logic [7:0] opcode, logic [63:0] cdw11_cdw10);
    return hash32({opcode, 56'h0} ^ cdw11_cdw10);
  endfunction

  function automatic string status_text(hal_status_t status);
    return $sformatf("sct %0d sc %02h dnr %0d", status.sct, status.sc, status.dnr);
  endfunction

  // media contents keyed by namespace and 64-byte line; unwritten lines hold
  // a fixed pattern so that reads of fresh blocks can be checked as well

  // back-pressure of an AXI4-Lite master, set by the tests
  class hal_tb_lite_knobs;
    int unsigned valid_delay_pct = 0;
    int unsigned ready_pct = 100;
  endclass

  class hal_tb_media;
    line_t lines[u64];

    static function u64 key(int ns, u64 byte_address);
      return (u64'(ns) << 56) | (byte_address >> 6);
    endfunction

    static function line_t fresh_line(u64 line_key);
      line_t value;
      for (int i = 0; i < 16; i++) value[32*i+:32] = hash32((line_key << 4) | u64'(i));
      return value;
    endfunction

    function line_t get_line(u64 line_key);
      if (lines.exists(line_key)) return lines[line_key];
      return fresh_line(line_key);
    endfunction

    function logic [7:0] get_byte(int ns, u64 byte_address);
      line_t value = get_line(key(ns, byte_address));
      return value[8*(byte_address%64)+:8];
    endfunction

    function void put_byte(int ns, u64 byte_address, logic [7:0] value);
      u64 line_key = key(ns, byte_address);
      line_t line_value = get_line(line_key);
      line_value[8*(byte_address%64)+:8] = value;
      lines[line_key] = line_value;
    endfunction

    function void zero(int ns, u64 byte_address, u64 length);
      for (u64 a = byte_address; a < byte_address + length; a += 64) lines[key(ns, a)] = '0;
    endfunction
  endclass

  typedef enum int {
    FORM_AUTO_PRP,
    FORM_SGL_DATA,
    FORM_SGL_LIST
  } data_form_e;

  // host memory and the buffers the host has handed to the controller

  typedef enum int {
    RG_SQE,
    RG_CQ,
    RG_LIST,
    RG_TO_HOST,
    RG_FROM_HOST,
    RG_MSIX,
    RG_HMB,
    RG_HMB_LIST,
    RG_META
  } region_kind_e;

  class hal_tb_region;
    int id;
    u64 base;
    u64 size;
    region_kind_e kind;
    int fn;
    string name;
    bit doorbelled;
    bit landed;
    int fetch_count;
    int writes_pending;
    u64 bytes_written;
    hal_tb_cmd cmd;
    hal_tb_cq cq;
    int vector;
    // cycle of the last write data seen on each 64-byte line of a status buffer
    longint unsigned line_cycle[u64];
    // buffer regions: open to the block, and reached only by admin-flagged
    // requests in the test that uses it
    bit active;
    bit hmb_admin;

    function bit covers(u64 first, u64 last);
      return (first < base + size) && (last >= base);
    endfunction
  endclass

  // data blocks of one sgl list, as the specification limits them
  localparam int SGL_MAX_BLOCKS = 32;

  class hal_tb_mem;
    line_t lines[u64];
    hal_tb_region regions[int];
    int page_map[u64][$];
    int next_id;
    int violation_count;
    // slave errors by 64-byte line: count of remaining errored accesses
    int read_error_lines[u64];
    int write_error_lines[u64];
    u64 read_beats;
    u64 write_beats;
    // interrupt accounting by vector_key(fn, vector)
    longint unsigned msix_count[int];
    longint unsigned cq_acked_by_vector[int];
    longint unsigned cq_acked_at_message[int];

    // a reset of the function may drop messages of entries already written
    function void forget_vectors(int fn);
      foreach (cq_acked_by_vector[key])
        if (key / 1024 == fn) begin
          cq_acked_by_vector[key] = msix_count.exists(key) ? msix_count[key] : 0;
          cq_acked_at_message[key] = cq_acked_by_vector[key];
        end
    endfunction

    function hal_tb_region add(u64 base, u64 size, region_kind_e kind, int fn, string name);
      hal_tb_region region = new();
      region.id = next_id++;
      region.base = base;
      region.size = size;
      region.kind = kind;
      region.fn = fn;
      region.name = name;
      regions[region.id] = region;
      for (u64 page = base >> 12; page <= (base + size - 1) >> 12; page++)
        page_map[page].push_back(region.id);
      return region;
    endfunction

    function void remove(hal_tb_region region);
      if (region == null || !regions.exists(region.id)) return;
      for (u64 page = region.base >> 12; page <= (region.base + region.size - 1) >> 12; page++) begin
        int found[$];
        found = page_map[page].find_first_index(x) with (x == region.id);
        if (found.size() > 0) page_map[page].delete(found[0]);
        if (page_map[page].size() == 0) page_map.delete(page);
      end
      regions.delete(region.id);
    endfunction

    // every region that holds any byte of [first, last]
    function void lookup(u64 first, u64 last, ref hal_tb_region found[$]);
      found.delete();
      for (u64 page = first >> 12; page <= last >> 12; page++) begin
        if (!page_map.exists(page)) continue;
        for (int i = 0; i < page_map[page].size(); i++) begin
          hal_tb_region region = regions[page_map[page][i]];
          if (region.covers(first, last)) begin
            bit seen = 0;
            foreach (found[j]) if (found[j] == region) seen = 1;
            if (!seen) found.push_back(region);
          end
        end
      end
    endfunction

    function line_t get_line(u64 address);
      u64 line_key = address >> 6;
      if (lines.exists(line_key)) return lines[line_key];
      return '0;
    endfunction

    function void put_line(u64 address, line_t data, logic [63:0] strobe);
      line_t value = get_line(address);
      for (int i = 0; i < 64; i++) if (strobe[i]) value[8*i+:8] = data[8*i+:8];
      lines[address >> 6] = value;
    endfunction

    function logic [7:0] get_byte(u64 address);
      line_t value = get_line(address);
      return value[8*(address%64)+:8];
    endfunction

    function void put_byte(u64 address, logic [7:0] value);
      line_t line_value = get_line(address);
      line_value[8*(address%64)+:8] = value;
      lines[address >> 6] = line_value;
    endfunction

    function logic [31:0] get_dword(u64 address);
      return {get_byte(address + 3), get_byte(address + 2), get_byte(address + 1), get_byte(address)};
    endfunction

    function void put_dword(u64 address, logic [31:0] value);
      for (int i = 0; i < 4; i++) put_byte(address + u64'(i), value[8*i+:8]);
    endfunction

    function void put_qword(u64 address, logic [63:0] value);
      put_dword(address, value[31:0]);
      put_dword(address + 4, value[63:32]);
    endfunction

    function void clear(u64 base, u64 size);
      for (u64 a = base & ~u64'(63); a < base + size; a += 64) lines.delete(a >> 6);
    endfunction

    // an entry of 64 or 16 bytes as a packed vector, byte 0 in bits 7:0
    function logic [511:0] get_entry(u64 address, int bytes);
      logic [511:0] value = '0;
      for (int i = 0; i < bytes; i++) value[8*i+:8] = get_byte(address + u64'(i));
      return value;
    endfunction

    function void put_entry(u64 address, logic [511:0] value, int bytes);
      for (int i = 0; i < bytes; i++) put_byte(address + u64'(i), value[8*i+:8]);
    endfunction

    function bit read_error_pending(u64 base, u64 size);
      for (u64 a = base & ~u64'(63); a < base + size; a += 64)
        if (read_error_lines.exists(a >> 6) && read_error_lines[a >> 6] > 0) return 1;
      return 0;
    endfunction

    function void violation(string message);
      violation_count++;
      tb_error({"host memory: ", message});
    endfunction
  endclass

  hal_tb_mem host_memory;

  // firmware-visible configuration, as the firmware model has written it

  typedef struct {
    bit valid;
    int lbads;
    u64 nsze;
    bit meta;
    int pi_type;
  } ns_cfg_t;

  typedef struct {
    int sq_base;
    int sq_count;
    int cq_base;
    int cq_count;
    int vec_base;
    int vec_count;
    int tag_min;
    int tag_max;
    int seg_min;
    int seg_max;
    int weight;
    logic [15:0] ns_attach;
    int rd_limit;
  } fn_cfg_t;

  // feature values of one function

  typedef struct {
    logic [31:0] cur[256];
    logic [31:0] dflt[256];
    logic [31:0] saved[256];
    bit saved_valid[256];
  } feat_set_t;

  class hal_tb_cmd;
    int fn;
    int sqid;
    int cqid;
    logic [15:0] cid;
    hal_sqe_t sqe;
    bit admin;
    string name;
    // submission
    int sq_slot;
    longint unsigned sq_seq;
    longint unsigned submit_cycle;
    longint unsigned fetch_cycle;
    longint unsigned done_cycle;
    longint unsigned done_order;
    // place of a command without data in the order of back-end completions,
    // 0 while unknown; excluded when an equal command may have taken it
    longint unsigned be_done_seq;
    bit be_seq_excluded;
    // expectation
    hal_status_t exp_status;
    bit exp_status_any;
    hal_status_t exp_status_alt;
    bit exp_alt_valid;
    bit exp_status_known;
    logic [31:0] exp_dw0;
    bit exp_dw0_valid;
    bit no_host_access;
    bit expect_no_cqe;
    // data
    int nsid;
    u64 slba;
    int nlb;
    int length;
    hal_dir_e dir;
    u64 buffer_base[$];
    int buffer_len[$];
    hal_tb_region regions[$];
    hal_tb_region data_regions[$];
    byte_q_t data;
    bit check_read_data;
    // result
    bit done;
    hal_cqe_t cqe;
    int bad_host_accesses;
    // sgl list arena and its guard bytes
    u64 arena_base;
    u64 arena_size;
    u64 guard_base[$];
    int guard_len[$];
    bit walk_error;
    // placement: the configuration versions the command may have read
    bit fdp_track;
    int fdp_epoch;
    int fdp_first;
    bit fdp_excluded[int];
    bit fdp_be_seen;
    hal_status_t fdp_status;
    int fdp_mps;
    // protection information: the metadata buffer, the first failing block
    // (-1 for none) and the metadata expected at the back end or the host
    bit meta_host;
    u64 meta_addr;
    hal_tb_region meta_region;
    int pi_fail_block = -1;
    bit pi_unknown;
    logic [63:0] be_meta[$];
    logic [63:0] host_meta[$];
    int meta_lbads;
    int meta_blocks;
    // metadata bytes of each group of eight blocks read from the host
    int meta_read[int];

    function string describe();
      return $sformatf("%s fn %0d sq %0d cid %0d opc %02h", name, fn, sqid, cid, sqe.cdw0.opc);
    endfunction
  endclass

  class hal_tb_sq;
    int fn;
    int qid;
    int cqid;
    u64 base;
    int entries;
    int tail;
    int head;
    longint unsigned tail_abs;
    longint unsigned head_abs;
    int prio;
    bit exists;
    bit deleting;
    hal_tb_region slots[];
    hal_tb_cmd pending[$];
    int outstanding;

    function int free_slots();
      return entries - 1 - ((tail - head + entries) % entries);
    endfunction
  endclass

  class hal_tb_cq;
    int fn;
    int qid;
    u64 base;
    int entries;
    int head;
    bit phase;
    int vector;
    bit ien;
    bit exists;
    hal_tb_region region;
    // 0 free for the controller, 1 written and unread, 2 read, head doorbell pending
    int slot_state[];
    int ctrl_tail;
    bit ctrl_phase;
    // slots written ahead of the tail, so that one entry out of order is
    // reported once
    bit written_ahead[int];
    int hold_doorbell;
    int unrung;
    longint unsigned entries_posted;
  endclass

  class hal_tb_fn;
    int fn;
    bit enabled;
    int mps;
    int ams;
    hal_tb_sq sqs[int];
    hal_tb_cq cqs[int];
    hal_tb_cmd outstanding[int];
    logic [15:0] next_cid[int];
    bit numq_set;
    int nsq_alloc;
    int ncq_alloc;
    // msi-x
    u64 msix_addr[int];
    logic [31:0] msix_data[int];
    bit msix_masked[int];
    hal_tb_region msix_region[int];
  endclass

  `include "hal_tb_fdp.svh"
  `include "hal_tb_hmb.svh"
  `include "hal_tb_pi_model.svh"

  // reference model: configuration, feature values and the checks of the
  // command path, written from the interface specification
  class hal_tb_model;
    ns_cfg_t ns[NUM_NS];
    fn_cfg_t fc[NUM_FN];
    feat_set_t feat[NUM_FN];
    bit ivc_cd_cur[NUM_VECTORS];
    bit ivc_cd_saved[NUM_VECTORS];
    bit ivc_saved_valid[NUM_VECTORS];
    bit vwc_present;
    int npss;
    bit ps_nonop[NUM_PS];
    logic [63:0] apst_cur[32];
    hal_tb_media golden;
    hal_tb_fdp_model fdp;
    hal_tb_hmb_model hmb;
    hal_tb_pi_model pi;
    bit unknown[u64];
    bit numq_set[NUM_FN];
    bit cur_known[NUM_FN][256];
    // commands without data of each function, equal open commands still owed
    // a back-end completion, and the last completion posted on each cq
    hal_tb_cmd nodata_open[NUM_FN][$];
    int nodata_owed[NUM_FN][string];
    longint unsigned nodata_seq;
    longint unsigned nodata_last[int];

    function new();
      golden = new();
      fdp = new();
      hmb = new();
      pi = new();
      npss = 0;
      foreach (fc[f]) begin
        fc[f].tag_max = NUM_TAGS;
        fc[f].seg_max = NUM_SEG_SLOTS;
        fc[f].weight = 1;
      end
      // defaults firmware never writes keep their reset value
      foreach (feat[f]) foreach (feat[f].dflt[fid]) feat[f].dflt[fid] = '0;
    endfunction

    static function bit saveable(logic [7:0] fid);
      return fid inside {FID_ARBITRATION, FID_POWER_MGMT, FID_VWC, FID_INT_COALESCING,
                         FID_INT_VECTOR_CFG, FID_APST, FID_HCTM};
    endfunction

    static function bit hardware_fid(logic [7:0] fid);
      return fid inside {FID_ARBITRATION, FID_POWER_MGMT, FID_VWC, FID_NUM_QUEUES,
                         FID_INT_COALESCING, FID_INT_VECTOR_CFG, FID_APST, FID_HCTM};
    endfunction

    static function bit device_wide(logic [7:0] fid);
      return fid inside {FID_POWER_MGMT, FID_APST, FID_HCTM};
    endfunction

    static function logic [31:0] field_mask(logic [7:0] fid);
      case (fid)
        FID_ARBITRATION: return 32'hFFFF_FF07;
        FID_POWER_MGMT: return 32'h0000_00FF;
        FID_VWC: return 32'h0000_0001;
        FID_INT_COALESCING: return 32'h0000_FFFF;
        FID_APST: return 32'h0000_0001;
        FID_HCTM: return 32'hFFFF_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    // a length above MDTS is returned as MDTS + 4, enough for check 6
    function int transfer_length(hal_sqe_t s);
      int nsid = s.nsid;
      int lbads = (nsid >= 1 && nsid <= NUM_NS) ? ns[nsid-1].lbads : 9;
      u64 numd_bytes = (u64'(s.cdw11) + 1) * 4;
      bit ruh = (s.cdw10[7:0] == IO_MGMT_MO_RUH);
      case (s.cdw0.opc)
        OPC_IO_READ, OPC_IO_WRITE: return (int'(s.cdw12[15:0]) + 1) << lbads;
        OPC_IO_DSM: return (int'(s.cdw10[7:0]) + 1) * 16;
        OPC_IO_MGMT_RECV:
        if (ruh) return (numd_bytes > MDTS_BYTES) ? MDTS_BYTES + 4 : int'(numd_bytes);
        OPC_IO_MGMT_SEND: if (ruh) return (int'(s.cdw10[31:16]) + 1) * 2;
        default: return 0;
      endcase
      return 0;
    endfunction

    function hal_status_t io_check(int fn, int mps, hal_sqe_t s);
      return io_check_at(fn, mps, s, fdp.current(), 1);
    endfunction

    // decode checks of an i/o command, in the specification's order, under
    // one placement version; walk adds the prp or sgl list walk
    function hal_status_t io_check_at(int fn, int mps, hal_sqe_t s, hal_tb_fdp_ver ver, bit walk);
      logic [7:0] opc = s.cdw0.opc;
      int nsid = s.nsid;
      int length;
      u64 slba = {s.cdw11, s.cdw10};
      u64 nlb = s.cdw12[15:0];
      u64 page = u64'(4096) << mps;
      bit data_walk = 0;
      hal_sgl_desc_t walk_link;
      int list_entries = 0;
      if (s.cdw0.fuse != 0) return status_generic(SC_INVALID_FIELD);
      if (!(opc inside {OPC_IO_FLUSH, OPC_IO_WRITE, OPC_IO_READ, OPC_IO_WRITE_ZEROES, OPC_IO_DSM,
                        OPC_IO_MGMT_RECV, OPC_IO_MGMT_SEND}))
        return status_generic(SC_INVALID_OPCODE);
      if (!(opc == OPC_IO_FLUSH && s.nsid == 32'hFFFF_FFFF)) begin
        if (s.nsid == 0 || s.nsid > NUM_NS) return status_generic(SC_INVALID_NAMESPACE);
        if (!ns[nsid-1].valid || !fc[fn].ns_attach[nsid-1])
          return status_generic(SC_INVALID_NAMESPACE);
      end
      if (opc inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) begin
        u64 last = slba + nlb + 1;
        if (last < slba || last > ns[nsid-1].nsze) return status_generic(SC_LBA_OUT_OF_RANGE);
      end
      length = transfer_length(s);
      if (length > MDTS_BYTES) return status_generic(SC_INVALID_FIELD);
      if (opc inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) begin
        logic [3:0] dtype = s.cdw12[23:20];
        if (!(dtype inside {DTYPE_NONE, DTYPE_PLACEMENT}) || (dtype == DTYPE_PLACEMENT && !ver.enable))
          return status_generic(SC_INVALID_FIELD);
      end
      if (opc inside {OPC_IO_MGMT_RECV, OPC_IO_MGMT_SEND}) begin
        logic [7:0] mo = s.cdw10[7:0];
        if (!(mo inside {IO_MGMT_MO_NONE, IO_MGMT_MO_RUH})) return status_generic(SC_INVALID_FIELD);
        if (mo == IO_MGMT_MO_RUH && !ver.enable) return status_generic(SC_FDP_DISABLED);
        if (opc == OPC_IO_MGMT_SEND && mo == IO_MGMT_MO_RUH &&
            int'(s.cdw10[31:16]) + 1 > ver.maxpids)
          return status_generic(SC_INVALID_FIELD);
      end
      length = transfer_length(s);
      if (length > MDTS_BYTES) return status_generic(SC_INVALID_FIELD);
      if (s.cdw0.psdt == 2'b11) return status_generic(SC_INVALID_FIELD);
      if (s.cdw0.psdt != 2'b00) begin
        hal_sgl_desc_t sgl = {s.dptr2, s.dptr1};
        logic [3:0] kind = sgl.sgl_id[7:4];
        logic [3:0] subtype = sgl.sgl_id[3:0];
        if (kind == SGL_TYPE_DATA_BLOCK && u64'(sgl.length) < u64'(length))
          return status_generic(SC_DATA_SGL_LENGTH_INVALID);
        if (!(kind inside {SGL_TYPE_DATA_BLOCK, SGL_TYPE_SEGMENT, SGL_TYPE_LAST_SEGMENT}) ||
            subtype != 0)
          return status_generic(SC_SGL_TYPE_INVALID);
        if (opc == OPC_IO_MGMT_SEND && s.cdw10[7:0] == IO_MGMT_MO_RUH &&
            (kind != SGL_TYPE_DATA_BLOCK || sgl.address[0]))
          return status_generic(SC_INVALID_FIELD);
        if (walk && kind != SGL_TYPE_DATA_BLOCK && length > 0) begin
          data_walk = 1;
          walk_link = sgl;
        end
      end else begin
        u64 first = page - (s.dptr1 % page);
        if (s.dptr1[1:0] != 0) return status_generic(SC_PRP_OFFSET_INVALID);
        if (u64'(length) > first && u64'(length) <= first + page && s.dptr2 % page != 0)
          return status_generic(SC_PRP_OFFSET_INVALID);
        if (u64'(length) > first + page && s.dptr2[2:0] != 0)
          return status_generic(SC_PRP_OFFSET_INVALID);
        if (walk && u64'(length) > first + page)
          list_entries = int'((u64'(length) - first + page - 1) / page);
      end
      if (opc inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES}) begin
        bit meta_host = moves_metadata(s);
        if (meta_host && s.cdw0.psdt != 2'b10 && s.mptr[1:0] != 0)
          return status_generic(SC_INVALID_FIELD);
        if (meta_host && s.cdw0.psdt == 2'b10 && s.mptr[3:0] != 0)
          return status_generic(SC_INVALID_FIELD);
        if (ns[nsid-1].pi_type == 1 && s.cdw12[26] && s.cdw14 != slba[31:0])
          return status_specific(SC_INVALID_PI);
        if (walk && meta_host && s.cdw0.psdt == 2'b10) begin
          hal_sgl_desc_t meta_desc = host_memory.get_entry(s.mptr, 16);
          if (host_memory.read_error_pending(s.mptr, 16)) return status_generic(SC_DATA_TRANSFER_ERROR);
          if (meta_desc.sgl_id != {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS})
            return status_generic(SC_SGL_TYPE_INVALID);
          if (u64'(meta_desc.length) < (nlb + 1) * 8)
            return status_generic(SC_METADATA_SGL_LENGTH_INVALID);
        end
      end
      if (data_walk) return sgl_walk(walk_link, length);
      if (list_entries > 0) return prp_walk(s.dptr2, list_entries, page);
      return STATUS_SUCCESS;
    endfunction

    // metadata moves between the host and the block: Read or Write on a
    // namespace with metadata, unless PRACT is set on a namespace with PI
    function bit moves_metadata(hal_sqe_t s);
      int nsid = s.nsid;
      if (nsid < 1 || nsid > NUM_NS || !ns[nsid-1].meta) return 0;
      if (!(s.cdw0.opc inside {OPC_IO_READ, OPC_IO_WRITE})) return 0;
      return !(ns[nsid-1].pi_type != 0 && s.cdw12[29]);
    endfunction

    // metadata address of a command: MPTR, or the address of the data block
    // descriptor at MPTR under PSDT 10b
    function u64 metadata_address(hal_sqe_t s);
      hal_sgl_desc_t meta_desc;
      if (s.cdw0.psdt != 2'b10) return s.mptr;
      meta_desc = host_memory.get_entry(s.mptr, 16);
      return meta_desc.address;
    endfunction

    // protection information of a Read or Write that passed decode and the
    // walk: the first failing block, the metadata each block carries to the
    // back end (Write) or to the host (Read), and the status
    function void pi_predict(hal_tb_cmd cmd);
      hal_sqe_t s = cmd.sqe;
      int n = int'(s.nsid) - 1;
      int pi_type;
      int lbads;
      int bs;
      int blocks;
      u64 slba = {s.cdw11, s.cdw10};
      hal_prinfo_t prinfo = s.cdw12[29:26];
      logic [7:0] failed = 8'h00;
      cmd.pi_fail_block = -1;
      cmd.pi_unknown = 0;
      cmd.be_meta.delete();
      cmd.host_meta.delete();
      cmd.meta_host = moves_metadata(s);
      if (cmd.exp_status != STATUS_SUCCESS) return;
      if (!(s.cdw0.opc inside {OPC_IO_READ, OPC_IO_WRITE}) || n < 0 || n >= NUM_NS || !ns[n].meta)
        return;
      cmd.meta_addr = cmd.meta_host ? metadata_address(s) : 0;
      pi_type = ns[n].pi_type;
      lbads = ns[n].lbads;
      bs = 1 << lbads;
      blocks = int'(s.cdw12[15:0]) + 1;
      cmd.meta_lbads = lbads;
      cmd.meta_blocks = blocks;
      cmd.meta_read.delete();
      for (int k = 0; k < blocks; k++) begin
        byte_q_t bytes;
        logic [63:0] value;
        logic [7:0] sc;
        if (s.cdw0.opc == OPC_IO_WRITE) begin
          for (int i = 0; i < bs; i++) bytes.push_back(cmd.data[k*bs+i]);
          if (cmd.meta_host)
            for (int i = 0; i < 8; i++)
              value[8*i+:8] = host_memory.get_byte(cmd.meta_addr + u64'(8 * k + i));
          else
            value = hal_tb_pi_model::pack(pi.crc_bytes(bytes), s.cdw15[15:0],
                                          hal_tb_pi_model::ref_for(pi_type, s.cdw14, k));
          cmd.be_meta.push_back(value);
          if (pi_type == 0 || prinfo.pract) continue;
        end else begin
          u64 lba = slba + u64'(k);
          for (u64 a = lba << lbads; a < (lba + 1) << lbads; a += 64)
            if (unknown.exists(hal_tb_media::key(n, a))) cmd.pi_unknown = 1;
          if (pi.unknown.exists(hal_tb_pi_model::block_key(n, lba))) cmd.pi_unknown = 1;
          value = pi.returned(n, lba, lbads, pi.golden(n, lba, lbads));
          cmd.host_meta.push_back(value);
          if (pi_type == 0 || failed != 0) continue;
          for (int i = 0; i < bs; i++) bytes.push_back(golden.get_byte(n, (lba << lbads) + u64'(i)));
        end
        if (failed != 0) continue;
        sc = hal_tb_pi_model::check_block(pi_type, prinfo, value, pi.crc_bytes(bytes), s.cdw14, k,
                                          s.cdw15[15:0], s.cdw15[31:16]);
        if (sc != 0) begin
          failed = sc;
          cmd.pi_fail_block = k;
        end
      end
      if (failed != 0) cmd.exp_status = status_media(failed);
      if (cmd.pi_unknown && pi_type != 0) cmd.exp_status_any = 1;
    endfunction

    // walk of a prp list from PRP2: the last slot of a list page points to
    // the next list page while more than one entry is left, and every entry,
    // that pointer included, must be page aligned. List read errors are left
    // to the tests, because the walk may read past the failing entry.
    function hal_status_t prp_walk(u64 slot, int count, u64 page);
      while (count > 0) begin
        u64 entry = {host_memory.get_dword(slot + 4), host_memory.get_dword(slot)};
        if (entry % page != 0) return status_generic(SC_PRP_OFFSET_INVALID);
        if ((slot + 8) % page == 0 && count > 1) slot = entry;
        else begin
          slot += 8;
          count--;
        end
      end
      return STATUS_SUCCESS;
    endfunction

    // walk of an sgl list in host memory from a segment or last segment
    // descriptor: the first failure decides, and a short total fails at the end
    function hal_status_t sgl_walk(hal_sgl_desc_t link, int length);
      u64 total = 0;
      int blocks = 0;
      for (int hop = 0; hop < 256; hop++) begin
        bit last = (link.sgl_id[7:4] == SGL_TYPE_LAST_SEGMENT);
        int count = int'(link.length / 16);
        bit chained = 0;
        hal_sgl_desc_t next;
        if (host_memory.read_error_pending(link.address, u64'(link.length)))
          return status_generic(SC_DATA_TRANSFER_ERROR);
        for (int i = 0; i < count; i++) begin
          hal_sgl_desc_t entry = host_memory.get_entry(link.address + u64'(16 * i), 16);
          if (entry.sgl_id[3:0] != SGL_SUBTYPE_ADDRESS) return status_generic(SC_SGL_TYPE_INVALID);
          case (entry.sgl_id[7:4])
            SGL_TYPE_DATA_BLOCK: begin
              blocks++;
              if (blocks > SGL_MAX_BLOCKS) return status_generic(SC_INVALID_SGL_COUNT);
              total += u64'(entry.length);
            end
            SGL_TYPE_SEGMENT, SGL_TYPE_LAST_SEGMENT: begin
              if (last) return status_generic(SC_INVALID_SGL_SEGMENT);
              next = entry;
              chained = 1;
            end
            default: return status_generic(SC_SGL_TYPE_INVALID);
          endcase
        end
        if (!chained) break;
        link = next;
      end
      if (total < u64'(length)) return status_generic(SC_DATA_SGL_LENGTH_INVALID);
      return STATUS_SUCCESS;
    endfunction

    // get features: expected status and dw0
    function void get_feature(int fn, logic [7:0] fid, int sel, logic [31:0] cdw11,
                              output hal_status_t status, output logic [31:0] dw0,
                              output bit dw0_known);
      int src = device_wide(fid) ? 0 : fn;
      status = STATUS_SUCCESS;
      dw0 = '0;
      dw0_known = 1;
      if (sel > 3) begin
        status = status_generic(SC_INVALID_FIELD);
        dw0_known = 0;
        return;
      end
      if (fid == FID_INT_VECTOR_CFG && int'(cdw11[15:0]) >= fc[fn].vec_count) begin
        status = status_generic(SC_INVALID_FIELD);
        dw0_known = 0;
        return;
      end
      if (sel == 3) begin
        dw0 = (fid == FID_NUM_QUEUES) ? 32'h4 : 32'h5;
        return;
      end
      if (fid == FID_NUM_QUEUES) begin
        // the current value is the last allocation; default and saved are not
        // given by the specification
        dw0 = feat[fn].cur[fid];
        dw0_known = (sel == 0) && numq_set[fn];
        return;
      end
      if (fid == FID_INT_VECTOR_CFG) begin
        int vector = fc[fn].vec_base + int'(cdw11[15:0]);
        bit cd = ivc_cd_cur[vector];
        if (sel == 1) cd = ivc_default(fn);
        if (sel == 2) cd = ivc_saved_valid[vector] ? ivc_cd_saved[vector] : ivc_default(fn);
        dw0 = {15'b0, cd, cdw11[15:0]};
        return;
      end
      case (sel)
        0: begin
          dw0 = feat[src].cur[fid];
          dw0_known = cur_known[src][fid];
        end
        1: dw0 = feat[src].dflt[fid];
        default: dw0 = feat[src].saved_valid[fid] ? feat[src].saved[fid] : feat[src].dflt[fid];
      endcase
    endfunction

    // set features: expected status and dw0; updates the model on success
    function void set_feature(int fn, logic [7:0] fid, bit sv, logic [31:0] cdw11, bit io_queues,
                              output hal_status_t status, output logic [31:0] dw0,
                              output bit dw0_known, output bit save_event);
      status = STATUS_SUCCESS;
      dw0 = '0;
      dw0_known = 0;
      save_event = 0;
      if (fid == FID_NUM_QUEUES) begin
        if (sv) begin
          status = status_specific(SC_FEATURE_NOT_SAVEABLE);
          return;
        end
        if (cdw11[15:0] == 16'hFFFF || cdw11[31:16] == 16'hFFFF) begin
          status = status_generic(SC_INVALID_FIELD);
          return;
        end
        if (io_queues) begin
          status = status_generic(SC_COMMAND_SEQUENCE_ERROR);
          return;
        end
        begin
          int nsq = int'(cdw11[15:0]) + 1;
          int ncq = int'(cdw11[31:16]) + 1;
          if (nsq > fc[fn].sq_count) nsq = fc[fn].sq_count;
          if (ncq > fc[fn].cq_count) ncq = fc[fn].cq_count;
          dw0 = {16'(ncq - 1), 16'(nsq - 1)};
          dw0_known = 1;
          feat[fn].cur[fid] = dw0;
          numq_set[fn] = 1;
        end
        return;
      end
      if (device_wide(fid) && fn != 0) begin
        status = status_specific(SC_FEATURE_NOT_CHANGEABLE);
        return;
      end
      case (fid)
        FID_POWER_MGMT:
        if (int'(cdw11[4:0]) > npss) begin
          status = status_generic(SC_INVALID_FIELD);
          return;
        end
        FID_VWC:
        if (!vwc_present) begin
          status = status_generic(SC_INVALID_FIELD);
          return;
        end
        FID_INT_VECTOR_CFG:
        if (int'(cdw11[15:0]) >= fc[fn].vec_count) begin
          status = status_generic(SC_INVALID_FIELD);
          return;
        end
        FID_HCTM:
        if (cdw11[31:16] != 0 && cdw11[15:0] != 0 && cdw11[15:0] <= cdw11[31:16]) begin
          status = status_generic(SC_INVALID_FIELD);
          return;
        end
        default: ;
      endcase
      if (fid == FID_INT_VECTOR_CFG) begin
        int vector = fc[fn].vec_base + int'(cdw11[15:0]);
        ivc_cd_cur[vector] = cdw11[16];
        if (sv) begin
          ivc_cd_saved[vector] = cdw11[16];
          ivc_saved_valid[vector] = 1;
        end
      end else begin
        feat[fn].cur[fid] = cdw11 & field_mask(fid);
        cur_known[fn][fid] = 1;
        if (sv) begin
          feat[fn].saved[fid] = cdw11 & field_mask(fid);
          feat[fn].saved_valid[fid] = 1;
        end
      end
      save_event = sv;
    endfunction

    function bit ivc_default(int fn);
      return feat[fn].dflt[FID_INT_VECTOR_CFG][16];
    endfunction

    // current values load from saved or default when the host enables the
    // function and at each controller reset or flr; function 0 carries the
    // device-wide features, and each vector its own saved cd
    function void load_features(int fn);
      foreach (feat[fn].cur[fid]) begin
        logic [31:0] value;
        if (!saveable(fid) || fid == FID_INT_VECTOR_CFG) continue;
        if (device_wide(fid) && fn != 0) continue;
        value = feat[fn].saved_valid[fid] ? feat[fn].saved[fid] : feat[fn].dflt[fid];
        feat[fn].cur[fid] = value;
        cur_known[fn][fid] = !$isunknown(value);
      end
      for (int v = fc[fn].vec_base; v < fc[fn].vec_base + fc[fn].vec_count; v++)
        ivc_cd_cur[v] = ivc_saved_valid[v] ? ivc_cd_saved[v] : ivc_default(fn);
    endfunction

    function void reload_features(int fn);
      load_features(fn);
      numq_set[fn] = 0;
      nodata_open[fn].delete();
      nodata_owed[fn].delete();
      for (int q = 0; q < NUM_QUEUES; q++) nodata_last.delete((fn << 16) | q);
    endfunction

    // completion order of commands without data (Flush, Write Zeroes): their
    // cq entries follow their back-end completions
    function void nodata_expect(hal_tb_cmd cmd);
      hal_tb_cmd kept[$];
      if (!(cmd.sqe.cdw0.opc inside {OPC_IO_FLUSH, OPC_IO_WRITE_ZEROES}) || cmd.admin) return;
      for (int i = 0; i < nodata_open[cmd.fn].size(); i++)
        if (!nodata_open[cmd.fn][i].done && nodata_open[cmd.fn][i] != cmd)
          kept.push_back(nodata_open[cmd.fn][i]);
      kept.push_back(cmd);
      nodata_open[cmd.fn] = kept;
    endfunction

    static function bit nodata_match(hal_tb_cmd cmd, hal_be_cmd_t b);
      return cmd.sqe.cdw0.opc == b.opcode && cmd.sqe.nsid == b.nsid && cmd.sqe.cdw10 == b.cdw10 &&
             cmd.sqe.cdw11 == b.cdw11 && cmd.sqe.cdw12 == b.cdw12 && cmd.sqe.cdw13 == b.cdw13 &&
             cmd.sqe.cdw14 == b.cdw14 && cmd.sqe.cdw15 == b.cdw15;
    endfunction

    // A completion is given to the one open command with its fields. When
    // equal commands are open, none of them can be told apart, so all are
    // excluded and the completions still owed to them are counted.
    function void nodata_done(hal_be_cmd_t b);
      string key = $sformatf("%h %h %h %h %h %h %h %h", b.opcode, b.nsid, b.cdw10, b.cdw11,
                             b.cdw12, b.cdw13, b.cdw14, b.cdw15);
      int owed = nodata_owed[b.fn].exists(key) ? nodata_owed[b.fn][key] : 0;
      hal_tb_cmd found[$];
      for (int i = 0; i < nodata_open[b.fn].size(); i++) begin
        hal_tb_cmd cmd = nodata_open[b.fn][i];
        if (!cmd.done && cmd.be_done_seq == 0 && !cmd.be_seq_excluded && nodata_match(cmd, b))
          found.push_back(cmd);
      end
      nodata_seq++;
      if (found.size() == 1 && owed == 0) begin
        found[0].be_done_seq = nodata_seq;
        return;
      end
      if (found.size() + owed == 0) return;
      foreach (found[i]) found[i].be_seq_excluded = 1;
      nodata_owed[b.fn][key] = owed + found.size() - 1;
    endfunction

    function void nodata_posted(int fn, int cqid, int sqid, logic [15:0] cid);
      int key = (fn << 16) | cqid;
      for (int i = 0; i < nodata_open[fn].size(); i++) begin
        hal_tb_cmd cmd = nodata_open[fn][i];
        if (cmd.done || cmd.sqid != sqid || cmd.cid != cid) continue;
        nodata_open[fn].delete(i);
        if (cmd.be_done_seq == 0) return;
        if (nodata_last.exists(key))
          tb_check(cmd.be_done_seq > nodata_last[key],
                   $sformatf("fn %0d cq %0d: %s (back-end completion %0d) posted after one completed later (%0d)",
                             fn, cqid, cmd.describe(), cmd.be_done_seq, nodata_last[key]));
        if (!nodata_last.exists(key) || cmd.be_done_seq > nodata_last[key])
          nodata_last[key] = cmd.be_done_seq;
        return;
      end
    endfunction

    // media contents as the host has written them
    function void golden_write(int ns_index, u64 byte_address, byte_q_t data);
      foreach (data[i]) golden.put_byte(ns_index, byte_address + u64'(i), data[i]);
    endfunction

    function void golden_unknown(int ns_index, u64 byte_address, u64 length);
      for (u64 a = byte_address & ~u64'(63); a < byte_address + length; a += 64)
        unknown[hal_tb_media::key(ns_index, a)] = 1;
    endfunction

    function void golden_known(int ns_index, u64 byte_address, u64 length);
      for (u64 a = byte_address & ~u64'(63); a < byte_address + length; a += 64)
        unknown.delete(hal_tb_media::key(ns_index, a));
    endfunction

    // placement

    // identifiers of an update command as the host wrote them
    static function logic [PID_W-1:0] sent_pid(hal_tb_cmd cmd, int lane);
      if (2 * lane + 1 >= cmd.data.size()) return '0;
      return {cmd.data[2*lane+1], cmd.data[2*lane]};
    endfunction

    function bit fdp_pids_valid(hal_tb_cmd cmd, hal_tb_fdp_ver ver);
      hal_fdp_copy_t copy = ver.copy(int'(cmd.sqe.nsid) - 1);
      for (int lane = 0; lane <= int'(cmd.sqe.cdw10[31:16]); lane++) begin
        logic [FDP_GROUP_W-1:0] group;
        logic [RUHID_W-1:0] ruhid;
        if (!hal_tb_fdp_model::pid_valid(copy, sent_pid(cmd, lane), group, ruhid)) return 0;
      end
      return 1;
    endfunction

    // final status under a version: the decode checks, then for an update
    // the back-end model's rule (Invalid Field in Command on any invalid
    // identifier)
    function hal_status_t fdp_cmd_status(hal_tb_cmd cmd, int mps, hal_tb_fdp_ver ver);
      hal_status_t status = io_check_at(cmd.fn, mps, cmd.sqe, ver, 1);
      if (status == STATUS_SUCCESS && cmd.sqe.cdw0.opc == OPC_IO_MGMT_SEND &&
          cmd.sqe.cdw10[7:0] == IO_MGMT_MO_RUH && !fdp_pids_valid(cmd, ver))
        status = status_generic(SC_INVALID_FIELD);
      return status;
    endfunction

    // expectation of an i/o command under a placement version: status,
    // host access and dw0
    function void expect_cmd(hal_tb_cmd cmd, int mps, hal_tb_fdp_ver ver);
      // a walk error reads the list, so only a decode failure forbids host access
      hal_status_t decode = io_check_at(cmd.fn, mps, cmd.sqe, ver, 0);
      hal_status_t walked = io_check_at(cmd.fn, mps, cmd.sqe, ver, 1);
      logic [7:0] opc = cmd.sqe.cdw0.opc;
      bit ruh = (cmd.sqe.cdw10[7:0] == IO_MGMT_MO_RUH);
      cmd.exp_status = fdp_cmd_status(cmd, mps, ver);
      cmd.exp_status_known = 1;
      cmd.no_host_access = (decode != STATUS_SUCCESS);
      cmd.exp_dw0 = '0;
      cmd.exp_dw0_valid = 0;
      if (walked == STATUS_SUCCESS) begin
        if (opc == OPC_IO_MGMT_RECV) cmd.exp_dw0_valid = ruh;
        else if (!(opc == OPC_IO_MGMT_SEND && !ruh)) begin
          cmd.exp_dw0 = be_dw0(opc, {cmd.sqe.cdw11, cmd.sqe.cdw10});
          cmd.exp_dw0_valid = 1;
        end
      end
      cmd.fdp_status = cmd.exp_status;
      cmd.fdp_mps = mps;
      pi_predict(cmd);
      nodata_expect(cmd);
    endfunction

    // the status a tracked command completed with narrows the versions it
    // may have read; a test's own expectation is left alone
    function void fdp_settle(hal_tb_cmd cmd);
      hal_tb_fdp_ver list[$];
      bit keep[int];
      int first = -1;
      if (!cmd.fdp_track || cmd.exp_status != cmd.fdp_status || cmd.exp_status_any) return;
      fdp.candidates(cmd, cycle, list);
      foreach (list[i])
        if (fdp_cmd_status(cmd, cmd.fdp_mps, list[i]) == cmd.cqe.status) begin
          keep[list[i].index] = 1;
          if (first < 0) first = i;
        end
      if (first < 0) begin
        if (cmd.cqe.status != cmd.exp_status && !(cmd.exp_alt_valid && cmd.cqe.status == cmd.exp_status_alt))
          foreach (list[i])
            tb_note($sformatf("%s submitted %0d fetched %0d: %s (from %0d, response %0d) gives %s",
                              cmd.describe(), cmd.submit_cycle, cmd.fetch_cycle, list[i].describe(),
                              list[i].start_cycle, list[i].resp_cycle,
                              status_text(fdp_cmd_status(cmd, cmd.fdp_mps, list[i]))));
        return;
      end
      fdp.exclude_others(cmd, list, keep);
      expect_cmd(cmd, cmd.fdp_mps, list[first]);
    endfunction

    // a command on be_cmd_o: the place of every command, matched to the
    // submitted command it belongs to. Updates with the same header are told
    // apart only by their data, so for an update every candidate is returned
    // and fdp_bind_update picks one once its data is in.
    function void fdp_check_be(hal_be_cmd_t b, ref hal_tb_cmd updates[$]);
      hal_tb_cmd list[$];
      string problem = "";
      if (b.opcode == OPC_IO_MGMT_RECV)
        tb_error($sformatf("back end: I/O Management Receive on tag %0d, served inside the block",
                           b.tag));
      if (b.opcode == OPC_IO_MGMT_SEND && b.cdw10[7:0] != IO_MGMT_MO_RUH)
        tb_error($sformatf("back end: I/O Management Send with MO %0h on tag %0d", b.cdw10[7:0],
                           b.tag));
      if (!(b.opcode inside {OPC_IO_WRITE, OPC_IO_WRITE_ZEROES, OPC_IO_MGMT_SEND})) begin
        tb_check(b.place == '0, $sformatf("back end: tag %0d opcode %02h place %h, expected zero",
                                          b.tag, b.opcode, b.place));
        return;
      end
      list = fdp.issued[b.fn].find(x) with (!x.fdp_be_seen && x.sqe.cdw0.opc == b.opcode &&
                                            x.sqe.nsid == b.nsid && x.sqe.cdw10 == b.cdw10 &&
                                            x.sqe.cdw11 == b.cdw11 && x.sqe.cdw12 == b.cdw12 &&
                                            x.sqe.cdw13 == b.cdw13);
      if (list.size() == 0) begin
        tb_error($sformatf("back end: tag %0d fn %0d opcode %02h cdw10 %h matches no submitted command",
                           b.tag, b.fn, b.opcode, b.cdw10));
        return;
      end
      if (b.opcode == OPC_IO_MGMT_SEND) begin
        tb_check(b.place == '0, $sformatf("back end: update tag %0d place %h, expected zero", b.tag,
                                          b.place));
        updates = list;
        return;
      end
      foreach (list[i]) begin
        hal_tb_fdp_ver vers[$];
        bit keep[int];
        fdp.candidates(list[i], cycle, vers);
        if (vers.size() == 0) keep[-1] = 1;
        foreach (vers[v]) begin
          bit invalid;
          hal_place_t expected = hal_tb_fdp_model::place_of(vers[v], list[i].sqe, invalid);
          if (b.place == expected) keep[vers[v].index] = 1;
          else if (problem == "")
            problem = $sformatf("back end: %s place %h, expected %h under %s", list[i].describe(),
                                b.place, expected, vers[v].describe());
        end
        if (keep.num() > 0) begin
          fdp.exclude_others(list[i], vers, keep);
          list[i].fdp_be_seen = 1;
          if (b.place.valid) begin
            fdp.placed_by_group[b.place.group]++;
            if (!b.place.host_pid && b.cdw12[23:20] == DTYPE_PLACEMENT) fdp.invalid_pids++;
          end
          return;
        end
      end
      tb_error(problem);
      list[0].fdp_be_seen = 1;
    endfunction

    // the data of an update as the back end received it: bound to the first
    // candidate not yet bound whose identifiers all translate to it under one
    // version; check 0 binds without looking (poisoned data)
    function void fdp_bind_update(hal_tb_cmd updates[$], logic [7:0] bytes[int], int length,
                                  bit check);
      string problem = "";
      int reached = -1;
      foreach (updates[c]) begin
        hal_tb_cmd cmd = updates[c];
        hal_tb_fdp_ver vers[$];
        bit keep[int];
        if (cmd.fdp_be_seen) continue;
        fdp.candidates(cmd, cycle, vers);
        if (!check || vers.size() == 0) begin
          cmd.fdp_be_seen = 1;
          return;
        end
        // the reported mismatch is the one that came latest in the data
        foreach (vers[v]) begin
          int lane;
          string miss = xlate_mismatch(cmd, vers[v], bytes, length, lane);
          if (miss == "") keep[vers[v].index] = 1;
          else if (lane > reached) begin
            reached = lane;
            problem = {cmd.describe(), ": ", miss, " under ", vers[v].describe()};
          end
        end
        if (keep.num() > 0) begin
          fdp.exclude_others(cmd, vers, keep);
          cmd.fdp_be_seen = 1;
          check_count++;
          return;
        end
      end
      if (problem == "") problem = "an update whose every candidate command is already bound";
      tb_error({"back end: ", problem});
      foreach (updates[c])
        if (!updates[c].fdp_be_seen) begin
          updates[c].fdp_be_seen = 1;
          break;
        end
    endfunction

    function string xlate_mismatch(hal_tb_cmd cmd, hal_tb_fdp_ver ver, logic [7:0] bytes[int],
                                   int length, output int first);
      hal_fdp_copy_t copy = ver.copy(int'(cmd.sqe.nsid) - 1);
      for (int lane = 0; 2 * lane + 1 < length; lane++) begin
        logic [15:0] expected = hal_tb_fdp_model::xlate(copy, sent_pid(cmd, lane));
        logic [15:0] value;
        first = lane;
        if (!bytes.exists(2 * lane) || !bytes.exists(2 * lane + 1))
          return $sformatf("identifier %0d never arrived", lane);
        value = {bytes[2*lane+1], bytes[2*lane]};
        if (value !== expected)
          return $sformatf("identifier %0d (%h) translated to %h, expected %h", lane,
                           sent_pid(cmd, lane), value, expected);
      end
      first = -1;
      return "";
    endfunction

    // reclaim unit handle status data of a completed receive: one version
    // for every byte that does not depend on handle status, and each
    // descriptor whole from one value its handle held during the command
    function void fdp_check_status_data(hal_tb_cmd cmd);
      hal_tb_fdp_ver vers[$];
      bit keep[int];
      string problem = "";
      int ns = int'(cmd.sqe.nsid) - 1;
      fdp.candidates(cmd, cmd.done_cycle, vers);
      fdp.status_reads++;
      tb_check(cmd.data.size() == cmd.length, $sformatf("%s: %0d buffer bytes for a transfer of %0d",
                                                        cmd.describe(), cmd.data.size(), cmd.length));
      foreach (vers[v]) begin
        string miss = status_data_mismatch(cmd, vers[v].copy(ns));
        if (miss == "") keep[vers[v].index] = 1;
        else if (problem == "") problem = {miss, " under ", vers[v].describe()};
      end
      check_count++;
      if (vers.size() > 0 && keep.num() == 0) tb_error({cmd.describe(), ": ", problem});
      else fdp.exclude_others(cmd, vers, keep);
    endfunction

    function string status_data_mismatch(hal_tb_cmd cmd, hal_fdp_copy_t copy);
      for (int i = 0; i < cmd.data.size(); i++) begin
        int handle;
        logic [7:0] expected = hal_tb_fdp_model::static_byte(copy, i, handle);
        if (handle >= 0) begin
          int first = i;
          string miss = descriptor_mismatch(cmd, handle, first);
          if (miss != "") return miss;
          i = first + 11;
          continue;
        end
        if (cmd.data[i] !== expected)
          return $sformatf("status byte %0d is %h, expected %h", i, cmd.data[i], expected);
      end
      return "";
    endfunction

    // cycle of the host write of transfer byte i of a command, done_cycle
    // when none was seen
    static function longint unsigned byte_write_cycle(hal_tb_cmd cmd, int i);
      u64 offset = u64'(i);
      foreach (cmd.data_regions[r]) begin
        hal_tb_region region = cmd.data_regions[r];
        if (offset < region.size) begin
          u64 line = (region.base + offset) >> 6;
          return region.line_cycle.exists(line) ? region.line_cycle[line] : cmd.done_cycle;
        end
        offset -= region.size;
      end
      return cmd.done_cycle;
    endfunction

    // bytes 4 to 15 of a descriptor, first at its EARUTR, cut at the
    // transfer length: one value of the handle, no older than the last one
    // accepted when the command was fetched and no newer than the write of
    // these bytes to the host
    function string descriptor_mismatch(hal_tb_cmd cmd, int handle, int first);
      ruh_sample_t allowed[$];
      longint unsigned from = (cmd.fetch_cycle != 0) ? cmd.fetch_cycle : cmd.submit_cycle;
      longint unsigned upto = 0;
      for (int i = first; i < first + 12 && i < cmd.data.size(); i++)
        if (byte_write_cycle(cmd, i) > upto) upto = byte_write_cycle(cmd, i);
      fdp.ruh_allowed(handle, from, upto, allowed);
      foreach (allowed[a]) begin
        bit same = 1;
        for (int i = first; i < first + 12 && i < cmd.data.size(); i++)
          if (cmd.data[i] !== hal_tb_fdp_model::dynamic_byte(allowed[a], i)) same = 0;
        if (same) return "";
      end
      return $sformatf("descriptor at byte %0d of group %0d RUHID %0d holds none of the %0d values of the handle from cycle %0d to %0d",
                       first - 4, handle / FDP_RUHS, handle % FDP_RUHS, allowed.size(), from, upto);
    endfunction

    // invalid identifier events: every event seen belongs to a placed
    // write with an invalid identifier, and seen plus lost equals the writes
    // that certainly raised one, within those that may have
    function void fdp_check_events(logic [31:0] lost, bit no_loss);
      fdp_event_t expected[$];
      int must_unseen = 0;
      int may_unseen = 0;
      foreach (fdp.placed[i]) fdp_event_of(fdp.placed[i], expected);
      foreach (fdp.seen[i]) begin
        int found[$];
        hal_event_t evt = fdp.seen[i];
        tb_check(evt.reason == 0, $sformatf("EVT_FDP_INVALID_PID fn %0d pid %h with reason %0d", evt.fn,
                                            evt.arg0, evt.reason));
        found = expected.find_first_index(x) with (!x.seen && x.must && x.fn == int'(evt.fn) &&
                                                   x.pid == evt.arg0 && x.nsid == evt.arg1);
        if (found.size() == 0)
          found = expected.find_first_index(x) with (!x.seen && x.fn == int'(evt.fn) &&
                                                     x.pid == evt.arg0 && x.nsid == evt.arg1);
        if (found.size() == 0)
          tb_error($sformatf("EVT_FDP_INVALID_PID fn %0d pid %h nsid %0d matches no placed write",
                             evt.fn, evt.arg0, evt.arg1));
        else expected[found[0]].seen = 1;
      end
      foreach (expected[i])
        if (!expected[i].seen) begin
          if (expected[i].must) must_unseen++;
          else may_unseen++;
        end
      if (lost != 0) fdp.lost_total += lost;
      tb_check(lost >= must_unseen && lost <= must_unseen + may_unseen,
               $sformatf("FW_FDP_LOST_EVENTS %0d with %0d invalid identifiers not seen as events and %0d that may be",
                         lost, must_unseen, may_unseen));
      if (no_loss)
        tb_check(lost == 0 && must_unseen == 0,
                 $sformatf("%0d invalid identifier events lost, %0d not seen, where none may be",
                           lost, must_unseen));
      fdp.events_cleared();
    endfunction

    // the event a placed write raises: only a command that passes its
    // decode checks raises one, certainly when it completed and every
    // version it may have read gives an invalid identifier
    function void fdp_event_of(hal_tb_cmd cmd, ref fdp_event_t expected[$]);
      hal_tb_fdp_ver vers[$];
      int possible = 0;
      fdp_event_t item;
      fdp.candidates(cmd, (cmd.done && !cmd.expect_no_cqe) ? cmd.done_cycle : cycle, vers);
      foreach (vers[v]) begin
        bit invalid;
        void'(hal_tb_fdp_model::place_of(vers[v], cmd.sqe, invalid));
        if (invalid && io_check_at(cmd.fn, cmd.fdp_mps, cmd.sqe, vers[v], 0) == STATUS_SUCCESS)
          possible++;
      end
      if (possible == 0) return;
      item.fn = cmd.fn;
      item.pid = cmd.sqe.cdw13[31:16];
      item.nsid = cmd.sqe.nsid;
      item.must = cmd.done && !cmd.expect_no_cqe && possible == vers.size();
      item.seen = 0;
      expected.push_back(item);
    endfunction
  endclass

  // interrupt state of one vector
  class hal_tb_vector;
    int fn;
    int vector;
    int aggregated;
    longint unsigned aggregated_since;
    longint unsigned span;
    int required;
    longint unsigned required_since;
    longint unsigned extra;
    longint unsigned doubt_until;
    bit optional;
    bit pending;
    bit blocked;
    longint unsigned blocked_since;
    longint unsigned last_fire;
    longint unsigned last_message;
    longint unsigned entries;
    longint unsigned messages;
    longint unsigned fires;
  endclass

  // msi-x messages as the specification gives them: an entry fires its vector
  // at once or aggregates under the function's coalescing value; a fire owes a
  // message, or sets the pending bit while the vector is masked or its
  // function's msi-x, mask or bus master enable blocks it. Fires that share a
  // message owe one message and allow one per fire.
  class hal_tb_irq_model;
    hal_tb_vector vectors[int];
    int unsigned cycles_per_us = 360;
    int unsigned tolerance = 720;
    int unsigned share_window = 400;
    int unsigned message_limit = 4000;
    int unsigned block_grace = 400;
    longint unsigned quiet_until[NUM_FN];
    bit quiet[NUM_FN];
    longint unsigned errors;
    longint unsigned messages_checked;

    function hal_tb_vector get(int fn, int vector);
      int key = vector_key(fn, vector);
      if (!vectors.exists(key)) begin
        hal_tb_vector state = new();
        state.fn = fn;
        state.vector = vector;
        state.optional = 1;
        vectors[key] = state;
      end
      return vectors[key];
    endfunction

    function void fail(string message);
      errors++;
      tb_error({"interrupt model: ", message});
    endfunction

    function bit judged(int fn);
      return !quiet[fn] && cycle >= quiet_until[fn];
    endfunction

    function void fire(hal_tb_vector state, longint unsigned due);
      state.fires++;
      state.last_fire = cycle;
      if (state.blocked) state.pending = 1;
      else begin
        if (state.required == 0) state.required_since = due;
        state.required++;
      end
    endfunction

    // the timer fire of the open aggregation may come anywhere from 2 us
    // before to 2 us after its time
    function bit in_window(hal_tb_vector state);
      return state.aggregated > 0 && cycle + tolerance >= state.aggregated_since + state.span;
    endfunction

    // an acknowledged cq entry on the vector; immediate for the admin cq, a
    // set CD bit or TIME 0
    function void entry(int fn, int vector, bit immediate, logic [31:0] coalescing);
      hal_tb_vector state = get(fn, vector);
      int threshold = int'(coalescing[7:0]) + 1;
      state.entries++;
      state.span = longint'(coalescing[15:8]) * 100 * cycles_per_us;
      if (immediate || coalescing[15:8] == 0) begin
        fire(state, cycle);
        return;
      end

      // an entry inside the window joins the open aggregation unless the
      // design has already fired, in which case it opens a new one that the
      // model does not track, so messages are accepted loosely until that
      // one has expired
      if (in_window(state))
        state.doubt_until = cycle + state.span + tolerance + message_limit;
      if (state.aggregated == 0) state.aggregated_since = cycle;
      state.aggregated++;
      if (state.aggregated >= threshold) begin
        state.aggregated = 0;
        fire(state, cycle);
      end
    endfunction

    function void tick(int fn, int vector, logic [31:0] coalescing);
      hal_tb_vector state = get(fn, vector);
      state.span = longint'(coalescing[15:8]) * 100 * cycles_per_us;
      if (state.aggregated > 0 && cycle >= state.aggregated_since + state.span + tolerance) begin
        state.aggregated = 0;
        // a message that landed inside the window may carry this fire too
        if (!state.blocked && state.required == 0 &&
            state.last_message + tolerance >= state.aggregated_since + state.span - tolerance) begin
          state.fires++;
          state.last_fire = cycle;
          state.extra++;
        end else fire(state, cycle);
      end
      if (judged(fn) && !state.blocked && state.required > 0 &&
          cycle > state.required_since + message_limit) begin
        fail($sformatf("fn %0d vector %0d: no message %0d cycles after it fired (%0d entries, %0d messages, coalescing %h)",
                       fn, vector, cycle - state.required_since, state.entries, state.messages,
                       coalescing));
        state.required = 0;
      end
    endfunction

    function void block(int fn, int vector, bit blocked);
      hal_tb_vector state = get(fn, vector);
      if (blocked == state.blocked) return;
      state.blocked = blocked;
      if (blocked) begin
        state.blocked_since = cycle;
        // an owed message becomes pending unless it is already on its way
        if (state.required > 0) begin
          state.pending = 1;
          state.optional = 1;
          state.extra += state.required - 1;
          state.required = 0;
        end
      end else if (state.pending) begin
        state.pending = 0;
        state.required = 1;
        state.required_since = cycle;
      end
    endfunction

    function void message(int fn, int vector);
      hal_tb_vector state = get(fn, vector);
      bit check = judged(fn);
      bit explained = 1;
      state.messages++;
      if (check) messages_checked++;
      if (check && state.blocked && cycle > state.blocked_since + block_grace)
        fail($sformatf("fn %0d vector %0d: message %0d cycles after the vector was blocked", fn,
                       vector, cycle - state.blocked_since));

      // which fire the message belongs to
      if (state.required > 0) begin
        state.extra += state.required - 1;
        state.optional = (cycle < state.last_fire + share_window);
        state.required = 0;
      end else if (state.blocked && state.pending) begin
        state.pending = 0;
        state.optional = 1;
      end else if (in_window(state)) begin
        state.fires++;
        state.last_fire = cycle;
        state.aggregated = 0;
        state.optional = 0;
      end else if (state.aggregated > 0 && cycle < state.doubt_until) begin
        // the design's aggregation began earlier than the model's
        state.fires++;
        state.last_fire = cycle;
        state.aggregated = 0;
        state.optional = 0;
        state.doubt_until = cycle + state.span + tolerance + message_limit;
      end else if (state.extra > 0) state.extra--;
      else if (state.optional) state.optional = 0;
      else if (cycle >= state.doubt_until) explained = 0;
      state.last_message = cycle;

      if (check && !explained)
        fail($sformatf("fn %0d vector %0d: message without a fire (%0d entries, %0d aggregated)",
                       fn, vector, state.entries, state.aggregated));
    endfunction

    // a reset of the function clears its coalescing state; messages are not
    // judged until it runs again
    function void quiesce(int fn, bit on);
      quiet[fn] = on;
      foreach (vectors[key])
        if (vectors[key].fn == fn) begin
          vectors[key].aggregated = 0;
          vectors[key].required = 0;
          vectors[key].extra = 0;
          vectors[key].doubt_until = 0;
          vectors[key].optional = 0;
          vectors[key].pending = 0;
        end

      // entries acknowledged while the function was not judged may still
      // have their messages on the way
      if (!on) begin
        quiet_until[fn] = cycle + block_grace;
        foreach (vectors[key]) if (vectors[key].fn == fn) vectors[key].optional = 1;
      end
    endfunction

    // an open aggregation whose timer is due may already have fired in the
    // design, up to 2 us before the model fires it, so the bit is not known
    // inside that window or while the design may run an aggregation of its own
    function bit pending_known(int fn, int vector, output bit pending);
      hal_tb_vector state = get(fn, vector);
      pending = state.pending;
      return judged(fn) && state.blocked && cycle > state.blocked_since + block_grace &&
          cycle > state.last_fire + block_grace && !state.optional && !in_window(state) &&
          cycle >= state.doubt_until;
    endfunction

    // the last cycle at which an open aggregation or a doubtful one can
    // still send a message
    function longint unsigned settle_cycle();
      longint unsigned latest = 0;
      foreach (vectors[key]) begin
        hal_tb_vector state = vectors[key];
        if (quiet[state.fn]) continue;
        if (state.aggregated > 0 &&
            state.aggregated_since + state.span + tolerance + message_limit > latest)
          latest = state.aggregated_since + state.span + tolerance + message_limit;
        if (state.doubt_until > latest) latest = state.doubt_until;
        if (state.required > 0 && !state.blocked && state.required_since + message_limit > latest)
          latest = state.required_since + message_limit;
      end
      return latest;
    endfunction
  endclass

  // device power states requested through Power Management, in order
  class hal_tb_power_model;
    int current;
    int expected[$];

    function void request(int ps);
      if (ps == current) return;
      current = ps;
      expected.push_back(ps);
    endfunction

    // a request of the state the device is already in is not a change
    function void check(int acknowledged[$]);
      int observed[$];
      int state = 0;
      foreach (acknowledged[i])
        if (acknowledged[i] != state) begin
          observed.push_back(acknowledged[i]);
          state = acknowledged[i];
        end
      tb_check(observed.size() == expected.size(),
               $sformatf("%0d power state changes, the model predicts %0d", observed.size(),
                         expected.size()));
      foreach (observed[i])
        if (i < expected.size())
          tb_check(observed[i] == expected[i], $sformatf("power state change %0d to ps %0d, expected ps %0d",
                                                        i, observed[i], expected[i]));
    endfunction
  endclass

  hal_tb_model model;
  hal_tb_irq_model irq_model = new();
  hal_tb_power_model power_model = new();

endpackage
