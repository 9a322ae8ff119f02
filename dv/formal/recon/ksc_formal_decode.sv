// Events of one DATA payload as the interface specification decodes it
// (doc/interface.rst, "Payload codings"), written from the specification and
// not from the receiver's RTL. The payload is the stream of bits_i bits
// (8 x length for a segment's payload), stream bit k in bit k; bits at or
// above bits_i are never read.
//
// RAW: event i is stream bit i, for i below n.
// SPARSE: fields of ceil(log2 n) bits are read while a whole field remains
// in the stream; reading stops at the first field that is not greater than
// the one before it, or that is n or more.
// RICE k: each code is a run of ones (the quotient), a zero and k low bits,
// and gives the gap g = quotient * 2^k + low bits; the index is the previous
// index + 1 + g, or g for the first code. Reading stops when the stream ends
// inside a unary run or inside a code's k low bits (that code gives no index),
// and at an index of n or more.
`include "ksc_assert.svh"

module ksc_formal_decode
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    // Stream bits read at most, at least the RAW bytes of the distance
    parameter int unsigned MAX_BITS = 64
) (
    input  logic [           2:0] coding_i,
    // Stream bits to read: 8 x length for a payload, fewer for the inner
    // stream of PAIR
    input  logic [           9:0] bits_i,
    input  logic [  MAX_BITS-1:0] payload_i,
    output logic [KSC_WORD_W-1:0] events_o,
    // Indices read (a stop rule never adds one)
    output logic [KSC_COUNT_W-1:0] count_o
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned FieldW = $clog2(Stabilizers);
  localparam int unsigned Fields = MAX_BITS / FieldW;
  localparam int unsigned PosW = $clog2(MAX_BITS + 1) + 1;
  localparam int unsigned ValueW = PosW + 8;

  logic [PosW-1:0] stream_bits;

  assign stream_bits = (bits_i > 10'(MAX_BITS)) ? PosW'(MAX_BITS) : PosW'(bits_i);

  always_comb begin
    logic stopped;
    logic first;
    logic in_run;
    logic [ValueW-1:0] previous;
    logic [ValueW-1:0] field;
    logic [ValueW-1:0] quotient;
    logic [ValueW-1:0] low;
    logic [ValueW-1:0] gap;
    logic [ValueW-1:0] index;
    logic [3:0] low_left;
    logic [3:0] k;
    events_o = '0;
    count_o = '0;
    stopped = 1'b0;
    first = 1'b1;
    in_run = 1'b1;
    previous = '0;
    quotient = '0;
    low = '0;
    low_left = '0;
    k = 4'(coding_i);
    unique case (coding_i)
      CODING_RAW: begin
        for (int unsigned i = 0; i < Stabilizers; i++) begin
          if (i < MAX_BITS && PosW'(i) < stream_bits) begin
            events_o[i] = payload_i[i];
          end
        end
        count_o = '0;
        for (int unsigned i = 0; i < Stabilizers; i++) begin
          count_o = count_o + KSC_COUNT_W'(events_o[i]);
        end
      end
      CODING_SPARSE: begin
        for (int unsigned f = 0; f < Fields; f++) begin
          // A whole field remains
          if (!stopped && PosW'((f + 1) * FieldW) <= stream_bits) begin
            field = ValueW'((payload_i >> (f * FieldW)) & ((MAX_BITS'(1) << FieldW) - 1'b1));
            if ((!first && field <= previous) || field >= ValueW'(Stabilizers)) begin
              stopped = 1'b1;
            end else begin
              events_o[field[KSC_STAB_W-1:0]] = 1'b1;
              count_o = count_o + 1'b1;
              previous = field;
              first = 1'b0;
            end
          end
        end
      end
      default: begin
        // RICE k, bit by bit
        for (int unsigned p = 0; p < MAX_BITS; p++) begin
          if (!stopped && PosW'(p) < stream_bits) begin
            if (in_run) begin
              if (payload_i[p]) begin
                quotient = quotient + 1'b1;
              end else begin
                in_run = 1'b0;
                low = '0;
                low_left = k;
              end
            end else begin
              low = low | (ValueW'(payload_i[p]) << (k - low_left));
              low_left = low_left - 1'b1;
            end
            // A code is whole once its k low bits are in
            if (!in_run && low_left == '0) begin
              gap = (quotient << k) | low;
              index = first ? gap : previous + 1'b1 + gap;
              if (index >= ValueW'(Stabilizers)) begin
                stopped = 1'b1;
              end else begin
                events_o[index[KSC_STAB_W-1:0]] = 1'b1;
                count_o = count_o + 1'b1;
                previous = index;
                first = 1'b0;
              end
              in_run = 1'b1;
              quotient = '0;
            end
          end
        end
      end
    endcase
  end

endmodule
