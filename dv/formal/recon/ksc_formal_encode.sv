// DATA segment of one round as the interface specification codes it
// (doc/interface.rst, "Payload codings"), written from the specification and
// not from the coder's RTL. The defects are first listed in ascending order
// with their gaps, and each coding is written from that list:
//
// RAW: the n event bits in index order, padded with zeros to a byte.
// SPARSE: the indices in ascending order, each in ceil(log2 n) bits, padded
// with zeros to a byte.
// RICE k: for each defect its gap g (quiet stabilizers since the previous
// defect, or since index 0) as g >> k ones, a zero and the k low bits of g,
// padded with ones to a byte.
//
// The coding sent is the one ksc_formal_choose gives for those lengths.
`include "ksc_assert.svh"

module ksc_formal_encode
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1
) (
    input  logic           [KSC_WORD_W-1:0] events_i,
    input  ksc_comp_mode_e                  mode_i,
    // A coding to send instead of the choice (PAIR codes its new events in a
    // forced inner coding)
    input  logic                            force_i,
    input  logic           [           2:0] force_coding_i,
    output logic           [           2:0] coding_o,
    output logic           [ KSC_LEN_W-1:0] length_o,
    output logic           [KSC_WORD_W-1:0] payload_o,
    // The coding's stream before it is cut to its length: padded with ones
    // for RICE and with zeros otherwise, up to the RAW bytes
    output logic           [KSC_WORD_W-1:0] stream_o,
    // Stream bits before padding, and payload bytes, of every coding
    output logic           [KSC_NUM_CODINGS-1:0][11:0] bits_o,
    output logic           [KSC_NUM_CODINGS-1:0][11:0] bytes_o
);

  // Rounds of up to 64 stabilizers, so the RAW bytes and every payload that
  // is sent fit in one word
  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned IndexWidth = $clog2(Stabilizers);
  localparam int unsigned RawBits = 8 * ((Stabilizers + 7) / 8);
  localparam int unsigned IndexW = $clog2(Stabilizers + 1);
  localparam int unsigned BitsW = 12;
  localparam int unsigned PositionW = 8;

  // ---------------------------------------------------------------------------
  // The defects in ascending order: index[j] of the j-th defect and its gap
  // ---------------------------------------------------------------------------

  logic [Stabilizers-1:0] events;
  logic [Stabilizers-1:0][IndexW-1:0] rank;
  logic [IndexW-1:0] count;
  logic [Stabilizers-1:0][IndexW-1:0] index;
  logic [Stabilizers-1:0][PositionW-1:0] gap;
  logic [Stabilizers-1:0] listed;

  assign events = events_i[Stabilizers-1:0];

  always_comb begin
    // Defects below each stabilizer
    count = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      rank[i] = count;
      count = count + IndexW'(events[i]);
    end
    for (int unsigned j = 0; j < Stabilizers; j++) begin
      index[j] = '0;
      for (int unsigned i = 0; i < Stabilizers; i++) begin
        if (events[i] && rank[i] == IndexW'(j)) begin
          index[j] = index[j] | IndexW'(i);
        end
      end
      listed[j] = IndexW'(j) < count;
      gap[j] = (j == 0) ? PositionW'(index[0]) :
          PositionW'(index[j]) - PositionW'(index[j-1]) - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream bits and bytes of every coding
  // ---------------------------------------------------------------------------

  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] bits;
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] bytes;

  always_comb begin
    bits = '0;
    bits[CODING_RAW] = BitsW'(Stabilizers);
    bits[CODING_SPARSE] = BitsW'(count) * BitsW'(IndexWidth);
    for (int unsigned c = CODING_RICE2; c <= CODING_RICE6; c++) begin
      for (int unsigned j = 0; j < Stabilizers; j++) begin
        if (listed[j]) begin
          bits[c] = bits[c] + BitsW'(gap[j] >> c) + BitsW'(c + 1);
        end
      end
    end
    for (int unsigned c = 0; c < KSC_NUM_CODINGS; c++) begin
      bytes[c] = (bits[c] + BitsW'(7)) >> 3;
    end
  end

  // The coding sent, by the specification's choice
  logic [2:0] chosen;
  logic [BitsW-1:0] chosen_length;
  logic [BitsW-1:0] length;

  ksc_formal_choose #(
      .BYTES_W(BitsW)
  ) u_choose (
      .bytes_i (bytes),
      .mode_i  (mode_i),
      .coding_o(chosen),
      .length_o(chosen_length)
  );

  assign coding_o = force_i ? force_coding_i : chosen;
  assign length = force_i ? bytes[force_coding_i] : chosen_length;

  assign length_o = KSC_LEN_W'(length);
  assign bits_o = bits;
  assign bytes_o = bytes;

  // ---------------------------------------------------------------------------
  // Payload of the chosen coding, stream bit k in bit k
  // ---------------------------------------------------------------------------

  // A sent stream ends within the RAW bytes, so only those bits are built
  logic [RawBits-1:0] sparse_stream;
  logic [RawBits-1:0] rice_stream;
  logic [RawBits-1:0] stream;
  logic [RawBits-1:0] in_length;

  always_comb begin
    sparse_stream = '0;
    for (int unsigned j = 0; j < Stabilizers; j++) begin
      for (int unsigned b = 0; b < IndexWidth; b++) begin
        if (j * IndexWidth + b < RawBits) begin
          sparse_stream[j*IndexWidth+b] = listed[j] && index[j][b];
        end
      end
    end
  end

  // RICE k: code j starts where code j - 1 ends. A stream bit belongs to the
  // unary run of a code, to its zero or to its low bits, or lies after the
  // last code, where it is padding.
  always_comb begin
    logic [PositionW-1:0] position;
    logic [PositionW-1:0] run;
    logic [PositionW-1:0] offset;
    logic [2:0] k;
    k = coding_o;
    rice_stream = '1;
    position = '0;
    for (int unsigned j = 0; j < Stabilizers; j++) begin
      if (listed[j]) begin
        run = PositionW'(gap[j] >> k);
        for (int unsigned p = 0; p < RawBits; p++) begin
          // The zero after the run, then the low bits
          offset = PositionW'(p) - (position + run);
          if (offset == '0) begin
            rice_stream[p] = 1'b0;
          end else if (offset <= PositionW'(k)) begin
            rice_stream[p] = gap[j][offset-1'b1];
          end
        end
        position = position + run + PositionW'(k) + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < RawBits; p++) begin
      in_length[p] = (PositionW'(p) < PositionW'({length_o, 3'b000}));
    end
    if (coding_o == CODING_RAW) begin
      stream = RawBits'(events);
    end else if (coding_o == CODING_SPARSE) begin
      stream = sparse_stream;
    end else begin
      stream = rice_stream;
    end
    stream_o = KSC_WORD_W'(stream);
    stream = stream & in_length;
  end

  assign payload_o = KSC_WORD_W'(stream);

endmodule
