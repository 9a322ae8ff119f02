// DATA segment of round r as the interface specification codes it with
// pair coding (doc/interface.rst, "Pair coding"), from the events of round
// r - 1 of the patch, D(r - 1), and those of round r. Written from the
// specification, not from the coder's RTL.
//
// PAIR: stream bits 0 to 2 hold the inner coding of N(r), the events of
// round r that are not in D(r - 1) (0 NONE when N(r) is empty, 1 SPARSE, 2
// to 6 RICE k); bit 3 + j is set when the j-th smallest index of D(r - 1)
// is an event of round r again; N(r) follows from bit 3 + m in the inner
// coding, with its fields and its padding (zeros for SPARSE and NONE, ones
// for RICE). The inner coding is the one of SPARSE and RICE 2 to 6 that
// codes N(r) in the fewest bits, ties to the lowest inner code, and the
// length is ceil((3 + m + inner bits) / 8).
//
// The segment sent: the independent coding that the compression mode gives
// (ksc_formal_encode), unless the round may pair and the pair mode is AUTO
// with PAIR strictly shorter in bytes than that coding, or ALWAYS with PAIR
// not longer than the RAW bytes.
`include "ksc_assert.svh"

module ksc_formal_pair_encode
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1
) (
    input  logic           [KSC_WORD_W-1:0] prev_events_i,
    input  logic           [KSC_WORD_W-1:0] events_i,
    input  ksc_comp_mode_e                  mode_i,
    input  ksc_pair_mode_e                  pair_mode_i,
    input  logic                            may_pair_i,
    output logic           [           2:0] coding_o,
    output logic           [ KSC_LEN_W-1:0] length_o,
    output logic           [KSC_WORD_W-1:0] payload_o,
    // The PAIR segment of the round, whether it is sent or not
    output logic           [ KSC_LEN_W-1:0] pair_length_o,
    output logic           [KSC_WORD_W-1:0] pair_payload_o,
    // The independent coding that the compression mode gives
    output logic           [           2:0] alone_coding_o,
    output logic           [ KSC_LEN_W-1:0] alone_length_o,
    output logic           [KSC_WORD_W-1:0] alone_payload_o
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam int unsigned BitsW = 12;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);

  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_WORD_W-1:0] events;
  logic [KSC_WORD_W-1:0] new_events;

  assign previous = prev_events_i & EventMask;
  assign events = events_i & EventMask;
  assign new_events = events & ~previous;

  // The independent coding of round r
  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_alone (
      .events_i      (events),
      .mode_i        (mode_i),
      .force_i       (1'b0),
      .force_coding_i('0),
      .coding_o      (alone_coding_o),
      .length_o      (alone_length_o),
      .payload_o     (alone_payload_o),
      .stream_o      (),
      .bits_o        (),
      .bytes_o       ()
  );

  // N(r) in each coding: its bits decide the inner coding, whose stream
  // then comes from the same encoder with that coding forced
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] new_bits;
  logic [2:0] inner;
  logic [KSC_WORD_W-1:0] inner_stream;

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_sizes (
      .events_i      (new_events),
      .mode_i        (COMP_AUTO),
      .force_i       (1'b0),
      .force_coding_i('0),
      .coding_o      (),
      .length_o      (),
      .payload_o     (),
      .stream_o      (),
      .bits_o        (new_bits),
      .bytes_o       ()
  );

  always_comb begin
    if (new_events == '0) begin
      inner = INNER_NONE;
    end else begin
      inner = INNER_SPARSE;
      for (int unsigned c = INNER_RICE2; c <= INNER_RICE6; c++) begin
        if (new_bits[c] < new_bits[inner]) begin
          inner = 3'(c);
        end
      end
    end
  end

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_inner (
      .events_i      (new_events),
      .mode_i        (COMP_AUTO),
      .force_i       (1'b1),
      .force_coding_i((inner == INNER_NONE) ? 3'(CODING_SPARSE) : inner),
      .coding_o      (),
      .length_o      (),
      .payload_o     (),
      .stream_o      (inner_stream),
      .bits_o        (),
      .bytes_o       ()
  );

  // Header, repeat mask and inner stream
  logic [KSC_COUNT_W-1:0] m;
  logic [BitsW-1:0] pair_bits;
  logic [BitsW-1:0] pair_bytes;
  logic [RawBits-1:0] stream;
  logic [RawBits-1:0] in_length;

  always_comb begin
    logic [KSC_COUNT_W-1:0] j;
    logic [2*RawBits-1:0] shifted;
    m = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      m = m + KSC_COUNT_W'(previous[i]);
    end
    pair_bits = BitsW'(3) + BitsW'(m) +
        ((inner == INNER_NONE) ? '0 : new_bits[inner]);
    pair_bytes = (pair_bits + BitsW'(7)) >> 3;

    // N(r) from bit 3 + m; nothing when NONE
    shifted = (inner == INNER_NONE) ? '0 :
        ((2 * RawBits)'(inner_stream[RawBits-1:0]) << (3 + m));
    stream = shifted[RawBits-1:0];
    // RICE pads with ones, and the bits below 3 + m that the shift left
    // empty are the header and the mask
    stream[2:0] = inner;
    j = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (previous[i]) begin
        for (int unsigned p = 3; p < RawBits; p++) begin
          if (KSC_COUNT_W'(p) == KSC_COUNT_W'(3) + j) begin
            stream[p] = events[i];
          end
        end
        j = j + 1'b1;
      end
    end
    for (int unsigned p = 0; p < RawBits; p++) begin
      in_length[p] = (BitsW'(p) < (pair_bytes << 3));
    end
    stream = stream & in_length;
  end

  assign pair_length_o = (pair_bytes > BitsW'(RawBytes)) ? KSC_LEN_W'(RawBytes + 1) :
      KSC_LEN_W'(pair_bytes);
  assign pair_payload_o = KSC_WORD_W'(stream);

  // The segment sent
  logic send_pair;

  always_comb begin
    unique case (pair_mode_i)
      PAIR_AUTO: send_pair = may_pair_i && (pair_bytes < BitsW'(alone_length_o));
      PAIR_ALWAYS: send_pair = may_pair_i && (pair_bytes <= BitsW'(RawBytes));
      default: send_pair = 1'b0;
    endcase
  end

  assign coding_o = send_pair ? 3'(CODING_PAIR) : alone_coding_o;
  assign length_o = send_pair ? pair_length_o : alone_length_o;
  assign payload_o = send_pair ? pair_payload_o : alone_payload_o;

endmodule
