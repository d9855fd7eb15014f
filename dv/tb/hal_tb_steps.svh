  // steps shared by the tests

  bit irq_exact[NUM_FN];
  longint unsigned test_start_cycle;

  initial foreach (irq_exact[f]) irq_exact[f] = 1;

  task automatic boot();
    fw.wait_tags_ready();
    fw.write(FW_IRQ_ENABLE, 3);
    fw.namespace(0, 64'h10_0000, 9);
    fw.namespace(1, 64'h4_0000, 12);
    for (int f = 0; f < NUM_FN; f++) begin
      fw.feature_default(f, FW_FEAT_ARB_DEFAULT, FID_ARBITRATION, 32'h0000_0003);
      fw.feature_default(f, FW_FEAT_PM_DEFAULT, FID_POWER_MGMT, 32'h0);
      fw.feature_default(f, FW_FEAT_VWC_DEFAULT, FID_VWC, 32'h0);
      fw.feature_default(f, FW_FEAT_IC_DEFAULT, FID_INT_COALESCING, 32'h0);
      fw.feature_default(f, FW_FEAT_APST_DEFAULT, FID_APST, 32'h0);
      fw.feature_default(f, FW_FEAT_HCTM_DEFAULT, FID_HCTM, 32'h0);
      fw.write(FW_FEAT_BASE + FW_ADDR_W'(f * FW_FEAT_FN_STRIDE) + FW_ADDR_W'(FW_FEAT_SAVED_VALID),
               0);
    end
    test_start_cycle = cycle;
  endtask

  // resources of one function: queues, vectors and slots
  task automatic setup_function(int fn, int sq_base, int sq_count, int cq_base, int cq_count,
                                int vec_base, int vec_count, int tag_min = 32, int tag_max = 1024,
                                int seg_min = 2, int seg_max = 64);
    fw.grant(fn, sq_base, sq_count, cq_base, cq_count, vec_base, vec_count);
    fw.quota(fn, tag_min, tag_max, seg_min, seg_max);
    fw.attach(fn, 16'h0003);
    begin
      logic [31:0] value;
      fw.read(FW_CFG_ERROR, value);
      tb_check(value == 0, $sformatf("FW_CFG_ERROR %h after the grants of fn %0d", value, fn));
      fw.fn_read(fn, FW_FN_VEC_GRANT, value);
      tb_check(value == ((vec_count << 16) | vec_base),
               $sformatf("fn %0d vector grant reads %h", fn, value));
      fw.fn_read(fn, FW_FN_SQ_GRANT, value);
      tb_check(value == ((sq_count << 16) | sq_base), $sformatf("fn %0d sq grant reads %h", fn, value));
    end
  endtask

  // enabled function with its i/o queues, sq q completing on cq (q - 1) % ncq + 1
  task automatic bring_up(int fn, int nsq, int ncq, int sq_entries = 64, int cq_entries = 64,
                          int ams = 0);
    host.enable(fn, 32, 32, 0, ams);
    host.set_features(.fn(fn), .fid(FID_NUM_QUEUES), .cdw11(((ncq - 1) << 16) | (nsq - 1)));
    for (int q = 1; q <= ncq; q++) host.create_cq(fn, q, cq_entries);
    for (int q = 1; q <= nsq; q++) host.create_sq(fn, q, sq_entries, (q - 1) % ncq + 1);
  endtask

  // the usual start: function 0 with 8 sqs, 4 cqs and 5 vectors
  task automatic start_fn0(int nsq = 8, int ncq = 4);
    boot();
    setup_function(0, 0, 8, 0, 4, 0, 5);
    bring_up(0, nsq, ncq);
  endtask

  task automatic report_outstanding();
    int shown = 0;
    foreach (host.fns[f])
      foreach (host.fns[f].outstanding[key]) begin
        hal_tb_cmd cmd = host.fns[f].outstanding[key];
        if (shown++ < 12)
          $display("  outstanding: %s submitted at cycle %0d", cmd.describe(), cmd.submit_cycle);
      end
  endtask

  // every vector that got an entry gets a message after its last entry; a
  // count below one message per entry is reported, and the tests that send
  // entries one at a time check that count exactly
  int unsigned merged_messages;

  task automatic check_interrupts();
    foreach (host.fns[f]) begin
      if (!host.fns[f].enabled || !irq_exact[f]) continue;
      for (int v = 0; v < model.fc[f].vec_count; v++) begin
        int key = vector_key(f, v);
        longint unsigned entries = host_memory.cq_acked_by_vector.exists(key) ?
            host_memory.cq_acked_by_vector[key] : 0;
        longint unsigned messages = host_memory.msix_count.exists(key) ? host_memory.msix_count[key] : 0;
        if (entries == messages || !mem.last_entry_cycle.exists(key)) continue;
        tb_check(messages > 0 && mem.msix_last_cycle[key] >= mem.last_entry_cycle[key],
                 $sformatf("fn %0d vector %0d: no message after its last entry", f, v));
        if (messages != entries) begin
          merged_messages += entries - messages;
          $display("measure: fn %0d vector %0d: %0d messages for %0d entries", f, v, messages,
                   entries);
        end
      end
    end
  endtask

  function automatic bit interrupts_settled();
    foreach (host.fns[f]) begin
      if (!host.fns[f].enabled || !irq_exact[f]) continue;
      for (int v = 0; v < model.fc[f].vec_count; v++) begin
        int key = vector_key(f, v);
        longint unsigned entries = host_memory.cq_acked_by_vector.exists(key) ?
            host_memory.cq_acked_by_vector[key] : 0;
        longint unsigned messages = host_memory.msix_count.exists(key) ? host_memory.msix_count[key] : 0;
        if (entries != messages && mem.last_entry_cycle.exists(key) &&
            (!mem.msix_last_cycle.exists(key) || mem.msix_last_cycle[key] < mem.last_entry_cycle[key]))
          return 0;
      end
    end
    return 1;
  endfunction

  task automatic finish_test();
    host.wait_idle();
    repeat (300) @(posedge clk);
    for (int i = 0; i < 20 && !interrupts_settled(); i++) repeat (100) @(posedge clk);
    check_interrupts();
    $display("summary: %0d completions, %0d checks, host reads %0d writes %0d, back end %0d commands",
             host.completed, check_count, mem.reads_accepted, mem.writes_accepted, be.commands);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else begin
      if (check_count == 0) $display("ERROR: no check ran");
      $error("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  endtask

  task automatic expect_status(string what, hal_status_t expected);
    tb_check(host.last_status == expected, $sformatf("%s: status %s, expected %s", what,
                                                     status_text(host.last_status),
                                                     status_text(expected)));
  endtask

  task automatic expect_dw0(string what, logic [31:0] expected);
    tb_check(host.last_dw0 == expected, $sformatf("%s: dw0 %h, expected %h", what, host.last_dw0,
                                                  expected));
  endtask

  // a write followed by a read of the same blocks
  task automatic write_read(int fn, int sqid, u64 slba, int nlb, int nsid = 1, int offset = 0,
                            int form = 0, int list_offset = 0);
    host.io(fn, sqid, OPC_IO_WRITE, slba, nlb, nsid, offset, data_form_e'(form),
            list_offset);
    expect_status($sformatf("write lba %0d", slba), STATUS_SUCCESS);
    host.io(fn, sqid, OPC_IO_READ, slba, nlb, nsid, offset, data_form_e'(form),
            list_offset);
    expect_status($sformatf("read lba %0d", slba), STATUS_SUCCESS);
  endtask

  task automatic run_test(string name);
    case (name)
      "enable_identify": t_enable_identify();
      "num_queues_grant": t_num_queues_grant();
      "create_delete_checks": t_create_delete_checks();
      "io_prp_forms": t_io_prp_forms();
      "prp_list_mdts_offset": t_prp_list_mdts_offset();
      "decode_checks": t_decode_checks();
      "doorbell_checks": t_doorbell_checks();
      "sq_wrap_lap": t_sq_wrap_lap();
      "fetch_cross_4k": t_fetch_cross_4k();
      "shared_cq_fill": t_shared_cq_fill();
      "cq_head_db_during_park": t_cq_head_db_during_park();
      "pick_stall_no_double": t_pick_stall_no_double();
      "axi_errors": t_axi_errors();
      "be_error_data_in_flight": t_be_error_data_in_flight();
      "interleaved_reads_offset_100": t_interleaved_reads_offset_100();
      "delete_sq_inflight": t_delete_sq_inflight();
      "features_sel": t_features_sel();
      "guide_scenarios": t_guide_scenarios();
      "msix_mask_pba": t_msix_mask_pba();
      "coalesce_timing": t_coalesce_timing();
      "reset_mid_traffic": t_reset_mid_traffic();
      "bme_clear_inflight": t_bme_clear_inflight();
      "reset_with_aer": t_reset_with_aer();
      "shutdown_with_aer": t_shutdown_with_aer();
      "apst_wake_during_request": t_apst_wake_during_request();
      "walk_flood_latency": t_walk_flood_latency();
      "arb_shares_wrr": t_arb_shares_wrr();
      "vf_reset_mid_traffic": t_vf_reset_mid_traffic();
      "write_early_be_error": t_write_early_be_error();
      "quota_min_raised": t_quota_min_raised();
      "rd_limit_fairness": t_rd_limit_fairness();
      "unaligned_write_credits": t_unaligned_write_credits();
      "credit_grant_64": t_credit_grant_64();
      "perf_seq_write": t_perf_seq_write();
      "perf_rand_read": t_perf_rand_read();
      "perf_flood_latency": t_perf_flood_latency();
      "random_mixed": t_random_mixed();
      "cq_irq_after_write_ack": t_cq_irq_after_write_ack();
      "sq_head_waits_for_landing": t_sq_head_waits_for_landing();
      "cq_park_order": t_cq_park_order();
      "cq_drain_finds_full": t_cq_drain_finds_full();
      "sq_tail_laps_prefetch": t_sq_tail_laps_prefetch();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
