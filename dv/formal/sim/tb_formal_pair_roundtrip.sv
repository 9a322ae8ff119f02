// Pairs of rounds through the pair round-trip harness, after the worked
// examples of the specification's pair coding at d = 5
`timescale 1ns / 1ps

module tb_formal_pair_roundtrip;

  import ksc_pkg::*;
  import tb_formal_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd2;
  parameter int unsigned PAIRS = 40000;

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;

  logic clk;
  logic rst_n;
  logic [KSC_WORD_W-1:0] prev_events;
  logic [KSC_WORD_W-1:0] events;
  ksc_comp_mode_e comp_mode;
  ksc_pair_mode_e pair_mode;
  logic may_pair;

  ksc_formal_pair_roundtrip #(
      .DIST_CODE(DIST_CODE)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .prev_events_i(prev_events),
      .events_i     (events),
      .comp_mode_i  (comp_mode),
      .pair_mode_i  (pair_mode),
      .may_pair_i   (may_pair)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned errors;
  int unsigned pairs;
  int unsigned paired;

  task automatic expect_segment(input logic [2:0] coding, input int unsigned length,
                                input logic [KSC_WORD_W-1:0] payload, input string what);
    // Read the encoder half a cycle later. After a zero delay Verilator can
    // still show the outputs of the previous inputs.
    @(negedge clk);
    if (u_harness.coding !== coding || int'(u_harness.length) != length ||
        u_harness.payload !== payload) begin
      $error("%s: coding %0d, %0d bytes, payload %h; expected coding %0d, %0d bytes, %h", what,
             u_harness.coding, u_harness.length, u_harness.payload, coding, length, payload);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      pairs <= pairs + 1;
      if (u_harness.is_pair) begin
        paired <= paired + 1;
      end
    end
  end

  initial begin
    errors = 0;
    pairs = 0;
    paired = 0;
    rst_n = 1'b0;
    prev_events = '0;
    events = '0;
    comp_mode = COMP_AUTO;
    pair_mode = PAIR_OFF;
    may_pair = 1'b0;
    repeat (2) @(posedge clk);
    if (DIST_CODE == 4'd2) begin
      // doc/interface.rst, worked examples of pair coding: D(r - 1) = {2, 7, 11, 20}
      prev_events = (64'd1 << 2) | (64'd1 << 7) | (64'd1 << 11) | (64'd1 << 20);
      may_pair = 1'b1;
      pair_mode = PAIR_AUTO;
      events = prev_events;
      expect_segment(CODING_PAIR, 1, 64'h78, "round {2, 7, 11, 20}, AUTO");
      if (u_harness.u_encode.alone_coding_o !== CODING_RICE2 ||
          u_harness.u_encode.alone_payload_o !== 64'h8F0C) begin
        $error("round {2, 7, 11, 20}: best independent coding is not RICE2 0C 8F");
        errors++;
      end
      events = (64'd1 << 7) | (64'd1 << 11) | (64'd1 << 15) | (64'd1 << 16);
      expect_segment(CODING_RICE2, 2, 64'hE36D, "round {7, 11, 15, 16}, AUTO");
      pair_mode = PAIR_ALWAYS;
      expect_segment(CODING_PAIR, 2, 64'h1BB2, "round {7, 11, 15, 16}, ALWAYS");
      @(posedge clk);
    end
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < PAIRS; c++) begin
      automatic logic [KSC_WORD_W-1:0] previous = pick_events(Stabilizers);
      automatic logic [KSC_WORD_W-1:0] flips = '0;
      // Round r repeats most of round r - 1, as measurement errors do
      for (int unsigned b = 0; b < Stabilizers; b++) begin
        flips[b] = ($urandom_range(5) == 0);
      end
      prev_events <= previous;
      events <= ($urandom_range(3) == 0) ? pick_events(Stabilizers) : (previous ^ flips);
      comp_mode <= ksc_comp_mode_e'($urandom_range(3));
      pair_mode <= ksc_pair_mode_e'($urandom_range(3));
      may_pair <= ($urandom_range(3) != 0);
      @(posedge clk);
    end
    @(posedge clk);
    $display("distance %0d: %0d round pairs, %0d sent as PAIR", Distance, pairs, paired);
    if (errors == 0 && paired > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
