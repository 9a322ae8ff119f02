// Random DATA payloads through the decoder stage harness: every segment's
// indices against the specification's decoder
`timescale 1ns / 1ps

module tb_formal_rx_decode;

  import ksc_pkg::*;
  import tb_formal_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned CYCLES = 40000;

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned MinSegments = 2000;

  logic clk;
  logic rst_n;
  logic init;
  logic start;
  logic [2:0] coding;
  logic word_valid;
  logic [KSC_WORD_W-1:0] word;
  logic [3:0] word_bytes;
  logic word_last;

  ksc_formal_rx_decode #(
      .DIST_CODE(DIST_CODE)
  ) u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init),
      .start_i     (start),
      .coding_i    (coding),
      .word_valid_i(word_valid),
      .word_i      (word),
      .word_bytes_i(word_bytes),
      .word_last_i (word_last)
  );

  // Payloads that a coder sends, beside random bits
  logic [KSC_WORD_W-1:0] events;
  ksc_comp_mode_e mode;
  logic [2:0] enc_coding;
  logic [KSC_LEN_W-1:0] enc_length;
  logic [KSC_WORD_W-1:0] enc_payload;

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_encode (
      .force_i       (1'b0),
      .force_coding_i('0),
      .stream_o      (),
      .events_i (events),
      .mode_i   (mode),
      .coding_o (enc_coding),
      .length_o (enc_length),
      .payload_o(enc_payload),
      .bits_o   (),
      .bytes_o  ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned segments;
  int unsigned indices;
  int unsigned longest;
  int unsigned longest_of[8];
  logic [2:0] coding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segments <= 0;
      indices <= 0;
      longest <= 0;
      foreach (longest_of[i]) longest_of[i] <= 0;
    end else begin
      if (u_harness.start) begin
        coding_q <= coding;
      end
      if (u_harness.active_q && u_harness.done) begin
        segments <= segments + 1;
        if (u_harness.cycles_q + 1 > longest) begin
          longest <= u_harness.cycles_q + 1;
        end
        if (u_harness.cycles_q + 1 > longest_of[coding_q]) begin
          longest_of[coding_q] <= u_harness.cycles_q + 1;
        end
      end
      indices <= indices + $countones(u_harness.index_valid);
    end
  end

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    start = 1'b0;
    coding = '0;
    word_valid = 1'b0;
    word = '0;
    word_bytes = '0;
    word_last = 1'b0;
    events = '0;
    mode = COMP_AUTO;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      // The encoder gets its inputs half a cycle ahead, so that its outputs
      // have settled in every simulator when they are driven
      @(negedge clk);
      events = pick_events(Stabilizers);
      mode = ksc_comp_mode_e'($urandom_range(3));
      @(posedge clk);
      if ($urandom_range(1)) begin
        coding <= enc_coding;
        word_bytes <= 4'(enc_length);
        word <= enc_payload | ({$urandom, $urandom} & ~((64'd1 << (8 * enc_length)) - 1));
      end else begin
        automatic logic [2:0] pick = 3'($urandom_range(6));
        coding <= pick;
        word_bytes <= (pick == CODING_RAW) ? 4'(RawBytes) : 4'($urandom_range(RawBytes));
        word <= ($urandom_range(3) == 0) ? '1 : {$urandom, $urandom};
      end
      start <= ($urandom_range(2) != 0);
      word_valid <= 1'b1;
      word_last <= 1'b1;
    end
    @(posedge clk);
    $display("distance %0d: %0d segments, %0d indices, at most %0d cycles from start to done",
             Distance, segments, indices, longest);
    $display("at most, by coding: RAW %0d, SPARSE %0d, RICE2 to RICE6 %0d %0d %0d %0d %0d",
             longest_of[0], longest_of[1], longest_of[2], longest_of[3], longest_of[4],
             longest_of[5], longest_of[6]);
    if (segments >= MinSegments) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few segments)");
    end
    $finish;
  end

endmodule
