// One-step proof harness of the specification's codings: for every event set
// of distance code DIST_CODE and every compression mode, decoding the payload
// that the specification's encoder gives returns the events (RoundTrip). The
// segment is also well formed: its length is at most the RAW bytes, its
// payload holds no bit at or above its length (PayloadInLength), and its
// coding is one that the mode allows (CodingAllowed).
// There is no state, so each check is one satisfiability problem over all
// 2^n event sets and four modes.
`include "ksc_assert.svh"

module ksc_formal_roundtrip
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    // Compression mode of the check, or -1 to leave it free
    parameter int MODE = -1,
    // Coding sent, or -1 for any: a check may be split into the cases of
    // the coding that the encoder sends
    parameter int CODING = -1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic           [KSC_WORD_W-1:0] events_i,
    input ksc_comp_mode_e                  comp_mode_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);

  logic [KSC_WORD_W-1:0] events;
  logic [2:0] coding;
  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] payload;
  logic [KSC_WORD_W-1:0] decoded;
  logic [KSC_COUNT_W-1:0] unused_count;

  assign events = events_i & EventMask;

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_encode (
      .force_i       (1'b0),
      .force_coding_i('0),
      .stream_o      (),
      .events_i (events),
      .mode_i   (comp_mode_i),
      .coding_o (coding),
      .length_o (length),
      .payload_o(payload),
      .bits_o   (),
      .bytes_o  ()
  );

  ksc_formal_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (RawBits)
  ) u_decode (
      .coding_i (coding),
      .bits_i   (10'({length, 3'b000})),
      .payload_i(payload[RawBits-1:0]),
      .events_o (decoded),
      .count_o  (unused_count)
  );

  logic round_trip;
  logic in_length;
  logic coding_allowed;

  assign round_trip = (decoded == events);
  assign in_length = (length <= KSC_LEN_W'(RawBytes)) &&
      ((payload >> {length, 3'b000}) == '0);

  always_comb begin
    unique case (comp_mode_i)
      COMP_RAW:    coding_allowed = (coding == CODING_RAW);
      COMP_SPARSE: coding_allowed = (coding == CODING_RAW) || (coding == CODING_SPARSE);
      COMP_RICE:   coding_allowed = (coding == CODING_RAW) || (coding >= CODING_RICE2 &&
                                                              coding <= CODING_RICE6);
      default:     coding_allowed = (coding <= CODING_RICE6);
    endcase
  end

`ifdef FORMAL
  // Immediate assertions, so that the first step of the check already
  // checks every input
  always_comb begin
    if (MODE >= 0) begin
      assume (comp_mode_i == ksc_comp_mode_e'(MODE));
    end
    if (CODING >= 0) begin
      assume (coding == 3'(CODING));
    end
    RoundTrip : assert (round_trip);
    PayloadInLength : assert (in_length);
    CodingAllowed : assert (coding_allowed);
  end
`else
  `KSC_ASSERT(RoundTrip, round_trip)
  `KSC_ASSERT(PayloadInLength, in_length)
  `KSC_ASSERT(CodingAllowed, coding_allowed)
`endif

endmodule
