package decode_model_pkg;
  import hal_pkg::*;

  typedef enum int {
    EXPECT_CPL,
    EXPECT_DISP,
    EXPECT_WALK,
    EXPECT_ADMIN
  } expect_route_e;

  typedef struct {
    expect_route_e route;
    hal_status_t status;
    hal_ctx_t ctx;
    bit fdp_checked;
    bit pid_event;
    hal_fdp_event_t pid_event_data;
  } expect_t;

  typedef struct {
    hal_ns_t ns[NUM_NS];
    bit attach[NUM_FN][NUM_NS];
    int unsigned mps[NUM_FN];
    hal_fdp_cfg_t fdp;
    hal_fdp_row_t rows[NUM_NS];
  } config_t;

  typedef struct {
    bit valid;
    int unsigned group;
    int unsigned handle;
  } pid_split_t;

  // a placement identifier split by the reclaim group identifier format
  function automatic pid_split_t split_pid(int unsigned pid, config_t cfg, int unsigned ns);
    pid_split_t  result;
    int unsigned handles;
    handles = 1 << (16 - int'(cfg.fdp.rgif));
    result.group = pid / handles;
    result.handle = pid % handles;
    result.valid = result.group < int'(cfg.fdp.nrg) && result.handle < int'(cfg.rows[ns].nph);
    return result;
  endfunction

  function automatic hal_status_t generic(logic [7:0] sc);
    hal_status_t status;
    status = '0;
    status.sct = SCT_GENERIC;
    status.sc = sc;
    status.dnr = sc != SC_SUCCESS && sc != SC_DATA_TRANSFER_ERROR;
    return status;
  endfunction

  // reference decode, written from the command checks in plain integer arithmetic
  function automatic expect_t predict(hal_sqe_msg_t message, config_t cfg);
    expect_t result;
    hal_sqe_t sqe;
    bit admin;
    bit failed;
    logic [7:0] sc;
    logic [7:0] opcode;
    bit read;
    bit write;
    bit zeroes;
    bit dsm;
    bit flush;
    bit recv;
    bit send;
    bit has_data;
    int unsigned mo;
    int unsigned dtype;
    longint unsigned numd;
    longint unsigned npid;
    bit enabled;
    longint unsigned length;
    hal_form_e form;
    hal_dir_e dir;
    int unsigned nsid;
    bit status_specific;
    bit meta_host;
    bit meta_walk;
    hal_ctx_pi_t pi;

    sqe = message.sqe;
    opcode = sqe.cdw0.opc;
    admin = message.sq >= 256;
    read = opcode == 8'h02;
    write = opcode == 8'h01;
    zeroes = opcode == 8'h08;
    dsm = opcode == 8'h09;
    flush = opcode == 8'h00;
    recv = opcode == 8'h12;
    send = opcode == 8'h1D;
    mo = sqe.cdw10[7:0];
    dtype = sqe.cdw12[23:20];
    numd = longint'(sqe.cdw11);
    npid = longint'(sqe.cdw10[31:16]);
    enabled = cfg.fdp.enable;
    has_data = read || write || dsm || ((recv || send) && mo == 1);
    nsid = sqe.nsid;
    failed = 0;
    sc = 8'h00;
    length = 0;
    form = FORM_NONE;
    dir = DIR_NONE;
    status_specific = 0;
    meta_host = 0;
    meta_walk = 0;
    pi = '0;

    // hal_admin makes checks 1 and 2 of admin commands
    if (admin) begin
      form = FORM_PRP1;
    end else if (sqe.cdw0.fuse != 0) begin
      failed = 1;
      sc = 8'h02;
    end else if (!(read || write || zeroes || dsm || flush || recv || send)) begin
      failed = 1;
      sc = 8'h01;
    end else if (!(flush && nsid == 32'hFFFF_FFFF) &&
                 (nsid == 0 || nsid > NUM_NS || !cfg.ns[nsid-1].valid ||
                  !cfg.attach[message.fn][nsid-1])) begin
      failed = 1;
      sc = 8'h0B;
    end else begin
      logic [127:0] last_plus_one;
      logic [63:0] slba;
      int unsigned nlb;
      slba = {sqe.cdw11, sqe.cdw10};
      nlb = 32'(sqe.cdw12[15:0]);
      last_plus_one = 128'(slba) + 128'(nlb) + 128'd1;
      if (read || write) begin
        length = 64'(nlb + 1) << cfg.ns[nsid-1].lbads;
      end else if (dsm) begin
        length = (longint'(sqe.cdw10[7:0]) + 1) * 16;
      end else if (recv && mo == 1) begin
        length = (numd + 1) * 4;
      end else if (send && mo == 1) begin
        length = (npid + 1) * 2;
      end
      if ((read || write || zeroes) && last_plus_one > 128'(cfg.ns[nsid-1].nsze)) begin
        failed = 1;
        sc = 8'h80;
      end else if (length > 131072) begin
        failed = 1;
        sc = 8'h02;
      end else if (((write || zeroes) && !(dtype == 0 || (dtype == 2 && enabled))) ||
                   ((recv || send) && mo > 1)) begin
        failed = 1;
        sc = 8'h02;
      end else if ((recv || send) && mo == 1 && !enabled) begin
        failed = 1;
        sc = 8'h29;
      end else if (send && mo == 1 && npid + 1 > longint'(cfg.fdp.maxpids)) begin
        failed = 1;
        sc = 8'h02;
      end else if (sqe.cdw0.psdt == 2'b11) begin
        failed = 1;
        sc = 8'h02;
      end else if (has_data && sqe.cdw0.psdt != 0) begin
        logic [7:0] identifier;
        longint unsigned sgl_length;
        identifier = sqe.dptr2[63:56];
        sgl_length = 64'(sqe.dptr2[31:0]);
        if (identifier == 8'h00) begin
          if (sgl_length >= length) begin
            form = FORM_SGL_BLOCK;
          end else begin
            failed = 1;
            sc = 8'h0F;
          end
        end else if (identifier == 8'h20 || identifier == 8'h30) begin
          form = FORM_SGL_WALK;
        end else begin
          failed = 1;
          sc = 8'h11;
        end
      end else if (has_data) begin
        longint unsigned page;
        longint unsigned first;
        longint unsigned rest;
        page  = 64'd4096 << cfg.mps[message.fn];
        first = page - (sqe.dptr1 % page);
        if (first > length) begin
          first = length;
        end
        rest = length - first;
        if (sqe.dptr1 % 4 != 0) begin
          failed = 1;
          sc = 8'h13;
        end else if (rest == 0) begin
          form = FORM_PRP1;
        end else if (rest <= page) begin
          if (sqe.dptr2 % page != 0) begin
            failed = 1;
            sc = 8'h13;
          end else begin
            form = FORM_PRP2_PAGE;
          end
        end else if (sqe.dptr2 % 8 != 0) begin
          failed = 1;
          sc = 8'h13;
        end else begin
          form = FORM_PRP_LIST;
        end
      end
      // an update in sgl form takes one data block at an even address, after the pointer checks
      if (!failed && send && mo == 1 && sqe.cdw0.psdt != 0 &&
          (sqe.dptr2[63:56] != 8'h00 || sqe.dptr1 % 2 != 0)) begin
        failed = 1;
        sc = 8'h02;
      end
      // metadata pointer and protection information, checks 17 to 19
      if (read || write || zeroes) begin
        hal_ns_t row;
        bit pract;
        bit check_ref;
        row = cfg.ns[nsid-1];
        pract = sqe.cdw12[29];
        check_ref = sqe.cdw12[26];
        meta_host = (read || write) && row.meta && !(row.pi_type != PI_NONE && pract);
        meta_walk = meta_host && sqe.cdw0.psdt == 2'b10;
        pi.meta = row.meta;
        pi.meta_host = meta_host;
        pi.pi_type = row.pi_type;
        pi.lbads = row.lbads;
        pi.mptr = meta_host ? sqe.mptr : 64'd0;
        if (!failed) begin
          if (meta_host && sqe.cdw0.psdt != 2'b10 && sqe.mptr % 4 != 0) begin
            failed = 1;
            sc = 8'h02;
          end else if (meta_host && sqe.cdw0.psdt == 2'b10 && sqe.mptr % 16 != 0) begin
            failed = 1;
            sc = 8'h02;
          end else if (row.pi_type == PI_TYPE1 && check_ref && sqe.cdw14 != slba[31:0]) begin
            failed = 1;
            sc = 8'h81;
            status_specific = 1;
          end
        end
      end
      if (read || (recv && mo == 1)) begin
        dir = DIR_D2H;
      end else if (write || dsm || (send && mo == 1)) begin
        dir = DIR_H2D;
      end
    end

    if (failed) begin
      form = FORM_NONE;
      dir = DIR_NONE;
      length = 0;
      pi = '0;
      meta_walk = 0;
      result.route = EXPECT_CPL;
    end else if (admin) begin
      dir = DIR_NONE;
      length = 0;
      result.route = EXPECT_ADMIN;
    end else if ((recv || send) && mo == 0) begin
      result.route = EXPECT_CPL;
    end else if (form == FORM_PRP_LIST || form == FORM_SGL_WALK || meta_walk) begin
      result.route = EXPECT_WALK;
    end else begin
      result.route = EXPECT_DISP;
    end
    result.status = failed ? generic(sc) : '0;
    if (status_specific) begin
      result.status.sct = SCT_CMD_SPECIFIC;
      result.status.dnr = 1;
    end

    result.ctx.cpl.fn = message.fn;
    result.ctx.cpl.sq = message.sq;
    result.ctx.cpl.host_qid = message.host_qid;
    result.ctx.cpl.cqidx = message.cqidx;
    result.ctx.cpl.cid = sqe.cdw0.cid;
    result.ctx.cpl.admin = admin;
    result.ctx.cpl.aer = admin && opcode == 8'h0C;
    result.ctx.be.fn = message.fn;
    result.ctx.be.opcode = opcode;
    result.ctx.be.nsid = sqe.nsid;
    result.ctx.be.cdw10 = sqe.cdw10;
    result.ctx.be.cdw11 = sqe.cdw11;
    result.ctx.be.cdw12 = sqe.cdw12;
    result.ctx.be.cdw13 = sqe.cdw13;
    result.ctx.be.cdw14 = sqe.cdw14;
    result.ctx.be.cdw15 = sqe.cdw15;
    result.ctx.be.pi = pi;
    result.ctx.be.dir = dir;
    result.ctx.be.length = XFER_LEN_W'(length);
    result.ctx.data.fn = message.fn;
    result.ctx.data.dir = dir;
    result.ctx.data.form = form;
    result.ctx.data.mps = 4'(cfg.mps[message.fn]);
    result.ctx.data.length = XFER_LEN_W'(length);
    result.ctx.data.dptr1 = sqe.dptr1;
    result.ctx.data.dptr2 = sqe.dptr2;
    result.ctx.data.meta = pi.meta_host;
    result.ctx.data.meta_walk = meta_walk;
    result.ctx.data.lbads = pi.lbads;

    // placement of a write, the namespace row copied for i/o management
    result.ctx.be.place = '0;
    result.pid_event = 0;
    result.pid_event_data = '0;
    if (!failed && !admin && (write || zeroes) && enabled) begin
      pid_split_t pid;
      pid = split_pid(int'(sqe.cdw13[31:16]), cfg, nsid - 1);
      result.ctx.be.place.valid = 1;
      if (dtype == 2 && pid.valid) begin
        result.ctx.be.place.host_pid = 1;
        result.ctx.be.place.group = FDP_GROUP_W'(pid.group);
        result.ctx.be.place.ruhid = cfg.rows[nsid-1].ruhid[pid.handle];
      end else begin
        result.ctx.be.place.ruhid = cfg.rows[nsid-1].ruhid[0];
      end
      if (dtype == 2 && !pid.valid) begin
        result.pid_event = 1;
        result.pid_event_data.fn = message.fn;
        result.pid_event_data.ns = NS_IDX_W'(nsid - 1);
        result.pid_event_data.pid = sqe.cdw13[31:16];
      end
    end
    result.fdp_checked = !failed && !admin && (recv || send);
    result.ctx.be.fdp  = '0;
    if (result.fdp_checked) begin
      result.ctx.be.fdp.nrg  = cfg.fdp.nrg;
      result.ctx.be.fdp.rgif = cfg.fdp.rgif;
      result.ctx.be.fdp.row  = cfg.rows[nsid-1];
    end
    return result;
  endfunction

endpackage
