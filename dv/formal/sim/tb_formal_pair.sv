// PAIR segments through the PAIR engine harness, back to back: two directed
// payloads in the free-payload runs, then random ones
`timescale 1ns / 1ps

module tb_formal_pair;

  import ksc_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned CYCLES = 40000;
  parameter bit SPEC_SOURCE = 1'b0;

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;

  logic clk;
  logic rst_n;
  logic init;
  logic start;
  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] word;
  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_WORD_W-1:0] round_events;
  logic [KSC_ROUND_W-1:0] round;
  logic every;
  logic out_ready;

  ksc_formal_pair #(
      .DIST_CODE  (DIST_CODE),
      .SPEC_SOURCE(SPEC_SOURCE)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_i     (init),
      .start_i    (start),
      .length_i   (length),
      .word_i     (word),
      .previous_i (previous),
      .events_i   (round_events),
      .round_i    (round),
      .patch_i    ('0),
      .every_i    (every),
      .out_ready_i(out_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned segments;
  int unsigned merged;
  int unsigned directed_errors;

  // One PAIR segment of a one-byte payload whose inner stream ends inside a
  // byte, with the events that the specification gives it
  task automatic directed_segment(input logic [KSC_WORD_W-1:0] reference, input logic [7:0] payload,
                                  input logic [KSC_WORD_W-1:0] want);
    bit started;
    bit merged_seen;
    started = 1'b0;
    merged_seen = 1'b0;
    previous <= reference;
    word <= KSC_WORD_W'(payload);
    length <= KSC_LEN_W'(1);
    every <= 1'b0;
    out_ready <= 1'b1;
    start <= 1'b0;
    @(posedge clk);
    start <= 1'b1;
    for (int unsigned c = 0; c < 20 && !merged_seen; c++) begin
      @(negedge clk);
      if (!started && u_harness.start) begin
        started = 1'b1;
        if (u_harness.expected != want) begin
          $error("payload %h: specification gives %h, expected %h", payload, u_harness.expected,
                 want);
          directed_errors++;
        end
      end else if (started && u_harness.out_take) begin
        merged_seen = 1'b1;
        if (u_harness.out_word != want) begin
          $error("payload %h: engine merged %h, expected %h", payload, u_harness.out_word, want);
          directed_errors++;
        end
      end
      @(posedge clk);
      if (started) begin
        start <= 1'b0;
      end
    end
    start <= 1'b0;
    if (!merged_seen) begin
      $error("payload %h: the segment was not started and merged", payload);
      directed_errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && u_harness.start) begin
      segments <= segments + 1;
    end
    if (rst_n && u_harness.out_take) begin
      merged <= merged + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    segments = 0;
    merged = 0;
    directed_errors = 0;
    start = 1'b0;
    length = '0;
    word = '0;
    previous = '0;
    round_events = '0;
    round = 16'd7;
    every = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    @(posedge clk);
    // Inner RICE3 cut inside its low bits, then inner SPARSE with no whole field
    if (!SPEC_SOURCE) begin
      directed_segment(KSC_WORD_W'(8'h55), 8'h3B, KSC_WORD_W'(8'h15));
      directed_segment(KSC_WORD_W'(8'h8D), 8'h11, KSC_WORD_W'(8'h04));
    end
    for (int unsigned c = 0; c < CYCLES; c++) begin
      automatic logic [KSC_WORD_W-1:0] events = '0;
      // Sparse references most of the time, so that the mask fits
      for (int unsigned i = 0; i < 4; i++) begin
        if ($urandom_range(1) == 0) begin
          events[$urandom_range(Stabilizers - 1)] = 1'b1;
        end
      end
      if ($urandom_range(7) == 0) begin
        events = {$urandom, $urandom};
      end
      start <= ($urandom_range(2) != 0);
      length <= KSC_LEN_W'($urandom_range(1, RawBytes));
      word <= {$urandom, $urandom};
      previous <= events;
      // Round r repeats some events of round r - 1 and adds a few
      round_events <= (events & {$urandom, $urandom}) |
          (($urandom_range(1) == 0) ? (64'd1 << $urandom_range(Stabilizers - 1)) : '0);
      round <= round + KSC_ROUND_W'($urandom_range(1));
      every <= ($urandom_range(3) == 0);
      out_ready <= ($urandom_range(3) != 0);
      @(posedge clk);
    end
    $display("%0d segments, %0d merged words checked", segments, merged);
    if (segments > 2000 && merged + 8 > segments && directed_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (a directed segment failed, or too few segments or merged words)");
    end
    $finish;
  end

endmodule
