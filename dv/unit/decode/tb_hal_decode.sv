module tb_hal_decode;
  import hal_pkg::*;
  import decode_model_pkg::*;

  localparam longint WatchdogCycles = 200000;

  logic clk;
  logic rst_n;

  logic sqe_valid;
  logic sqe_ready;
  hal_sqe_msg_t sqe;
  hal_ns_t [NUM_NS-1:0] ns;
  logic [NUM_FN-1:0][NUM_NS-1:0] ns_attach;
  logic [NUM_FN-1:0][3:0] cc_mps;
  hal_fdp_cfg_t fdp_cfg;
  hal_fdp_row_t [NUM_NS-1:0] fdp_rows;
  logic tag_valid;
  logic tag_ready;
  tag_t tag;
  logic ctx_wr_valid;
  tag_t ctx_wr_tag;
  hal_ctx_t ctx_wr;
  logic cpl_valid;
  logic cpl_ready;
  hal_cpl_req_t cpl;
  logic disp_valid;
  logic disp_ready;
  hal_tag_msg_t disp;
  logic walk_valid;
  logic walk_ready;
  hal_tag_msg_t walk;
  logic admin_valid;
  logic admin_ready;
  hal_admin_cmd_t admin;
  logic fdp_evt_valid;
  hal_fdp_event_t fdp_evt;

  hal_decode u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sqe_valid_i    (sqe_valid),
      .sqe_ready_o    (sqe_ready),
      .sqe_i          (sqe),
      .ns_i           (ns),
      .ns_attach_i    (ns_attach),
      .cc_mps_i       (cc_mps),
      .fdp_cfg_i      (fdp_cfg),
      .fdp_rows_i     (fdp_rows),
      .tag_valid_i    (tag_valid),
      .tag_ready_o    (tag_ready),
      .tag_i          (tag),
      .ctx_wr_valid_o (ctx_wr_valid),
      .ctx_wr_tag_o   (ctx_wr_tag),
      .ctx_wr_o       (ctx_wr),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl),
      .disp_valid_o   (disp_valid),
      .disp_ready_i   (disp_ready),
      .disp_o         (disp),
      .walk_valid_o   (walk_valid),
      .walk_ready_i   (walk_ready),
      .walk_o         (walk),
      .admin_valid_o  (admin_valid),
      .admin_ready_i  (admin_ready),
      .admin_o        (admin),
      .fdp_evt_valid_o(fdp_evt_valid),
      .fdp_evt_o      (fdp_evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    hal_fdp_cfg_t cfg;
    hal_fdp_row_t rows[NUM_NS];
  } placement_t;

  config_t cfg;
  // every configuration the unit has seen, indexed by version
  config_t history[$];
  placement_t plan;
  placement_t changes[int];
  hal_sqe_msg_t stimulus[$];
  int offered;
  hal_sqe_msg_t accepted[$];
  tag_t accepted_tags[$];
  int accepted_versions[$];
  hal_ctx_t written[NUM_TAGS];
  longint written_cycle[NUM_TAGS];
  int written_version[NUM_TAGS];
  bit event_seen[NUM_TAGS];
  hal_fdp_event_t event_data[NUM_TAGS];
  int place_count[3];
  longint cycle;
  int errors;
  int checked;
  int seed;
  int sqe_percent;
  int tag_percent;
  int ready_percent;
  int route_count[4];
  int status_count[256];
  int form_count[8];
  longint first_accept_cycle;
  longint last_accept_cycle;
  int accepts;
  int max_accept_gap;
  string test;
  tag_t next_tag;

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // configuration: namespaces of several sizes and block sizes
  task automatic setup_config();
    for (int n = 0; n < NUM_NS; n++) begin
      cfg.ns[n].valid = n != 5 && n != 15;
      cfg.ns[n].lbads = (n % 3 == 0) ? 4'd12 : 4'd9;
      cfg.ns[n].nsze  = 64'd1000 + 64'(n) * 64'd4096;
      cfg.ns[n].meta = 1'b0;
      cfg.ns[n].pi_type = PI_NONE;
    end
    if (test inside {"pi_directed", "pi_random"}) begin
      // nsid 2 type 1, nsid 3 type 3, nsid 4 metadata only, nsid 7 type 2, nsid 8 type 1
      cfg.ns[1].meta = 1'b1;
      cfg.ns[1].pi_type = PI_TYPE1;
      cfg.ns[2].meta = 1'b1;
      cfg.ns[2].pi_type = PI_TYPE3;
      cfg.ns[3].meta = 1'b1;
      cfg.ns[6].meta = 1'b1;
      cfg.ns[6].pi_type = PI_TYPE2;
      cfg.ns[7].meta = 1'b1;
      cfg.ns[7].pi_type = PI_TYPE1;
    end
    cfg.ns[9].nsze  = 64'hFFFF_FFFF_FFFF_FFFF;
    cfg.ns[2].nsze  = 64'h0000_0001_0000_0000;
    cfg.ns[4].lbads = 4'd15;
    cfg.ns[4].nsze  = 64'hFFFF_FFFF_FFFF_FFF0;
    for (int f = 0; f < NUM_FN; f++) begin
      cfg.mps[f] = (f % 4 == 1) ? 2 : (f % 4 == 3) ? 4 : 0;
      for (int n = 0; n < NUM_NS; n++) begin
        cfg.attach[f][n] = (n != 7 || f == 0) && !(f == 2 && n == 3);
      end
    end
    for (int n = 0; n < NUM_NS; n++) begin
      ns[n] = cfg.ns[n];
      for (int f = 0; f < NUM_FN; f++) begin
        ns_attach[f][n] = cfg.attach[f][n];
      end
    end
    for (int f = 0; f < NUM_FN; f++) begin
      cc_mps[f] = 4'(cfg.mps[f]);
    end
    plan.cfg = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      plan.rows[n].nph   = NPH_W'(n % 9);
      plan.rows[n].ruhid = {$urandom, $urandom};
    end
    apply_placement(plan);
  endtask

  // placement configuration, as the register block would leave it
  task automatic apply_placement(placement_t setting);
    cfg.fdp = setting.cfg;
    fdp_cfg = setting.cfg;
    for (int n = 0; n < NUM_NS; n++) begin
      cfg.rows[n] = setting.rows[n];
      fdp_rows[n] = setting.rows[n];
    end
    history.push_back(cfg);
  endtask

  function automatic placement_t random_placement(bit enable);
    placement_t  setting;
    int unsigned groups;
    setting.cfg.enable = enable;
    setting.cfg.rgif = RGIF_W'(enable ? $urandom_range(13, 0) : $urandom);
    groups = (1 << setting.cfg.rgif) < 4 ? (1 << setting.cfg.rgif) : 4;
    setting.cfg.nrg = NRG_W'(enable ? $urandom_range(groups, 1) : $urandom);
    setting.cfg.maxpids = chance(60) ? 16'($urandom_range(16, 0)) : 16'($urandom);
    for (int n = 0; n < NUM_NS; n++) begin
      setting.rows[n].nph   = NPH_W'($urandom_range(8, enable ? 1 : 0));
      setting.rows[n].ruhid = {$urandom, $urandom};
    end
    return setting;
  endfunction

  // the change takes effect when the next entry is offered
  task automatic schedule(placement_t setting);
    changes[stimulus.size()] = setting;
    plan = setting;
  endtask

  function automatic logic [15:0] make_pid(int unsigned group, int unsigned handle);
    return 16'((longint'(group) << (16 - plan.cfg.rgif)) | longint'(handle));
  endfunction

  // valid, invalid handle, invalid group or any identifier for a namespace of the plan
  function automatic logic [15:0] random_pid(int unsigned nsid);
    int unsigned handles;
    int unsigned groups;
    int unsigned nph;
    int unsigned nrg;
    handles = 1 << (16 - plan.cfg.rgif);
    groups = 1 << plan.cfg.rgif;
    nph = (nsid >= 1 && nsid <= NUM_NS) ? plan.rows[nsid-1].nph : 1;
    nrg = plan.cfg.nrg;
    case ($urandom % 5)
      0, 1: begin
        return make_pid($urandom % (nrg > 0 ? nrg : 1), $urandom % (nph > 0 ? nph : 1));
      end
      2: begin
        if (nph >= handles) begin
          return make_pid(0, handles - 1);
        end
        return make_pid($urandom % (nrg > 0 ? nrg : 1), $urandom_range(handles - 1, nph));
      end
      3: begin
        return make_pid($urandom_range(groups - 1, nrg < groups ? nrg : 0), $urandom % handles);
      end
      default: begin
        return 16'($urandom);
      end
    endcase
  endfunction

  function automatic hal_sqe_msg_t placed_write(int fn, logic [7:0] opcode, logic [31:0] nsid,
                                                logic [3:0] dtype, logic [15:0] dspec);
    hal_sqe_msg_t message;
    message = make_entry(fn, 0, opcode, nsid, 64'($urandom % 256), 16'($urandom % 4), 0, 64'h4_0000,
                         64'h8_0000);
    message.sqe.cdw12[23:20] = dtype;
    message.sqe.cdw12[31:24] = 8'($urandom);
    message.sqe.cdw13[31:16] = dspec;
    return message;
  endfunction

  function automatic hal_sqe_msg_t management(int fn, logic [7:0] opcode, logic [31:0] nsid,
                                              logic [7:0] mo, logic [15:0] upper,
                                              logic [31:0] cdw11);
    hal_sqe_msg_t message;
    message = make_entry(fn, 0, opcode, nsid, 0, 0, 0, 64'h4_0000, 64'h8_0000);
    message.sqe.cdw10 = {upper, 8'($urandom), mo};
    message.sqe.cdw11 = cdw11;
    message.sqe.cdw12 = $urandom;
    return message;
  endfunction

  function automatic hal_sqe_msg_t make_entry(
      int fn, bit admin_queue, logic [7:0] opcode, logic [31:0] nsid, logic [63:0] slba,
      logic [15:0] nlb, logic [1:0] psdt, logic [63:0] dptr1, logic [63:0] dptr2);
    hal_sqe_msg_t message;
    message = '0;
    message.fn = fn_t'(fn);
    message.sq = admin_queue ? qidx_t'(ADMIN_QIDX_BASE + fn) : qidx_t'($urandom % 256);
    message.host_qid = admin_queue ? '0 : HOST_QID_W'(1 + $urandom % 64);
    message.cqidx = admin_queue ? qidx_t'(ADMIN_QIDX_BASE + fn) : qidx_t'($urandom % 256);
    message.sqe.cdw0.opc = opcode;
    message.sqe.cdw0.psdt = psdt;
    message.sqe.cdw0.cid = 16'($urandom);
    message.sqe.nsid = nsid;
    message.sqe.cdw10 = slba[31:0];
    message.sqe.cdw11 = slba[63:32];
    message.sqe.cdw12 = {16'h0000, nlb};
    message.sqe.cdw13 = $urandom;
    message.sqe.cdw14 = $urandom;
    message.sqe.cdw15 = $urandom;
    message.sqe.dptr1 = dptr1;
    message.sqe.dptr2 = dptr2;
    message.sqe.mptr = {$urandom, $urandom};
    return message;
  endfunction

  function automatic logic [63:0] sgl(logic [7:0] identifier, logic [31:0] length);
    return {identifier, 24'h000000, length};
  endfunction

  task automatic add(hal_sqe_msg_t message);
    stimulus.push_back(message);
  endtask

  // every check at its boundaries
  task automatic directed_cases();
    hal_sqe_msg_t m;
    // fuse and admin queue
    m = make_entry(0, 0, OPC_IO_READ, 1, 0, 0, 0, 64'h1000, 0);
    m.sqe.cdw0.fuse = 2'b01;
    add(m);
    m = make_entry(0, 1, OPC_ADM_IDENTIFY, 0, 0, 0, 0, 64'h2000, 0);
    m.sqe.cdw0.fuse = 2'b10;
    add(m);
    add(make_entry(1, 1, OPC_ADM_IDENTIFY, 0, 0, 0, 2'b01, 64'h2000, 0));
    add(make_entry(1, 1, OPC_ADM_IDENTIFY, 0, 0, 0, 0, 64'h2004, 64'h3000));
    add(make_entry(3, 1, OPC_ADM_ASYNC_EVENT, 0, 0, 0, 0, 0, 0));
    add(make_entry(15, 1, 8'hC1, 32'hFFFF_FFFF, 0, 0, 0, 64'h5000, 0));
    add(make_entry(2, 1, OPC_IO_READ, 1, 0, 0, 2'b11, 0, 0));
    // opcode
    add(make_entry(0, 0, 8'h03, 1, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, 8'h04, 1, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, 8'h0C, 1, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, 8'h80, 0, 0, 0, 0, 64'h1000, 0));
    // namespace
    add(make_entry(0, 0, OPC_IO_READ, 0, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 17, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 16, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 6, 0, 0, 0, 64'h1000, 0));
    add(make_entry(2, 0, OPC_IO_WRITE, 4, 0, 0, 0, 64'h1000, 0));
    add(make_entry(3, 0, OPC_IO_WRITE, 8, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_WRITE, 8, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 32'hFFFF_FFFF, 0, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_DSM, 32'hFFFF_FFFF, 0, 0, 0, 64'h1000, 0));
    add(make_entry(4, 0, OPC_IO_FLUSH, 32'hFFFF_FFFF, 0, 0, 0, 0, 0));
    add(make_entry(4, 0, OPC_IO_FLUSH, 3, 0, 0, 0, 0, 0));
    add(make_entry(4, 0, OPC_IO_FLUSH, 0, 0, 0, 0, 0, 0));
    add(make_entry(4, 0, OPC_IO_FLUSH, 6, 0, 0, 0, 0, 0));
    add(make_entry(4, 0, OPC_IO_FLUSH, 2, 0, 0, 2'b11, 0, 0));
    // lba range at nsze - 1 and nsze (namespace 2 has 5096 blocks)
    add(make_entry(0, 0, OPC_IO_READ, 2, 5095, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 2, 5096, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 2, 5090, 5, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 2, 5090, 6, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_WRITE_ZEROES, 10, 0, 16'hFFFF, 0, 0, 0));
    add(make_entry(0, 0, OPC_IO_WRITE_ZEROES, 2, 5000, 16'hFFFF, 0, 0, 0));
    add(make_entry(0, 0, OPC_IO_WRITE_ZEROES, 2, 5000, 16'd95, 0, 0, 0));
    add(make_entry(0, 0, OPC_IO_WRITE_ZEROES, 2, 5000, 16'd96, 0, 0, 0));
    // namespace 10 spans every 64-bit lba but one, so the sum can wrap
    add(make_entry(0, 0, OPC_IO_WRITE, 10, 64'hFFFF_FFFF_FFFF_FFFF, 1, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_WRITE, 10, 64'hFFFF_FFFF_FFFF_FFFF, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 10, 64'hFFFF_FFFF_FFFF_FFFE, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 10, 64'hFFFF_FFFF_FFFF_FFFE, 1, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 10, 64'hFFFF_FFFF_FFFF_FFFF, 16'hFFFF, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 10, 64'hFFFF_FFFF_FFFF_0000, 16'hFFFE, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 10, 64'hFFFF_FFFF_FFFF_0001, 16'hFFFE, 0, 64'h1000, 0));
    // namespace 3 ends at 2^32 blocks: carry between the halves
    add(make_entry(0, 0, OPC_IO_READ, 3, 64'h0000_0000_FFFF_FFFF, 0, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 3, 64'h0000_0000_FFFF_FFFF, 1, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 3, 64'h0000_0000_FFFF_FFF0, 16, 0, 64'h1000, 0));
    add(make_entry(0, 0, OPC_IO_READ, 3, 64'h0000_0001_0000_0000, 0, 0, 64'h1000, 0));
    // mdts exactly and one block over: 512-byte blocks, 4 KiB blocks, 32 KiB blocks
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 255, 0, 64'h10000, 64'h20000));
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 256, 0, 64'h10000, 64'h20000));
    add(make_entry(0, 0, OPC_IO_WRITE, 1, 0, 31, 0, 64'h10000, 64'h20000));
    add(make_entry(0, 0, OPC_IO_WRITE, 1, 0, 32, 0, 64'h10000, 64'h20000));
    add(make_entry(0, 0, OPC_IO_READ, 5, 0, 3, 0, 64'h10000, 64'h20000));
    add(make_entry(0, 0, OPC_IO_READ, 5, 0, 4, 0, 64'h10000, 64'h20000));
    add(make_entry(0, 0, OPC_IO_READ, 5, 0, 16'hFFFF, 0, 64'h10000, 64'h20000));
    // dataset management ranges
    m = make_entry(0, 0, OPC_IO_DSM, 2, 0, 0, 0, 64'h3000, 0);
    m.sqe.cdw10 = 32'h0000_0000;
    add(m);
    m = make_entry(0, 0, OPC_IO_DSM, 2, 0, 0, 0, 64'h3F00, 64'h8000);
    m.sqe.cdw10 = 32'h0000_00FF;
    add(m);
    m = make_entry(0, 0, OPC_IO_DSM, 2, 0, 0, 0, 64'h3F00, 64'h8010);
    m.sqe.cdw10 = 32'h0000_00FF;
    add(m);
    // order of the checks
    m = make_entry(0, 0, 8'h05, 0, 0, 0, 0, 0, 0);
    m.sqe.cdw0.fuse = 2'b11;
    add(m);
    add(make_entry(0, 0, 8'h05, 0, 0, 0, 2'b11, 0, 0));
    add(make_entry(0, 0, OPC_IO_READ, 0, 64'hFFFF_FFFF_FFFF_FFFF, 16'hFFFF, 2'b11, 0, 0));
    add(make_entry(0, 0, OPC_IO_READ, 2, 64'hFFFF_FFFF_FFFF_FFFF, 16'hFFFF, 0, 0, 0));
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 300, 2'b01, 0, sgl(8'h50, 0)));
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 3, 2'b11, 64'h2, 0));
    // sgl forms
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h00, 4096)));
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h00, 4095)));
    add(make_entry(0, 0, OPC_IO_READ, 2, 0, 7, 2'b10, 64'h1234_5001, sgl(8'h00, 8192)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h02, 4096)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h20, 48)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h30, 16)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h21, 16)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h10, 4096)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5000, sgl(8'h40, 4096)));
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b10, 64'h1234_5000, sgl(8'hF0, 4096)));
    add(make_entry(0, 0, OPC_IO_WRITE_ZEROES, 2, 0, 7, 2'b01, 0, sgl(8'hF0, 0)));
    // prp forms, 4 KiB pages (function 0) and 16 KiB pages (function 1)
    for (int f = 0; f < 2; f++) begin
      longint unsigned page;
      page = (f == 0) ? 4096 : 16384;
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 7, 0, 64'h8_0000 + 2, 0));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 7, 0, 64'h8_0000 + 1, 0));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 7, 0, 64'h8_0000, 0));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 0, 0, 64'h8_0000 + page - 512, 0));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 0, 0, 64'h8_0000 + page - 4, 64'h10_0000));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 0, 0, 64'h8_0000 + page - 4, 64'h10_0008));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 7, 0, 64'h8_0200, 64'h10_0000));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 7, 0, 64'h8_0200, 64'h10_0000 + page / 2));
      add(make_entry(f, 0, OPC_IO_WRITE, 2, 0, 16'(2 * page / 512 - 1), 0, 64'h8_0000, 64'h10_0000
          ));
      add(make_entry(
          f, 0, OPC_IO_WRITE, 2, 0, 16'(2 * page / 512 - 1), 0, 64'h8_0000, 64'h10_0000 + page));
      add(make_entry(f, 0, OPC_IO_WRITE, 2, 0, 16'(2 * page / 512), 0, 64'h8_0000, 64'h10_0010));
      add(make_entry(f, 0, OPC_IO_WRITE, 2, 0, 16'(2 * page / 512), 0, 64'h8_0000, 64'h10_0014));
      add(make_entry(f, 0, OPC_IO_WRITE, 2, 0, 16'(2 * page / 512 - 1), 0, 64'h8_0200, 64'h10_0000
          ));
      add(make_entry(
          f, 0, OPC_IO_WRITE, 2, 0, 16'(page / 512), 0, 64'h8_0000 + page / 4, 64'h10_0000));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 255, 0, 64'h8_0200, 64'h10_0FF8));
      add(make_entry(f, 0, OPC_IO_READ, 2, 0, 255, 0, 64'h8_0000, 64'h10_0FFC));
    end
    add(make_entry(1, 0, OPC_IO_READ, 2, 0, 31, 0, 64'h8_1000, 64'h10_4000));
    add(make_entry(1, 0, OPC_IO_READ, 2, 0, 31, 0, 64'h8_1000, 64'h10_1000));
    add(make_entry(3, 0, OPC_IO_READ, 2, 0, 255, 0, 64'h8_1000, 64'h10_0000));
    add(make_entry(3, 0, OPC_IO_READ, 2, 0, 255, 0, 64'h8_1000, 64'h11_0000));
  endtask

  // checks 7 to 9 and their order against the others, placement disabled then enabled
  task automatic place_check_cases();
    placement_t setting;
    hal_sqe_msg_t m;
    logic [3:0] dtypes[5] = '{4'd0, 4'd1, 4'd2, 4'd3, 4'd15};
    logic [7:0] operations[5] = '{8'h00, 8'h01, 8'h02, 8'h80, 8'hFF};
    setting = random_placement(1);
    setting.cfg.maxpids = 16'd4;
    for (int enable = 0; enable < 2; enable++) begin
      setting.cfg.enable = enable[0];
      schedule(setting);
      foreach (dtypes[i]) begin
        add(placed_write(0, OPC_IO_WRITE, 2, dtypes[i], 16'h0001));
        add(placed_write(1, OPC_IO_WRITE_ZEROES, 3, dtypes[i], 16'h0000));
        add(placed_write(0, OPC_IO_READ, 2, dtypes[i], 16'h0001));
      end
      foreach (operations[i]) begin
        add(management(0, OPC_IO_MGMT_RECV, 2, operations[i], 16'hFFFF, 32'd3));
        add(management(0, OPC_IO_MGMT_SEND, 2, operations[i], 16'd3, 32'hFFFF_FFFF));
        add(management(0, OPC_IO_MGMT_SEND, 2, operations[i], 16'd4, 32'd0));
      end
      place_order_cases();
    end
    // maxpids at both ends
    setting.cfg.maxpids = 16'd0;
    schedule(setting);
    add(management(0, OPC_IO_MGMT_SEND, 2, 8'h01, 16'd0, 32'd0));
    add(management(0, OPC_IO_MGMT_SEND, 2, 8'h00, 16'd0, 32'd0));
    setting.cfg.maxpids = 16'hFFFF;
    schedule(setting);
    add(management(0, OPC_IO_MGMT_SEND, 2, 8'h01, 16'hFFFE, 32'd0));
    add(management(0, OPC_IO_MGMT_SEND, 2, 8'h01, 16'hFFFF, 32'd0));
    // dtype bits of other commands
    m = placed_write(0, OPC_IO_FLUSH, 2, 4'd2, 16'hFFFF);
    add(m);
    m = placed_write(0, OPC_IO_DSM, 2, 4'd1, 16'hFFFF);
    add(m);
    m = make_entry(0, 1, OPC_ADM_CREATE_SQ, 0, 0, 0, 0, 64'h1000, 0);
    m.sqe.cdw12[23:20] = 4'd1;
    add(m);
    m = make_entry(0, 1, OPC_ADM_ABORT, 2, 0, 0, 0, 64'h1000, 0);
    m.sqe.cdw12[23:20] = 4'd2;
    add(m);
    m = make_entry(0, 1, OPC_IO_MGMT_RECV, 2, 0, 0, 0, 64'h1000, 0);
    add(m);
  endtask

  // the first failing check decides
  task automatic place_order_cases();
    hal_sqe_msg_t m;
    m = management(0, OPC_IO_MGMT_RECV, 2, 8'h01, 0, 32'd3);
    m.sqe.cdw0.fuse = 2'b01;
    add(m);
    add(management(0, OPC_IO_MGMT_RECV, 0, 8'h01, 0, 32'd3));
    add(management(0, OPC_IO_MGMT_SEND, 6, 8'h02, 0, 32'd3));
    add(management(2, OPC_IO_MGMT_SEND, 4, 8'h01, 16'd9, 32'd3));
    add(management(0, OPC_IO_MGMT_RECV, 17, 8'h05, 0, 32'd3));
    add(management(0, OPC_IO_MGMT_RECV, 2, 8'h01, 0, 32'd32767));
    add(management(0, OPC_IO_MGMT_RECV, 2, 8'h01, 0, 32'd32768));
    m = placed_write(0, OPC_IO_WRITE, 2, 4'd1, 0);
    m.sqe.cdw10 = 32'd5096;
    m.sqe.cdw11 = 32'd0;
    add(m);
    m = placed_write(0, OPC_IO_WRITE_ZEROES, 2, 4'd2, 0);
    m.sqe.cdw10 = 32'd5096;
    m.sqe.cdw11 = 32'd0;
    add(m);
    m = placed_write(0, OPC_IO_WRITE, 2, 4'd2, 0);
    m.sqe.cdw10 = 32'd0;
    m.sqe.cdw12[15:0] = 16'd256;
    add(m);
    for (int later = 0; later < 4; later++) begin
      m = management(0, OPC_IO_MGMT_RECV, 2, 8'h01, 0, 32'd1023 + later);
      place_break_later(m, later);
      m = management(0, OPC_IO_MGMT_SEND, 2, 8'h01, 16'd4, 0);
      place_break_later(m, later);
      m = management(0, OPC_IO_MGMT_RECV, 2, 8'h07, 0, 0);
      place_break_later(m, later);
      m = placed_write(0, OPC_IO_WRITE, 2, 4'd2, 16'h0001);
      m.sqe.cdw12[15:0] = 16'd15;
      place_break_later(m, later);
      m = placed_write(0, OPC_IO_WRITE_ZEROES, 2, 4'd3, 16'h0001);
      place_break_later(m, later);
    end
  endtask

  // the same command failing one of checks 10, 11, 12 or 13 as well
  task automatic place_break_later(hal_sqe_msg_t m, int later);
    case (later)
      0: m.sqe.cdw0.psdt = 2'b11;
      1: begin
        m.sqe.cdw0.psdt = 2'b01;
        m.sqe.dptr2 = sgl(8'h00, 4);
      end
      2: begin
        m.sqe.cdw0.psdt = 2'b01;
        m.sqe.dptr2 = sgl(8'h50, 65536);
      end
      default: m.sqe.dptr1 = 64'h4_0002;
    endcase
    add(m);
  endtask

  // transfer lengths of both operations and every operation value
  task automatic place_length_cases();
    placement_t setting;
    hal_sqe_msg_t m;
    logic [31:0] numds[14] = '{
        32'd0,
        32'd1,
        32'd1023,
        32'd1024,
        32'd2047,
        32'd32767,
        32'd32768,
        32'h3FFF_FFFF,
        32'h4000_0000,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'hFFFF_7FFF,
        32'hFFFF_FFFE,
        32'hFFFF_FFFF
    };
    logic [15:0] npids[7] = '{16'd0, 16'd1, 16'd2047, 16'd2048, 16'd4095, 16'hFFFE, 16'hFFFF};
    logic [7:0] operations[9] = '{8'h00, 8'h01, 8'h02, 8'h03, 8'h04, 8'h10, 8'h80, 8'hFE, 8'hFF};
    setting = random_placement(1);
    setting.cfg.maxpids = 16'hFFFF;
    schedule(setting);
    foreach (numds[i]) begin
      add(management(0, OPC_IO_MGMT_RECV, 2, 8'h01, 16'($urandom), numds[i]));
      add(management(1, OPC_IO_MGMT_RECV, 3, 8'h00, 16'($urandom), numds[i]));
      m = management(0, OPC_IO_MGMT_RECV, 2, 8'h01, 0, numds[i]);
      m.sqe.cdw0.psdt = 2'b01;
      m.sqe.dptr2 = sgl(8'h00, 32'(numds[i] + 1) * 4);
      add(m);
      m.sqe.dptr2 = sgl(8'h00, 32'(numds[i] + 1) * 4 - 1);
      add(m);
    end
    foreach (npids[i]) begin
      add(management(0, OPC_IO_MGMT_SEND, 2, 8'h01, npids[i], 32'($urandom)));
      add(management(1, OPC_IO_MGMT_SEND, 3, 8'h00, npids[i], 32'($urandom)));
      m = management(0, OPC_IO_MGMT_SEND, 2, 8'h01, npids[i], 0);
      m.sqe.cdw0.psdt = 2'b10;
      m.sqe.dptr2 = sgl(8'h20, 64);
      add(m);
    end
    foreach (operations[i]) begin
      add(management(0, OPC_IO_MGMT_RECV, 2, operations[i], 16'($urandom), 32'd15));
      add(management(0, OPC_IO_MGMT_SEND, 2, operations[i], 16'd7, 32'($urandom)));
    end
  endtask

  // update and status data in sgl form, placement enabled then disabled
  task automatic place_update_sgl_cases();
    placement_t setting;
    hal_sqe_msg_t m;
    logic [7:0] identifiers[6] = '{8'h00, 8'h20, 8'h30, 8'h10, 8'h01, 8'h50};
    logic [63:0] addresses[5] = '{64'h4_0000, 64'h4_0001, 64'h4_0002, 64'h4_0FFF, 64'h4_1003};
    logic [31:0] lengths[4] = '{32'd0, 32'd15, 32'd16, 32'd4096};
    logic [7:0] opcodes[2] = '{OPC_IO_MGMT_SEND, OPC_IO_MGMT_RECV};
    setting = random_placement(1);
    setting.cfg.maxpids = 16'd8;
    for (int enable = 1; enable >= 0; enable--) begin
      setting.cfg.enable = enable[0];
      schedule(setting);
      foreach (opcodes[o]) begin
        foreach (identifiers[i]) begin
          foreach (addresses[a]) begin
            foreach (lengths[l]) begin
              add(sgl_management(
                  opcodes[o], 8'h01, 16'd7, 2'b01, identifiers[i], addresses[a], lengths[l]));
            end
            add(sgl_management(opcodes[o], 8'h01, 16'd7, 2'b10, identifiers[i], addresses[a], 32'd16
                ));
            add(sgl_management(opcodes[o], 8'h00, 16'd7, 2'b01, identifiers[i], addresses[a], 32'd0
                ));
          end
        end
        // prp form is checked by the prp offsets only
        foreach (addresses[a]) begin
          add(sgl_management(opcodes[o], 8'h01, 16'd7, 2'b00, 8'h00, addresses[a], 32'd0));
        end
      end
      // earlier checks decide over an odd block or a segment
      m = sgl_management(OPC_IO_MGMT_SEND, 8'h01, 16'd7, 2'b01, 8'h00, 64'h4_0001, 32'd16);
      m.sqe.nsid = 32'd0;
      add(m);
      m.sqe.nsid  = 32'd6;
      m.sqe.dptr2 = sgl(8'h20, 32'd16);
      add(m);
      add(sgl_management(OPC_IO_MGMT_SEND, 8'h01, 16'd8, 2'b01, 8'h00, 64'h4_0001, 32'd18));
      add(sgl_management(OPC_IO_MGMT_SEND, 8'h01, 16'd8, 2'b01, 8'h20, 64'h4_0000, 32'd18));
      add(sgl_management(OPC_IO_MGMT_SEND, 8'h02, 16'd7, 2'b01, 8'h00, 64'h4_0001, 32'd16));
      add(sgl_management(OPC_IO_MGMT_SEND, 8'h01, 16'd7, 2'b11, 8'h30, 64'h4_0001, 32'd16));
    end
    // other commands keep odd data blocks
    add(make_entry(0, 0, OPC_IO_WRITE, 2, 0, 7, 2'b01, 64'h1234_5001, sgl(8'h00, 4096)));
    add(make_entry(0, 0, OPC_IO_DSM, 2, 0, 0, 2'b10, 64'h1234_5003, sgl(8'h00, 16)));
  endtask

  function automatic hal_sqe_msg_t sgl_management(
      logic [7:0] opcode, logic [7:0] mo, logic [15:0] count, logic [1:0] psdt,
      logic [7:0] identifier, logic [63:0] address, logic [31:0] length);
    hal_sqe_msg_t message;
    // a status read of 16 bytes, as long as an update of 8 identifiers
    message = management(0, opcode, 2, mo, count, 32'd3);
    message.sqe.cdw0.psdt = psdt;
    message.sqe.dptr1 = address;
    message.sqe.dptr2 = sgl(identifier, length);
    return message;
  endfunction

  // every reclaim group format, group count and handle count
  task automatic place_shape_cases();
    placement_t setting;
    for (int rgif = 0; rgif <= 13; rgif++) begin
      for (int nrg = 1; nrg <= 4 && nrg <= (1 << rgif); nrg++) begin
        setting = random_placement(1);
        setting.cfg.rgif = RGIF_W'(rgif);
        setting.cfg.nrg = NRG_W'(nrg);
        for (int n = 0; n < NUM_NS; n++) begin
          setting.rows[n].nph = NPH_W'((n + rgif + nrg) % 8 + 1);
        end
        schedule(setting);
        for (int nsid = 1; nsid <= NUM_NS; nsid++) begin
          if (cfg.ns[nsid-1].valid) begin
            place_shape_pids(nsid);
          end
        end
      end
    end
  endtask

  task automatic place_shape_pids(int nsid);
    int unsigned handles;
    int unsigned groups;
    int unsigned nph;
    int unsigned nrg;
    handles = 1 << (16 - plan.cfg.rgif);
    groups = 1 << plan.cfg.rgif;
    nph = plan.rows[nsid-1].nph;
    nrg = plan.cfg.nrg;
    add(placed_write(0, OPC_IO_WRITE, nsid, 4'd2, make_pid(nrg - 1, nph - 1)));
    add(placed_write(0, OPC_IO_WRITE_ZEROES, nsid, 4'd2, make_pid($urandom % nrg, $urandom % nph)));
    add(placed_write(0, OPC_IO_WRITE, nsid, 4'd0, 16'($urandom)));
    if (nph < handles) begin
      add(placed_write(0, OPC_IO_WRITE, nsid, 4'd2, make_pid(0, nph)));
      add(placed_write(0, OPC_IO_WRITE_ZEROES, nsid, 4'd2, make_pid(nrg - 1, handles - 1)));
    end
    if (handles / 2 >= nph) begin
      add(placed_write(0, OPC_IO_WRITE, nsid, 4'd2, make_pid(0, handles / 2)));
    end
    if (nrg < groups) begin
      add(placed_write(0, OPC_IO_WRITE, nsid, 4'd2, make_pid(nrg, 0)));
      add(placed_write(
          0,
          OPC_IO_WRITE,
          nsid,
          4'd2,
          make_pid(
              groups / 2 >= nrg ? groups / 2 : groups - 1, nph - 1)
          ));
    end
    add(management(0, OPC_IO_MGMT_RECV, nsid, 8'h01, 0, 32'($urandom % 64)));
  endtask

  // configuration changes between and right after entries
  task automatic place_change_cases(int count);
    for (int i = 0; i < count; i++) begin
      placement_t setting;
      int nsid;
      setting = random_placement(chance(85));
      if (chance(50)) begin
        setting.cfg = plan.cfg;
      end
      schedule(setting);
      nsid = 1 + $urandom % 4;
      repeat (1 + $urandom % 3) begin
        case ($urandom % 3)
          0: add(placed_write(0, OPC_IO_WRITE, nsid, 4'd2, random_pid(nsid)));
          1: add(placed_write(0, OPC_IO_WRITE_ZEROES, nsid, 4'd0, 16'($urandom)));
          default: add(management(0, OPC_IO_MGMT_RECV, nsid, 8'h01, 0, 32'($urandom % 64)));
        endcase
      end
    end
  endtask

  // placed writes, status and update commands mixed with the other commands
  task automatic place_random_cases(int count, int change_percent, bit writes_only);
    for (int i = 0; i < count; i++) begin
      hal_sqe_msg_t m;
      logic [31:0] nsid;
      int fn;
      if (chance(change_percent)) begin
        schedule(random_placement(chance(80)));
      end
      fn   = $urandom % NUM_FN;
      nsid = writes_only ? usable_nsid(fn) : chance(95) ? 1 + $urandom % NUM_NS : $urandom % 20;
      case (writes_only ? 0 : $urandom % 6)
        0, 1: begin
          m = placed_write(
              fn,
              chance(
                  60
              ) ? OPC_IO_WRITE : OPC_IO_WRITE_ZEROES,
              nsid,
              writes_only || chance(
                  60
              ) ? 4'd2 : chance(
                  75
              ) ? 4'd0 : 4'($urandom),
              random_pid(
                  nsid)
          );
        end
        2:
        m = management(fn, OPC_IO_MGMT_RECV, nsid, random_operation(), 16'($urandom),
                       random_numd());
        3: m = management(fn, OPC_IO_MGMT_SEND, nsid, random_operation(), random_npid(), $urandom);
        default: begin
          random_cases(1);
          continue;
        end
      endcase
      if (!writes_only) begin
        random_pointers(m);
      end
      add(m);
    end
  endtask

  function automatic int usable_nsid(int fn);
    int nsid;
    do begin
      nsid = 1 + $urandom % NUM_NS;
    end while (!cfg.ns[nsid-1].valid || !cfg.attach[fn][nsid-1]);
    return nsid;
  endfunction

  function automatic logic [7:0] random_operation();
    return chance(20) ? 8'h00 : chance(85) ? 8'h01 : 8'($urandom);
  endfunction

  function automatic logic [31:0] random_numd();
    case ($urandom % 5)
      0: return 32'($urandom_range(32767, 32760));
      1: return 32'($urandom_range(32775, 32768));
      2: return $urandom;
      default: return 32'($urandom % 2048);
    endcase
  endfunction

  function automatic logic [15:0] random_npid();
    int unsigned maxpids;
    maxpids = plan.cfg.maxpids;
    case ($urandom % 4)
      0: return 16'(maxpids);
      1: return 16'(maxpids - 1);
      2: return 16'($urandom);
      default: return 16'($urandom % (maxpids + 1));
    endcase
  endfunction

  task automatic random_pointers(ref hal_sqe_msg_t m);
    m.sqe.dptr1 = random_pointer();
    m.sqe.dptr2 = random_pointer();
    if (chance(80)) begin
      m.sqe.dptr1[1:0] = 2'b00;
    end
    if (chance(20)) begin
      m.sqe.cdw0.psdt = 2'($urandom);
      m.sqe.dptr2 = sgl(chance(50) ? 8'h00 : 8'h20, 32'(($urandom % 80) * 512));
    end
    if (chance(2)) begin
      m.sqe.cdw0.fuse = 2'($urandom);
    end
  endtask

  function automatic logic [63:0] random_pointer();
    logic [63:0] value;
    value = {$urandom, $urandom};
    case ($urandom % 6)
      0: value[11:0] = '0;
      1: value[15:0] = '0;
      2: value[1:0] = '0;
      3: value[2:0] = '0;
      4: value = 64'($urandom % 64) * 64'd512;
      default: ;
    endcase
    return value;
  endfunction

  task automatic random_cases(int count);
    for (int i = 0; i < count; i++) begin
      hal_sqe_msg_t m;
      logic [7:0] opcode;
      logic [31:0] nsid;
      logic [63:0] slba;
      logic [15:0] nlb;
      logic [1:0] psdt;
      logic [63:0] dptr2;
      int fn;
      fn = $urandom % NUM_FN;
      case ($urandom % 8)
        0: opcode = 8'($urandom);
        1: opcode = OPC_IO_FLUSH;
        2: opcode = OPC_IO_WRITE_ZEROES;
        3: opcode = OPC_IO_DSM;
        4, 5: opcode = OPC_IO_READ;
        default: opcode = OPC_IO_WRITE;
      endcase
      case ($urandom % 40)
        0: nsid = 0;
        1: nsid = 17 + $urandom % 4;
        2, 3: nsid = 32'hFFFF_FFFF;
        4: nsid = $urandom;
        default: nsid = 1 + $urandom % NUM_NS;
      endcase
      nlb = chance(80) ? 16'($urandom % 64) : 16'($urandom);
      if (nsid >= 1 && nsid <= NUM_NS && chance(30)) begin
        slba = cfg.ns[nsid-1].nsze - 64'(nlb) - 64'($urandom % 3);
      end else begin
        slba = chance(50) ? 64'($urandom % 8192) : {$urandom, $urandom};
      end
      psdt = chance(75) ? 2'b00 : 2'($urandom);
      if (psdt != 2'b00 && chance(80)) begin
        logic [7:0] identifier;
        case ($urandom % 4)
          0: identifier = 8'h00;
          1: identifier = 8'h20;
          2: identifier = 8'h30;
          default: identifier = 8'($urandom);
        endcase
        dptr2 = sgl(identifier, chance(50) ? 32'(($urandom % 80) * 512) : $urandom);
      end else begin
        dptr2 = random_pointer();
      end
      m = make_entry(fn, chance(15), opcode, nsid, slba, nlb, psdt, random_pointer(), dptr2);
      if (chance(80)) begin
        m.sqe.dptr1[1:0] = 2'b00;
      end
      if (chance(4)) begin
        m.sqe.cdw0.fuse = 2'($urandom);
      end
      if (opcode == OPC_IO_DSM) begin
        m.sqe.cdw10 = $urandom;
      end
      add(m);
    end
  endtask


  // prinfo, ilbrt, lbat and lbatm of an i/o command
  function automatic hal_sqe_msg_t with_pi(hal_sqe_msg_t m, logic [3:0] prinfo, logic [31:0] ilbrt,
                                           logic [63:0] mptr);
    hal_sqe_msg_t result;
    result = m;
    result.sqe.cdw12[29:26] = prinfo;
    result.sqe.cdw14 = ilbrt;
    result.sqe.mptr = mptr;
    return result;
  endfunction

  function automatic hal_sqe_msg_t pi_entry(int fn, logic [7:0] opcode, logic [31:0] nsid,
                                            logic [63:0] slba, logic [15:0] nlb, logic [1:0] psdt,
                                            logic [63:0] dptr2, logic [3:0] prinfo,
                                            logic [31:0] ilbrt, logic [63:0] mptr);
    hal_sqe_msg_t m;
    m = make_entry(fn, 0, opcode, nsid, slba, nlb, psdt, 64'h4_0000, dptr2);
    return with_pi(m, prinfo, ilbrt, mptr);
  endfunction

  // checks 17 to 19, their order, the context fields and the walk route of sgl metadata
  task automatic pi_cases();
    logic [7:0] opcodes[3] = '{OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES};
    logic [63:0] block;
    logic [63:0] segment;
    block   = sgl(8'h00, 32'd4096);
    segment = sgl(8'h30, 32'd32);
    foreach (opcodes[i]) begin
      // check 17: contiguous metadata is dword aligned (nsid 4 has metadata, no protection)
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b00, 64'h8_0000, 4'h0, 0, 64'h9_0004));
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b00, 64'h8_0000, 4'h0, 0, 64'h9_0002));
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b00, 64'h8_0000, 4'h0, 0, 64'h9_0001));
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b01, block, 4'h0, 0, 64'h9_0003));
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b01, block, 4'h0, 0, 64'h9_0008));
      // check 18: an sgl metadata descriptor is 16-byte aligned
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b10, block, 4'h0, 0, 64'h9_0008));
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b10, block, 4'h0, 0, 64'h9_0010));
      add(pi_entry(0, opcodes[i], 4, 0, 0, 2'b10, block, 4'h0, 0, 64'h9_0004));
      add(pi_entry(0, opcodes[i], 4, 0, 1, 2'b10, segment, 4'h0, 0, 64'h9_0020));
      add(pi_entry(0, opcodes[i], 4, 0, 1, 2'b10, segment, 4'h0, 0, 64'h9_0021));
      // pract on a protected namespace moves no metadata, so mptr is not checked
      add(pi_entry(0, opcodes[i], 2, 5, 0, 2'b00, 64'h8_0000, 4'h8, 5, 64'h9_0001));
      add(pi_entry(0, opcodes[i], 2, 5, 0, 2'b10, block, 4'h8, 5, 64'h9_0004));
      add(pi_entry(0, opcodes[i], 2, 5, 0, 2'b10, block, 4'h0, 5, 64'h9_0040));
      add(pi_entry(0, opcodes[i], 7, 5, 0, 2'b10, block, 4'h7, 5, 64'h9_0040));
      // pract is ignored without protection
      add(pi_entry(0, opcodes[i], 4, 5, 0, 2'b00, 64'h8_0000, 4'hF, 9, 64'h9_0001));
      add(pi_entry(0, opcodes[i], 1, 5, 0, 2'b10, block, 4'hF, 9, 64'h9_0001));
      // check 19: type 1 with the reference tag check needs ilbrt equal to slba bits 31:0
      add(pi_entry(0, opcodes[i], 2, 64'h123, 0, 2'b00, 64'h8_0000, 4'h1, 32'h123, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 2, 64'h123, 0, 2'b00, 64'h8_0000, 4'h1, 32'h124, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 2, 64'h123, 0, 2'b00, 64'h8_0000, 4'h9, 32'h124, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 2, 64'h123, 0, 2'b00, 64'h8_0000, 4'h6, 32'h124, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 8, 64'h1_0000_0123, 0, 2'b00, 64'h8_0000, 4'h1, 32'h123,
                   64'h9_0000));
      add(pi_entry(0, opcodes[i], 8, 64'h1_0000_0123, 0, 2'b00, 64'h8_0000, 4'h1, 32'h1_0123,
                   64'h9_0000));
      // types 2 and 3 and no protection do not compare ilbrt
      add(pi_entry(0, opcodes[i], 7, 64'h40, 0, 2'b00, 64'h8_0000, 4'h7, 32'h99, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 3, 64'h40, 0, 2'b00, 64'h8_0000, 4'h7, 32'h99, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 4, 64'h40, 0, 2'b00, 64'h8_0000, 4'h7, 32'h99, 64'h9_0000));
      add(pi_entry(0, opcodes[i], 1, 64'h40, 0, 2'b00, 64'h8_0000, 4'h7, 32'h99, 64'h9_0000));
      // order: 17 before 19, and earlier checks before both
      add(pi_entry(0, opcodes[i], 2, 64'h40, 0, 2'b00, 64'h8_0000, 4'h1, 32'h41, 64'h9_0002));
      add(pi_entry(0, opcodes[i], 2, 64'h40, 0, 2'b10, block, 4'h1, 32'h41, 64'h9_0008));
      add(pi_entry(0, opcodes[i], 2, 64'h40, 0, 2'b01, sgl(8'h00, 32'd16), 4'h1, 32'h41,
                   64'h9_0002));
      add(pi_entry(0, opcodes[i], 2, 64'h40, 0, 2'b10, sgl(8'h50, 32'd512), 4'h1, 32'h41,
                   64'h9_0002));
      add(pi_entry(0, opcodes[i], 2, 64'hFFFF_FFFF, 0, 2'b00, 64'h8_0000, 4'h1, 32'h41,
                   64'h9_0002));
      add(pi_entry(0, opcodes[i], 2, 64'h40, 0, 2'b11, 64'h8_0000, 4'h1, 32'h41, 64'h9_0002));
      add(pi_entry(0, opcodes[i], 32'h20, 64'h40, 0, 2'b00, 64'h8_0000, 4'h1, 32'h41,
                   64'h9_0002));
    end
    // the prp offset check (13) comes before the metadata pointer check (17)
    begin
      hal_sqe_msg_t m;
      m = pi_entry(0, OPC_IO_READ, 4, 0, 0, 2'b00, 64'h8_0000, 4'h0, 0, 64'h9_0002);
      m.sqe.dptr1 = 64'h4_0002;
      add(m);
    end
    // fields reach the context for every i/o command, protection rows only for read, write
    // and write zeroes
    add(pi_entry(3, OPC_IO_FLUSH, 2, 0, 0, 2'b00, 0, 4'hF, 32'h1, 64'h9_0001));
    add(pi_entry(3, OPC_IO_DSM, 2, 0, 0, 2'b00, 0, 4'hF, 32'h1, 64'h9_0001));
    add(pi_entry(3, OPC_IO_DSM, 2, 0, 0, 2'b10, block, 4'hF, 32'h1, 64'h9_0001));
    add(make_entry(3, 1, OPC_IO_READ, 2, 0, 0, 0, 64'h8_0000, 0));
    add(make_entry(3, 1, OPC_IO_WRITE, 2, 0, 0, 0, 64'h8_0000, 0));
  endtask

  // random entries on namespaces with and without metadata and protection
  task automatic pi_random_cases(int count);
    int start;
    start = stimulus.size();
    random_cases(count);
    for (int i = start; i < stimulus.size(); i++) begin
      hal_sqe_msg_t m;
      logic [31:0] ilbrt;
      logic [63:0] mptr;
      m = stimulus[i];
      ilbrt = chance(60) ? m.sqe.cdw10 : $urandom;
      mptr = {$urandom, $urandom};
      case ($urandom % 4)
        0: mptr[3:0] = '0;
        1: mptr[1:0] = '0;
        default: ;
      endcase
      if (chance(30) && m.sqe.cdw0.psdt != 2'b00) begin
        m.sqe.cdw0.psdt = 2'b10;
      end
      stimulus[i] = with_pi(m, 4'($urandom), ilbrt, mptr);
    end
  endtask

  // drivers
  task automatic drive();
    while (stimulus.size() != 0) begin
      @(negedge clk);
      if (!sqe_valid && chance(sqe_percent)) begin
        if (changes.exists(offered)) begin
          apply_placement(changes[offered]);
        end
        sqe = stimulus.pop_front();
        sqe_valid = 1'b1;
        offered++;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      tag_valid   <= chance(tag_percent);
      cpl_ready   <= chance(ready_percent);
      disp_ready  <= chance(ready_percent);
      walk_ready  <= chance(ready_percent);
      admin_ready <= chance(ready_percent);
    end
  end

  // monitors
  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // the prediction with the fdp copy left out where the model leaves it open
  function automatic hal_ctx_t expected_ctx(expect_t expected, tag_t route_tag);
    hal_ctx_t prediction;
    prediction = expected.ctx;
    if (!expected.fdp_checked) begin
      prediction.be.fdp = written[route_tag].be.fdp;
    end
    return prediction;
  endfunction

  function automatic bit outcome_matches(expect_t expected, expect_route_e route, tag_t route_tag,
                                         hal_status_t status);
    return route == expected.route && written[route_tag] === expected_ctx(expected, route_tag) &&
        (route != EXPECT_CPL || status === expected.status) &&
        event_seen[route_tag] == expected.pid_event &&
        (!expected.pid_event || event_data[route_tag] === expected.pid_event_data);
  endfunction

  function automatic void report_mismatch(hal_sqe_msg_t message, expect_t expected,
                                          expect_route_e route, tag_t route_tag,
                                          hal_status_t status);
    if (route != expected.route) begin
      fail($sformatf(
           "entry opc %h nsid %h psdt %0d sq %0d: route %s, expected %s",
           message.sqe.cdw0.opc,
           message.sqe.nsid,
           message.sqe.cdw0.psdt,
           message.sq,
           route.name(),
           expected.route.name()
           ));
    end
    if (written[route_tag] !== expected_ctx(expected, route_tag)) begin
      fail($sformatf(
           "tag %0d context %p, expected %p",
           route_tag,
           written[route_tag],
           expected_ctx(
               expected, route_tag
           )
           ));
    end
    if (route == EXPECT_CPL && status !== expected.status) begin
      fail($sformatf(
           "entry opc %h nsid %h: status %h, expected %h",
           message.sqe.cdw0.opc,
           message.sqe.nsid,
           status,
           expected.status
           ));
    end
    if (event_seen[route_tag] != expected.pid_event ||
        (expected.pid_event && event_data[route_tag] !== expected.pid_event_data)) begin
      fail($sformatf(
           "tag %0d event %0d %p, expected %0d %p",
           route_tag,
           event_seen[route_tag],
           event_data[route_tag],
           expected.pid_event,
           expected.pid_event_data
           ));
    end
  endfunction

  // any one configuration seen between the entry's acceptance and its context write may decide
  function automatic void check_route(expect_route_e route, tag_t route_tag, hal_status_t status,
                                      fn_t fn, hal_sqe_t admin_sqe);
    hal_sqe_msg_t message;
    tag_t expected_tag;
    int first_version;
    expect_t expected;
    bit matched;
    if (accepted.size() == 0) begin
      fail("route without an accepted entry");
      return;
    end
    message = accepted.pop_front();
    expected_tag = accepted_tags.pop_front();
    first_version = accepted_versions.pop_front();
    checked++;
    if (route_tag != expected_tag) begin
      fail($sformatf("route tag %0d, expected %0d", route_tag, expected_tag));
    end
    if (written_cycle[route_tag] < 0 || written_cycle[route_tag] >= cycle) begin
      fail($sformatf("tag %0d routed without an earlier context write", route_tag));
      return;
    end
    matched = 0;
    for (int v = written_version[route_tag]; v >= first_version && !matched; v--) begin
      expected = predict(message, history[v]);
      matched  = outcome_matches(expected, route, route_tag, status);
    end
    if (!matched) begin
      expected = predict(message, history[first_version]);
      report_mismatch(message, expected, route, route_tag, status);
    end
    written_cycle[route_tag] = -1;
    route_count[route]++;
    status_count[expected.status.sc]++;
    form_count[expected.ctx.data.form]++;
    if (expected.ctx.be.place.valid) begin
      place_count[expected.ctx.be.place.host_pid]++;
    end
    if (expected.pid_event) begin
      place_count[2]++;
    end
    if ((route == EXPECT_DISP || route == EXPECT_WALK || route == EXPECT_ADMIN) &&
        fn != message.fn) begin
      fail("route function differs from the entry");
    end
    if (route == EXPECT_ADMIN && admin_sqe !== message.sqe) begin
      fail("admin entry differs from the fetched entry");
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (sqe_valid && sqe_ready) begin
        if (!(tag_valid && tag_ready)) begin
          fail("entry accepted without a tag");
        end
        accepted.push_back(sqe);
        accepted_tags.push_back(tag);
        accepted_versions.push_back(history.size() - 1);
        if (accepts == 0) begin
          first_accept_cycle = cycle;
        end else if (cycle - last_accept_cycle > longint'(max_accept_gap)) begin
          max_accept_gap = int'(cycle - last_accept_cycle);
        end
        last_accept_cycle = cycle;
        accepts++;
        sqe_valid <= 1'b0;
      end else if (tag_valid && tag_ready) begin
        fail("tag popped without an entry");
      end
      if (tag_valid && tag_ready) begin
        next_tag <= next_tag + 1'b1;
      end
      if (ctx_wr_valid) begin
        written[ctx_wr_tag] = ctx_wr;
        written_cycle[ctx_wr_tag] = cycle;
        written_version[ctx_wr_tag] = history.size() - 1;
        event_seen[ctx_wr_tag] = fdp_evt_valid;
        event_data[ctx_wr_tag] = fdp_evt;
      end else if (fdp_evt_valid) begin
        fail("placement event without a context write");
      end
      if (cpl_valid && cpl_ready) begin
        if (cpl.dw0 != 0) begin
          fail("error completion with nonzero dw0");
        end
        check_route(EXPECT_CPL, cpl.tag, cpl.status, '0, '0);
      end
      if (disp_valid && disp_ready) begin
        check_route(EXPECT_DISP, disp.tag, '0, disp.fn, '0);
      end
      if (walk_valid && walk_ready) begin
        check_route(EXPECT_WALK, walk.tag, '0, walk.fn, '0);
      end
      if (admin_valid && admin_ready) begin
        check_route(EXPECT_ADMIN, admin.tag, '0, admin.fn, admin.sqe);
      end
    end
  end

  assign tag = next_tag;

  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "directed";
    end
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    cycle = 0;
    accepts = 0;
    max_accept_gap = 0;
    next_tag = '0;
    offered = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      written_cycle[t] = -1;
    end
    rst_n = 1'b0;
    sqe_valid = 1'b0;
    sqe = '0;
    tag_valid = 1'b0;
    cpl_ready = 1'b0;
    disp_ready = 1'b0;
    walk_ready = 1'b0;
    admin_ready = 1'b0;
    setup_config();
    case (test)
      "directed": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        directed_cases();
      end
      "random": begin
        sqe_percent   = 70;
        tag_percent   = 85;
        ready_percent = 60;
        random_cases(6000);
      end
      "throughput": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        random_cases(1000);
      end
      "place_directed": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        place_check_cases();
        place_length_cases();
        place_shape_cases();
      end
      "place_update_sgl": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        place_update_sgl_cases();
      end
      "place_change": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 50;
        place_change_cases(800);
      end
      "place_random": begin
        sqe_percent   = 70;
        tag_percent   = 85;
        ready_percent = 60;
        schedule(random_placement(1));
        place_random_cases(6000, 2, 0);
      end
      "pi_directed": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        pi_cases();
      end
      "pi_random": begin
        sqe_percent   = 70;
        tag_percent   = 85;
        ready_percent = 60;
        pi_random_cases(6000);
      end
      "pi_rate": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        pi_random_cases(1000);
      end
      "place_rate": begin
        sqe_percent   = 100;
        tag_percent   = 100;
        ready_percent = 100;
        schedule(random_placement(1));
        place_random_cases(1000, 0, 1);
      end
      default: begin
        $fatal(1, "unknown test %s", test);
      end
    endcase
    total = stimulus.size();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drive();
    wait (checked == total || cycle > WatchdogCycles);
    repeat (5) @(posedge clk);
    if (cycle > WatchdogCycles) begin
      fail($sformatf("watchdog: %0d of %0d entries routed", checked, total));
    end
    if (sqe_valid || accepted.size() != 0) begin
      fail("entries left in flight");
    end
    if (test == "throughput" || test == "place_rate" || test == "pi_rate") begin
      $display("throughput: %0d entries in %0d cycles, largest gap %0d", accepts,
               last_accept_cycle - first_accept_cycle + 1, max_accept_gap);
      if (max_accept_gap > 2) begin
        fail("decode accepted slower than one entry every 2 cycles");
      end
    end
    $display("routes: cpl %0d, dispatch %0d, walk %0d, admin %0d", route_count[EXPECT_CPL],
             route_count[EXPECT_DISP], route_count[EXPECT_WALK], route_count[EXPECT_ADMIN]);
    $display("forms: none %0d, prp1 %0d, prp2 %0d, list %0d, sgl block %0d, sgl walk %0d",
             form_count[FORM_NONE], form_count[FORM_PRP1], form_count[FORM_PRP2_PAGE],
             form_count[FORM_PRP_LIST], form_count[FORM_SGL_BLOCK], form_count[FORM_SGL_WALK]);
    $display(
        "statuses: ok %0d, opcode %0d, field %0d, namespace %0d, lba %0d, prp %0d, sgl %0d/%0d, pi %0d",
        status_count[0], status_count[1], status_count[2], status_count['h0B], status_count['h80],
        status_count['h13], status_count['h0F], status_count['h11], status_count['h81]);
    $display("placement: fdp disabled %0d, default handle %0d, host identifier %0d, events %0d",
             status_count['h29], place_count[0], place_count[1], place_count[2]);
    if (errors == 0 && checked == total) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d of %0d checked", errors, checked, total);
    end
    $finish;
  end

endmodule
