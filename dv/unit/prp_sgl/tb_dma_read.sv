module tb_dma_read
  import hal_pkg::*;
  import tb_prp_sgl_pkg::*;
#(
    parameter int CLIENT = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  hal_dma_rd_req_t  req_i,
    output logic             beat_valid_o,
    input  logic             beat_ready_i,
    output hal_dma_rd_beat_t beat_o,
    input  int               ready_percent_i,
    input  int               max_latency_i
);

  typedef struct {
    hal_dma_rd_req_t req;
    longint due;
    hal_dma_resp_e resp;
  } pending_t;

  pending_t pending[$];
  longint cycle;
  int beat_index;
  int requests;

  function automatic int beats_of(hal_dma_rd_req_t r);
    return (int'(r.addr % 64) + int'(r.length) + 63) / 64;
  endfunction

  // requests may only touch bytes that their client is allowed to read
  function automatic void check_request(hal_dma_rd_req_t r);
    for (longint unsigned a = r.addr; a < r.addr + r.length; a++) begin
      case (CLIENT)
        0:
        if (!list_bytes.exists(a)) begin
          fail($sformatf(
               "walk read outside a list at %h (request %h, %0d bytes)", a, r.addr, r.length));
          return;
        end
        1:
        if (!data_owner.exists(a)) begin
          fail($sformatf("data read outside a buffer at %h", a));
          return;
        end
        default:
        if (!admin_bytes.exists(a) && !list_bytes.exists(a)) begin
          fail($sformatf("admin read outside its buffer at %h", a));
          return;
        end
      endcase
    end
    if (r.length == 0 || (r.addr % 512) + r.length > 512) begin
      fail($sformatf("read crosses 512 bytes: %h %0d", r.addr, r.length));
    end
  endfunction

  function automatic hal_dma_rd_beat_t make_beat(pending_t p, int index);
    hal_dma_rd_beat_t beat;
    longint unsigned  base;
    base = (p.req.addr & ~64'h3F) + 64 * index;
    for (int l = 0; l < 64; l++) begin
      beat.data[l*8+:8] = mem_byte(base + l);
    end
    beat.resp = p.resp;
    beat.last = index == beats_of(p.req) - 1;
    return beat;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= #1 0;
      req_ready_o <= #1 1'b0;
      beat_valid_o <= #1 1'b0;
      beat_o <= #1'0;
      beat_index <= #1 0;
      pending.delete();
      requests <= #1 0;
    end else begin
      pending_t p;
      int next_index;
      cycle <= #1 cycle + 1;
      if (req_valid_i && req_ready_o) begin
        check_request(req_i);
        p.req  = req_i;
        p.due  = cycle + 2 + $urandom_range(max_latency_i);
        p.resp = block_hit(read_error_block, req_i.addr, req_i.length) ? DMA_ERROR : DMA_OK;
        if (retired_fn[req_i.fn]) begin
          p.resp = DMA_RETIRED;
          retired_requests++;
        end
        pending.push_back(p);
        requests <= #1 requests + 1;
      end
      req_ready_o <= #1 $urandom_range(99) < ready_percent_i;

      next_index = beat_index;
      if (beat_valid_o && beat_ready_i) begin
        if (beat_o.last) begin
          void'(pending.pop_front());
          next_index = 0;
        end else begin
          next_index = beat_index + 1;
        end
      end
      beat_index <= #1 next_index;
      if (beat_valid_o && !beat_ready_i) begin
        beat_valid_o <= #1 1'b1;
      end else if (pending.size() != 0 && pending[0].due <= cycle && $urandom_range(
              99
          ) < ready_percent_i) begin
        beat_valid_o <= #1 1'b1;
        beat_o <= #1 make_beat(pending[0], next_index);
      end else begin
        beat_valid_o <= #1 1'b0;
      end
    end
  end

endmodule
