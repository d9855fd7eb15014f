module tb_hal_regs;
  import hal_pkg::*;

  import "DPI-C" function int hal_regs_count();
  import "DPI-C" function string hal_regs_name(input int index);
  import "DPI-C" function longint hal_regs_value(input int index);

  longint header[string];
  bit checked[string];
  int pkg_checks;
  int spec_checks;
  int errors;

  function automatic void compare(string name, longint expected, string source);
    if (!header.exists(name)) begin
      $error("%s is missing from the header table", name);
      errors++;
      return;
    end
    if (checked.exists(name)) begin
      $error("%s is checked twice", name);
      errors++;
    end
    checked[name] = 1'b1;
    if (header[name] != expected) begin
      $error("%s is %0hh in the header and %0hh in %s", name, header[name], expected, source);
      errors++;
    end
  endfunction

  function automatic void pkg(string name, longint expected);
    compare(name, expected, "hal_pkg");
    pkg_checks++;
  endfunction

  // values that hal_pkg does not hold, as the interface specification gives them
  function automatic void spec(string name, longint expected);
    compare(name, expected, "the specification");
    spec_checks++;
  endfunction

  // shift and width of a packed field of hal_pkg, from the struct with only that field set
  function automatic void pkg_field(string name, logic [127:0] ones);
    int shift;
    shift = -1;
    for (int b = 127; b >= 0; b--) begin
      if (ones[b]) begin
        shift = b;
      end
    end
    pkg({name, "_SHIFT"}, shift);
    pkg({name, "_WIDTH"}, $countones(ones));
  endfunction

  // shift from the specification, width from hal_pkg
  function automatic void spec_shift_pkg_width(string name, int shift, int width);
    spec({name, "_SHIFT"}, shift);
    pkg({name, "_WIDTH"}, width);
  endfunction

  function automatic void spec_field(string name, int shift, int width);
    spec({name, "_SHIFT"}, shift);
    spec({name, "_WIDTH"}, width);
  endfunction

  function automatic void check_window();
    pkg("HAL_NUM_FN", NUM_FN);
    pkg("HAL_NUM_POOL_QUEUES", NUM_POOL_QUEUES);
    pkg("HAL_NUM_VECTORS", NUM_VECTORS);
    pkg("HAL_NUM_TAGS", NUM_TAGS);
    pkg("HAL_NUM_NS", NUM_NS);
    pkg("HAL_NUM_PS", NUM_PS);
    pkg("HAL_BAR_ADDR_BITS", BAR_ADDR_W);
    pkg("HAL_BAR_FN_SHIFT", BAR_OFF_W);
    pkg("HAL_BAR_FN_SIZE", 2 ** BAR_OFF_W);
    pkg("HAL_BAR_ADDR(5, HAL_REG_CC)", (5 << BAR_OFF_W) | REG_CC);

    pkg("HAL_REG_CAP_LO", REG_CAP_LO);
    pkg("HAL_REG_CAP_HI", REG_CAP_HI);
    pkg("HAL_REG_VS", REG_VS);
    pkg("HAL_REG_INTMS", REG_INTMS);
    pkg("HAL_REG_INTMC", REG_INTMC);
    pkg("HAL_REG_CC", REG_CC);
    pkg("HAL_REG_CSTS", REG_CSTS);
    pkg("HAL_REG_NSSR", REG_NSSR);
    pkg("HAL_REG_AQA", REG_AQA);
    pkg("HAL_REG_ASQ_LO", REG_ASQ_LO);
    pkg("HAL_REG_ASQ_HI", REG_ASQ_HI);
    pkg("HAL_REG_ACQ_LO", REG_ACQ_LO);
    pkg("HAL_REG_ACQ_HI", REG_ACQ_HI);
  endfunction

  function automatic void check_cap();
    pkg("CAP from fields", CAP_VALUE);
    pkg("HAL_VS_VALUE", VS_VALUE);

    pkg("HAL_CAP_MQES_VALUE", CAP_MQES);
    pkg("HAL_CAP_CQR_VALUE", CAP_CQR);
    pkg("HAL_CAP_AMS_VALUE", CAP_AMS);
    pkg("HAL_CAP_TO_VALUE", CAP_TO);
    pkg("HAL_CAP_DSTRD_VALUE", CAP_DSTRD);
    pkg("HAL_CAP_CSS_VALUE", CAP_CSS);
    pkg("HAL_CAP_MPSMIN_VALUE", CAP_MPSMIN);
    pkg("HAL_CAP_MPSMAX_VALUE", CAP_MPSMAX);
    spec("HAL_CAP_NSSRS_VALUE", 0);
    spec("HAL_CAP_BPS_VALUE", 0);

    spec_shift_pkg_width("HAL_CAP_MQES", 0, $bits(CAP_MQES));
    spec_shift_pkg_width("HAL_CAP_CQR", 16, $bits(CAP_CQR));
    spec_shift_pkg_width("HAL_CAP_AMS", 17, $bits(CAP_AMS));
    spec_shift_pkg_width("HAL_CAP_TO", 24, $bits(CAP_TO));
    spec_shift_pkg_width("HAL_CAP_DSTRD", 32, $bits(CAP_DSTRD));
    spec_field("HAL_CAP_NSSRS", 36, 1);
    spec_shift_pkg_width("HAL_CAP_CSS", 37, $bits(CAP_CSS));
    spec_field("HAL_CAP_BPS", 45, 1);
    spec_shift_pkg_width("HAL_CAP_MPSMIN", 48, $bits(CAP_MPSMIN));
    spec_shift_pkg_width("HAL_CAP_MPSMAX", 52, $bits(CAP_MPSMAX));
  endfunction

  function automatic void check_cc_csts();
    hal_cc_t cc;
    hal_csts_t csts;

    cc = '0;
    cc.en = '1;
    pkg_field("HAL_CC_EN", 128'(cc));
    cc = '0;
    cc.css = '1;
    pkg_field("HAL_CC_CSS", 128'(cc));
    cc = '0;
    cc.mps = '1;
    pkg_field("HAL_CC_MPS", 128'(cc));
    cc = '0;
    cc.ams = '1;
    pkg_field("HAL_CC_AMS", 128'(cc));
    cc = '0;
    cc.shn = '1;
    pkg_field("HAL_CC_SHN", 128'(cc));
    pkg("HAL_FIELD_MASK(HAL_CC_SHN)", 32'(cc));
    spec("HAL_FIELD_GET(0x0000C000u, HAL_CC_SHN)", 3);
    cc = '0;
    cc.iosqes = '1;
    pkg_field("HAL_CC_IOSQES", 128'(cc));
    cc = '0;
    cc.iocqes = '1;
    pkg_field("HAL_CC_IOCQES", 128'(cc));

    pkg("HAL_AMS_RR", AMS_RR);
    pkg("HAL_AMS_WRR_URGENT", AMS_WRR_URGENT);
    pkg("HAL_SHN_NONE", SHN_NONE);
    pkg("HAL_SHN_NORMAL", SHN_NORMAL);
    pkg("HAL_SHN_ABRUPT", SHN_ABRUPT);

    csts = '0;
    csts.rdy = '1;
    pkg_field("HAL_CSTS_RDY", 128'(csts));
    csts = '0;
    csts.cfs = '1;
    pkg_field("HAL_CSTS_CFS", 128'(csts));
    csts = '0;
    csts.shst = '1;
    pkg_field("HAL_CSTS_SHST", 128'(csts));
    csts = '0;
    csts.nssro = '1;
    pkg_field("HAL_CSTS_NSSRO", 128'(csts));
    csts = '0;
    csts.pp = '1;
    pkg_field("HAL_CSTS_PP", 128'(csts));

    pkg("HAL_SHST_NORMAL", SHST_NORMAL);
    pkg("HAL_SHST_OCCURRING", SHST_OCCURRING);
    pkg("HAL_SHST_COMPLETE", SHST_COMPLETE);

    spec_shift_pkg_width("HAL_AQA_ASQS", 0, QPTR_W);
    spec_shift_pkg_width("HAL_AQA_ACQS", 16, QPTR_W);
    pkg("HAL_AQ_BASE_SHIFT", MIN_PAGE_SHIFT);
  endfunction

  function automatic void check_doorbells_msix();
    hal_doorbell_t doorbell;

    pkg("HAL_DB_BASE", REG_DOORBELL_BASE);
    pkg("HAL_DB_END", REG_DOORBELL_END);
    pkg("HAL_DB_STRIDE", 4 << CAP_DSTRD);
    spec("HAL_DB_SQ_TAIL(3)", 'h1018);
    spec("HAL_DB_CQ_HEAD(3)", 'h101C);
    spec_shift_pkg_width("HAL_DB_VALUE", 0, $bits(doorbell.value));

    pkg("HAL_MSIX_TABLE_BASE", REG_MSIX_TABLE_BASE);
    pkg("HAL_MSIX_TABLE_END", REG_MSIX_TABLE_END);
    pkg("HAL_MSIX_PBA_BASE", REG_MSIX_PBA_BASE);
    pkg("HAL_MSIX_PBA_END", REG_MSIX_PBA_END);
    spec("HAL_MSIX_ENTRY_SIZE", 16);
    spec("HAL_MSIX_ADDR_LO", 'h0);
    spec("HAL_MSIX_ADDR_HI", 'h4);
    spec("HAL_MSIX_DATA", 'h8);
    spec("HAL_MSIX_VECTOR_CTRL", 'hC);
    spec_field("HAL_MSIX_MASK", 0, 1);
    spec("HAL_MSIX_ENTRY(5)", 'h2050);
    spec("HAL_MSIX_PBA_WORD(40)", 'h3804);
  endfunction

  function automatic void check_fw_global();
    pkg("HAL_FW_ID", FW_ID);
    pkg("HAL_FW_IRQ_ENABLE", FW_IRQ_ENABLE);
    pkg("HAL_FW_IRQ_STATUS", FW_IRQ_STATUS);
    pkg("HAL_FW_CFG_ERROR", FW_CFG_ERROR);
    pkg("HAL_FW_US_PRESCALE", FW_US_PRESCALE);
    pkg("HAL_FW_VWC_PRESENT", FW_VWC_PRESENT);
    pkg("HAL_FW_THROTTLE", FW_THROTTLE);
    pkg("HAL_FW_NPSS", FW_NPSS);
    pkg("HAL_FW_TAGS_READY", FW_TAGS_READY);
    pkg("HAL_FW_PS_BASE", FW_PS_BASE);
    pkg("HAL_FW_PS(3)", FW_PS_BASE + 12);
    spec("HAL_FW_ID_VALUE", 'h4841_4C01);

    spec_field("HAL_FW_IRQ_MBX", 0, 1);
    spec_field("HAL_FW_IRQ_EVT", 1, 1);
    spec_field("HAL_FW_CFG_ERROR_OVERLAP", 0, 1);
    spec_field("HAL_FW_CFG_ERROR_POOL", 1, 1);
    spec_field("HAL_FW_CFG_ERROR_ENABLED", 2, 1);
    spec_field("HAL_FW_CFG_ERROR_TAG_SUM", 3, 1);
    spec_field("HAL_FW_CFG_ERROR_TAG_ORDER", 4, 1);
    spec_field("HAL_FW_CFG_ERROR_SEG_SUM", 5, 1);
    spec_field("HAL_FW_CFG_ERROR_SEG_ORDER", 6, 1);
    spec_field("HAL_FW_CFG_ERROR_CPL_TAG", 7, 1);
    pkg("HAL_FW_CFG_ERROR_FDP_SHIFT", CFG_ERROR_FDP);
    spec("HAL_FW_CFG_ERROR_FDP_WIDTH", 1);
    pkg("HAL_FW_CFG_ERROR_HMB_SHIFT", CFG_ERROR_HMB);
    spec("HAL_FW_CFG_ERROR_HMB_WIDTH", 1);
    pkg("HAL_FW_CFG_ERROR_NS_FORMAT_SHIFT", CFG_ERROR_NS_FORMAT);
    spec("HAL_FW_CFG_ERROR_NS_FORMAT_WIDTH", 1);

    spec_shift_pkg_width("HAL_FW_US_PRESCALE_VALUE", 0, PRESCALE_W);
    spec("HAL_FW_US_PRESCALE_RESET", 359);
    spec_field("HAL_FW_VWC_PRESENT_BIT", 0, 1);
    spec_field("HAL_FW_THROTTLE_STAGE1", 0, 8);
    spec_field("HAL_FW_THROTTLE_STAGE2", 8, 8);
    spec_shift_pkg_width("HAL_FW_NPSS_VALUE", 0, PS_W);
    spec_field("HAL_FW_TAGS_READY_BIT", 0, 1);
    spec_field("HAL_FW_PS_NON_OPERATIONAL", 0, 1);
  endfunction

  function automatic void check_fw_function();
    hal_fn_status_t status;

    pkg("HAL_FW_FN_BASE", FW_FN_BASE);
    pkg("HAL_FW_FN_STRIDE", FW_FN_STRIDE);
    pkg("HAL_FW_FN(2, HAL_FW_FN_WEIGHT)", FW_FN_BASE + 2 * FW_FN_STRIDE + FW_FN_WEIGHT);
    pkg("HAL_FW_FN_SQ_GRANT", FW_FN_SQ_GRANT);
    pkg("HAL_FW_FN_CQ_GRANT", FW_FN_CQ_GRANT);
    pkg("HAL_FW_FN_VEC_GRANT", FW_FN_VEC_GRANT);
    pkg("HAL_FW_FN_TAG_QUOTA", FW_FN_TAG_QUOTA);
    pkg("HAL_FW_FN_SEG_QUOTA", FW_FN_SEG_QUOTA);
    pkg("HAL_FW_FN_WEIGHT", FW_FN_WEIGHT);
    pkg("HAL_FW_FN_NS_ATTACH", FW_FN_NS_ATTACH);
    pkg("HAL_FW_FN_RD_LIMIT", FW_FN_RD_LIMIT);
    pkg("HAL_FW_FN_SHN_ACK", FW_FN_SHN_ACK);
    pkg("HAL_FW_FN_STATUS", FW_FN_STATUS);

    spec_shift_pkg_width("HAL_FW_GRANT_QUEUE_BASE", 0, POOL_IDX_W);
    spec_shift_pkg_width("HAL_FW_GRANT_VEC_BASE", 0, VEC_W);
    spec_shift_pkg_width("HAL_FW_GRANT_COUNT", 16, POOL_CNT_W);
    spec_shift_pkg_width("HAL_FW_TAG_QUOTA_MIN", 0, TAG_CNT_W);
    spec_shift_pkg_width("HAL_FW_TAG_QUOTA_MAX", 16, TAG_CNT_W);
    spec_shift_pkg_width("HAL_FW_SEG_QUOTA_MIN", 0, SEG_SLOT_CNT_W);
    spec_shift_pkg_width("HAL_FW_SEG_QUOTA_MAX", 16, SEG_SLOT_CNT_W);
    spec_field("HAL_FW_WEIGHT_VALUE", 0, 8);
    spec_shift_pkg_width("HAL_FW_RD_LIMIT_VALUE", 0, BE_RD_LIMIT_W);
    pkg("HAL_FW_RD_LIMIT_UNIT", CHUNK_BYTES);

    status = '0;
    status.en = '1;
    pkg_field("HAL_FW_STATUS_EN", 128'(status));
    status = '0;
    status.rdy = '1;
    pkg_field("HAL_FW_STATUS_RDY", 128'(status));
    status = '0;
    status.cfs = '1;
    pkg_field("HAL_FW_STATUS_CFS", 128'(status));
    status = '0;
    status.shst = '1;
    pkg_field("HAL_FW_STATUS_SHST", 128'(status));
    status = '0;
    status.quiesce = '1;
    pkg_field("HAL_FW_STATUS_QUIESCE", 128'(status));
  endfunction

  function automatic void check_fw_namespace_features();
    hal_ns_t ns_entry;

    pkg("HAL_FW_NS_BASE", FW_NS_BASE);
    pkg("HAL_FW_NS_STRIDE", FW_NS_STRIDE);
    pkg("HAL_FW_NS(4, HAL_FW_NS_FORMAT)", FW_NS_BASE + 4 * FW_NS_STRIDE + FW_NS_FORMAT);
    pkg("HAL_FW_NS_NSZE_LO", FW_NS_NSZE_LO);
    pkg("HAL_FW_NS_NSZE_HI", FW_NS_NSZE_HI);
    pkg("HAL_FW_NS_FORMAT", FW_NS_FORMAT);
    pkg("HAL_FW_NS_LBADS_SHIFT", NS_FORMAT_LBADS);
    pkg("HAL_FW_NS_LBADS_WIDTH", $bits(ns_entry.lbads));
    pkg("HAL_FW_NS_VALID_SHIFT", NS_FORMAT_VALID);
    spec("HAL_FW_NS_VALID_WIDTH", 1);
    pkg("HAL_FW_NS_META_SHIFT", NS_FORMAT_META);
    pkg("HAL_FW_NS_META_WIDTH", $bits(ns_entry.meta));
    pkg("HAL_FW_NS_PI_SHIFT", NS_FORMAT_PI);
    pkg("HAL_FW_NS_PI_WIDTH", $bits(ns_entry.pi_type));

    pkg("HAL_FW_FEAT_BASE", FW_FEAT_BASE);
    pkg("HAL_FW_FEAT_END", FW_FEAT_END);
    pkg("HAL_FW_FEAT_FN_STRIDE", FW_FEAT_FN_STRIDE);
    pkg("HAL_FW_FEAT(3, HAL_FW_FEAT_IC_SAVED)",
        FW_FEAT_BASE + 3 * FW_FEAT_FN_STRIDE + FW_FEAT_IC_SAVED);
    pkg("HAL_FW_FEAT_ARB_DEFAULT", FW_FEAT_ARB_DEFAULT);
    pkg("HAL_FW_FEAT_ARB_SAVED", FW_FEAT_ARB_SAVED);
    pkg("HAL_FW_FEAT_PM_DEFAULT", FW_FEAT_PM_DEFAULT);
    pkg("HAL_FW_FEAT_PM_SAVED", FW_FEAT_PM_SAVED);
    pkg("HAL_FW_FEAT_VWC_DEFAULT", FW_FEAT_VWC_DEFAULT);
    pkg("HAL_FW_FEAT_VWC_SAVED", FW_FEAT_VWC_SAVED);
    pkg("HAL_FW_FEAT_IC_DEFAULT", FW_FEAT_IC_DEFAULT);
    pkg("HAL_FW_FEAT_IC_SAVED", FW_FEAT_IC_SAVED);
    pkg("HAL_FW_FEAT_IVC_DEFAULT", FW_FEAT_IVC_DEFAULT);
    pkg("HAL_FW_FEAT_APST_DEFAULT", FW_FEAT_APST_DEFAULT);
    pkg("HAL_FW_FEAT_APST_SAVED", FW_FEAT_APST_SAVED);
    pkg("HAL_FW_FEAT_HCTM_DEFAULT", FW_FEAT_HCTM_DEFAULT);
    pkg("HAL_FW_FEAT_HCTM_SAVED", FW_FEAT_HCTM_SAVED);
    pkg("HAL_FW_FEAT_SAVED_VALID", FW_FEAT_SAVED_VALID);
    spec("HAL_FW_FEAT_VWC_CURRENT", 'h38);
    spec_field("HAL_FW_FEAT_IVC_CD", 16, 1);
    pkg("HAL_FW_FEAT_SAVED_BIT(HAL_FID_HCTM)", 1 << FID_HCTM);
    pkg("HAL_FW_FEAT_IVC_SAVED_BASE", FW_FEAT_IVC_SAVED_BASE);
    pkg("HAL_FW_FEAT_IVC_SAVED(40)", FW_FEAT_IVC_SAVED_BASE + 4);
    pkg("HAL_FW_FEAT_IVC_SAVED_VALID_BASE", FW_FEAT_IVC_SAVED_VALID_BASE);
    pkg("HAL_FW_FEAT_IVC_SAVED_VALID(40)", FW_FEAT_IVC_SAVED_VALID_BASE + 4);
    pkg("HAL_FW_FEAT_APST_TABLE_DEFAULT", FW_FEAT_APST_TABLE_DEFAULT);
    pkg("HAL_FW_FEAT_APST_TABLE_SAVED", FW_FEAT_APST_TABLE_SAVED);
    pkg("HAL_FW_FEAT_APST_TABLE_CURRENT", FW_FEAT_APST_TABLE_CURRENT);
    pkg("HAL_APST_ENTRIES", APST_ENTRIES);

    pkg("HAL_FID_ARBITRATION", FID_ARBITRATION);
    pkg("HAL_FID_POWER_MGMT", FID_POWER_MGMT);
    pkg("HAL_FID_VWC", FID_VWC);
    pkg("HAL_FID_NUM_QUEUES", FID_NUM_QUEUES);
    pkg("HAL_FID_INT_COALESCING", FID_INT_COALESCING);
    pkg("HAL_FID_INT_VECTOR_CFG", FID_INT_VECTOR_CFG);
    pkg("HAL_FID_APST", FID_APST);
    pkg("HAL_FID_HMB", FID_HMB);
    pkg("HAL_FID_HCTM", FID_HCTM);
  endfunction

  function automatic void check_fw_power();
    pkg("HAL_FW_PWR_BASE", FW_PWR_BASE);
    pkg("HAL_FW_PWR_END", FW_PWR_END);
    pkg("HAL_FW_PWR_STATE", FW_PWR_BASE + FW_PWR_STATE);
    pkg("HAL_FW_PWR_THERMAL_STAGE", FW_PWR_BASE + FW_PWR_THERMAL_STAGE);
    pkg("HAL_FW_PWR_TMT1_COUNT", FW_PWR_BASE + FW_PWR_TMT1_COUNT);
    pkg("HAL_FW_PWR_TMT2_COUNT", FW_PWR_BASE + FW_PWR_TMT2_COUNT);
    pkg("HAL_FW_PWR_TMT1_TIME", FW_PWR_BASE + FW_PWR_TMT1_TIME);
    pkg("HAL_FW_PWR_TMT2_TIME", FW_PWR_BASE + FW_PWR_TMT2_TIME);
    pkg("HAL_FW_PWR_LAST_TEMP", FW_PWR_BASE + FW_PWR_LAST_TEMP);

    spec_shift_pkg_width("HAL_FW_PWR_STATE_DEVICE", 0, PS_W);
    spec_shift_pkg_width("HAL_FW_PWR_STATE_REQUESTED", 8, PS_W);
    spec_field("HAL_FW_PWR_STATE_PENDING", 16, 1);
    spec_field("HAL_FW_PWR_STATE_IDLE", 17, 1);
    spec_field("HAL_FW_PWR_STATE_PICKS", 18, 1);
    spec_field("HAL_FW_PWR_STAGE", 0, 2);
    spec_shift_pkg_width("HAL_FW_PWR_TEMP", 0, TEMP_W);
    spec_field("HAL_FW_PWR_TEMP_SEEN", 31, 1);
  endfunction

  function automatic void check_fw_placement();
    hal_fdp_cfg_t   fdp_config;
    hal_fdp_row_t   row;
    hal_ruh_xlate_t xlate;

    pkg("HAL_FW_FDP_BASE", FW_FDP_BASE);
    pkg("HAL_FW_FDP_END", FW_FDP_END);
    pkg("HAL_FW_FDP_CONFIG", FW_FDP_BASE + FW_FDP_CONFIG);
    pkg("HAL_FW_FDP_MAXPIDS", FW_FDP_BASE + FW_FDP_MAXPIDS);
    pkg("HAL_FW_FDP_STAGE_NPH", FW_FDP_BASE + FW_FDP_STAGE_NPH);
    pkg("HAL_FW_FDP_STAGE_RUHID", FW_FDP_BASE + FW_FDP_STAGE_RUHID);
    pkg("HAL_FW_FDP_COMMIT", FW_FDP_BASE + FW_FDP_COMMIT);
    pkg("HAL_FW_FDP_LOST_EVENTS", FW_FDP_BASE + FW_FDP_LOST_EVENTS);
    pkg("HAL_FW_FDP_ROW_BASE", FW_FDP_BASE + FW_FDP_ROW_BASE);
    pkg("HAL_FW_FDP_ROW_STRIDE", FW_FDP_ROW_STRIDE);
    pkg("HAL_FW_FDP_ROW_NPH", FW_FDP_ROW_NPH);
    pkg("HAL_FW_FDP_ROW_RUHID", FW_FDP_ROW_RUHID);
    pkg("HAL_FW_FDP_ROW(3, HAL_FW_FDP_ROW_RUHID)",
        FW_FDP_BASE + FW_FDP_ROW_BASE + 3 * FW_FDP_ROW_STRIDE + FW_FDP_ROW_RUHID);

    spec_shift_pkg_width("HAL_FW_FDP_ENABLE", 0, $bits(fdp_config.enable));
    spec_shift_pkg_width("HAL_FW_FDP_NRG", 8, $bits(fdp_config.nrg));
    spec_shift_pkg_width("HAL_FW_FDP_RGIF", 16, $bits(fdp_config.rgif));
    spec_shift_pkg_width("HAL_FW_FDP_MAXPIDS_VALUE", 0, $bits(fdp_config.maxpids));
    spec_shift_pkg_width("HAL_FW_FDP_NPH", 0, $bits(row.nph));
    spec_shift_pkg_width("HAL_FW_FDP_COMMIT_NS", 0, NS_IDX_W);
    spec("HAL_FW_FDP_LOST_EVENTS_MAX", 'hFFFF_FFFF);
    spec_shift_pkg_width("HAL_FW_FDP_RUHID", 0, $bits(row.ruhid[0]));
    spec("HAL_FW_FDP_RUHID_STRIDE", 4);
    spec("HAL_FW_FDP_RUHID_PUT(5, 0xA)", 'hA << 20);

    pkg("HAL_FDP_GROUPS", FDP_GROUPS);
    pkg("HAL_FDP_RUHS", FDP_RUHS);
    pkg("HAL_FDP_NS_HANDLES", FDP_NS_HANDLES);
    spec("HAL_FDP_RGIF_MAX", 13);
    pkg("HAL_FDP_PID_BITS", PID_W);
    spec("HAL_FDP_PID(3, 5, 2)", (3 << 14) | 5);

    xlate = '0;
    xlate.ruhid = '1;
    pkg_field("HAL_RUH_XLATE_RUHID", 128'(xlate));
    xlate = '0;
    xlate.group = '1;
    pkg_field("HAL_RUH_XLATE_GROUP", 128'(xlate));
    xlate = '0;
    xlate.valid = '1;
    pkg_field("HAL_RUH_XLATE_VALID", 128'(xlate));

    spec("HAL_RUHS_NRUHSD", 14);
    pkg("HAL_RUHS_HEADER_BYTES", FDP_HEADER_BYTES);
    pkg("HAL_RUHS_DESC_BYTES", FDP_DESC_BYTES);
    spec("HAL_RUHS_DESC(3)", 16 + 32 * 3);
    spec("HAL_RUHS_DESC_PID", 0);
    spec("HAL_RUHS_DESC_RUHID", 2);
    spec("HAL_RUHS_DESC_EARUTR", 4);
    spec("HAL_RUHS_DESC_RUAMW", 8);
  endfunction

  function automatic void check_fw_buffer();
    hal_hmb_status_e status;

    pkg("HAL_FW_HMB_BASE", FW_HMB_BASE);
    pkg("HAL_FW_HMB_END", FW_HMB_END);
    pkg("HAL_FW_HMB_MIN", FW_HMB_BASE + FW_HMB_MIN);
    pkg("HAL_FW_HMB_MINDS", FW_HMB_BASE + FW_HMB_MINDS);
    pkg("HAL_FW_HMB_CONFIG", FW_HMB_BASE + FW_HMB_CONFIG);
    pkg("HAL_FW_HMB_RELEASE", FW_HMB_BASE + FW_HMB_RELEASE);
    pkg("HAL_FW_HMB_STATE", FW_HMB_BASE + FW_HMB_STATE);
    pkg("HAL_FW_HMB_HSIZE", FW_HMB_BASE + FW_HMB_HSIZE);
    pkg("HAL_FW_HMB_LIST_LO", FW_HMB_BASE + FW_HMB_LIST_LO);
    pkg("HAL_FW_HMB_LIST_HI", FW_HMB_BASE + FW_HMB_LIST_HI);
    pkg("HAL_FW_HMB_LIST_COUNT", FW_HMB_BASE + FW_HMB_LIST_COUNT);

    spec_shift_pkg_width("HAL_FW_HMB_HMMAXD", 0, HMB_MAXD_W);
    pkg("HAL_FW_HMB_HMNAR_SHIFT", HMB_CONFIG_HMNAR);
    spec("HAL_FW_HMB_HMNAR_WIDTH", 1);
    spec_field("HAL_FW_HMB_RELEASE_BIT", 0, 1);
    pkg("HAL_FW_HMB_ENABLED_SHIFT", HMB_STATE_ENABLED);
    pkg("HAL_FW_HMB_LOADING_SHIFT", HMB_STATE_LOADING);
    pkg("HAL_FW_HMB_RELEASE_WAIT_SHIFT", HMB_STATE_RELEASE_WAIT);
    pkg("HAL_FW_HMB_DRAINING_SHIFT", HMB_STATE_DRAINING);
    pkg("HAL_FW_HMB_RECORD_SHIFT", HMB_STATE_RECORD);
    pkg("HAL_FW_HMB_HMNARE_SHIFT", HMB_STATE_HMNARE);
    pkg("HAL_FW_HMB_CLOSED_SHIFT", HMB_STATE_CLOSED);
    pkg("HAL_FW_HMB_RETURNED_SHIFT", HMB_STATE_RETURNED);
    spec("HAL_FW_HMB_ENABLED_WIDTH", 1);
    spec("HAL_FW_HMB_LOADING_WIDTH", 1);
    spec("HAL_FW_HMB_RELEASE_WAIT_WIDTH", 1);
    spec("HAL_FW_HMB_DRAINING_WIDTH", 1);
    spec("HAL_FW_HMB_RECORD_WIDTH", 1);
    spec("HAL_FW_HMB_HMNARE_WIDTH", 1);
    spec("HAL_FW_HMB_CLOSED_WIDTH", 1);
    spec("HAL_FW_HMB_RETURNED_WIDTH", 1);

    pkg("HAL_HMB_DESCRIPTORS", HMB_DESCS);
    pkg("HAL_HMB_DESC_BYTES", HMB_DESC_BYTES);
    spec("HAL_HMB_UNIT_BYTES", 4096);
    spec_field("HAL_HMB_EHM", 0, 1);
    spec_field("HAL_HMB_MR", 1, 1);
    spec_field("HAL_HMB_HMNARE", 2, 1);
    spec("HAL_HMB_ATTR_BYTES", 4096);
    spec("HAL_HMB_ATTR_HSIZE", 0);
    spec("HAL_HMB_ATTR_HMDLAL", 4);
    spec("HAL_HMB_ATTR_HMDLAU", 8);
    spec("HAL_HMB_ATTR_HMDLEC", 12);

    status = HMB_SUCCESS;
    pkg("HAL_HMB_SUCCESS", status);
    status = HMB_DISABLED;
    pkg("HAL_HMB_DISABLED", status);
    status = HMB_OUT_OF_RANGE;
    pkg("HAL_HMB_OUT_OF_RANGE", status);
    status = HMB_RESTRICTED;
    pkg("HAL_HMB_RESTRICTED", status);
    status = HMB_HOST_ERROR;
    pkg("HAL_HMB_HOST_ERROR", status);
    status = HMB_ABORTED;
    pkg("HAL_HMB_ABORTED", status);
  endfunction

  function automatic void check_fw_mailbox();
    hal_status_t status;
    hal_move_req_t move;

    pkg("HAL_FW_MBX_STATUS", FW_MBX_STATUS);
    pkg("HAL_FW_MBX_CMD_POP", FW_MBX_CMD_POP);
    pkg("HAL_FW_MBX_CMD_TAG", FW_MBX_CMD_TAG);
    pkg("HAL_FW_MBX_CMD_ENTRY", FW_MBX_CMD_ENTRY);
    pkg("HAL_FW_MBX_CPL_TAG", FW_MBX_CPL_TAG);
    pkg("HAL_FW_MBX_CPL_DW0", FW_MBX_CPL_DW0);
    pkg("HAL_FW_MBX_CPL_STATUS", FW_MBX_CPL_STATUS);
    pkg("HAL_FW_MOVE_TAG", FW_MOVE_TAG);
    pkg("HAL_FW_MOVE_CMD_OFFSET", FW_MOVE_CMD_OFFSET);
    pkg("HAL_FW_MOVE_CONTROL", FW_MOVE_CONTROL);
    pkg("HAL_FW_MOVE_STATUS", FW_MOVE_STATUS);
    pkg("HAL_FW_MOVE_TOTAL", FW_MOVE_TOTAL);
    pkg("HAL_FW_MBX_BUFFER", FW_MBX_BUFFER);
    pkg("HAL_FW_MBX_BUFFER_SIZE", MBX_BUFFER_ROWS * BEAT_BYTES);
    pkg("HAL_FW_MBX_ENTRY_DWORDS", SQE_BYTES / 4);

    spec_field("HAL_FW_MBX_COUNT", 0, 5);
    spec_shift_pkg_width("HAL_FW_MBX_TAG", 0, TAG_W);
    spec_shift_pkg_width("HAL_FW_MBX_FN", 16, FN_W);

    status = '0;
    status.sc = '1;
    pkg_field("HAL_STATUS_SC", 128'(status));
    status = '0;
    status.sct = '1;
    pkg_field("HAL_STATUS_SCT", 128'(status));
    status = '0;
    status.crd = '1;
    pkg_field("HAL_STATUS_CRD", 128'(status));
    status = '0;
    status.more = '1;
    pkg_field("HAL_STATUS_MORE", 128'(status));
    status = '0;
    status.dnr = '1;
    pkg_field("HAL_STATUS_DNR", 128'(status));
    pkg("HAL_SCT_GENERIC", SCT_GENERIC);
    pkg("HAL_SCT_CMD_SPECIFIC", SCT_CMD_SPECIFIC);
    pkg("HAL_SCT_MEDIA", SCT_MEDIA);
    pkg("HAL_SC_METADATA_SGL_LENGTH_INVALID", SC_METADATA_SGL_LENGTH_INVALID);
    pkg("HAL_SC_INVALID_PI", SC_INVALID_PI);
    pkg("HAL_SC_GUARD_CHECK", SC_GUARD_CHECK);
    pkg("HAL_SC_APP_TAG_CHECK", SC_APP_TAG_CHECK);
    pkg("HAL_SC_REF_TAG_CHECK", SC_REF_TAG_CHECK);

    spec_shift_pkg_width("HAL_FW_MOVE_LENGTH", 0, $bits(move.length));
    spec_shift_pkg_width("HAL_FW_MOVE_ROW", 16, $bits(move.buf_row));
    spec_shift_pkg_width("HAL_FW_MOVE_FROM_HOST", 31, $bits(move.dir));
    pkg("HAL_FW_MOVE_ROW_BYTES", BEAT_BYTES);
    spec_field("HAL_FW_MOVE_BUSY", 0, 1);
    spec_field("HAL_FW_MOVE_DONE", 1, 1);
    spec_field("HAL_FW_MOVE_ERROR", 2, 1);
  endfunction

  function automatic void check_fw_events();
    hal_event_t event_entry;

    pkg("HAL_FW_EVT_STATUS", FW_EVT_STATUS);
    pkg("HAL_FW_EVT_DW0", FW_EVT_DW0);
    pkg("HAL_FW_EVT_DW1", FW_EVT_DW1);
    pkg("HAL_FW_EVT_POP", FW_EVT_POP);
    pkg("HAL_FW_EVT_ARG0", FW_EVT_ARG0);

    spec_field("HAL_FW_EVT_COUNT", 0, 6);
    spec_field("HAL_FW_EVT_OVERFLOW", 31, 1);
    event_entry = '0;
    event_entry.kind = hal_event_e'('1);
    pkg_field("HAL_FW_EVT_KIND", 128'(event_entry));
    event_entry = '0;
    event_entry.reason = '1;
    pkg_field("HAL_FW_EVT_REASON", 128'(event_entry));
    event_entry = '0;
    event_entry.fn = '1;
    pkg_field("HAL_FW_EVT_FN", 128'(event_entry));
    spec_shift_pkg_width("HAL_FW_EVT_ARG0_VALUE", 0, $bits(event_entry.arg0));

    pkg("HAL_EVT_BAD_DOORBELL", EVT_BAD_DOORBELL);
    pkg("HAL_EVT_CTRL_ENABLE", EVT_CTRL_ENABLE);
    pkg("HAL_EVT_CTRL_RESET", EVT_CTRL_RESET);
    pkg("HAL_EVT_FLR", EVT_FLR);
    pkg("HAL_EVT_SHUTDOWN", EVT_SHUTDOWN);
    pkg("HAL_EVT_FATAL_FETCH", EVT_FATAL_FETCH);
    pkg("HAL_EVT_FATAL_CQ_WRITE", EVT_FATAL_CQ_WRITE);
    pkg("HAL_EVT_MSIX_WRITE_ERROR", EVT_MSIX_WRITE_ERROR);
    pkg("HAL_EVT_FEATURE_SAVE", EVT_FEATURE_SAVE);
    pkg("HAL_EVT_THERMAL_STAGE", EVT_THERMAL_STAGE);
    pkg("HAL_EVT_POWER_STATE", EVT_POWER_STATE);
    pkg("HAL_EVT_FDP_INVALID_PID", EVT_FDP_INVALID_PID);
    pkg("HAL_EVT_HMB_ENABLED", EVT_HMB_ENABLED);
    pkg("HAL_EVT_HMB_DISABLE_REQUEST", EVT_HMB_DISABLE_REQUEST);
    spec_field("HAL_EVT_HMB_RETURNED", 0, 1);

    pkg("HAL_DB_NO_QUEUE", DB_NO_QUEUE);
    pkg("HAL_DB_TAIL_RANGE", DB_TAIL_RANGE);
    pkg("HAL_DB_TAIL_LAPS", DB_TAIL_LAPS);
    pkg("HAL_DB_HEAD_RANGE", DB_HEAD_RANGE);
    pkg("HAL_DB_HEAD_BEYOND_TAIL", DB_HEAD_BEYOND_TAIL);

    spec("HAL_PS_REASON_HOST", 0);
    spec("HAL_PS_REASON_AUTONOMOUS", 1);
    spec("HAL_PS_REASON_WAKE", 2);
  endfunction

  initial begin
    int count;
    string name;

    count = hal_regs_count();
    for (int index = 0; index < count; index++) begin
      name = hal_regs_name(index);
      if (header.exists(name)) begin
        $error("%s appears twice in the header table", name);
        errors++;
      end
      header[name] = hal_regs_value(index);
    end

    check_window();
    check_cap();
    check_cc_csts();
    check_doorbells_msix();
    check_fw_global();
    check_fw_function();
    check_fw_namespace_features();
    check_fw_power();
    check_fw_placement();
    check_fw_buffer();
    check_fw_mailbox();
    check_fw_events();

    foreach (header[entry]) begin
      if (!checked.exists(entry)) begin
        $error("%s of the header is not checked", entry);
        errors++;
      end
    end

    $display("[regs] %0d header entries, %0d checked against hal_pkg, %0d against the specification",
             count, pkg_checks, spec_checks);
    if (errors == 0 && pkg_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
