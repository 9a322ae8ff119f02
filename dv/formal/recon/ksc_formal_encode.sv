// DATA segment of one round as the interface specification codes it
`include "ksc_assert.svh"

module ksc_formal_encode
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1
) (
    input  logic           [KSC_WORD_W-1:0] events_i,
    input  ksc_comp_mode_e                  mode_i,
    output logic           [           2:0] coding_o,
    output logic           [ KSC_LEN_W-1:0] length_o,
    output logic           [KSC_WORD_W-1:0] payload_o
);

  // Rounds of up to 64 stabilizers, so the RAW bytes and every payload that
  // is sent fit in one word
  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned IndexWidth = $clog2(Stabilizers);
  localparam int unsigned BitsW = 12;
  localparam int unsigned PositionW = 8;

  // Stream bits of every coding, before padding
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] bits;
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] bytes;

  always_comb begin
    logic [BitsW-1:0] gap;
    bits = '0;
    for (int unsigned c = 0; c < KSC_NUM_CODINGS; c++) begin
      gap = '0;
      for (int unsigned i = 0; i < Stabilizers; i++) begin
        if (c == CODING_RAW) begin
          bits[c] = bits[c] + 1'b1;
        end else if (events_i[i]) begin
          if (c == CODING_SPARSE) begin
            bits[c] = bits[c] + BitsW'(IndexWidth);
          end else begin
            bits[c] = bits[c] + (gap >> c) + BitsW'(c + 1);
          end
          gap = '0;
        end else begin
          gap = gap + 1'b1;
        end
      end
      bytes[c] = (bits[c] + BitsW'(7)) >> 3;
    end
  end

  // The shortest coding in bytes, ties to the lowest number. A forced coding
  // that is longer than RAW goes as RAW.
  logic [2:0] rice_best;

  always_comb begin
    rice_best = CODING_RICE2;
    for (int unsigned c = CODING_RICE3; c <= CODING_RICE6; c++) begin
      if (bytes[c] < bytes[rice_best]) begin
        rice_best = 3'(c);
      end
    end
    unique case (mode_i)
      COMP_RAW:  coding_o = CODING_RAW;
      COMP_SPARSE: begin
        coding_o = (bytes[CODING_SPARSE] > bytes[CODING_RAW]) ? CODING_RAW : CODING_SPARSE;
      end
      COMP_RICE: coding_o = (bytes[rice_best] > bytes[CODING_RAW]) ? CODING_RAW : rice_best;
      default: begin
        coding_o = CODING_RAW;
        for (int unsigned c = CODING_SPARSE; c <= CODING_RICE6; c++) begin
          if (bytes[c] < bytes[coding_o]) begin
            coding_o = 3'(c);
          end
        end
      end
    endcase
  end

  assign length_o = KSC_LEN_W'(bytes[coding_o]);

  // Payload of the chosen coding, stream bit k in bit k. Its stream ends
  // within the RAW bytes, so the position never passes 64 and the bits that
  // a shift drops are never sent.
  logic [KSC_WORD_W-1:0] stream;

  always_comb begin
    logic [ PositionW-1:0] position;
    logic [ PositionW-1:0] gap;
    logic [ PositionW-1:0] run;
    logic [KSC_WORD_W-1:0] code;
    logic [KSC_WORD_W-1:0] padding;
    stream = '0;
    position = '0;
    gap = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (events_i[i]) begin
        if (coding_o == CODING_SPARSE) begin
          code = KSC_WORD_W'(i);
          stream = stream | (code << position);
          position = position + PositionW'(IndexWidth);
        end else begin
          // Ones for gap >> k, a zero, then the k low bits of the gap
          run = gap >> coding_o;
          code = (KSC_WORD_W'(1) << run) - 1'b1;
          code = code | (KSC_WORD_W'(gap & ((PositionW'(1) << coding_o) - 1'b1)) << (run + 1'b1));
          stream = stream | (code << position);
          position = position + run + PositionW'(coding_o) + 1'b1;
        end
        gap = '0;
      end else begin
        gap = gap + 1'b1;
      end
    end

    // RICE pads with ones, SPARSE with zeros
    if (coding_o == CODING_RAW) begin
      stream = events_i & KSC_WORD_W'((65'd1 << Stabilizers) - 1);
    end else if (coding_o != CODING_SPARSE) begin
      padding = (KSC_WORD_W'(1) << {length_o, 3'b000}) - 1'b1;
      padding = padding & ~((KSC_WORD_W'(1) << position) - 1'b1);
      stream  = stream | padding;
    end
  end

  assign payload_o = stream;

endmodule
