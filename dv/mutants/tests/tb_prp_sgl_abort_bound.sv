module tb_prp_sgl_abort_bound;

  import hal_pkg::*;

  // chunks read before the abort can still leave, at most the 64 in flight
  // plus one read issued in the abort cycle
  localparam int InFlight = 64;
  localparam int PacketLimit = InFlight + 1;

  tb_hal_prp_sgl u_tb ();

  bit aborted[NUM_TAGS];
  int packets[NUM_TAGS];
  int aborts;

  initial aborts = 0;

  always @(posedge u_tb.clk) begin
    if (u_tb.h2d_start_valid) begin
      aborted[u_tb.h2d_start.tag] = 1'b0;
    end
    if (u_tb.h2d_abort_valid && !aborted[u_tb.h2d_abort_tag]) begin
      aborted[u_tb.h2d_abort_tag] = 1'b1;
      packets[u_tb.h2d_abort_tag] = 0;
      aborts++;
    end
    if (u_tb.be_wr_valid && u_tb.be_wr_ready && u_tb.be_wr.last && aborted[u_tb.be_wr.tag]) begin
      packets[u_tb.be_wr.tag]++;
      if (packets[u_tb.be_wr.tag] == PacketLimit + 1) begin
        $error("tag %0d: more than %0d packets after its abort", u_tb.be_wr.tag, PacketLimit);
      end
    end
  end

  final begin
    int most;
    most = 0;
    foreach (packets[tag]) most = packets[tag] > most ? packets[tag] : most;
    $display("%0d aborts, at most %0d packets of a tag after its abort", aborts, most);
    if (aborts == 0) $error("no abort was issued");
  end

endmodule
