module tb_hal_features;
  import hal_pkg::*;
  import admin_tb_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned RandomRequests = 3000;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  hal_feat_req_t req;
  logic rsp_valid;
  hal_feat_rsp_t rsp;
  hal_regbus_req_t reg_req;
  hal_regbus_rdata_t reg_rdata;
  logic apst_wr_valid;
  logic [1:0] apst_wr_row;
  logic [HOST_DATA_W-1:0] apst_wr_data;
  logic [1:0] apst_rd_row;
  logic [HOST_DATA_W-1:0] apst_rd_data;
  hal_grant_t [NUM_FN-1:0] grant;
  logic [NUM_FN-1:0] fn_has_ioq;
  logic vwc_present;
  logic [PS_W-1:0] npss;
  logic [NUM_FN-1:0] fn_clear;
  logic enable_valid;
  fn_t enable_fn;
  hal_arb_feat_t [NUM_FN-1:0] arb_feat;
  hal_coalesce_t [NUM_FN-1:0] coalesce;
  logic [NUM_VECTORS-1:0] vector_cd;
  hal_hctm_t hctm;
  logic apst_enable;
  logic [APST_ENTRIES-1:0][63:0] apst_table;
  logic host_ps_valid;
  logic [PS_W-1:0] host_ps;
  logic [PS_W-1:0] device_ps;
  hal_hmb_attr_t hmb_attr;
  logic evt_valid;
  logic evt_ready;
  hal_event_t evt;

  feature_model model;
  string test_name;
  int errors;
  int checks;
  hal_event_t events[$];
  int host_requests[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hal_features u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .reg_i          (reg_req),
      .reg_rdata_o    (reg_rdata),
      .apst_wr_valid_i(apst_wr_valid),
      .apst_wr_row_i  (apst_wr_row),
      .apst_wr_data_i (apst_wr_data),
      .apst_rd_row_i  (apst_rd_row),
      .apst_rd_data_o (apst_rd_data),
      .grant_i        (grant),
      .fn_has_ioq_i   (fn_has_ioq),
      .vwc_present_i  (vwc_present),
      .npss_i         (npss),
      .fn_clear_i     (fn_clear),
      .enable_valid_i (enable_valid),
      .enable_fn_i    (enable_fn),
      .arb_feat_o     (arb_feat),
      .coalesce_o     (coalesce),
      .vector_cd_o    (vector_cd),
      .hctm_o         (hctm),
      .apst_enable_o  (apst_enable),
      .apst_table_o   (apst_table),
      .host_ps_valid_o(host_ps_valid),
      .host_ps_o      (host_ps),
      .device_ps_i    (device_ps),
      .hmb_attr_i     (hmb_attr),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready),
      .evt_o          (evt)
  );

  // watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

  // cycles in which a set and a firmware write of one function meet, to
  // confirm the stimulus timing
  int meetings;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_store.set_i && u_dut.u_store.fw_write_i &&
        u_dut.u_store.fw_fn_i == u_dut.u_store.fn_i) begin
      meetings++;
    end
  end

  // monitors
  always @(negedge clk) begin
    if (rst_n && evt_valid && evt_ready) begin
      events.push_back(evt);
    end
    if (rst_n && host_ps_valid) begin
      host_requests.push_back(int'(host_ps));
    end
  end

  task automatic check(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: seen %0h, expected %0h", what, seen, expected);
    end
  endtask

  task automatic reg_write(int addr, logic [31:0] data);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: 12'(addr - int'(FW_FEAT_BASE)), wdata: data};
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic reg_read(int addr, output logic [31:0] data);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: 12'(addr - int'(FW_FEAT_BASE)), wdata: '0};
    @(negedge clk);
    reg_req = '0;
    data = reg_rdata;
  endtask

  function automatic int block(int fn, logic [5:0] offset);
    return int'(FW_FEAT_BASE) + fn * int'(FW_FEAT_FN_STRIDE) + int'(offset);
  endfunction

  // one request, returns the response
  task automatic feature(bit set, int fn, int fid, int sel, bit sv, logic [31:0] cdw11,
                         output logic [14:0] st, output logic [31:0] dw0);
    req_valid = 1'b1;
    req = '{
        set: set,
        fn: fn_t'(fn),
        fid: 8'(fid),
        sel: hal_sel_e'(sel),
        sv: sv,
        cdw11: cdw11
    };
    #1;
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    st  = rsp.status;
    dw0 = rsp.dw0;
    @(negedge clk);
  endtask

  // request checked against the model, with its side effects
  task automatic expect_feature(string what, bit set, int fn, int fid, int sel, bit sv,
                                logic [31:0] cdw11);
    logic [14:0] st;
    logic [31:0] dw0;
    logic [14:0] expected_st;
    logic [31:0] expected_dw0;
    int events_before;
    int hosts_before;
    events_before = events.size();
    hosts_before  = host_requests.size();
    model.request(set, fn, fid, sel, sv, cdw11, expected_st, expected_dw0);
    feature(set, fn, fid, sel, sv, cdw11, st, dw0);
    repeat (2) @(negedge clk);
    check($sformatf("%s status", what), 64'(st), 64'(expected_st));
    check($sformatf("%s dw0", what), 64'(dw0), 64'(expected_dw0));
    check($sformatf("%s save event", what), 64'(events.size() - events_before),
          64'(model.save_event));
    if (model.save_event && events.size() > events_before) begin
      check($sformatf("%s event kind", what), 64'(events[$].kind), 64'(EVT_FEATURE_SAVE));
      check($sformatf("%s event fid", what), 64'(events[$].arg0), 64'(model.save_fid));
      check($sformatf("%s event fn", what), 64'(events[$].fn), 64'(model.save_fn));
    end
    check($sformatf("%s power request", what), 64'(host_requests.size() - hosts_before),
          64'(model.host_ps_request));
    if (model.host_ps_request && host_requests.size() > hosts_before) begin
      check($sformatf("%s power state", what), 64'(host_requests[$]), 64'(model.host_ps));
    end
  endtask

  task automatic set_grant(int fn, int sq_base, int sq_count, int cq_base, int cq_count,
                           int vec_base, int vec_count);
    grant[fn] = '{
        sq_base: 8'(sq_base),
        sq_count: 9'(sq_count),
        cq_base: 8'(cq_base),
        cq_count: 9'(cq_count),
        vec_base: 9'(vec_base),
        vec_count: 9'(vec_count)
    };
    model.sq_count[fn] = sq_count;
    model.cq_count[fn] = cq_count;
    model.vec_base[fn] = vec_base;
    model.vec_count[fn] = vec_count;
  endtask

  task automatic clear_function(int fn);
    fn_clear = '0;
    fn_clear[fn] = 1'b1;
    @(negedge clk);
    fn_clear = '0;
    model.clear(fn);
    repeat (4) @(negedge clk);
  endtask

  task automatic enable_function(int fn);
    enable_valid = 1'b1;
    enable_fn = fn_t'(fn);
    @(negedge clk);
    enable_valid = 1'b0;
    model.enable(fn);
    repeat (4) @(negedge clk);
  endtask

  task automatic write_ivc_saved(int word, logic [31:0] value);
    reg_write(int'(FW_FEAT_IVC_SAVED_BASE) + 4 * word, value);
    model.firmware_ivc_saved(word, value);
  endtask

  task automatic write_ivc_saved_valid(int word, logic [31:0] value);
    reg_write(int'(FW_FEAT_IVC_SAVED_VALID_BASE) + 4 * word, value);
    model.firmware_ivc_saved_valid(word, value);
  endtask

  task automatic write_staging(logic [2047:0] table_bits);
    for (int row = 0; row < 4; row++) begin
      apst_wr_valid = 1'b1;
      apst_wr_row   = 2'(row);
      apst_wr_data  = table_bits[512*row+:512];
      @(negedge clk);
    end
    apst_wr_valid = 1'b0;
  endtask

  task automatic read_staging(output logic [2047:0] table_bits);
    for (int row = 0; row < 4; row++) begin
      apst_rd_row = 2'(row);
      @(negedge clk);
      table_bits[512*row+:512] = apst_rd_data;
    end
  endtask

  // worked scenarios
  task automatic test_number_of_queues();
    logic [14:0] st;
    logic [31:0] dw0;
    set_grant(0, 0, 8, 0, 4, 0, 8);
    expect_feature("numq capabilities", 0, 0, 'h07, 3, 0, 0);
    expect_feature("numq get before set", 0, 0, 'h07, 0, 0, 0);
    feature(1, 0, 'h07, 0, 0, 32'h000F_000F, st, dw0);
    check("numq 000F000Fh status", 64'(st), 64'(Success));
    check("numq 000F000Fh with 8 sq and 4 cq", 64'(dw0), 64'h0003_0007);
    model.request(1, 0, 'h07, 0, 0, 32'h000F_000F, st, dw0);
    expect_feature("numq get after set", 0, 0, 'h07, 0, 0, 0);
    expect_feature("numq saved falls back", 0, 0, 'h07, 2, 0, 0);
    expect_feature("numq not saveable", 1, 0, 'h07, 0, 1, 32'h0001_0001);
    expect_feature("numq 65535 sq", 1, 0, 'h07, 0, 0, 32'h0000_FFFF);
    expect_feature("numq 65535 cq", 1, 0, 'h07, 0, 0, 32'hFFFF_0000);
    expect_feature("numq small request", 1, 0, 'h07, 0, 0, 32'h0001_0002);
    fn_has_ioq[0] = 1'b1;
    model.has_ioq[0] = 1;
    expect_feature("numq after queue creation", 1, 0, 'h07, 0, 0, 32'h0001_0001);
    fn_has_ioq[0] = 1'b0;
    model.has_ioq[0] = 0;
    expect_feature("numq empty grant", 1, 5, 'h07, 0, 0, 32'h0003_0003);
  endtask

  task automatic test_arbitration();
    reg_write(block(0, FW_FEAT_ARB_DEFAULT), 32'h0101_0103);
    model.firmware_default(0, 'h01, 32'h0101_0103);
    expect_feature("arb capabilities 5h", 0, 0, 'h01, 3, 0, 0);
    expect_feature("arb current", 0, 0, 'h01, 0, 0, 0);
    expect_feature("arb default", 0, 0, 'h01, 1, 0, 0);
    expect_feature("arb saved falls back to default", 0, 0, 'h01, 2, 0, 0);
    expect_feature("arb set 07030302h", 1, 0, 'h01, 0, 0, 32'h0703_0302);
    check("arb hpw", 64'(arb_feat[0].hpw) + 1, 8);
    check("arb mpw", 64'(arb_feat[0].mpw) + 1, 4);
    check("arb lpw", 64'(arb_feat[0].lpw) + 1, 4);
    check("arb burst", 64'(1) << arb_feat[0].ab, 4);
    expect_feature("arb current after set", 0, 0, 'h01, 0, 0, 0);
    expect_feature("arb saved still default", 0, 0, 'h01, 2, 0, 0);
    expect_feature("arb set and save", 1, 0, 'h01, 0, 1, 32'h0201_0003);
    expect_feature("arb saved after save", 0, 0, 'h01, 2, 0, 0);
    expect_feature("arb default unchanged", 0, 0, 'h01, 1, 0, 0);
    expect_feature("arb vf capabilities", 0, 3, 'h01, 3, 0, 0);
    expect_feature("arb vf own value", 1, 3, 'h01, 0, 0, 32'h0505_0501);
    check("arb vf output", 64'(arb_feat[3]), 64'({3'd1, 8'h05, 8'h05, 8'h05}));
    for (int sel = 4; sel < 8; sel++) begin
      expect_feature($sformatf("arb sel %0d", sel), 0, 0, 'h01, sel, 0, 0);
    end
  endtask

  task automatic test_coalescing();
    expect_feature("ic set 0507h", 1, 2, 'h08, 0, 0, 32'h0000_0507);
    check("ic time 500 us", 64'(coalesce[2].time_100us) * 100, 500);
    check("ic threshold 8", 64'(coalesce[2].threshold) + 1, 8);
    expect_feature("ic get", 0, 2, 'h08, 0, 0, 0);
    expect_feature("ic capabilities", 0, 2, 'h08, 3, 0, 0);
  endtask

  task automatic test_hctm();
    expect_feature("hctm set 0154015Eh", 1, 0, 'h10, 0, 0, 32'h0154_015E);
    check("hctm tmt1 340 K", 64'(hctm.tmt1), 340);
    check("hctm tmt2 350 K", 64'(hctm.tmt2), 350);
    expect_feature("hctm rejected pair", 1, 0, 'h10, 0, 0, 32'h015E_0154);
    expect_feature("hctm equal pair", 1, 0, 'h10, 0, 0, 32'h0154_0154);
    check("hctm unchanged", 64'(hctm), 64'h0154_015E);
    expect_feature("hctm tmt2 only", 1, 0, 'h10, 0, 0, 32'h0000_0160);
    expect_feature("hctm tmt1 only", 1, 0, 'h10, 0, 0, 32'h0150_0000);
    expect_feature("hctm back", 1, 0, 'h10, 0, 0, 32'h0154_015E);
    expect_feature("hctm vf set", 1, 4, 'h10, 0, 0, 32'h0100_0200);
    expect_feature("hctm vf get", 0, 4, 'h10, 0, 0, 0);
    expect_feature("hctm vf capabilities", 0, 4, 'h10, 3, 0, 0);
    expect_feature("hctm pf capabilities", 0, 0, 'h10, 3, 0, 0);
  endtask

  task automatic test_power_management();
    npss = 5'd3;
    model.npss = 3;
    device_ps = 5'd1;
    model.device_ps = 1;
    expect_feature("pm above npss", 1, 0, 'h02, 0, 0, 32'h0000_0004);
    expect_feature("pm set ps2 wh3", 1, 0, 'h02, 0, 0, 32'h0000_0062);
    expect_feature("pm get reports device state", 0, 0, 'h02, 0, 0, 0);
    expect_feature("pm vf set", 1, 7, 'h02, 0, 0, 32'h0000_0001);
    expect_feature("pm vf get", 0, 7, 'h02, 0, 0, 0);
    expect_feature("pm save", 1, 0, 'h02, 0, 1, 32'h0000_0021);
    expect_feature("pm saved", 0, 0, 'h02, 2, 0, 0);
    device_ps = 5'd0;
    model.device_ps = 0;
  endtask

  task automatic test_write_cache();
    expect_feature("vwc absent", 1, 1, 'h06, 0, 0, 32'h1);
    expect_feature("vwc absent capabilities", 0, 1, 'h06, 3, 0, 0);
    vwc_present = 1'b1;
    model.vwc_present = 1;
    expect_feature("vwc set", 1, 1, 'h06, 0, 0, 32'h1);
    expect_feature("vwc get", 0, 1, 'h06, 0, 0, 0);
    expect_feature("vwc capabilities", 0, 1, 'h06, 3, 0, 0);
  endtask

  task automatic test_vector_config();
    set_grant(1, 8, 2, 4, 2, 16, 4);
    expect_feature("ivc set iv2", 1, 1, 'h09, 0, 0, 32'h0001_0002);
    check("ivc vector 18 disabled", 64'(vector_cd[18]), 1);
    check("ivc other vectors", 64'(vector_cd & ~(272'(1) << 18)), 0);
    expect_feature("ivc get iv2", 0, 1, 'h09, 0, 0, 32'h0000_0002);
    expect_feature("ivc get iv3", 0, 1, 'h09, 0, 0, 32'h0000_0003);
    expect_feature("ivc iv beyond grant set", 1, 1, 'h09, 0, 0, 32'h0001_0004);
    expect_feature("ivc iv beyond grant get", 0, 1, 'h09, 0, 0, 32'h0000_0004);
    expect_feature("ivc save iv1", 1, 1, 'h09, 0, 1, 32'h0001_0001);
    check("ivc save event vector", 64'(events[$].arg1), 17);
    expect_feature("ivc saved iv1", 0, 1, 'h09, 2, 0, 32'h0000_0001);
  endtask

  task automatic test_apst();
    logic [2047:0] table_bits;
    logic [2047:0] staged;
    logic [  31:0] word;
    logic [  14:0] st;
    logic [  31:0] dw0;
    npss = 5'd4;
    model.npss = 4;
    table_bits = '0;
    table_bits[0*64+:64] = 64'h0000_0000_0000_6410;
    table_bits[2*64+:64] = 64'h0000_0000_0001_F418;
    write_staging(table_bits);
    expect_feature("apst set", 1, 0, 'h0C, 0, 0, 32'h1);
    check("apst enable", 64'(apst_enable), 1);
    check("apst ps0 entry", apst_table[0], 64'h6410);
    check("apst ps2 entry", apst_table[2], 64'h1F418);
    check("apst ps0 itpt 100 ms", 64'(apst_table[0][31:8]), 100);
    check("apst ps0 itps 2", 64'(apst_table[0][7:3]), 2);
    check("apst ps2 itpt 500 ms", 64'(apst_table[2][31:8]), 500);
    check("apst ps2 itps 3", 64'(apst_table[2][7:3]), 3);
    reg_read(int'(FW_FEAT_APST_TABLE_CURRENT) + 16, word);
    check("apst current table word 4", 64'(word), 64'h1F418);
    write_staging('0);
    expect_feature("apst get current", 0, 0, 'h0C, 0, 0, 0);
    read_staging(staged);
    check("apst get loads current table", 64'(staged == table_bits), 1);
    expect_feature("apst get default", 0, 0, 'h0C, 1, 0, 0);
    read_staging(staged);
    check("apst default table empty", 64'(staged == '0), 1);
    table_bits[5*64+:64] = 64'h0000_0000_0000_0128;
    write_staging(table_bits);
    model.apst_table_invalid = 1;
    expect_feature("apst itps above npss", 1, 0, 'h0C, 0, 0, 32'h1);
    model.apst_table_invalid = 0;
    check("apst table unchanged", apst_table[5], 0);
    expect_feature("apst vf set", 1, 2, 'h0C, 0, 0, 32'h0);
    expect_feature("apst vf get", 0, 2, 'h0C, 0, 0, 0);
    table_bits[5*64+:64] = '0;
    write_staging(table_bits);
    feature(1, 0, 'h0C, 0, 1, 32'h1, st, dw0);
    model.request(1, 0, 'h0C, 0, 1, 32'h1, st, dw0);
    reg_read(int'(FW_FEAT_APST_TABLE_SAVED) + 16, word);
    check("apst saved table word 4", 64'(word), 64'h1F418);
  endtask

  task automatic test_reset_reload();
    logic [31:0] word;
    reg_write(block(1, FW_FEAT_IC_DEFAULT), 32'h0000_0203);
    model.firmware_default(1, 'h08, 32'h0000_0203);
    reg_write(block(1, FW_FEAT_ARB_SAVED), 32'h0303_0301);
    reg_write(block(1, FW_FEAT_SAVED_VALID), 32'h0000_0202);
    model.firmware_saved(1, 'h01, 32'h0303_0301, 1);
    write_ivc_saved(0, 32'h0008_0000);
    write_ivc_saved_valid(0, 32'h000F_0000);
    expect_feature("ic set before reset", 1, 1, 'h08, 0, 0, 32'h0000_0909);
    expect_feature("arb set before reset", 1, 1, 'h01, 0, 0, 32'h0000_0000);
    clear_function(1);
    check("ic reloads default", 64'(coalesce[1]), 64'h0203);
    check("arb reloads saved", 64'(arb_feat[1]), 64'({3'd1, 8'h03, 8'h03, 8'h03}));
    check("ivc reloads saved vector 19", 64'(vector_cd[19]), 1);
    check("ivc reloads saved vector 18", 64'(vector_cd[18]), 0);
    expect_feature("ic after reset", 0, 1, 'h08, 0, 0, 0);
    expect_feature("arb after reset", 0, 1, 'h01, 0, 0, 0);
    reg_read(block(1, FW_FEAT_SAVED_VALID), word);
    check("saved valid readback without the reserved ivc bit", 64'(word), 64'h0002);
    expect_feature("numq forgotten after reset", 0, 0, 'h07, 0, 0, 0);
    host_requests.delete();
    clear_function(0);
    check("pm reset requests saved state", 64'(host_requests.size()), 1);
    if (host_requests.size() > 0) begin
      check("pm reset state", 64'(host_requests[0]), 1);
    end
  endtask

  // values that firmware writes after reset take effect at the first enable
  task automatic test_power_up_load();
    logic [31:0] word;
    npss = 5'd4;
    model.npss = 4;
    set_grant(0, 0, 8, 0, 4, 0, 4);
    set_grant(5, 8, 2, 4, 2, 40, 3);
    reg_write(block(0, FW_FEAT_ARB_DEFAULT), 32'h0302_0107);
    model.firmware_default(0, 'h01, 32'h0302_0107);
    reg_write(block(0, FW_FEAT_IC_DEFAULT), 32'h0000_0A05);
    model.firmware_default(0, 'h08, 32'h0000_0A05);
    reg_write(block(0, FW_FEAT_IC_SAVED), 32'h0000_0102);
    model.firmware_saved(0, 'h08, 32'h0000_0102, 1);
    reg_write(block(0, FW_FEAT_HCTM_SAVED), 32'h0154_015E);
    model.firmware_saved(0, 'h10, 32'h0154_015E, 1);
    reg_write(block(0, FW_FEAT_VWC_DEFAULT), 32'h0000_0001);
    model.firmware_default(0, 'h06, 32'h0000_0001);
    reg_write(block(0, FW_FEAT_PM_DEFAULT), 32'h0000_0041);
    model.firmware_default(0, 'h02, 32'h0000_0041);
    reg_write(block(0, FW_FEAT_PM_SAVED), 32'h0000_0063);
    model.firmware_saved(0, 'h02, 32'h0000_0063, 1);
    reg_write(block(0, FW_FEAT_APST_DEFAULT), 32'h0000_0001);
    model.firmware_default(0, 'h0C, 32'h0000_0001);
    reg_write(block(0, FW_FEAT_IVC_DEFAULT), 32'h0001_0000);
    model.ivc_default[0] = 1;
    reg_write(block(0, FW_FEAT_SAVED_VALID), 32'h0001_0104);
    reg_write(int'(FW_FEAT_APST_TABLE_DEFAULT), 32'h0000_6410);
    reg_write(int'(FW_FEAT_APST_TABLE_SAVED), 32'h0000_C818);
    host_requests.delete();

    enable_function(0);
    check("arb output hpw", 64'(arb_feat[0].hpw), 'h03);
    check("arb output mpw", 64'(arb_feat[0].mpw), 'h02);
    check("arb output lpw", 64'(arb_feat[0].lpw), 'h01);
    check("arb output burst 128", 64'(1) << arb_feat[0].ab, 128);
    check("coalescing output", 64'(coalesce[0]), 64'h0102);
    check("hctm tmt1 340 K", 64'(hctm.tmt1), 340);
    check("hctm tmt2 350 K", 64'(hctm.tmt2), 350);
    check("apst enable output", 64'(apst_enable), 1);
    check("apst table from the default", apst_table[0], 64'h6410);
    check("vector bits from the ivc default", 64'(vector_cd[3:0]), 64'hF);
    check("one power request at the enable", 64'(host_requests.size()), 1);
    if (host_requests.size() > 0) begin
      check("saved power state requested", 64'(host_requests[0]), 3);
    end
    expect_feature("arb sel 0 after enable", 0, 0, 'h01, 0, 0, 0);
    check("arb sel 0 is the default 03020107h", 64'(rsp.dw0), 64'h0302_0107);
    expect_feature("ic sel 0 after enable", 0, 0, 'h08, 0, 0, 0);
    check("ic sel 0 is the saved 0102h", 64'(rsp.dw0), 64'h0102);
    expect_feature("hctm sel 0 after enable", 0, 0, 'h10, 0, 0, 0);
    check("hctm sel 0 is the saved 0154015Eh", 64'(rsp.dw0), 64'h0154_015E);
    expect_feature("pm sel 0 after enable", 0, 0, 'h02, 0, 0, 0);
    expect_feature("vwc sel 0 after enable", 0, 0, 'h06, 0, 0, 0);
    expect_feature("apst sel 0 after enable", 0, 0, 'h0C, 0, 0, 0);
    for (int iv = 0; iv < 4; iv++) begin
      expect_feature($sformatf("ivc sel 0 iv %0d after enable", iv), 0, 0, 'h09, 0, 0, 32'(iv));
    end
    expect_feature("arb sel 1", 0, 0, 'h01, 1, 0, 0);
    expect_feature("ic sel 2", 0, 0, 'h08, 2, 0, 0);
    reg_read(int'(FW_FEAT_APST_TABLE_CURRENT), word);
    check("apst current table word 0", 64'(word), 64'h6410);

    // a later firmware write waits for the next load
    reg_write(block(0, FW_FEAT_ARB_DEFAULT), 32'h0000_0002);
    model.firmware_default(0, 'h01, 32'h0000_0002);
    expect_feature("arb sel 0 keeps the loaded value", 0, 0, 'h01, 0, 0, 0);
    clear_function(0);
    expect_feature("arb sel 0 after a reset", 0, 0, 'h01, 0, 0, 0);
    check("arb output after a reset", 64'(arb_feat[0].ab), 2);

    // a virtual function loads its own values and none of the device's
    reg_write(block(5, FW_FEAT_ARB_SAVED), 32'h0404_0402);
    reg_write(block(5, FW_FEAT_SAVED_VALID), 32'h0000_0002);
    model.firmware_saved(5, 'h01, 32'h0404_0402, 1);
    reg_write(block(5, FW_FEAT_IC_DEFAULT), 32'h0000_0303);
    model.firmware_default(5, 'h08, 32'h0000_0303);
    host_requests.delete();
    enable_function(5);
    check("vf arb output burst 4", 64'(1) << arb_feat[5].ab, 4);
    check("vf arb output hpw", 64'(arb_feat[5].hpw), 'h04);
    check("vf coalescing output", 64'(coalesce[5]), 64'h0303);
    check("no power request at a vf enable", 64'(host_requests.size()), 0);
    expect_feature("vf arb sel 0", 0, 5, 'h01, 0, 0, 0);
    expect_feature("vf ic sel 0", 0, 5, 'h08, 0, 0, 0);
    expect_feature("vf hctm sel 0 is the device's", 0, 5, 'h10, 0, 0, 0);
  endtask

  // saved Interrupt Vector Configuration is valid per vector
  task automatic test_ivc_saved_per_vector();
    logic [31:0] word;
    set_grant(2, 8, 2, 8, 2, 8, 4);
    reg_write(block(2, FW_FEAT_IVC_DEFAULT), 32'h0001_0000);
    model.ivc_default[2] = 1;
    enable_function(2);
    check("vectors 8 to 11 from the default", 64'(vector_cd[11:8]), 64'hF);

    expect_feature("ivc save iv1 cd 0", 1, 2, 'h09, 0, 1, 32'h0000_0001);
    check("ivc save event vector", 64'(events[$].arg1), 9);
    expect_feature("ivc sel 2 iv 1", 0, 2, 'h09, 2, 0, 32'h0000_0001);
    check("ivc sel 2 iv 1 is the saved cd 0", 64'(rsp.dw0), 64'h0000_0001);
    expect_feature("ivc sel 2 iv 2", 0, 2, 'h09, 2, 0, 32'h0000_0002);
    check("ivc sel 2 iv 2 is the default cd 1", 64'(rsp.dw0), 64'h0001_0002);
    expect_feature("ivc sel 2 iv 0", 0, 2, 'h09, 2, 0, 32'h0000_0000);
    expect_feature("ivc sel 2 iv 3", 0, 2, 'h09, 2, 0, 32'h0000_0003);
    reg_read(int'(FW_FEAT_IVC_SAVED_VALID_BASE), word);
    check("saved-valid bitmap holds vector 9", 64'(word), 64'h0000_0200);
    reg_read(block(2, FW_FEAT_SAVED_VALID), word);
    check("reserved ivc bit of the saved-valid word", 64'(word[9]), 0);

    expect_feature("ivc set iv 2 cd 0", 1, 2, 'h09, 0, 0, 32'h0000_0002);
    expect_feature("ivc set iv 3 cd 0", 1, 2, 'h09, 0, 0, 32'h0000_0003);
    clear_function(2);
    check("vectors after a reset", 64'(vector_cd[11:8]), 64'b1101);
    for (int iv = 0; iv < 4; iv++) begin
      expect_feature($sformatf("ivc sel 0 iv %0d after a reset", iv), 0, 2, 'h09, 0, 0, 32'(iv));
    end
    check("ivc sel 0 iv 3 is the default cd 1", 64'(rsp.dw0), 64'h0001_0003);
    reg_read(int'(FW_FEAT_IVC_SAVED_VALID_BASE), word);
    check("saved-valid bitmap kept over a reset", 64'(word), 64'h0000_0200);

    // the per-function bit is reserved
    reg_write(block(2, FW_FEAT_SAVED_VALID), 32'h0000_0200);
    reg_read(block(2, FW_FEAT_SAVED_VALID), word);
    check("write of the reserved ivc bit ignored", 64'(word), 0);
    expect_feature("ivc sel 2 iv 2 still the default", 0, 2, 'h09, 2, 0, 32'h0000_0002);

    // firmware restores vector 10 as saved with cd 0
    write_ivc_saved(0, 32'h0000_0000);
    write_ivc_saved_valid(0, 32'h0000_0600);
    expect_feature("ivc sel 2 iv 2 after a firmware write", 0, 2, 'h09, 2, 0, 32'h0000_0002);
    check("ivc sel 2 iv 2 is the saved cd 0", 64'(rsp.dw0), 64'h0000_0002);
    expect_feature("ivc set iv 2 cd 1", 1, 2, 'h09, 0, 0, 32'h0001_0002);
    clear_function(2);
    check("vectors after a second reset", 64'(vector_cd[11:8]), 64'b1001);
    for (int iv = 0; iv < 4; iv++) begin
      expect_feature($sformatf("ivc sel 0 iv %0d after a second reset", iv), 0, 2, 'h09, 0, 0,
                     32'(iv));
    end

    // the bitmap covers 272 vectors in 9 dwords
    write_ivc_saved_valid(8, 32'hFFFF_FFFF);
    reg_read(int'(FW_FEAT_IVC_SAVED_VALID_BASE) + 32, word);
    check("last bitmap dword holds vectors 256 to 271", 64'(word), 64'h0000_FFFF);
    reg_write(int'(FW_FEAT_IVC_SAVED_VALID_BASE) + 36, 32'hFFFF_FFFF);
    reg_read(int'(FW_FEAT_IVC_SAVED_VALID_BASE) + 36, word);
    check("dword past the bitmap reads 0", 64'(word), 0);
    reg_read(int'(FW_FEAT_IVC_SAVED_BASE) + 32, word);
    check("saved cd bits untouched by the bitmap", 64'(word), 0);

    // only a power-on reset clears the bitmap
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    reg_read(int'(FW_FEAT_IVC_SAVED_VALID_BASE), word);
    check("bitmap dword 0 after reset", 64'(word), 0);
    reg_read(int'(FW_FEAT_IVC_SAVED_VALID_BASE) + 32, word);
    check("bitmap dword 8 after reset", 64'(word), 0);
  endtask

  // random requests against the model
  task automatic test_random();
    int fids[8] = '{'h01, 'h02, 'h06, 'h07, 'h08, 'h09, 'h0C, 'h10};
    for (int f = 2; f < NUM_FN; f++) begin
      set_grant(f, 16 * f, 1 + f % 5, 16 * f, 1 + f % 3, 17 * f, 1 + f % 4);
    end
    for (int i = 0; i < RandomRequests; i++) begin
      bit set;
      int fn;
      int fid;
      int sel;
      bit sv;
      logic [31:0] cdw11;
      set = $urandom_range(1);
      fn = $urandom_range(NUM_FN - 1);
      fid = fids[$urandom_range(7)];
      sel = $urandom_range(99) < 90 ? $urandom_range(3) : $urandom_range(7);
      sv = $urandom_range(3) == 0;
      cdw11 = $urandom();
      if (fid == 'h09) cdw11[15:0] = 16'($urandom_range(5));
      if (fid == 'h02) cdw11[31:8] = '0;
      if (fid == 'h07 && $urandom_range(3) != 0) cdw11 = cdw11 & 32'h00FF_00FF;
      if (fid == 'h10 && $urandom_range(1) == 0)
        cdw11 = {16'(300 + $urandom_range(60)), 16'(300 + $urandom_range(60))};
      fn_has_ioq[fn] = $urandom_range(3) == 0;
      model.has_ioq[fn] = fn_has_ioq[fn];
      expect_feature($sformatf("random %0d fid %0h fn %0d", i, fid, fn), set, fn, fid, sel, sv,
                     cdw11);
      if ($urandom_range(99) == 0) begin
        clear_function($urandom_range(NUM_FN - 1));
      end
    end
  endtask

  // three functions cleared in one cycle reload their vectors one after another
  task automatic test_restore_many();
    logic [31:0] saved_word;
    set_grant(1, 0, 1, 0, 1, 16, 4);
    set_grant(2, 1, 1, 1, 1, 20, 5);
    set_grant(3, 2, 1, 2, 1, 25, 3);
    set_grant(4, 3, 1, 3, 1, 28, 2);
    // vectors 16 to 19 of function 1 and 25 to 27 of function 3 are saved
    write_ivc_saved_valid(0, 32'h0E0F_0000);
    reg_write(block(2, FW_FEAT_IVC_DEFAULT), 32'h0001_0000);
    model.ivc_default[2] = 1;
    saved_word = 32'h0A05_0000;
    write_ivc_saved(0, saved_word);

    // current bits set against what each function reloads
    for (int f = 1; f <= 4; f++) begin
      for (int iv = 0; iv < model.vec_count[f]; iv++) begin
        int v = model.vec_base[f] + iv;
        bit reload = model.ivc_saved_valid[v] ? model.ivc_saved[v] : model.ivc_default[f];
        expect_feature($sformatf("ivc set fn %0d iv %0d", f, iv), 1, f, 'h09, 0, 0, {
                       15'b0, !reload, 16'(iv)});
      end
    end
    check("vector bits before the clear", 64'(vector_cd[63:0]), 64'(current_bits()));

    fn_clear = 16'b0000_0000_0000_1110;
    @(negedge clk);
    fn_clear = '0;
    for (int f = 1; f <= 3; f++) model.clear(f);
    repeat (4) @(negedge clk);
    check("vector bits four cycles after the clear", 64'(vector_cd[63:0]), 64'(current_bits()));
    check("vectors above 63 untouched", 64'(vector_cd >> 64), 0);
    for (int f = 1; f <= 4; f++) begin
      for (int iv = 0; iv < model.vec_count[f]; iv++) begin
        expect_feature($sformatf("ivc get fn %0d iv %0d", f, iv), 0, f, 'h09, 0, 0, 32'(iv));
      end
    end
  endtask

  // a set and save of Arbitration meets a firmware write of the same
  // function's saved value; the two act in either order
  task automatic test_set_meets_fw_write();
    logic [14:0] st;
    logic [31:0] dw0;
    logic [31:0] set_value;
    logic [31:0] fw_value;
    logic [31:0] word;
    fw_value = 32'h0102_0304;
    for (int delay = 0; delay < 8; delay++) begin
      set_value = 32'h0703_0300 | 32'(delay % 4);
      fork
        feature(1, 5, 'h01, 0, 1, set_value, st, dw0);
        begin
          repeat (delay) @(negedge clk);
          reg_write(block(5, FW_FEAT_ARB_SAVED), fw_value);
        end
      join
      check($sformatf("delay %0d set status", delay), 64'(st), 0);
      check($sformatf("delay %0d arb output", delay), 64'(arb_feat[5]),
            64'({set_value[2:0], set_value[15:8], set_value[23:16], set_value[31:24]}));
      feature(0, 5, 'h01, 0, 0, 0, st, dw0);
      check($sformatf("delay %0d current", delay), 64'(dw0), 64'(set_value));
      feature(0, 5, 'h01, 2, 0, 0, st, dw0);
      checks++;
      if (dw0 !== set_value && dw0 !== fw_value) begin
        errors++;
        $error("delay %0d saved %0h, expected %0h or %0h", delay, dw0, set_value, fw_value);
      end
      reg_read(block(5, FW_FEAT_SAVED_VALID), word);
      check($sformatf("delay %0d arb saved valid", delay), 64'(word[1]), 1);
    end
    check("set met a firmware write of its function", 64'(meetings > 0), 1);
  endtask

  // Get Features 0Dh with every SEL on function 0 and virtual functions,
  // against buffer attributes that change between requests
  task automatic test_hmb();
    for (int i = 0; i < 400; i++) begin
      int fn;
      int sel;
      fn = $urandom_range(3) == 0 ? $urandom_range(1, NUM_FN - 1) : 0;
      sel = i < 16 ? i % 8 : $urandom_range(7);
      if (i % 5 == 0) begin
        hmb_attr = '0;
        if ($urandom_range(3) != 0) begin
          hmb_attr.ehm = 1'b1;
          hmb_attr.mr = 1'($urandom_range(1));
          hmb_attr.hmnare = 1'($urandom_range(1));
          hmb_attr.hsize = $urandom();
          hmb_attr.list_addr = {$urandom(), $urandom() & 32'hFFFF_FFF0};
          hmb_attr.list_count = 32'($urandom_range(1, 32));
        end
        model.hmb_flags = {hmb_attr.hmnare, hmb_attr.mr, hmb_attr.ehm};
      end
      expect_feature($sformatf("hmb get %0d fn %0d sel %0d", i, fn, sel), 0, fn, 'h0D, sel, 0,
                     $urandom());
    end
    hmb_attr = '0;
    model.hmb_flags = '0;
  endtask

  function automatic logic [63:0] current_bits();
    logic [63:0] bits;
    for (int v = 0; v < 64; v++) bits[v] = model.ivc_current[v];
    return bits;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    model = new();
    errors = 0;
    checks = 0;
    meetings = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    reg_req = '0;
    apst_wr_valid = 1'b0;
    apst_wr_row = '0;
    apst_wr_data = '0;
    apst_rd_row = '0;
    grant = '0;
    fn_has_ioq = '0;
    vwc_present = 1'b0;
    npss = '0;
    fn_clear = '0;
    enable_valid = 1'b0;
    enable_fn = '0;
    device_ps = '0;
    hmb_attr = '0;
    evt_ready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "all": begin
        test_number_of_queues();
        test_arbitration();
        test_coalescing();
        test_hctm();
        test_power_management();
        test_write_cache();
        test_vector_config();
        test_apst();
        test_reset_reload();
        test_random();
      end
      "restore_many": test_restore_many();
      "power_up_load": test_power_up_load();
      "ivc_saved_per_vector": test_ivc_saved_per_vector();
      "hmb": test_hmb();
      "set_meets_fw_write": test_set_meets_fw_write();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
