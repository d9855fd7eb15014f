  // protection information at the ports: metadata at the back end and in
  // the host buffers once a command completes, and the command fields that
  // reach the back end

  class hal_tb_pi_check;
    longint unsigned be_cmds_checked;
    longint unsigned blocks_checked;

    // initial contents of a buffer that the block writes, so that bytes it
    // must leave alone can be told apart
    static function logic [7:0] fill_byte(u64 address);
      return address[7:0] ^ address[15:8] ^ 8'h5A;
    endfunction

    function void fill(u64 base, u64 size);
      for (u64 a = base; a < base + size; a++) host_memory.put_byte(a, fill_byte(a));
    endfunction

    // host address of a data offset of the command
    static function u64 data_address(hal_tb_cmd cmd, int offset);
      int left = offset;
      foreach (cmd.data_regions[i]) begin
        if (u64'(left) < cmd.data_regions[i].size) return cmd.data_regions[i].base + u64'(left);
        left -= int'(cmd.data_regions[i].size);
      end
      return 0;
    endfunction

    function logic [63:0] host_meta(u64 address);
      logic [63:0] value;
      for (int i = 0; i < 8; i++) value[8*i+:8] = host_memory.get_byte(address + u64'(i));
      return value;
    endfunction

    // PRINFO, ILBRT, LBAT and LBATM of a built Read, Write or Write Zeroes,
    // and its metadata buffer when metadata moves: whole pages of its own at
    // meta_offset, holding good PI (or random bytes without PI) for a Write,
    // and described by an SGL data block at MPTR with sgl_meta. Without
    // metadata MPTR points at unmapped host memory, so any access is caught.
    function void apply(hal_tb_cmd cmd, logic [3:0] prinfo, logic [31:0] ilbrt, logic [15:0] lbat,
                        logic [15:0] lbatm, bit sgl_meta = 0, int meta_offset = 0);
      int n = int'(cmd.sqe.nsid) - 1;
      int blocks = int'(cmd.sqe.cdw12[15:0]) + 1;
      int size = 8 * blocks;
      cmd.sqe.cdw12[29:26] = prinfo;
      cmd.sqe.cdw14 = ilbrt;
      cmd.sqe.cdw15 = {lbatm, lbat};
      cmd.name = $sformatf("%s prinfo %h", cmd.name, prinfo);
      if (cmd.dir == DIR_D2H) foreach (cmd.data_regions[i]) fill(cmd.data_regions[i].base, cmd.data_regions[i].size);
      cmd.sqe.mptr = 64'h0000_7F00_0000_0001 + (u64'(cmd.fn) << 32);
      if (model.moves_metadata(cmd.sqe)) begin
        u64 base = host.alloc(u64'(size + meta_offset), 4096) + u64'(meta_offset);
        cmd.meta_region = host_memory.add(base, u64'(size), RG_META, cmd.fn, $sformatf("%s metadata", cmd.describe()));
        cmd.meta_region.cmd = cmd;
        cmd.regions.push_back(cmd.meta_region);
        if (cmd.dir == DIR_H2D) begin
          int bs = 1 << model.ns[n].lbads;
          for (int k = 0; k < blocks; k++) begin
            logic [63:0] value = {$urandom(), $urandom()};
            if (model.ns[n].pi_type != 0) begin
              byte_q_t bytes;
              for (int i = 0; i < bs; i++) bytes.push_back(cmd.data[k*bs+i]);
              value = hal_tb_pi_model::pack(model.pi.crc_bytes(bytes), lbat,
                                            hal_tb_pi_model::ref_for(model.ns[n].pi_type, ilbrt, k));
            end
            host_memory.put_qword(base + u64'(8 * k), value);
          end
        end else fill(base, u64'(size));
        cmd.sqe.mptr = base;
        if (sgl_meta) begin
          u64 desc_addr = host.alloc(16, 4096) + 16 * $urandom_range(255);
          hal_sgl_desc_t desc = '0;
          desc.address = base;
          desc.length = size;
          desc.sgl_id = {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS};
          host_memory.put_entry(desc_addr, desc, 16);
          cmd.regions.push_back(host_memory.add(desc_addr, 16, RG_LIST, cmd.fn,
                                                $sformatf("%s metadata descriptor", cmd.describe())));
          cmd.regions[$].cmd = cmd;
          cmd.sqe.mptr = desc_addr;
          cmd.sqe.cdw0.psdt = 2'b10;
        end
      end
      host.expect_io(cmd);
    endfunction

    logic [3:0] auto_prinfo = 4'b0111;

    function void apply_auto(hal_tb_cmd cmd);
      int n = int'(cmd.sqe.nsid) - 1;
      if (n < 0 || n >= NUM_NS || !model.ns[n].meta) return;
      if (!(cmd.sqe.cdw0.opc inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES})) return;
      apply(cmd, auto_prinfo, cmd.sqe.cdw10, 16'h0000, 16'hFFFF, 0, 8 * $urandom_range(64));
    endfunction

    // random PI fields: mostly an ILBRT that passes check 19, a tag mask of
    // one of three kinds, the metadata descriptor for some SGL commands
    function void apply_random(hal_tb_cmd cmd);
      logic [31:0] ilbrt = cmd.sqe.cdw10 + (($urandom_range(15) == 0) ? 1 : 0);
      logic [15:0] lbatm = ($urandom_range(2) == 0) ? 16'h0000 : ($urandom_range(1) ? 16'hFFFF : 16'h00FF);
      bit sgl_meta = (cmd.sqe.cdw0.psdt != 2'b00) && $urandom_range(1);
      apply(cmd, 4'($urandom_range(15)), ilbrt, ($urandom_range(3) == 0) ? 16'($urandom()) : 16'h0000,
            lbatm, sgl_meta, sgl_meta ? $urandom_range(63) : 4 * $urandom_range(127));
    endfunction

    // a wrong field in the host metadata of block k of a Write
    function void spoil(hal_tb_cmd cmd, int k, pi_field_e field);
      u64 address = cmd.meta_addr + u64'(8 * k);
      logic [63:0] value = host_meta(address) ^ (hal_tb_pi_model::field_mask(field) & 64'h0101_0101_0101_0101);
      host_memory.put_qword(address, value);
      host.expect_io(cmd);
    endfunction

    function void completed(hal_tb_cmd cmd);
      logic [7:0] opc = cmd.sqe.cdw0.opc;
      int n = int'(cmd.sqe.nsid) - 1;
      bit success = (cmd.cqe.status == STATUS_SUCCESS);
      bit pi_failed = (cmd.cqe.status.sct == SCT_MEDIA);
      int lbads;
      int bs;
      int blocks;
      u64 slba = {cmd.sqe.cdw11, cmd.sqe.cdw10};
      if (cmd.admin || !(opc inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES})) return;
      if (n < 0 || n >= NUM_NS || !model.ns[n].meta) return;
      lbads = model.ns[n].lbads;
      bs = 1 << lbads;
      blocks = int'(cmd.sqe.cdw12[15:0]) + 1;
      case (opc)
        OPC_IO_WRITE: begin
          for (int k = 0; k < blocks; k++) begin
            u64 lba = slba + u64'(k);
            if (success && k < cmd.be_meta.size()) begin
              logic [63:0] seen = be.stored_meta(n, lba, lbads);
              blocks_checked++;
              tb_check(seen == cmd.be_meta[k], $sformatf("%s: block %0d reached the back end with metadata %h, expected %h",
                                                         cmd.describe(), k, seen, cmd.be_meta[k]));
              model.pi.put(n, lba, cmd.be_meta[k]);
            end else model.pi.unknown[hal_tb_pi_model::block_key(n, lba)] = 1;
          end
          if (pi_failed && cmd.pi_fail_block >= 0) begin
            u64 key = be.error_key(n, slba);
            int last_byte = (cmd.pi_fail_block + 1) * bs - 1;
            tb_check(be.poison_start.exists(key) && be.poison_start[key] <= last_byte &&
                     be.poison_end[key] > last_byte,
                     $sformatf("%s: first poisoned packet %0d to %0d does not hold byte %0d, the last of block %0d",
                               cmd.describe(), be.poison_start.exists(key) ? be.poison_start[key] : -1,
                               be.poison_end.exists(key) ? be.poison_end[key] : -1, last_byte,
                               cmd.pi_fail_block));
            tb_check(!be.clean_after_poison.exists(key),
                     $sformatf("%s: a packet without poison followed the first poisoned one", cmd.describe()));
          end
        end
        OPC_IO_READ: begin
          if (cmd.meta_host && cmd.meta_region != null && success && !cmd.pi_unknown) begin
            for (int k = 0; k < blocks && k < cmd.host_meta.size(); k++) begin
              logic [63:0] seen = host_meta(cmd.meta_addr + u64'(8 * k));
              blocks_checked++;
              tb_check(seen == cmd.host_meta[k], $sformatf("%s: host metadata of block %0d is %h, expected %h",
                                                           cmd.describe(), k, seen, cmd.host_meta[k]));
            end
            tb_check(cmd.meta_region.bytes_written == u64'(8 * blocks),
                     $sformatf("%s: %0d metadata bytes written for %0d blocks", cmd.describe(),
                               cmd.meta_region.bytes_written, blocks));
          end
          if (pi_failed && cmd.pi_fail_block >= 0) begin
            int wrong = 0;
            if (cmd.meta_host && cmd.meta_region != null)
              for (u64 a = cmd.meta_addr + u64'(8 * cmd.pi_fail_block); a < cmd.meta_addr + u64'(8 * blocks); a++)
                if (host_memory.get_byte(a) != fill_byte(a)) wrong++;
            tb_check(wrong == 0, $sformatf("%s: %0d metadata bytes of block %0d and later were written",
                                           cmd.describe(), wrong, cmd.pi_fail_block));
            wrong = 0;
            for (int offset = (cmd.pi_fail_block + 1) * bs; offset < blocks * bs; offset++) begin
              u64 a = data_address(cmd, offset);
              if (host_memory.get_byte(a) != fill_byte(a)) wrong++;
            end
            tb_check(wrong == 0, $sformatf("%s: %0d data bytes after failing block %0d were written",
                                           cmd.describe(), wrong, cmd.pi_fail_block));
          end
        end
        default:
        for (int k = 0; k < blocks; k++) begin
          u64 lba = slba + u64'(k);
          if (success)
            model.pi.put(n, lba, hal_tb_pi_model::zeroes(model.ns[n].pi_type, cmd.sqe.cdw12[29:26],
                                                          cmd.sqe.cdw14, cmd.sqe.cdw15[15:0], k));
          else model.pi.unknown[hal_tb_pi_model::block_key(n, lba)] = 1;
        end
      endcase
    endfunction

    // every I/O command reaches the back end with its CDW12, CDW14 and CDW15
    function void be_command(hal_be_cmd_t b);
      bit same_fields = 0;
      bit same_tags = 0;
      if (!(b.opcode inside {OPC_IO_READ, OPC_IO_WRITE, OPC_IO_WRITE_ZEROES})) return;
      foreach (host.fns[b.fn].outstanding[key]) begin
        hal_tb_cmd cmd = host.fns[b.fn].outstanding[key];
        if (cmd.sqe.cdw0.opc == b.opcode && cmd.sqe.nsid == b.nsid && cmd.sqe.cdw10 == b.cdw10 &&
            cmd.sqe.cdw11 == b.cdw11 && cmd.sqe.cdw12 == b.cdw12 && cmd.sqe.cdw13 == b.cdw13) begin
          same_fields = 1;
          if (cmd.sqe.cdw14 == b.cdw14 && cmd.sqe.cdw15 == b.cdw15) same_tags = 1;
        end
      end
      if (!same_fields) return;
      be_cmds_checked++;
      tb_check(same_tags, $sformatf("back end: fn %0d opcode %02h slba %0d came with cdw14 %h cdw15 %h, not the command's",
                                    b.fn, b.opcode, b.slba, b.cdw14, b.cdw15));
    endfunction
  endclass

  initial pi_check = new();

  always @(posedge clk)
    if (rst_n && be_cmd_valid && be_cmd_ready && be_cmd.kind == BE_CMD_IO && pi_check != null)
      pi_check.be_command(be_cmd);
