module tb_dma_write
  import hal_pkg::*;
  import tb_prp_sgl_pkg::*;
#(
    parameter bit ADMIN = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  hal_dma_wr_req_t  req_i,
    input  logic             beat_valid_i,
    output logic             beat_ready_o,
    input  hal_dma_wr_beat_t beat_i,
    output logic             rsp_valid_o,
    output hal_dma_wr_rsp_t  rsp_o,
    input  int               ready_percent_i,
    input  int               max_latency_i
);

  typedef struct {
    hal_dma_wr_rsp_t rsp;
    longint due;
  } response_t;

  hal_dma_wr_req_t active[$];
  bit active_retired[$];
  response_t responses[$];
  longint cycle;
  int beat_index;
  int bytes_written = 0;

  function automatic void write_beat(hal_dma_wr_req_t r, int index, logic [511:0] data);
    longint unsigned base;
    base = (r.addr & ~64'h3F) + 64 * index;
    for (int l = 0; l < 64; l++) begin
      longint unsigned a;
      a = base + l;
      if (a >= r.addr && a < r.addr + r.length) begin
        if (ADMIN) begin
          if (!admin_bytes.exists(a)) fail($sformatf("admin write outside its buffer at %h", a));
        end else if (!data_owner.exists(a)) begin
          fail($sformatf("data write outside a buffer at %h", a));
        end else if (data_owner[a] >> 20 != r.cookie) begin
          fail($sformatf(
               "write of tag %0d into the buffer of tag %0d at %h", r.cookie, data_owner[a] >> 20, a
               ));
        end
        if (write_count.exists(a)) write_count[a]++;
        else write_count[a] = 1;
        host_mem[a] = data[l*8+:8];
        bytes_written++;
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= #1 0;
      req_ready_o <= #1 1'b0;
      beat_ready_o <= #1 1'b0;
      rsp_valid_o <= #1 1'b0;
      rsp_o <= #1'0;
      beat_index <= #1 0;
      active.delete();
      active_retired.delete();
      responses.delete();
    end else begin
      cycle <= #1 cycle + 1;
      if (req_valid_i && req_ready_o) begin
        if (req_i.length == 0 || (req_i.addr % 512) + req_i.length > 512) begin
          fail($sformatf("write crosses 512 bytes: %h %0d", req_i.addr, req_i.length));
        end
        active.push_back(req_i);
        active_retired.push_back(retired_fn[req_i.fn]);
        if (retired_fn[req_i.fn]) retired_requests++;
      end
      if (beat_valid_i && beat_ready_o) begin
        int beats;
        if (active.size() == 0) begin
          fail("write beat without a request");
        end else begin
          beats = (int'(active[0].addr % 64) + int'(active[0].length) + 63) / 64;
          if (!active_retired[0]) write_beat(active[0], beat_index, beat_i.data);
          if (beat_i.last != (beat_index == beats - 1)) fail("write beat last flag");
          if (beat_index == beats - 1) begin
            response_t r;
            r.rsp.cookie = active[0].cookie;
            r.rsp.resp = block_hit(write_error_block, active[0].addr, active[0].length) ?
                DMA_ERROR : DMA_OK;
            if (active_retired[0]) r.rsp.resp = DMA_RETIRED;
            r.due = cycle + 1 + $urandom_range(max_latency_i);
            responses.push_back(r);
            void'(active.pop_front());
            void'(active_retired.pop_front());
            beat_index <= #1 0;
          end else begin
            beat_index <= #1 beat_index + 1;
          end
        end
      end
      req_ready_o  <= #1 active.size() < 2 && $urandom_range(99) < ready_percent_i;
      beat_ready_o <= #1 $urandom_range(99) < ready_percent_i;
      if (responses.size() != 0 && responses[0].due <= cycle) begin
        rsp_valid_o <= #1 1'b1;
        rsp_o <= #1 responses[0].rsp;
        void'(responses.pop_front());
      end else begin
        rsp_valid_o <= #1 1'b0;
      end
    end
  end

endmodule
