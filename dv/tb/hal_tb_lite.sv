module hal_tb_lite #(
  parameter int unsigned ADDR_W = 18,
  parameter string NAME = "lite"
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  output logic              awvalid_o,
  input  logic              awready_i,
  output logic [ADDR_W-1:0] awaddr_o,
  output logic [       2:0] awprot_o,
  output logic              wvalid_o,
  input  logic              wready_i,
  output logic [      31:0] wdata_o,
  output logic [       3:0] wstrb_o,
  input  logic              bvalid_i,
  output logic              bready_o,
  input  logic [       1:0] bresp_i,
  output logic              arvalid_o,
  input  logic              arready_i,
  output logic [ADDR_W-1:0] araddr_o,
  output logic [       2:0] arprot_o,
  input  logic              rvalid_i,
  output logic              rready_o,
  input  logic [      31:0] rdata_i,
  input  logic [       1:0] rresp_i
);
  import hal_tb_pkg::*;

  typedef struct {
    bit write;
    logic [ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned id;
  } request_t;

  // requests are served strictly in call order, so doorbell values reach the
  // slave in the order the host computed them
  request_t requests[$];
  int unsigned next_id;
  int unsigned done_id;
  logic [31:0] read_data[int unsigned];
  int unsigned writes_outstanding;
  longint unsigned accepted_writes;
  hal_tb_lite_knobs knobs = new();

  function automatic int unsigned post_write(logic [ADDR_W-1:0] addr, logic [31:0] data,
                                             logic [3:0] strb = 4'hF);
    request_t request;
    request.write = 1;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.id = ++next_id;
    requests.push_back(request);
    return request.id;
  endfunction

  task automatic write(logic [ADDR_W-1:0] addr, logic [31:0] data);
    void'(post_write(addr, data));
  endtask

  task automatic write_wait(logic [ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned id = post_write(addr, data);
    while (done_id < id || writes_outstanding != 0) @(posedge clk_i);
  endtask

  task automatic read(logic [ADDR_W-1:0] addr, output logic [31:0] data);
    request_t request;
    request.write = 0;
    request.addr = addr;
    request.id = ++next_id;
    requests.push_back(request);
    while (done_id < request.id) @(posedge clk_i);
    data = read_data[request.id];
    read_data.delete(request.id);
  endtask

  task automatic drain();
    while (requests.size() != 0 || writes_outstanding != 0) @(posedge clk_i);
  endtask

  // a request posted at the clock edge where reset ends is kept, whichever
  // process runs first at that edge, so that it goes out in the first cycle
  // after reset
  int unsigned posted_before_edge;

  function automatic void flush_on_reset(int unsigned last_id);
    while (requests.size() != 0 && requests[0].id <= last_id) begin
      request_t request = requests.pop_front();
      done_id = request.id;
      if (!request.write) read_data[request.id] = '0;
    end
    writes_outstanding = 0;
  endfunction

  // responses
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bready_o <= 1'b0;
      rready_o <= 1'b0;
    end else begin
      bready_o <= ($urandom_range(99) < knobs.ready_pct);
      rready_o <= ($urandom_range(99) < knobs.ready_pct);
      if (bvalid_i && bready_o) begin
        tb_check(bresp_i == 2'b00, $sformatf("%s: BRESP %0d", NAME, bresp_i));
        if (writes_outstanding == 0) tb_error($sformatf("%s: B without a write", NAME));
        else writes_outstanding--;
      end
    end
  end

  // request server
  initial begin
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    arvalid_o = 1'b0;
    awaddr_o = '0;
    araddr_o = '0;
    awprot_o = '0;
    arprot_o = '0;
    wdata_o = '0;
    wstrb_o = '0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        awvalid_o <= 1'b0;
        wvalid_o <= 1'b0;
        arvalid_o <= 1'b0;
        flush_on_reset(posted_before_edge);
        posted_before_edge = next_id;
        continue;
      end
      posted_before_edge = next_id;
      if (requests.size() == 0) continue;
      if (knobs.valid_delay_pct != 0 && $urandom_range(99) < knobs.valid_delay_pct) continue;
      begin
        automatic request_t request = requests[0];
        if (request.write) begin
          automatic bit aw_done = 0;
          automatic bit w_done = 0;
          awvalid_o <= 1'b1;
          awaddr_o <= request.addr;
          wvalid_o <= 1'b1;
          wdata_o <= request.data;
          wstrb_o <= request.strb;
          while (!(aw_done && w_done)) begin
            @(posedge clk_i);
            if (!rst_ni) break;
            if (awvalid_o && awready_i) begin
              aw_done = 1;
              awvalid_o <= 1'b0;
            end
            if (wvalid_o && wready_i) begin
              w_done = 1;
              wvalid_o <= 1'b0;
            end
          end
          if (!rst_ni) continue;
          writes_outstanding++;
          accepted_writes++;
          void'(requests.pop_front());
          done_id = request.id;
        end else begin
          while (writes_outstanding != 0 && rst_ni) @(posedge clk_i);
          if (!rst_ni) continue;
          arvalid_o <= 1'b1;
          araddr_o <= request.addr;
          do @(posedge clk_i); while (!(arready_i && arvalid_o) && rst_ni);
          arvalid_o <= 1'b0;
          while (!(rvalid_i && rready_o) && rst_ni) @(posedge clk_i);
          if (!rst_ni) continue;
          tb_check(rresp_i == 2'b00, $sformatf("%s: RRESP %0d", NAME, rresp_i));
          read_data[request.id] = rdata_i;
          void'(requests.pop_front());
          done_id = request.id;
        end
      end
    end
  end

endmodule
