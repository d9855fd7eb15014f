module hal_tb_cover
  import hal_pkg::*;
  import hal_tb_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   bar_awvalid_i,
  input logic                   bar_awready_i,
  input logic [ BAR_ADDR_W-1:0] bar_awaddr_i,
  input logic                   bar_wvalid_i,
  input logic                   bar_wready_i,
  input logic [LITE_DATA_W-1:0] bar_wdata_i,
  input logic                   host_arvalid_i,
  input logic                   host_arready_i,
  input logic [  HOST_ID_W-1:0] host_arid_i,
  input logic [HOST_ADDR_W-1:0] host_araddr_i,
  input logic                   host_rvalid_i,
  input logic                   host_rready_i,
  input logic [  HOST_ID_W-1:0] host_rid_i,
  input logic [HOST_DATA_W-1:0] host_rdata_i,
  input logic [            1:0] host_rresp_i,
  input logic                   host_rlast_i,
  input logic                   host_awvalid_i,
  input logic                   host_awready_i,
  input logic [HOST_ADDR_W-1:0] host_awaddr_i,
  input logic [            7:0] host_awlen_i,
  input logic                   host_wvalid_i,
  input logic                   host_wready_i,
  input logic [HOST_DATA_W-1:0] host_wdata_i,
  input logic [HOST_STRB_W-1:0] host_wstrb_i,
  input logic [     NUM_FN-1:0] flr_i,
  input logic                   pm_req_i,
  input logic [       PS_W-1:0] pm_ps_i,
  input logic                   pm_ack_i,
  input logic                   temp_valid_i,
  input logic [     TEMP_W-1:0] temp_kelvin_i,
  input logic                   be_cmd_valid_i,
  input logic                   be_cmd_ready_i,
  input hal_be_cmd_t            be_cmd_i
);

  typedef enum int {
    POINTER_NONE,
    POINTER_PRP,
    POINTER_PRP_LIST,
    POINTER_SGL_BLOCK,
    POINTER_SGL_SEGMENT,
    POINTER_OTHER
  } pointer_e;

  typedef enum int {
    RESET_PIN,
    RESET_CC_EN,
    RESET_FLR,
    RESET_SHUTDOWN_NORMAL,
    RESET_SHUTDOWN_ABRUPT
  } reset_e;

  // sampled values

  int io_opcode;
  int admin_opcode;
  pointer_e form;
  int status;
  bit admin_queue;
  int queue_size;
  int ams;
  int power_state;
  int stage;
  reset_e reset_kind;

  covergroup io_commands_cg;
    opcode: coverpoint io_opcode {
      bins flush = {OPC_IO_FLUSH};
      bins write = {OPC_IO_WRITE};
      bins read = {OPC_IO_READ};
      bins write_zeroes = {OPC_IO_WRITE_ZEROES};
      bins dsm = {OPC_IO_DSM};
      bins invalid = {[8'h03 : 8'h07], [8'h0A : 8'hFF]};
    }
    data_opcode: coverpoint io_opcode {
      bins write = {OPC_IO_WRITE};
      bins read = {OPC_IO_READ};
    }
    pointer: coverpoint form {
      bins prp = {POINTER_PRP};
      bins prp_list = {POINTER_PRP_LIST};
      bins sgl_block = {POINTER_SGL_BLOCK};
      bins sgl_segment = {POINTER_SGL_SEGMENT};
    }
    opcode_by_pointer: cross data_opcode, pointer;
  endgroup

  covergroup admin_commands_cg;
    opcode: coverpoint admin_opcode {
      bins delete_sq = {OPC_ADM_DELETE_SQ};
      bins create_sq = {OPC_ADM_CREATE_SQ};
      bins delete_cq = {OPC_ADM_DELETE_CQ};
      bins create_cq = {OPC_ADM_CREATE_CQ};
      bins identify = {OPC_ADM_IDENTIFY};
      bins set_features = {OPC_ADM_SET_FEATURES};
      bins get_features = {OPC_ADM_GET_FEATURES};
      bins async_event = {OPC_ADM_ASYNC_EVENT};
    }
  endgroup

  // statuses that reach a cq entry; internal error and abort requested are
  // never posted
  covergroup status_cg;
    code: coverpoint status {
      bins success = {SC_SUCCESS};
      bins invalid_opcode = {SC_INVALID_OPCODE};
      bins invalid_field = {SC_INVALID_FIELD};
      bins data_transfer_error = {SC_DATA_TRANSFER_ERROR};
      bins invalid_namespace = {SC_INVALID_NAMESPACE};
      bins command_sequence_error = {SC_COMMAND_SEQUENCE_ERROR};
      bins invalid_sgl_segment = {SC_INVALID_SGL_SEGMENT};
      bins invalid_sgl_count = {SC_INVALID_SGL_COUNT};
      bins sgl_length_invalid = {SC_DATA_SGL_LENGTH_INVALID};
      bins sgl_type_invalid = {SC_SGL_TYPE_INVALID};
      bins prp_offset_invalid = {SC_PRP_OFFSET_INVALID};
      bins lba_out_of_range = {SC_LBA_OUT_OF_RANGE};
      bins cq_invalid = {256 + SC_CQ_INVALID};
      bins invalid_queue_id = {256 + SC_INVALID_QUEUE_ID};
      bins invalid_queue_size = {256 + SC_INVALID_QUEUE_SIZE};
      bins invalid_vector = {256 + SC_INVALID_INT_VECTOR};
      bins invalid_deletion = {256 + SC_INVALID_QUEUE_DELETION};
      bins not_saveable = {256 + SC_FEATURE_NOT_SAVEABLE};
      bins not_changeable = {256 + SC_FEATURE_NOT_CHANGEABLE};
    }
  endgroup

  covergroup queue_size_cg;
    admin: coverpoint admin_queue;
    entries: coverpoint queue_size {
      bins two = {2};
      bins up_to_16 = {[3:16]};
      bins up_to_256 = {[17:256]};
      bins up_to_4095 = {[257:4095]};
      bins largest = {4096};
    }
    admin_by_entries: cross admin, entries;
  endgroup

  covergroup sq_wrap_cg;
    admin: coverpoint admin_queue;
  endgroup

  covergroup cq_wrap_cg;
    admin: coverpoint admin_queue;
  endgroup

  covergroup cq_full_cg;
    admin: coverpoint admin_queue;
    entries: coverpoint queue_size {
      bins two = {2};
      bins up_to_16 = {[3:16]};
      bins above_16 = {[17:4096]};
    }
  endgroup

  covergroup arbitration_cg;
    mode: coverpoint ams {
      bins round_robin = {AMS_RR};
      bins weighted_urgent = {AMS_WRR_URGENT};
    }
  endgroup

  covergroup power_cg;
    state: coverpoint power_state {
      bins ps0 = {0};
      bins ps1 = {1};
      bins ps2 = {2};
      bins ps3 = {3};
      bins higher = {[4:NUM_PS-1]};
    }
  endgroup

  covergroup thermal_cg;
    stage: coverpoint stage {
      bins none = {0};
      bins first = {1};
      bins second = {2};
    }
  endgroup

  covergroup reset_cg;
    kind: coverpoint reset_kind {
      bins pin = {RESET_PIN};
      bins cc_en_clear = {RESET_CC_EN};
      bins flr = {RESET_FLR};
      bins shutdown_normal = {RESET_SHUTDOWN_NORMAL};
      bins shutdown_abrupt = {RESET_SHUTDOWN_ABRUPT};
    }
  endgroup

  // placement

  int place_group;
  bit placed_invalid;
  bit status_longer;
  bit update_invalid;
  bit lost_event;

  covergroup placed_write_cg;
    group: coverpoint place_group {bins group[] = {[0 : FDP_GROUPS - 1]};}
  endgroup

  covergroup invalid_pid_cg;
    write: coverpoint placed_invalid {bins invalid = {1};}
  endgroup

  covergroup status_transfer_cg;
    length: coverpoint status_longer {
      bins up_to_structure = {0};
      bins longer_than_structure = {1};
    }
  endgroup

  covergroup update_invalid_cg;
    update: coverpoint update_invalid {bins invalid_identifier = {1};}
  endgroup

  covergroup lost_event_cg;
    event_: coverpoint lost_event {bins lost = {1};}
  endgroup

  io_commands_cg io_commands = new();
  admin_commands_cg admin_commands = new();
  status_cg statuses = new();
  queue_size_cg queue_sizes = new();
  sq_wrap_cg sq_wraps = new();
  cq_wrap_cg cq_wraps = new();
  cq_full_cg cq_fulls = new();
  arbitration_cg arbitration = new();
  power_cg power = new();
  thermal_cg thermal = new();
  reset_cg resets = new();
  placed_write_cg placed_writes = new();
  invalid_pid_cg invalid_pids = new();
  status_transfer_cg status_transfers = new();
  update_invalid_cg invalid_updates = new();
  lost_event_cg lost_events = new();

  // bar writes: registers and doorbells of each function

  logic [BAR_ADDR_W-1:0] bar_addresses[$];
  logic [31:0] bar_data[$];
  logic [31:0] cc_value[NUM_FN];
  int sq_tail[int];
  int cq_head[int];

  function automatic int queue_key(int fn, int qid);
    return (fn << 16) | qid;
  endfunction

  function automatic void forget_queues(int fn);
    int keys[$];
    foreach (sq_tail[key]) if (key >> 16 == fn) keys.push_back(key);
    foreach (keys[i]) sq_tail.delete(keys[i]);
    keys.delete();
    foreach (cq_head[key]) if (key >> 16 == fn) keys.push_back(key);
    foreach (keys[i]) cq_head.delete(keys[i]);
  endfunction

  function automatic void sample_reset(reset_e kind);
    reset_kind = kind;
    resets.sample();
  endfunction

  function automatic void bar_write(logic [BAR_ADDR_W-1:0] address, logic [31:0] data);
    int fn = address[BAR_ADDR_W-1:BAR_OFF_W];
    int offset = address[BAR_OFF_W-1:0];
    hal_cc_t cc = data;
    hal_cc_t old = cc_value[fn];
    if (offset == REG_CC) begin
      cc_value[fn] = data;
      if (cc.en && !old.en) begin
        ams = cc.ams;
        arbitration.sample();
        forget_queues(fn);
      end
      if (!cc.en && old.en) sample_reset(RESET_CC_EN);
      if (old.en && cc.shn != old.shn && cc.shn == SHN_NORMAL) sample_reset(RESET_SHUTDOWN_NORMAL);
      if (old.en && cc.shn != old.shn && cc.shn == SHN_ABRUPT) sample_reset(RESET_SHUTDOWN_ABRUPT);
    end else if (offset == REG_AQA) begin
      admin_queue = 1;
      queue_size = data[11:0] + 1;
      queue_sizes.sample();
      queue_size = data[27:16] + 1;
      queue_sizes.sample();
    end else if (offset >= REG_DOORBELL_BASE && offset <= REG_DOORBELL_END) begin
      int qid = (offset - REG_DOORBELL_BASE) / 8;
      int key = queue_key(fn, qid);
      if (offset % 8 == 0) begin
        if (sq_tail.exists(key) && data < sq_tail[key]) begin
          admin_queue = (qid == 0);
          sq_wraps.sample();
        end
        sq_tail[key] = data;
      end else cq_head[key] = data;
    end
  endfunction

  // commands as they are fetched: each 64-byte beat of an sq entry

  u64 read_address[int][$];

  function automatic pointer_e pointer_form(hal_sqe_t sqe);
    hal_sgl_desc_t sgl = {sqe.dptr2, sqe.dptr1};
    hal_tb_region found[$];
    if (sqe.cdw0.psdt == 2'b00) begin
      host_memory.lookup(sqe.dptr2, sqe.dptr2, found);
      foreach (found[i]) if (found[i].kind == RG_LIST) return POINTER_PRP_LIST;
      return POINTER_PRP;
    end
    if (sqe.cdw0.psdt == 2'b11) return POINTER_OTHER;
    if (sgl.sgl_id[7:4] == SGL_TYPE_DATA_BLOCK) return POINTER_SGL_BLOCK;
    if (sgl.sgl_id[7:4] inside {SGL_TYPE_SEGMENT, SGL_TYPE_LAST_SEGMENT}) return POINTER_SGL_SEGMENT;
    return POINTER_OTHER;
  endfunction

  function automatic void fetched(u64 address, logic [HOST_DATA_W-1:0] data);
    hal_tb_region found[$];
    hal_sqe_t sqe = data;
    host_memory.lookup(address, address + 63, found);
    foreach (found[i]) begin
      if (found[i].kind != RG_SQE || found[i].cmd == null) continue;
      if (found[i].cmd.admin) begin
        admin_opcode = sqe.cdw0.opc;
        admin_commands.sample();
        if (sqe.cdw0.opc inside {OPC_ADM_CREATE_SQ, OPC_ADM_CREATE_CQ}) begin
          int key = queue_key(found[i].cmd.fn, sqe.cdw10[15:0]);
          admin_queue = 0;
          queue_size = sqe.cdw10[31:16] + 1;
          queue_sizes.sample();
          if (sqe.cdw0.opc == OPC_ADM_CREATE_SQ) sq_tail.delete(key);
          else cq_head.delete(key);
        end
      end else begin
        if (sqe.cdw0.opc == OPC_IO_MGMT_RECV && sqe.cdw10[7:0] == IO_MGMT_MO_RUH &&
            sqe.nsid >= 1 && sqe.nsid <= NUM_NS)
          sample_status_transfer(sqe);
        io_opcode = sqe.cdw0.opc;
        form = (sqe.cdw0.opc inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_DSM}) ?
            pointer_form(sqe) : POINTER_NONE;
        io_commands.sample();
      end
    end
  endfunction

  function automatic void sample_status_transfer(hal_sqe_t sqe);
    hal_fdp_copy_t copy = model.fdp.current().copy(int'(sqe.nsid) - 1);
    u64 length = (u64'(sqe.cdw11) + 1) * 4;
    status_longer = length > u64'(FDP_HEADER_BYTES + FDP_DESC_BYTES * copy.nrg * copy.row.nph);
    status_transfers.sample();
  endfunction

  function automatic void sample_place(hal_be_cmd_t cmd);
    if (cmd.kind != BE_CMD_IO || !cmd.place.valid) return;
    if (cmd.place.host_pid) begin
      place_group = cmd.place.group;
      placed_writes.sample();
    end else if (cmd.cdw12[23:20] == DTYPE_PLACEMENT) begin
      placed_invalid = 1;
      invalid_pids.sample();
    end
  endfunction

  // cq entries as they are written

  u64 write_address[$];
  int write_beats[$];
  int write_beat;

  function automatic void written(u64 address, logic [HOST_DATA_W-1:0] data,
                                  logic [HOST_STRB_W-1:0] strobe);
    hal_tb_region found[$];
    host_memory.lookup(address, address + 63, found);
    foreach (found[i]) begin
      hal_tb_cq cq;
      if (found[i].kind != RG_CQ || found[i].cq == null) continue;
      cq = found[i].cq;
      for (int lane = 0; lane < 4; lane++) begin
        u64 entry_address = address + u64'(16 * lane);
        hal_cqe_t cqe = data[128*lane+:128];
        int slot;
        int key;
        if (strobe[16*lane+:16] != 16'hFFFF || !found[i].covers(entry_address, entry_address + 15))
          continue;
        slot = int'((entry_address - cq.base) / 16);
        key = queue_key(cq.fn, cq.qid);
        status = (int'(cqe.status.sct) << 8) | int'(cqe.status.sc);
        statuses.sample();
        admin_queue = (cq.qid == 0);
        if (slot == 0 && cqe.phase == 1'b0) cq_wraps.sample();
        if ((slot + 2) % cq.entries == (cq_head.exists(key) ? cq_head[key] : 0)) begin
          queue_size = cq.entries;
          cq_fulls.sample();
        end
      end
    end
  endfunction

  // tmt2 in bits 15:0 and tmt1 in 31:16, 0 turns a threshold off
  function automatic int thermal_stage(logic [31:0] hctm, int kelvin);
    if (hctm[15:0] != 0 && kelvin >= hctm[15:0]) return 2;
    if (hctm[31:16] != 0 && kelvin >= hctm[31:16]) return 1;
    return 0;
  endfunction

  longint unsigned update_invalid_q;
  longint unsigned lost_total_q;
  bit reset_seen;
  bit started;
  logic [NUM_FN-1:0] flr_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (started && !reset_seen) sample_reset(RESET_PIN);
      reset_seen = 1;
      bar_addresses.delete();
      bar_data.delete();
      read_address.delete();
      write_address.delete();
      write_beats.delete();
      write_beat = 0;
      foreach (cc_value[f]) cc_value[f] = '0;
      sq_tail.delete();
      cq_head.delete();
    end else begin
      started = 1;
      reset_seen = 0;

      if (bar_awvalid_i && bar_awready_i) bar_addresses.push_back(bar_awaddr_i);
      if (bar_wvalid_i && bar_wready_i) bar_data.push_back(bar_wdata_i);
      while (bar_addresses.size() > 0 && bar_data.size() > 0)
        bar_write(bar_addresses.pop_front(), bar_data.pop_front());

      if (host_arvalid_i && host_arready_i) read_address[host_arid_i].push_back(host_araddr_i);
      if (host_rvalid_i && host_rready_i && read_address.exists(host_rid_i) &&
          read_address[host_rid_i].size() > 0) begin
        if (host_rresp_i == 2'b00) fetched(read_address[host_rid_i][0], host_rdata_i);
        if (host_rlast_i) void'(read_address[host_rid_i].pop_front());
        else read_address[host_rid_i][0] += 64;
      end

      if (host_awvalid_i && host_awready_i) begin
        write_address.push_back(host_awaddr_i);
        write_beats.push_back(host_awlen_i + 1);
      end
      if (host_wvalid_i && host_wready_i && write_address.size() > 0) begin
        written(write_address[0] + u64'(64 * write_beat), host_wdata_i, host_wstrb_i);
        write_beat++;
        if (write_beat == write_beats[0]) begin
          void'(write_address.pop_front());
          void'(write_beats.pop_front());
          write_beat = 0;
        end
      end

      for (int f = 0; f < NUM_FN; f++)
        if (flr_i[f] && !flr_q[f]) begin
          sample_reset(RESET_FLR);
          forget_queues(f);
        end

      if (be_cmd_valid_i && be_cmd_ready_i) sample_place(be_cmd_i);
      if (model.fdp.update_invalid != update_invalid_q) begin
        update_invalid = 1;
        invalid_updates.sample();
      end
      if (model.fdp.lost_total != lost_total_q) begin
        lost_event = 1;
        lost_events.sample();
      end
      update_invalid_q = model.fdp.update_invalid;
      lost_total_q = model.fdp.lost_total;

      if (pm_req_i && pm_ack_i) begin
        power_state = pm_ps_i;
        power.sample();
      end

      if (temp_valid_i) begin
        stage = thermal_stage(model.feat[0].cur[FID_HCTM], temp_kelvin_i);
        thermal.sample();
      end
    end
    flr_q = flr_i;
  end

endmodule
