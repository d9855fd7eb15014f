  // end-to-end protection information

  localparam logic [3:0] PRCHK_ALL = 4'b0111;
  localparam logic [3:0] PRACT_ALL = 4'b1111;
  localparam logic [15:0] PI_ATTACH = 16'h0CFF;

  function automatic logic [7:0] check_code(pi_field_e field);
    case (field)
      PI_FIELD_GUARD: return SC_GUARD_CHECK;
      PI_FIELD_APP: return SC_APP_TAG_CHECK;
      default: return SC_REF_TAG_CHECK;
    endcase
  endfunction

  virtual class pi_test extends sgl_test;

    // namespaces 1 and 2 as boot leaves them; 3 to 8 hold PI type 1, 2 and 3,
    // and 11 and 12 metadata without PI, each pair with 512-byte and 4 KiB
    // blocks. Namespaces 9 and 10 stay invalid for the tests that use nsid 9.
    function int nsid_of(int lbads, int pi_type);
      return ((pi_type == 0) ? 11 : 3 + 2 * (pi_type - 1)) + (lbads == LBADS_4K);
    endfunction

    task format_all();
      for (int t = 0; t < 4; t++) begin
        fw.namespace(nsid_of(LBADS_512, t) - 1, 64'h10_0000, LBADS_512, 1, 1, t);
        fw.namespace(nsid_of(LBADS_4K, t) - 1, 64'h4_0000, LBADS_4K, 1, 1, t);
      end
    endtask

    task start_pi(int nsq = 8, int ncq = 4);
      byte_q_t check_string = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
      tb_check(model.pi.crc_bytes(check_string) == 16'hD0DB, "the model's guard of 123456789 is not D0DBh");
      boot();
      format_all();
      setup_function(0, 0, 8, 0, 4, 0, 5);
      fw.attach(0, PI_ATTACH);
      bring_up(0, nsq, ncq);
    endtask

    function hal_tb_cmd pi_cmd(logic [7:0] opcode, u64 slba, int nlb, int nsid, logic [3:0] prinfo,
                               logic [15:0] lbat = 16'h1234, logic [15:0] lbatm = 16'hFFFF,
                               int offset = 0, data_form_e form = FORM_AUTO_PRP, bit sgl_meta = 0,
                               int meta_offset = 0, int fn = 0, int sqid = 0,
                               longint ilbrt = -1);
      hal_tb_cmd cmd;
      if (sqid == 0) sqid = 1 + $urandom_range(3);
      cmd = host.io_cmd(fn, sqid, opcode, slba, nlb, nsid, offset, form);
      pi_check.apply(cmd, prinfo, (ilbrt < 0) ? slba[31:0] : ilbrt[31:0], lbat, lbatm, sgl_meta,
                     meta_offset);
      return cmd;
    endfunction

    // the model's prediction must be the test's, and the completion the model's
    task run_pi(string what, hal_tb_cmd cmd, hal_status_t expected);
      tb_check(cmd.exp_status == expected, $sformatf("%s: the model predicts %s, the test expects %s",
                                                     what, status_text(cmd.exp_status),
                                                     status_text(expected)));
      host.run(cmd);
      expect_status(what, expected);
    endtask

    task pi_io(string what, logic [7:0] opcode, u64 slba, int nlb, int nsid, logic [3:0] prinfo,
               hal_status_t expected = STATUS_SUCCESS, logic [15:0] lbat = 16'h1234);
      run_pi($sformatf("%s nsid %0d lba %0d prinfo %h", what, nsid, slba, prinfo),
             pi_cmd(opcode, slba, nlb, nsid, prinfo, lbat), expected);
    endtask

    // host metadata of block k of a Write set field by field
    function void set_host_pi(hal_tb_cmd cmd, int k, logic [15:0] guard, logic [15:0] app,
                              logic [31:0] ref_tag);
      host_memory.put_qword(cmd.meta_addr + u64'(8 * k), hal_tb_pi_model::pack(guard, app, ref_tag));
      host.expect_io(cmd);
    endfunction

    function void data_untouched(string what, hal_tb_cmd cmd);
      foreach (cmd.data_regions[i])
        tb_check(cmd.data_regions[i].fetch_count == 0 && cmd.data_regions[i].bytes_written == 0,
                 $sformatf("%s: data buffer %0d was accessed", what, i));
      if (cmd.meta_region != null)
        tb_check(cmd.meta_region.fetch_count == 0 && cmd.meta_region.bytes_written == 0,
                 $sformatf("%s: the metadata buffer was accessed", what));
    endfunction

  endclass

  // every PI type, PRACT and PRCHK combination at both block sizes
  class test_pi_prinfo_matrix extends pi_test;

    task combination(int lbads, int pi_type, logic [3:0] prinfo, u64 slba);
      int nsid = nsid_of(lbads, pi_type);
      pi_io("write", OPC_IO_WRITE, slba, 3, nsid, prinfo);
      pi_io("read", OPC_IO_READ, slba, 3, nsid, prinfo);
      pi_io("read, other PRACT", OPC_IO_READ, slba, 3, nsid, prinfo ^ 4'b1000);
    endtask

    virtual task run();
      int index = 0;
      start_pi();
      for (int s = 0; s < 2; s++)
        for (int t = 1; t <= 3; t++)
          for (int p = 0; p < 16; p++) begin
            combination((s == 0) ? LBADS_512 : LBADS_4K, t, 4'(p), u64'(8 * index));
            index++;
          end
      tb_check(pi_check.blocks_checked > 0, "no block's metadata was compared");
    endtask

  endclass

  // each check failing in the first, a middle and the last block of a 128 KiB
  // transfer, in both directions
  class test_pi_fail_positions extends pi_test;

    task size(int lbads, int pi_type);
      int nsid = nsid_of(lbads, pi_type);
      int nlb = (MDTS_BYTES >> lbads) - 1;
      int positions[3] = '{0, (nlb + 1) / 2 - 1, nlb};
      u64 base = 0;
      u64 next = u64'(nlb + 1);
      pi_io("good write", OPC_IO_WRITE, base, nlb, nsid, PRACT_ALL);
      foreach (positions[p])
        for (int f = 0; f < 3; f++) begin
          pi_field_e field = pi_field_e'(f);
          hal_tb_cmd cmd;
          model.pi.corrupt(nsid - 1, base + u64'(positions[p]), field);
          pi_io($sformatf("read, field %0d wrong in block %0d", f, positions[p]), OPC_IO_READ, base,
                nlb, nsid, PRCHK_ALL, status_media(check_code(field)));
          model.pi.heal(nsid - 1, base + u64'(positions[p]));
          cmd = pi_cmd(OPC_IO_WRITE, next, nlb, nsid, PRCHK_ALL);
          pi_check.spoil(cmd, positions[p], field);
          run_pi($sformatf("write nsid %0d, field %0d wrong in block %0d", nsid, f, positions[p]), cmd,
                 status_media(check_code(field)));
          next += u64'(nlb + 1);
        end
      pi_io("read after the failures", OPC_IO_READ, base, nlb, nsid, PRCHK_ALL);
    endtask

    virtual task run();
      start_pi();
      size(LBADS_512, 1);
      size(LBADS_4K, 2);
    endtask

  endclass

  // blocks that are not checked: application tag FFFFh on types 1 and 2,
  // both tags all ones on type 3
  class test_pi_escapes extends pi_test;

    virtual task run();
      hal_tb_cmd cmd;
      start_pi();
      for (int t = 1; t <= 2; t++) begin
        int nsid = nsid_of(LBADS_512, t);
        cmd = pi_cmd(OPC_IO_WRITE, 100, 3, nsid, PRCHK_ALL);
        set_host_pi(cmd, 1, 16'hDEAD, 16'hFFFF, 32'h0BAD_0BAD);
        run_pi($sformatf("type %0d write, block 1 escaped", t), cmd, STATUS_SUCCESS);
        pi_io("read of the escaped block", OPC_IO_READ, 100, 3, nsid, PRCHK_ALL);
        // application tag 1234h turned into FFFFh, and a wrong guard
        model.pi.fault[hal_tb_pi_model::block_key(nsid - 1, 102)] = 64'h0000_0000_CBED_FFFF;
        pi_io("read, block 2 returned with application tag FFFFh and a wrong guard", OPC_IO_READ, 100,
              3, nsid, PRACT_ALL);
        model.pi.heal(nsid - 1, 102);
      end

      // type 3: both tags all ones escape, the application tag alone does not
      begin
        int nsid = nsid_of(LBADS_4K, 3);
        cmd = pi_cmd(OPC_IO_WRITE, 40, 3, nsid, PRCHK_ALL);
        set_host_pi(cmd, 1, 16'hDEAD, 16'hFFFF, 32'hFFFF_FFFF);
        run_pi("type 3 write, block 1 escaped", cmd, STATUS_SUCCESS);
        cmd = pi_cmd(OPC_IO_WRITE, 50, 3, nsid, PRCHK_ALL);
        set_host_pi(cmd, 2, 16'hDEAD, 16'hFFFF, 32'h0000_0000);
        run_pi("type 3 write, block 2 with application tag FFFFh only", cmd,
               status_media(SC_GUARD_CHECK));
        pi_io("type 3 read of the escaped block", OPC_IO_READ, 40, 3, nsid, PRCHK_ALL);

        // no reference tag check, and no decode check of ILBRT
        cmd = pi_cmd(OPC_IO_WRITE, 60, 3, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF, 0, FORM_AUTO_PRP, 0, 0,
                     0, 0, 32'h5555_0000);
        set_host_pi(cmd, 0, model.pi.crc_bytes(cmd.data[0:4095]), 16'h1234, 32'h7777_7777);
        run_pi("type 3 write, ILBRT not SLBA and a reference tag of its own", cmd, STATUS_SUCCESS);
        pi_io("type 3 read", OPC_IO_READ, 60, 3, nsid, PRCHK_ALL);
      end
    endtask

  endclass

  // decode check 19 and its limits
  class test_pi_ilbrt_check extends pi_test;

    virtual task run();
      hal_tb_cmd cmd;
      int type1 = nsid_of(LBADS_512, 1);
      start_pi();
      for (int o = 0; o < 3; o++) begin
        logic [7:0] opcode = (o == 0) ? OPC_IO_WRITE : (o == 1) ? OPC_IO_WRITE_ZEROES : OPC_IO_READ;
        cmd = pi_cmd(opcode, 300, 7, type1, PRCHK_ALL, 16'h1234, 16'hFFFF, 0, FORM_AUTO_PRP, 0, 0, 0, 0,
                     301);
        run_pi($sformatf("opcode %02h type 1, ILBRT SLBA + 1", opcode), cmd,
               status_specific(SC_INVALID_PI));
        data_untouched("ILBRT check", cmd);
        cmd = pi_cmd(opcode, 300, 7, type1, PRACT_ALL, 16'h1234, 16'hFFFF, 0, FORM_AUTO_PRP, 0, 0, 0, 0,
                     32'h8000_012C);
        run_pi($sformatf("opcode %02h type 1, PRACT set, ILBRT bit 31 differs", opcode), cmd,
               status_specific(SC_INVALID_PI));
        cmd = pi_cmd(opcode, 400, 7, type1, 4'b1110, 16'h1234, 16'hFFFF, 0, FORM_AUTO_PRP, 0, 0, 0, 0,
                     1000);
        run_pi($sformatf("opcode %02h type 1, no reference tag check", opcode), cmd, STATUS_SUCCESS);
        cmd = pi_cmd(opcode, 500, 7, nsid_of(LBADS_512, 2), PRACT_ALL, 16'h1234, 16'hFFFF, 0,
                     FORM_AUTO_PRP, 0, 0, 0, 0, 77);
        run_pi($sformatf("opcode %02h type 2, ILBRT not SLBA", opcode), cmd, STATUS_SUCCESS);
        cmd = pi_cmd(opcode, 300, 7, nsid_of(LBADS_512, 0), PRCHK_ALL, 16'h1234, 16'hFFFF, 0,
                     FORM_AUTO_PRP, 0, 0, 0, 0, 301);
        run_pi($sformatf("opcode %02h without PI, ILBRT not SLBA", opcode), cmd, STATUS_SUCCESS);
      end
    endtask

  endclass

  // decode checks 17 and 18, and MPTR left unused
  class test_pi_mptr_checks extends pi_test;

    task misaligned(string what, logic [7:0] opcode, int nsid, logic [3:0] prinfo, bit sgl_meta,
                    int shift, hal_status_t expected);
      hal_tb_cmd cmd = pi_cmd(opcode, 700, 3, nsid, prinfo, 16'h1234, 16'hFFFF, 0,
                              sgl_meta ? FORM_SGL_DATA : FORM_AUTO_PRP, sgl_meta);
      cmd.sqe.mptr += u64'(shift);
      host.expect_io(cmd);
      run_pi(what, cmd, expected);
      if (expected != STATUS_SUCCESS) data_untouched(what, cmd);
    endtask

    virtual task run();
      hal_status_t invalid = status_generic(SC_INVALID_FIELD);
      start_pi();
      for (int shift = 1; shift < 4; shift++) begin
        misaligned("write, MPTR not dword aligned", OPC_IO_WRITE, nsid_of(LBADS_512, 1), PRCHK_ALL, 0,
                   shift, invalid);
        misaligned("read, MPTR not dword aligned", OPC_IO_READ, nsid_of(LBADS_4K, 2), 4'b0000, 0, shift,
                   invalid);
        misaligned("metadata without PI, PRACT set, MPTR not dword aligned", OPC_IO_WRITE,
                   nsid_of(LBADS_512, 0), PRACT_ALL, 0, shift, invalid);
      end
      for (int i = 0; i < 3; i++) begin
        misaligned("PSDT 10b write, MPTR not 16-byte aligned", OPC_IO_WRITE, nsid_of(LBADS_512, 3),
                   PRCHK_ALL, 1, 4 * (i + 1), invalid);
        misaligned("PSDT 10b read, MPTR not 16-byte aligned", OPC_IO_READ, nsid_of(LBADS_512, 3),
                   PRCHK_ALL, 1, 4 * (i + 1), invalid);
      end
      misaligned("write, MPTR dword aligned", OPC_IO_WRITE,
                 nsid_of(LBADS_512, 0), 4'b0000, 0, 0, STATUS_SUCCESS);

      // PRACT set on PI, and no metadata: MPTR is odd and unmapped
      pi_io("write, PRACT set", OPC_IO_WRITE, 800, 7, nsid_of(LBADS_512, 1), PRACT_ALL);
      pi_io("read, PRACT set", OPC_IO_READ, 800, 7, nsid_of(LBADS_512, 1), PRACT_ALL);
      pi_io("write without metadata", OPC_IO_WRITE, 800, 7, 1, PRACT_ALL);
      pi_io("read without metadata", OPC_IO_READ, 800, 7, 1, PRCHK_ALL);
      pi_io("write zeroes", OPC_IO_WRITE_ZEROES, 900, 7, nsid_of(LBADS_512, 0), 4'b0000);
    endtask

  endclass

  // PSDT 10b: the metadata descriptor at MPTR
  class test_pi_meta_sgl extends pi_test;

    function hal_tb_cmd described(logic [7:0] opcode, u64 slba, int nsid, int meta_offset = 0);
      return pi_cmd(opcode, slba, 7, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF, 4 * $urandom_range(63),
                    FORM_SGL_DATA, 1, meta_offset);
    endfunction

    function void set_descriptor(hal_tb_cmd cmd, logic [7:0] sgl_id, int length);
      hal_sgl_desc_t desc = host_memory.get_entry(cmd.sqe.mptr, 16);
      desc.sgl_id = sgl_id;
      desc.length = length;
      host_memory.put_entry(cmd.sqe.mptr, desc, 16);
      host.expect_io(cmd);
    endfunction

    // a data sgl whose last segment holds half the transfer
    function void short_data_list(hal_tb_cmd cmd);
      u64 list = host.alloc(64, 4096);
      hal_sgl_desc_t entry = '0;
      hal_sgl_desc_t link = '0;
      entry.address = cmd.data_regions[0].base;
      entry.length = cmd.length / 2;
      entry.sgl_id = {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS};
      host_memory.put_entry(list, entry, 16);
      cmd.regions.push_back(host_memory.add(list, 16, RG_LIST, cmd.fn, "short data list"));
      link.address = list;
      link.length = 16;
      link.sgl_id = {SGL_TYPE_LAST_SEGMENT, SGL_SUBTYPE_ADDRESS};
      {cmd.sqe.dptr2, cmd.sqe.dptr1} = link;
      host.expect_io(cmd);
    endfunction

    virtual task run();
      hal_tb_cmd cmd;
      int type2 = nsid_of(LBADS_4K, 2);
      int type1 = nsid_of(LBADS_512, 1);
      start_pi();
      run_pi("PSDT 10b write", described(OPC_IO_WRITE, 10, type2), STATUS_SUCCESS);
      run_pi("PSDT 10b read", described(OPC_IO_READ, 10, type2), STATUS_SUCCESS);
      run_pi("PSDT 10b write, metadata at an odd address", described(OPC_IO_WRITE, 20, type1, 3),
             STATUS_SUCCESS);
      run_pi("PSDT 10b read, metadata at an odd address", described(OPC_IO_READ, 20, type1, 13),
             STATUS_SUCCESS);
      run_pi("PRP read of the same blocks", pi_cmd(OPC_IO_READ, 20, 7, type1, PRCHK_ALL),
             STATUS_SUCCESS);

      // reads use blocks written with success above, because every failed
      // write leaves its blocks unknown to the model
      for (int d = 0; d < 2; d++) begin
        logic [7:0] opcode = d ? OPC_IO_READ : OPC_IO_WRITE;
        u64 slba = d ? 20 : 30;
        cmd = described(opcode, slba, type1);
        set_descriptor(cmd, {SGL_TYPE_SEGMENT, SGL_SUBTYPE_ADDRESS}, 64);
        run_pi("metadata descriptor a segment", cmd, status_generic(SC_SGL_TYPE_INVALID));
        data_untouched("metadata descriptor a segment", cmd);
        cmd = described(opcode, slba, type1);
        set_descriptor(cmd, {SGL_TYPE_DATA_BLOCK, 4'h1}, 64);
        run_pi("metadata descriptor subtype 1", cmd, status_generic(SC_SGL_TYPE_INVALID));
        cmd = described(opcode, slba, type1);
        set_descriptor(cmd, {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS}, 63);
        run_pi("metadata data block one byte short", cmd, status_generic(SC_METADATA_SGL_LENGTH_INVALID));
        data_untouched("metadata data block short", cmd);
        cmd = described(opcode, slba, type1);
        set_descriptor(cmd, {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS}, 65);
        run_pi("metadata data block one byte long", cmd, STATUS_SUCCESS);
        cmd = described(opcode, slba, type1);
        host_memory.read_error_lines[cmd.sqe.mptr >> 6] = 1;
        host.expect_io(cmd);
        run_pi("metadata descriptor read error", cmd, status_generic(SC_DATA_TRANSFER_ERROR));
        data_untouched("metadata descriptor read error", cmd);

        // the metadata descriptor is checked ahead of the data list
        cmd = described(opcode, slba + 10 * (1 - d), type1);
        short_data_list(cmd);
        run_pi("data list short", cmd, status_generic(SC_DATA_SGL_LENGTH_INVALID));
        cmd = described(opcode, slba + 10 * (1 - d), type1);
        short_data_list(cmd);
        set_descriptor(cmd, {SGL_TYPE_DATA_BLOCK, SGL_SUBTYPE_ADDRESS}, 8);
        run_pi("data list and metadata data block short", cmd,
               status_generic(SC_METADATA_SGL_LENGTH_INVALID));
        data_untouched("data list and metadata data block short", cmd);
      end
    endtask

  endclass

  // host read errors of metadata and data in a Write
  class test_pi_read_errors extends pi_test;

    task failed_write(string what, bit meta_error, bit data_error, int group);
      hal_tb_cmd cmd = pi_cmd(OPC_IO_WRITE, 64 * (group + 1), 15, nsid_of(LBADS_512, 1), PRCHK_ALL);
      u64 key = be.error_key(cmd.nsid - 1, cmd.slba);
      if (meta_error) host_memory.read_error_lines[(cmd.meta_addr >> 6) + u64'(group)] = 1;
      if (data_error) host_memory.read_error_lines[(cmd.data_regions[0].base >> 6) + 3] = 1;
      cmd.exp_status = status_generic(SC_DATA_TRANSFER_ERROR);
      host.run(cmd);
      expect_status(what, status_generic(SC_DATA_TRANSFER_ERROR));
      if (meta_error && !data_error)
        tb_check(be.poison_start.exists(key) && be.poison_start[key] <= 8 * group * 512 &&
                 be.poison_end[key] > 8 * group * 512,
                 $sformatf("%s: the first poisoned packet does not hold block %0d", what, 8 * group));
      tb_check(be.poison_start.exists(key), $sformatf("%s: no packet was poisoned", what));
      if (meta_error)
        tb_check(!be.clean_after_poison.exists(key),
                 $sformatf("%s: a packet without poison followed the first poisoned one", what));
    endtask

    virtual task run();
      start_pi();
      failed_write("metadata read error of blocks 0 to 7", 1, 0, 0);
      failed_write("metadata read error of blocks 8 to 15", 1, 0, 1);
      failed_write("metadata and data read errors", 1, 1, 0);
      failed_write("data read error", 0, 1, 0);
      pi_io("write after the errors", OPC_IO_WRITE, 64, 15, nsid_of(LBADS_512, 1), PRCHK_ALL);
      pi_io("read after the errors", OPC_IO_READ, 64, 15, nsid_of(LBADS_512, 1), PRCHK_ALL);
    endtask

  endclass

  // metadata on a namespace without PI moves unchecked in both directions
  class test_pi_type0_meta extends pi_test;

    virtual task run();
      start_pi();
      for (int s = 0; s < 2; s++) begin
        int nsid = nsid_of(s ? LBADS_4K : LBADS_512, 0);
        for (int p = 0; p < 16; p += 5) begin
          pi_io("write", OPC_IO_WRITE, 16 * p, 15, nsid, 4'(p));
          pi_io("read", OPC_IO_READ, 16 * p, 15, nsid, 4'(15 - p));
        end
        pi_io("read of never-written blocks", OPC_IO_READ, 5000, 15, nsid, PRCHK_ALL);
      end
    endtask

  endclass

  // Write Zeroes carries PRINFO, ILBRT, LBAT and LBATM to the back end
  class test_pi_write_zeroes extends pi_test;

    virtual task run();
      longint unsigned earlier;
      start_pi();
      earlier = pi_check.be_cmds_checked;
      for (int t = 0; t <= 3; t++)
        for (int p = 0; p < 2; p++) begin
          int nsid = nsid_of(LBADS_512, t);
          u64 slba = 64 * (2 * t + p);
          pi_io("write", OPC_IO_WRITE, slba, 7, nsid, PRACT_ALL);
          run_pi("write zeroes", pi_cmd(OPC_IO_WRITE_ZEROES, slba, 7, nsid, p ? PRACT_ALL : PRCHK_ALL,
                                        16'h5678, 16'h0F0F), STATUS_SUCCESS);
          pi_io("read with the zeroes' tag", OPC_IO_READ, slba, 7, nsid, PRCHK_ALL, STATUS_SUCCESS,
                16'h5678);
          run_pi("read with another tag", pi_cmd(OPC_IO_READ, slba, 7, nsid, PRCHK_ALL, 16'h1234),
                 (t != 0 && p) ? status_media(SC_APP_TAG_CHECK) : STATUS_SUCCESS);
        end
      $display("measure: %0d back-end commands compared with their cdw14 and cdw15",
               pi_check.be_cmds_checked - earlier);
      tb_check(pi_check.be_cmds_checked - earlier >= 32, "write zeroes fields not compared at the back end");
    endtask

  endclass

  // PI1: metadata groups of a command that reach a chunk together
  class test_pi_prp_offset extends pi_test;

    task spoiled(string what, int nsid, u64 slba, int nlb, int k);
      hal_tb_cmd cmd = pi_cmd(OPC_IO_WRITE, slba, nlb, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF, 'h100);
      pi_check.spoil(cmd, k, PI_FIELD_GUARD);
      run_pi($sformatf("%s, guard of block %0d wrong", what, k), cmd, status_media(SC_GUARD_CHECK));
    endtask

    task shape(string what, int lbads, int nlb, u64 slba);
      int nsid = nsid_of(lbads, 1);
      run_pi({what, " write"}, pi_cmd(OPC_IO_WRITE, slba, nlb, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF,
                                      'h100), STATUS_SUCCESS);
      run_pi({what, " read"}, pi_cmd(OPC_IO_READ, slba, nlb, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF,
                                     'h100), STATUS_SUCCESS);
      run_pi({what, " generated write"}, pi_cmd(OPC_IO_WRITE, slba + 1000, nlb, nsid, PRACT_ALL,
                                                16'h1234, 16'hFFFF, 'h100), STATUS_SUCCESS);
      run_pi({what, " read of generated"}, pi_cmd(OPC_IO_READ, slba + 1000, nlb, nsid, PRCHK_ALL,
                                                  16'h1234, 16'hFFFF, 'h300), STATUS_SUCCESS);
      for (int i = 0; i < 3; i++) spoiled(what, nsid, slba + 2000 + u64'(100 * i), nlb, (i == 0) ? 7 : (i == 1) ? 8 : 15);
    endtask

    virtual task run();
      start_pi();
      shape("16 blocks of 512 bytes at PRP1 offset 100h", LBADS_512, 15, 0);
      shape("16 blocks of 4 KiB at PRP1 offset 100h", LBADS_4K, 15, 0);
    endtask

  endclass

  // PI2: a read failing inside a packet and at its end, with the next packet
  // of the tag already taken, then traffic of another function
  class test_pi_read_packet_fail extends pi_test;

    virtual task run();
      int nsid = nsid_of(LBADS_512, 1);
      hal_tb_cmd cmds[$];
      start_pi();
      setup_function(1, 8, 4, 4, 2, 5, 3);
      fw.attach(1, PI_ATTACH);
      bring_up(1, 4, 2);
      pi_io("write", OPC_IO_WRITE, 0, 31, nsid, PRACT_ALL);
      be.min_packet_units = 8;
      be.max_packet_units = 8;
      for (int i = 0; i < 4; i++) begin
        int k = (i == 0) ? 2 : (i == 1) ? 7 : (i == 2) ? 8 : 31;
        model.pi.corrupt(nsid - 1, u64'(k), PI_FIELD_GUARD);
        pi_io($sformatf("read in 4 KiB packets, block %0d wrong", k), OPC_IO_READ, 0, 31, nsid, PRCHK_ALL,
              status_media(SC_GUARD_CHECK));
        model.pi.heal(nsid - 1, u64'(k));
      end

      // failing reads in flight beside good ones of both functions, each on
      // never-written blocks of its own; 4 KiB blocks span packets of 512
      // bytes to 2 KiB interleaved with other tags
      be.min_packet_units = 1;
      be.max_packet_units = 4;
      for (int i = 0; i < 24; i++) begin
        int fn = i % 2;
        bit wide = (i % 4 >= 2);
        int read_nsid = wide ? nsid_of(LBADS_4K, 2) : nsid;
        int nlb = wide ? 3 : 31;
        u64 slba = 1000 + 64 * u64'(i);
        hal_tb_cmd cmd;
        if (i % 3 == 0) model.pi.corrupt(read_nsid - 1, slba + u64'(i % (nlb + 1)), PI_FIELD_REF);
        cmd = pi_cmd(OPC_IO_READ, slba, nlb, read_nsid, PRCHK_ALL, 16'h0000, 16'hFFFF, 0, FORM_AUTO_PRP,
                     0, 0, fn);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      host.traffic(1, 1, 4, 200, 16);
      host.wait_idle();
    endtask

  endclass

  // PI3: data blocks at odd addresses and of odd lengths
  class test_pi_sgl_odd extends pi_test;

    virtual task run();
      start_pi();
      for (int s = 0; s < 2; s++) begin
        int lbads = s ? LBADS_4K : LBADS_512;
        int nsid = nsid_of(lbads, s ? 2 : 1);
        int nlb = s ? 3 : 15;
        int length = (nlb + 1) << lbads;
        for (int pract = 0; pract < 2; pract++) begin
          hal_tb_cmd cmd;
          u64 slba = 100 * (2 * s + pract);
          logic [3:0] prinfo = pract ? PRACT_ALL : PRCHK_ALL;
          cmd = pi_cmd(OPC_IO_WRITE, slba, nlb, nsid, prinfo, 16'h1234, 16'hFFFF, 1 + 2 * $urandom_range(200),
                       FORM_SGL_DATA);
          run_pi("write, one data block at an odd address", cmd, STATUS_SUCCESS);
          cmd = list_cmd(0, 2, OPC_IO_READ, slba, nlb, nsid, shape(length, 7, 2, 1));
          pi_check.apply(cmd, prinfo, slba[31:0], 16'h1234, 16'hFFFF);
          run_pi("read, odd data blocks", cmd, STATUS_SUCCESS);
          cmd = list_cmd(0, 3, OPC_IO_WRITE, slba + 50, nlb, nsid, shape(length, 9, 3, 3));
          pi_check.apply(cmd, prinfo, slba[31:0] + 50, 16'h1234, 16'hFFFF, !pract);
          run_pi("write, odd data blocks", cmd, STATUS_SUCCESS);
          cmd = list_cmd(0, 4, OPC_IO_WRITE, slba + 70, nlb, nsid, shape(length, 5, 1, 0));
          pi_check.apply(cmd, 4'b0100, slba[31:0] + 70, 16'h1234, 16'hFFFF);
          if (cmd.meta_host) pi_check.spoil(cmd, nlb, PI_FIELD_GUARD);
          run_pi("write, odd data blocks, last guard wrong", cmd, status_media(SC_GUARD_CHECK));
          cmd = pi_cmd(OPC_IO_READ, slba + 50, nlb, nsid, prinfo, 16'h1234, 16'hFFFF, 3 + 2 * $urandom_range(200),
                       FORM_SGL_DATA);
          run_pi("read, one data block at an odd address", cmd, STATUS_SUCCESS);
        end
      end
    endtask

  endclass

  // PI4: the FLR of a function with PI writes in flight, and updates that
  // complete early under PI traffic
  class test_pi_flr_inflight extends pi_test;

    hal_tb_cmd loaded[$];
    bit loading;

    task load(int fn, int nsid, int count);
      loading = 1;
      for (int i = 0; i < count && loading; i++) begin
        hal_tb_cmd cmd = pi_cmd(OPC_IO_WRITE, u64'(fn) * 8192 + 32 * (i % 64), 31, nsid,
                                (i % 2) ? PRACT_ALL : PRCHK_ALL, 16'h1234, 16'hFFFF, 4 * $urandom_range(1023),
                                FORM_AUTO_PRP, 0, 8 * $urandom_range(100), fn, 1 + i % 4);
        while (host.outstanding_count(fn) >= 8 && loading) @(posedge clk);
        if (!loading) break;
        host.submit(cmd);
        loaded.push_back(cmd);
      end
      loading = 0;
    endtask

    task updates(int count);
      for (int i = 0; i < count; i++) begin
        pid_q_t pids;
        hal_tb_cmd cmd;
        for (int p = 0; p < 512; p++) pids.push_back(host.random_pid(1, 1));
        cmd = host.ruh_update_cmd(0, 4, 1, pids);
        host.run(cmd);
      end
    endtask

    virtual task run();
      int nsid = nsid_of(LBADS_4K, 1);
      start_pi();
      setup_function(3, 8, 4, 4, 2, 5, 3);
      fw.attach(3, PI_ATTACH);
      bring_up(3, 4, 2);
      mem.rd_latency_min = 100;
      mem.rd_latency_max = 400;
      fork
        load(3, nsid, 400);
        begin
          repeat (3000) @(posedge clk);
          host.flr(3);
          loading = 0;
        end
      join
      foreach (loaded[k])
        if (loaded[k].expect_no_cqe) begin
          model.golden_unknown(nsid - 1, loaded[k].slba << LBADS_4K, 32 << LBADS_4K);
          for (int b = 0; b < 32; b++)
            model.pi.unknown[hal_tb_pi_model::block_key(nsid - 1, loaded[k].slba + u64'(b))] = 1;
        end
      $display("measure: FLR of fn 3 with %0d of its PI writes dropped", host.dropped);
      tb_check(be.fn_tags(3) == 0, "tags of fn 3 left at the back end after its FLR");

      // the function again, from the first cycle after its reset
      bring_up(3, 4, 2);
      run_pi("write after the FLR", pi_cmd(OPC_IO_WRITE, 30000, 31, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF,
                                           0, FORM_AUTO_PRP, 0, 0, 3), STATUS_SUCCESS);
      run_pi("read after the FLR", pi_cmd(OPC_IO_READ, 30000, 31, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF, 0,
                                          FORM_AUTO_PRP, 0, 0, 3), STATUS_SUCCESS);

      // handle updates that complete before their last data, beside PI writes
      fw.fdp_standard(FDP_GROUPS, 4, 16'hFFFF);
      fw.fdp_commit(0, 8, 32'h7654_3210);
      be.update_early_bytes = CHUNK_BYTES;
      loaded.delete();
      fork
        load(0, nsid_of(LBADS_512, 2), 60);
        updates(12);
      join
      foreach (loaded[k]) host.wait_done(loaded[k]);
      be.update_early_bytes = 0;
      $display("measure: %0d updates completed before their data ended", be.early_updates);
      tb_check(be.early_updates > 0, "no update completed early");
    endtask

  endclass

  // PI5: long read packets of 512-byte blocks
  class test_pi_long_packets extends pi_test;

    virtual task run();
      int nsid = nsid_of(LBADS_512, 1);
      start_pi();
      pi_io("write", OPC_IO_WRITE, 0, 255, nsid, PRACT_ALL);
      for (int i = 0; i < 2; i++) begin
        int units = i ? 256 : 16;
        be.min_packet_units = units;
        be.max_packet_units = units;
        for (int m = 0; m < 4; m++) begin
          int meta_offset = (m == 0) ? 0 : (m == 1) ? 'h1F0 : (m == 2) ? 'h1FC : 'hFF8;
          run_pi($sformatf("read in packets of %0d bytes, metadata offset %0h", units * 512, meta_offset),
                 pi_cmd(OPC_IO_READ, 0, 255, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF, 0, FORM_AUTO_PRP, 0,
                        meta_offset), STATUS_SUCCESS);
        end
        run_pi("read of 32 blocks", pi_cmd(OPC_IO_READ, 8, 31, nsid, PRCHK_ALL, 16'h1234, 16'hFFFF, 0,
                                           FORM_AUTO_PRP, 0, 'h104), STATUS_SUCCESS);
        model.pi.corrupt(nsid - 1, 200, PI_FIELD_APP);
        pi_io("read, block 200 wrong", OPC_IO_READ, 0, 255, nsid, PRCHK_ALL, status_media(SC_APP_TAG_CHECK));
        model.pi.heal(nsid - 1, 200);
      end
    endtask

  endclass

  // firmware's namespace format rows
  class test_pi_ns_format extends pi_test;

    task row(int index, logic [31:0] value, bit rejected);
      logic [31:0] earlier;
      logic [31:0] after;
      logic [31:0] error;
      logic [FW_ADDR_W-1:0] address = FW_NS_BASE + FW_ADDR_W'(index * FW_NS_STRIDE) + FW_NS_FORMAT;
      fw.read(address, earlier);
      fw.write(address, value);
      fw.read(address, after);
      fw.read(FW_CFG_ERROR, error);
      tb_check(after == (rejected ? earlier : value),
               $sformatf("namespace %0d format reads %h after a write of %h", index, after, value));
      tb_check(error[CFG_ERROR_NS_FORMAT] == rejected,
               $sformatf("namespace %0d format write %h: FW_CFG_ERROR %h", index, value, error));
      if (error != 0) fw.write(FW_CFG_ERROR, error);
    endtask

    virtual task run();
      boot();
      for (int t = 0; t < 4; t++) begin
        row(4 + t, 32'h8000_0009 | (t << NS_FORMAT_PI) | (1 << NS_FORMAT_META), 0);
        row(4 + t, 32'h8000_000C | (t << NS_FORMAT_PI), t != 0);
      end
      row(12, 32'h8000_0000 | (1 << NS_FORMAT_META) | LBADS_4K, 0);
      row(12, 32'h8000_0000 | (3 << NS_FORMAT_PI) | LBADS_4K, 1);
      row(13, 32'h0000_0000 | (2 << NS_FORMAT_PI) | LBADS_512, 1);
    endtask

  endclass

  // accesses at once after rst_ni and after the reset of a function
  class test_pi_reset_access extends pi_test;

    virtual task run();
      logic [31:0] value;
      logic [31:0] expected = (1 << NS_FORMAT_VALID) | (1 << NS_FORMAT_PI) | (1 << NS_FORMAT_META) | LBADS_512;
      apply_reset(20);
      fw.namespace(nsid_of(LBADS_512, 1) - 1, 64'h10_0000, LBADS_512, 1, 1, 1);
      fw.read(FW_NS_BASE + FW_ADDR_W'((nsid_of(LBADS_512, 1) - 1) * FW_NS_STRIDE) + FW_NS_FORMAT, value);
      tb_check(value == expected, $sformatf("format row written after rst_ni reads %h", value));
      start_pi();
      pi_io("write", OPC_IO_WRITE, 0, 15, nsid_of(LBADS_512, 1), PRCHK_ALL);

      // a PI write stopped by a controller reset, then the same blocks again
      begin
        hal_tb_cmd cmd = pi_cmd(OPC_IO_WRITE, 64, 255, nsid_of(LBADS_512, 1), PRCHK_ALL);
        mem.rd_latency_min = 300;
        mem.rd_latency_max = 300;
        host.submit(cmd);
        repeat (600) @(posedge clk);
        host.flr(0);
        model.golden_unknown(cmd.nsid - 1, 64 << LBADS_512, 256 << LBADS_512);
        for (int b = 0; b < 256; b++)
          model.pi.unknown[hal_tb_pi_model::block_key(cmd.nsid - 1, 64 + u64'(b))] = 1;
      end
      mem.rd_latency_min = 20;
      mem.rd_latency_max = 60;
      bring_up(0, 8, 4);
      pi_io("write after the reset", OPC_IO_WRITE, 64, 255, nsid_of(LBADS_512, 1), PRCHK_ALL);
      pi_io("read after the reset", OPC_IO_READ, 64, 255, nsid_of(LBADS_512, 1), PRCHK_ALL);
      pi_io("read", OPC_IO_READ, 0, 15, nsid_of(LBADS_512, 1), PRCHK_ALL);
    endtask

  endclass

  // completion status: Data Transfer Error over the PI status over the back
  // end's status
  class test_pi_status_precedence extends pi_test;

    // the back end completes the command with an error after moving all data
    function void back_end_error(hal_tb_cmd cmd);
      u64 key = be.error_key(cmd.nsid - 1, cmd.slba);
      be.error_status[key] = status_media(8'h81);
      be.error_after[key] = cmd.length;
    endfunction

    virtual task run();
      int nsid = nsid_of(LBADS_512, 1);
      hal_tb_cmd cmd;
      start_pi();
      pi_io("write", OPC_IO_WRITE, 0, 15, nsid, PRACT_ALL);

      cmd = pi_cmd(OPC_IO_READ, 0, 15, nsid, PRCHK_ALL);
      back_end_error(cmd);
      cmd.exp_status = status_media(8'h81);
      host.run(cmd);
      expect_status("read with a back-end error", status_media(8'h81));

      model.pi.corrupt(nsid - 1, 9, PI_FIELD_GUARD);
      cmd = pi_cmd(OPC_IO_READ, 0, 15, nsid, PRCHK_ALL);
      back_end_error(cmd);
      run_pi("read with a back-end error and a wrong guard", cmd, status_media(SC_GUARD_CHECK));

      cmd = pi_cmd(OPC_IO_READ, 0, 15, nsid, PRCHK_ALL);
      host_memory.write_error_lines[cmd.data_regions[0].base >> 6] = 1;
      cmd.exp_status = status_generic(SC_DATA_TRANSFER_ERROR);
      host.run(cmd);
      expect_status("read with a host write error and a wrong guard", status_generic(SC_DATA_TRANSFER_ERROR));
      model.pi.heal(nsid - 1, 9);

      cmd = pi_cmd(OPC_IO_WRITE, 100, 15, nsid, PRCHK_ALL);
      pi_check.spoil(cmd, 12, PI_FIELD_APP);
      back_end_error(cmd);
      run_pi("write with a back-end error and a wrong application tag", cmd,
             status_media(SC_APP_TAG_CHECK));

      cmd = pi_cmd(OPC_IO_WRITE, 200, 15, nsid, PRCHK_ALL);
      pi_check.spoil(cmd, 12, PI_FIELD_APP);
      host_memory.read_error_lines[(cmd.data_regions[0].base >> 6) + 2] = 1;
      cmd.exp_status = status_generic(SC_DATA_TRANSFER_ERROR);
      host.run(cmd);
      expect_status("write with a host read error and a wrong application tag",
                    status_generic(SC_DATA_TRANSFER_ERROR));
    endtask

  endclass

  function automatic hal_test select_pi_test(string name);
    case (name)
      "pi_prinfo_matrix": begin
        test_pi_prinfo_matrix test = new();
        return test;
      end
      "pi_fail_positions": begin
        test_pi_fail_positions test = new();
        return test;
      end
      "pi_escapes": begin
        test_pi_escapes test = new();
        return test;
      end
      "pi_ilbrt_check": begin
        test_pi_ilbrt_check test = new();
        return test;
      end
      "pi_mptr_checks": begin
        test_pi_mptr_checks test = new();
        return test;
      end
      "pi_meta_sgl": begin
        test_pi_meta_sgl test = new();
        return test;
      end
      "pi_read_errors": begin
        test_pi_read_errors test = new();
        return test;
      end
      "pi_type0_meta": begin
        test_pi_type0_meta test = new();
        return test;
      end
      "pi_write_zeroes": begin
        test_pi_write_zeroes test = new();
        return test;
      end
      "pi_prp_offset": begin
        test_pi_prp_offset test = new();
        return test;
      end
      "pi_read_packet_fail": begin
        test_pi_read_packet_fail test = new();
        return test;
      end
      "pi_sgl_odd": begin
        test_pi_sgl_odd test = new();
        return test;
      end
      "pi_flr_inflight": begin
        test_pi_flr_inflight test = new();
        return test;
      end
      "pi_long_packets": begin
        test_pi_long_packets test = new();
        return test;
      end
      "pi_ns_format": begin
        test_pi_ns_format test = new();
        return test;
      end
      "pi_status_precedence": begin
        test_pi_status_precedence test = new();
        return test;
      end
      "pi_reset_access": begin
        test_pi_reset_access test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
