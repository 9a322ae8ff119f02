// Proof harness of reconstruction's defect decoder (ksc_rx_recon_decode,
// four codes a cycle) against the specification's decoder
// (ksc_formal_decode): for every DATA payload of distance code DIST_CODE,
// the indices that the decoder hands on from its start to its done are
// exactly the indices that the specification's codings and stop rules give,
// in ascending order.
//
// Input rules, as reconstruction drives the decoder (the segment checker's
// header rules and ksc_rx_recon's StartTakesWord and DecoderFree): a segment
// starts only while the decoder is idle or in its done cycle, and its first
// word comes with the start. At d = 3 and 5 a DATA payload fits in one word,
// so that word is the last one: RAW carries exactly the RAW bytes, SPARSE
// and RICE at most that many. The coding is one of the seven of a DATA
// header. The payload bytes, the bits above them, the coding, the length,
// the word inputs outside a start and the start times are otherwise free.
//
// ExactIndices: every index handed on is one of the expected ones and
// greater than the one before it, and at done the count equals the expected
// count. QuietWhenIdle: no index and no done outside a segment. The
// induction needs two invariants: the harness's segment flag follows the
// decoder's busy flag (ActiveMatches), and a segment is done within
// MAX_CYCLES of its start (SegmentBounded), so that every path the
// induction looks at starts its segment inside the path.
`include "ksc_assert.svh"

module ksc_formal_rx_decode
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter int unsigned MAX_CYCLES = 10,
    // Codings that segments carry, so that a check may be split by coding
    parameter int unsigned CODING_LOW = 0,
    parameter int unsigned CODING_HIGH = 6
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  init_i,
    input logic                  start_i,
    input logic [           2:0] coding_i,
    input logic                  word_valid_i,
    input logic [KSC_WORD_W-1:0] word_i,
    input logic [           3:0] word_bytes_i,
    input logic                  word_last_i
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam int unsigned TimeW = $clog2(MAX_CYCLES + 2);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // ---------------------------------------------------------------------------
  // Decoder under its input rules
  // ---------------------------------------------------------------------------

  logic start;
  logic word_ready;
  logic [Lanes-1:0] index_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] index;
  logic done;
  logic idle_or_done;
  logic start_legal;

  assign idle_or_done = !u_decode.busy_q || done;
  assign start = start_i && idle_or_done;
  assign start_legal = !start || (word_valid_i && word_last_i && (coding_i <= CODING_RICE6) &&
      (coding_i >= 3'(CODING_LOW)) && (coding_i <= 3'(CODING_HIGH)) &&
      ((coding_i == CODING_RAW) ? (word_bytes_i == 4'(RawBytes)) :
      (word_bytes_i <= 4'(RawBytes))));

  ksc_rx_recon_decode #(
      .IndexPerCycle(Lanes)
  ) u_decode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .coding_i     (coding_i),
      .code_i       (DIST_CODE),
      .word_valid_i (word_valid_i),
      .word_ready_o (word_ready),
      .word_i       (word_i),
      .word_bits_i  (KSC_WORD_BITS_W'({word_bytes_i, 3'b000})),
      .word_last_i  (word_last_i),
      .index_valid_o(index_valid),
      .index_o      (index),
      .done_o       (done)
  );

  // ---------------------------------------------------------------------------
  // The segment as the specification decodes it, taken at its start
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0] byte_mask;
  logic [KSC_WORD_W-1:0] expected;
  logic [KSC_COUNT_W-1:0] expected_count;

  always_comb begin
    byte_mask = '0;
    for (int unsigned b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) < word_bytes_i) begin
        byte_mask[8*b+:8] = 8'hFF;
      end
    end
  end

  ksc_formal_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (RawBits)
  ) u_spec (
      .coding_i (coding_i),
      .bits_i   (10'({word_bytes_i, 3'b000})),
      .payload_i(word_i[RawBits-1:0] & byte_mask[RawBits-1:0]),
      .events_o (expected),
      .count_o  (expected_count)
  );

  logic active_q;
  logic [KSC_WORD_W-1:0] expected_q;
  logic [KSC_COUNT_W-1:0] expected_count_q;
  logic [KSC_COUNT_W-1:0] seen_q;
  logic any_q;
  logic [KSC_STAB_W-1:0] last_q;
  logic [TimeW-1:0] cycles_q;

  // This cycle's indices against the expected ones
  logic lanes_exact;
  logic [KSC_COUNT_W-1:0] seen_now;
  logic [KSC_STAB_W-1:0] last_now;
  logic any_now;

  always_comb begin
    lanes_exact = 1'b1;
    seen_now = seen_q;
    last_now = last_q;
    any_now = any_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (index_valid[lane]) begin
        if ((index[lane] >= KSC_STAB_W'(KSC_WORD_W)) || !expected_q[index[lane][5:0]] ||
            (any_now && (index[lane] <= last_now))) begin
          lanes_exact = 1'b0;
        end
        seen_now = seen_now + 1'b1;
        last_now = index[lane];
        any_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      expected_q <= '0;
      expected_count_q <= '0;
      seen_q <= '0;
      any_q <= 1'b0;
      last_q <= '0;
      cycles_q <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      expected_q <= expected;
      expected_count_q <= expected_count;
      seen_q <= '0;
      any_q <= 1'b0;
      last_q <= '0;
      cycles_q <= '0;
    end else begin
      if (done) begin
        active_q <= 1'b0;
      end
      seen_q <= seen_now;
      last_q <= last_now;
      any_q <= any_now;
      if (active_q && cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  logic exact_indices;
  logic quiet_when_idle;
  logic active_matches;
  logic segment_bounded;

  assign exact_indices = !active_q || (lanes_exact && (!done || (seen_now == expected_count_q)));
  assign quiet_when_idle = active_q || ((index_valid == '0) && !done);
  assign active_matches = (active_q == u_decode.busy_q);
  assign segment_bounded = !active_q || (cycles_q < TimeW'(MAX_CYCLES));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (start_legal);
    end
  end

  ExactIndices :
  assert property (@(posedge clk_i) !rst_ni || exact_indices);
  QuietWhenIdle :
  assert property (@(posedge clk_i) !rst_ni || quiet_when_idle);
  ActiveMatches :
  assert property (@(posedge clk_i) !rst_ni || active_matches);
  SegmentBounded :
  assert property (@(posedge clk_i) !rst_ni || segment_bounded);
`else
  `KSC_ASSUME(StartLegal, start_legal)
  `KSC_ASSERT(ExactIndices, active_q && done |-> lanes_exact && (seen_now == expected_count_q))
  `KSC_ASSERT(IndicesExpected, active_q |-> lanes_exact)
  `KSC_ASSERT(QuietWhenIdle, !active_q |-> (index_valid == '0) && !done)
  `KSC_ASSERT(ActiveMatches, active_matches)
  `KSC_ASSERT(SegmentBounded, segment_bounded)
  `KSC_COVER(SegmentDone, active_q && done)
`endif

endmodule
