// Random words and framer ready through the segment gate harness. The
// packer's output, which the proof cuts free, is forced to the harness's offer.
`timescale 1ns / 1ps

module tb_formal_gate;

  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;

  parameter int unsigned CYCLES = 40000;

  logic clk;
  logic rst_n;
  logic init;
  logic offer;
  ksc_tx_payload_t word;
  logic track;
  logic seg_ready;

  ksc_formal_gate u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_i     (init),
      .offer_i    (offer),
      .word_i     (word),
      .track_i    (track),
      .seg_ready_i(seg_ready)
  );

  // The packer's ready is ignored here, so its assertions are off
  initial begin
    $assertoff(0, u_harness.u_coder.u_pack);
    force u_harness.u_coder.word_valid = u_harness.offer_valid_q;
    force u_harness.u_coder.word = u_harness.offer_q;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned tracked;
  int unsigned segments;
  int unsigned full;

  always @(posedge clk) begin
    if (rst_n && u_harness.ours) tracked <= tracked + 1;
    if (rst_n && u_harness.pop && u_harness.seg.last) segments <= segments + 1;
    if (rst_n && u_harness.u_coder.gate_full_q) full <= full + 1;
  end

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    tracked = 0;
    segments = 0;
    full = 0;
    offer = 1'b0;
    word = '0;
    track = 1'b0;
    seg_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      // Long stretches of a slow framer now and then, so the gate fills
      automatic bit slow = ((c / 500) % 4 == 3);
      offer <= ($urandom_range(3) != 0);
      word <= {$urandom(), $urandom(), $urandom(), $urandom()};
      word.last <= ($urandom_range(5) == 0);
      track <= ($urandom_range(1) != 0);
      seg_ready <= slow ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
      @(posedge clk);
    end
    $display("%0d tracked words, %0d segments, %0d cycles with the gate full", tracked, segments,
             full);
    if (tracked > 1000 && segments > 2000 && full > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few words, segments or full cycles)");
    end
    $finish;
  end

endmodule
