// One-step proof harness of the specification's codings with pair coding:
// for every two consecutive rounds of distance code DIST_CODE (the events of
// round r - 1 and of round r), every compression mode, every pair mode and
// either answer to whether round r may pair, decoding the segment that the
// specification's pair encoder gives, with round r - 1 as the receiver's
// reference, returns the events of round r (PairRoundTrip). The segment is
// well formed (PairInLength: at most the RAW bytes, a PAIR at least one
// byte, no bit at or above its length, a PAIR never released as REFERENCE)
// and PAIR comes only when the round may pair and the pair mode is not OFF
// (PairAllowed). A segment that is not PAIR is the independent one
// (AloneWhenNotPair), whose round trip roundtrip-* proves for every event
// set, so a check may be split by the PAIR_ONLY parameter into the PAIR
// case, with the other case resting on those checks. INNER splits the PAIR
// case further by the inner coding of the new events.
`include "ksc_assert.svh"

module ksc_formal_pair_roundtrip
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    // Only the event pairs that the encoder sends as PAIR
    parameter bit PAIR_ONLY = 1'b0,
    // Only the pairs whose new events take this inner coding (8: any)
    parameter int unsigned INNER = 8
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic           [KSC_WORD_W-1:0] prev_events_i,
    input logic           [KSC_WORD_W-1:0] events_i,
    input ksc_comp_mode_e                  comp_mode_i,
    input ksc_pair_mode_e                  pair_mode_i,
    input logic                            may_pair_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);

  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_WORD_W-1:0] events;
  logic [2:0] coding;
  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] payload;
  logic [2:0] alone_coding;
  logic [KSC_LEN_W-1:0] alone_length;
  logic [KSC_WORD_W-1:0] alone_payload;
  logic [KSC_WORD_W-1:0] decoded;
  logic reference;

  assign previous = prev_events_i & EventMask;
  assign events = events_i & EventMask;

  ksc_formal_pair_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_encode (
      .prev_events_i  (previous),
      .events_i       (events),
      .mode_i         (comp_mode_i),
      .pair_mode_i    (pair_mode_i),
      .may_pair_i     (may_pair_i),
      .coding_o       (coding),
      .length_o       (length),
      .payload_o      (payload),
      .pair_length_o  (),
      .pair_payload_o (),
      .alone_coding_o (alone_coding),
      .alone_length_o (alone_length),
      .alone_payload_o(alone_payload)
  );

  ksc_formal_pair_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (RawBits)
  ) u_decode (
      .coding_i     (coding),
      .length_i     (length),
      .payload_i    (payload[RawBits-1:0]),
      .prev_events_i(previous),
      .events_o     (decoded),
      .reference_o  (reference)
  );

  logic round_trip;
  logic in_length;
  logic allowed;
  logic alone;
  logic is_pair;

  assign is_pair = (coding == CODING_PAIR);
  assign round_trip = (decoded == events);
  assign in_length = (length <= KSC_LEN_W'(RawBytes)) && (!is_pair || length != '0) &&
      ((payload >> {length, 3'b000}) == '0) && !reference;
  assign allowed = !is_pair || (may_pair_i && (pair_mode_i == PAIR_AUTO ||
      pair_mode_i == PAIR_ALWAYS));
  assign alone = is_pair || ((coding == alone_coding) && (length == alone_length) &&
      (payload == alone_payload));

  // A RICE k code takes at least k + 1 bits and a SPARSE field the index
  // width, and ties go to SPARSE, so the split by INNER needs only the RICE
  // k with k + 1 below that width
  logic inner_below_width;

  assign inner_below_width = (u_encode.inner <= 3'(INNER_SPARSE)) ||
      (32'(u_encode.inner) + 1 < $clog2(Stabilizers));

`ifdef FORMAL
  always_comb begin
    if (PAIR_ONLY) begin
      assume (is_pair);
    end
    if (INNER < 8) begin
      assume (u_encode.inner == 3'(INNER));
    end
    InnerBelowWidth : assert (inner_below_width);
    PairRoundTrip : assert (round_trip);
    PairInLength : assert (in_length);
    PairAllowed : assert (allowed);
    AloneWhenNotPair : assert (alone);
  end
`else
  `KSC_ASSERT(InnerBelowWidth, inner_below_width)
  `KSC_ASSERT(PairRoundTrip, round_trip)
  `KSC_ASSERT(PairInLength, in_length)
  `KSC_ASSERT(PairAllowed, allowed)
  `KSC_ASSERT(AloneWhenNotPair, alone)
`endif

endmodule
