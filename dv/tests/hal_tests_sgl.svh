  // sgl lists

  import hal_tb_sgl_pkg::*;

  virtual class sgl_test extends hal_test;

    // blocks of random lengths adding up to length plus extra, spread over
    // segments; no segments puts a single block in the entry
    function hal_tb_sgl_shape shape(int length, int count, int segments, int extra = 0);
      hal_tb_sgl_shape value = new();
      hal_tb_sgl::split(length, count, value.blocks);
      value.blocks[$] += extra;
      if (segments > 0) hal_tb_sgl::spread(value.blocks.size(), segments, value.per_segment);
      return value;
    endfunction

    // blocks of random lengths in segments of the given descriptor counts
    function hal_tb_sgl_shape layout(int length, int per_segment[$], int extra = 0);
      int count = 0;
      foreach (per_segment[i]) count += per_segment[i];
      layout = shape(length, count, 0, extra);
      layout.per_segment = per_segment;
    endfunction

    function hal_tb_cmd list_cmd(int fn, int sqid, logic [7:0] opcode, u64 slba, int nlb, int nsid,
                                 hal_tb_sgl_shape list_shape);
      hal_tb_cmd cmd = host.new_cmd(fn, sqid, opcode, $sformatf("sgl %02h lba %0d", opcode, slba));
      cmd.sqe.nsid = nsid;
      cmd.nsid = nsid;
      cmd.slba = slba;
      cmd.nlb = nlb;
      cmd.sqe.cdw10 = slba[31:0];
      cmd.sqe.cdw11 = slba[63:32];
      cmd.sqe.cdw12 = nlb;
      sgl.build(cmd, model.transfer_length(cmd.sqe), (opcode == OPC_IO_READ) ? DIR_D2H : DIR_H2D,
                list_shape);
      cmd.check_read_data = (opcode == OPC_IO_READ);
      expect_list(cmd);
      return cmd;
    endfunction

    // a failed walk reads segments but no data
    function void expect_list(hal_tb_cmd cmd);
      sgl.predict_walk(cmd);
      host.expect_io(cmd);
      if (cmd.walk_error) cmd.no_host_access = 0;
    endfunction

    task run_list(string what, hal_tb_cmd cmd, hal_status_t expected);
      tb_check(cmd.exp_status == expected, $sformatf("%s: model predicts %s, test expects %s", what,
                                                     status_text(cmd.exp_status),
                                                     status_text(expected)));
      host.run(cmd);
      expect_status(what, expected);
      if (expected != STATUS_SUCCESS)
        tb_check(!be.seen_slba.exists(be.error_key(cmd.nsid - 1, cmd.slba)),
                 $sformatf("%s: the failed command reached the back end", what));
    endtask

    task list_io(string what, int sqid, logic [7:0] opcode, u64 slba, int nlb, int nsid,
                 hal_tb_sgl_shape list_shape, hal_status_t expected = STATUS_SUCCESS);
      run_list($sformatf("%s, %s", what, list_shape.describe()),
               list_cmd(0, sqid, opcode, slba, nlb, nsid, list_shape), expected);
    endtask

    // write with one list, read back with another and with prp, then the
    // reverse: write with prp and read back with a list
    task round_trip(string what, int sqid, u64 slba, int nlb, int nsid, hal_tb_sgl_shape write_shape,
                    hal_tb_sgl_shape read_shape);
      list_io({what, " write"}, sqid, OPC_IO_WRITE, slba, nlb, nsid, write_shape);
      list_io({what, " read"}, sqid % 8 + 1, OPC_IO_READ, slba, nlb, nsid, read_shape);
      host.io(0, sqid, OPC_IO_READ, slba, nlb, nsid, 4 * $urandom_range(1023));
      expect_status({what, " read with prp"}, STATUS_SUCCESS);
      host.io(0, sqid, OPC_IO_WRITE, slba, nlb, nsid, 4 * $urandom_range(1023));
      expect_status({what, " write with prp"}, STATUS_SUCCESS);
      list_io({what, " read after prp"}, sqid, OPC_IO_READ, slba, nlb, nsid, write_shape);
    endtask

    function int lba_bytes(int nsid);
      return 1 << model.ns[nsid-1].lbads;
    endfunction

    function hal_tb_sgl_shape fault(hal_tb_sgl_shape list_shape, sgl_fault_e kind, int segment,
                                    int index, logic [7:0] id = 8'h00);
      list_shape.fault = kind;
      list_shape.fault_segment = segment;
      list_shape.fault_index = (index < 0) ? list_shape.per_segment[segment] : index;
      list_shape.fault_id = id;
      return list_shape;
    endfunction

  endclass

  class test_sgl_list_shapes extends sgl_test;

    virtual task run();
      hal_tb_sgl_shape single;
      start_fn0();

      // fixed shapes on both lba sizes
      for (int nsid = 1; nsid <= 2; nsid++) begin
        int nlb = (nsid == 1) ? 7 : 0;
        int length = (nlb + 1) * lba_bytes(nsid);
        u64 slba = (nsid == 1) ? 64 : 8;
        single = shape(length, 1, 1);
        round_trip("last segment holding one block", 1, slba, nlb, nsid, single,
                   shape(length, 7, 1));
        single = shape(length, 4, 2);
        single.per_segment = '{3, 1};
        round_trip("last segment holding one descriptor", 2, slba + 8, nlb, nsid, single,
                   shape(length, 4, 4));
        round_trip("tiny blocks", 3, slba + 16, nlb, nsid, shape(length, 29, 3), shape(length, 2, 2));
        round_trip("entry block at a byte address", 4, slba + 24, nlb, nsid, shape(length, 1, 0, 7),
                   shape(length, 5, 5));
        round_trip("chain of five segments", 5, slba + 32, 4 * nlb + 3, nsid,
                   shape(4 * length, 11, 5), shape(4 * length, 32, 8, 1));
      end

      // random shapes, lengths and lba sizes
      for (int i = 0; i < 24; i++) begin
        int nsid = 1 + i % 2;
        int nlb = $urandom_range((nsid == 1) ? 63 : 7);
        int length = (nlb + 1) * lba_bytes(nsid);
        u64 slba = (nsid == 1) ? 1000 + 64 * i : 200 + 8 * i;
        round_trip($sformatf("random %0d", i), 1 + i % 8, slba, nlb, nsid,
                   hal_tb_sgl::random_shape(length, $urandom_range(1) * $urandom_range(5000, 1)),
                   hal_tb_sgl::random_shape(length));
      end
    endtask

  endclass

  class test_sgl_list_128k extends sgl_test;

    virtual task run();
      hal_tb_cmd cmds[$];
      start_fn0();

      // 32 data blocks is the limit, 33 is one too many
      round_trip("32 blocks in one segment", 1, 0, 255, 1, shape(MDTS_BYTES, 32, 1),
                 shape(MDTS_BYTES, 32, 4));
      round_trip("32 blocks in eight segments", 2, 256, 31, 2, shape(MDTS_BYTES, 32, 8),
                 shape(MDTS_BYTES, 32, 2, 333));
      list_io("33 blocks in one segment", 3, OPC_IO_WRITE, 1024, 255, 1, shape(MDTS_BYTES, 33, 1),
              status_generic(SC_INVALID_SGL_COUNT));
      list_io("33 blocks in three segments", 4, OPC_IO_READ, 1280, 255, 1, shape(MDTS_BYTES, 33, 3),
              status_generic(SC_INVALID_SGL_COUNT));
      list_io("33 blocks for 4 KiB", 5, OPC_IO_WRITE, 1536, 7, 1, shape(4096, 33, 2),
              status_generic(SC_INVALID_SGL_COUNT));
      list_io("33 blocks for 4 KiB", 6, OPC_IO_READ, 1600, 0, 2, shape(4096, 33, 33),
              status_generic(SC_INVALID_SGL_COUNT));
      list_io("32 blocks after the errors", 7, OPC_IO_READ, 0, 255, 1, shape(MDTS_BYTES, 32, 3));

      // eight 128 KiB lists in flight, then read back with lists and prp
      for (int i = 0; i < 8; i++) begin
        hal_tb_cmd cmd = list_cmd(0, 1 + i, OPC_IO_WRITE, 4096 + 256 * i, 255, 1,
                                  shape(MDTS_BYTES, $urandom_range(32, 24), $urandom_range(6, 1)));
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      cmds.delete();
      for (int i = 0; i < 8; i++) begin
        hal_tb_cmd cmd = (i % 2 == 0) ?
            list_cmd(0, 8 - i, OPC_IO_READ, 4096 + 256 * i, 255, 1, shape(MDTS_BYTES, 32, 1 + i)) :
            host.io_cmd(0, 8 - i, OPC_IO_READ, 4096 + 256 * i, 255, 1, 4 * i);
        host.submit(cmd);
        cmds.push_back(cmd);
      end
      foreach (cmds[i]) host.wait_done(cmds[i]);
      foreach (cmds[i])
        tb_check(cmds[i].cqe.status == STATUS_SUCCESS, $sformatf("%s: %s", cmds[i].describe(),
                                                                 status_text(cmds[i].cqe.status)));
    endtask

  endclass

  class test_sgl_list_errors extends sgl_test;

    logic [7:0] bad_ids[6] = '{8'h10, 8'h50, 8'hF0, 8'h01, 8'h40, 8'h0F};

    task type_faults();
      foreach (bad_ids[i]) begin
        logic [7:0] id = bad_ids[i];
        list_io($sformatf("descriptor %02h in a segment", id), 1 + i % 8,
                (i % 2 == 0) ? OPC_IO_WRITE : OPC_IO_READ, 10000 + 16 * i, 7, 1,
                fault(layout(4096, '{3, 3}), SGL_FAULT_TYPE, i % 2, 1 + i % 2, id),
                status_generic(SC_SGL_TYPE_INVALID));
      end
    endtask

    task length_faults();
      list_io("list one byte short", 4, OPC_IO_WRITE, 10400, 7, 1, shape(4095, 5, 2),
              status_generic(SC_DATA_SGL_LENGTH_INVALID));
      list_io("list one block short", 5, OPC_IO_READ, 10500, 7, 1, shape(3584, 9, 3),
              status_generic(SC_DATA_SGL_LENGTH_INVALID));
      list_io("list of 128 KiB one byte short", 6, OPC_IO_READ, 10600, 255, 1,
              shape(MDTS_BYTES - 1, 32, 4), status_generic(SC_DATA_SGL_LENGTH_INVALID));
      list_io("list one byte long", 7, OPC_IO_WRITE, 11000, 7, 1, shape(4096, 5, 2, 1));
      list_io("list one byte long", 8, OPC_IO_READ, 11000, 7, 1, shape(4096, 5, 2, 1));
      list_io("list 4 KiB long", 1, OPC_IO_WRITE, 11100, 7, 1, shape(4096, 3, 1, 4096));
      list_io("list 4 KiB long", 2, OPC_IO_READ, 11100, 7, 1, shape(4096, 7, 3, 4096));
    endtask

    task segment_faults();
      list_io("segment descriptor in the last segment", 3, OPC_IO_WRITE, 12000, 7, 1,
              fault(shape(4096, 6, 3), SGL_FAULT_SEGMENT_IN_LAST, 0, 0, {SGL_TYPE_SEGMENT, 4'h0}),
              status_generic(SC_INVALID_SGL_SEGMENT));
      list_io("segment descriptor in the last segment", 4, OPC_IO_READ, 12100, 7, 1,
              fault(shape(4096, 3, 2), SGL_FAULT_SEGMENT_IN_LAST, 0, 0, {SGL_TYPE_SEGMENT, 4'h0}),
              status_generic(SC_INVALID_SGL_SEGMENT));
      list_io("last segment descriptor in the last segment", 5, OPC_IO_READ, 12200, 7, 1,
              fault(shape(4096, 8, 4), SGL_FAULT_SEGMENT_IN_LAST, 0, 0,
                    {SGL_TYPE_LAST_SEGMENT, 4'h0}),
              status_generic(SC_INVALID_SGL_SEGMENT));
    endtask

    task read_faults();
      list_io("read error on the first segment", 6, OPC_IO_WRITE, 13000, 7, 1,
              fault(layout(4096, '{3, 3}), SGL_FAULT_READ_ERROR, 0, 0),
              status_generic(SC_DATA_TRANSFER_ERROR));
      list_io("read error on the first segment", 7, OPC_IO_READ, 13100, 7, 1,
              fault(layout(4096, '{3, 3}), SGL_FAULT_READ_ERROR, 0, 2),
              status_generic(SC_DATA_TRANSFER_ERROR));
      list_io("read error on the third segment", 8, OPC_IO_WRITE, 13200, 63, 1,
              fault(layout(32768, '{5, 5, 5, 5}), SGL_FAULT_READ_ERROR, 2, 0),
              status_generic(SC_DATA_TRANSFER_ERROR));
      list_io("read error on the last segment", 1, OPC_IO_READ, 13300, 255, 1,
              fault(layout(MDTS_BYTES, '{10, 10, 12}), SGL_FAULT_READ_ERROR, 2, 1),
              status_generic(SC_DATA_TRANSFER_ERROR));
    endtask

    virtual task run();
      start_fn0();
      type_faults();
      length_faults();
      segment_faults();
      read_faults();
      for (int q = 1; q <= 8; q++)
        round_trip($sformatf("sq %0d after the errors", q), q, 14000 + 64 * q, 15, 1,
                   shape(8192, 9, 3), shape(8192, 4, 1));
      tb_check(fw.count_events(EVT_FATAL_FETCH) == 0, "fatal fetch event after list errors");
    endtask

  endclass

  // links inside a segment with a subtype other than address
  class test_sgl_link_subtype extends sgl_test;

    virtual task run();
      start_fn0();
      list_io("segment link with subtype 1", 2, OPC_IO_WRITE, 10200, 7, 1,
              fault(layout(4096, '{2, 2, 2}), SGL_FAULT_TYPE, 0, -1, {SGL_TYPE_SEGMENT, 4'h1}),
              status_generic(SC_SGL_TYPE_INVALID));
      list_io("last segment link with subtype 2", 3, OPC_IO_READ, 10300, 7, 1,
              fault(layout(4096, '{3, 3}), SGL_FAULT_TYPE, 0, -1, {SGL_TYPE_LAST_SEGMENT, 4'h2}),
              status_generic(SC_SGL_TYPE_INVALID));
      round_trip("after the links", 1, 10400, 7, 1, shape(4096, 5, 2), shape(4096, 3, 3));
    endtask

  endclass

  // list, single-block and prp commands in flight together with back-pressure
  class test_sgl_list_mixed extends sgl_test;

    virtual task run();
      start_fn0();
      mem.ar_ready_pct = 70;
      mem.w_ready_pct = 80;
      mem.r_gap_pct = 20;
      mem.rd_latency_min = 30;
      mem.rd_latency_max = 400;
      be.latency_min = 20;
      be.latency_max = 1500;
      host.random_list_pct = 50;
      host.random_big_pct = 25;
      host.traffic(0, 1, 8, 600, 40);
    endtask

  endclass

  function automatic hal_test select_sgl_test(string name);
    case (name)
      "sgl_list_shapes": begin
        test_sgl_list_shapes test = new();
        return test;
      end
      "sgl_list_128k": begin
        test_sgl_list_128k test = new();
        return test;
      end
      "sgl_list_errors": begin
        test_sgl_list_errors test = new();
        return test;
      end
      "sgl_link_subtype": begin
        test_sgl_link_subtype test = new();
        return test;
      end
      "sgl_list_mixed": begin
        test_sgl_list_mixed test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
