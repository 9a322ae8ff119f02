// Events of one DATA payload as the interface specification decodes it,
// PAIR included (doc/interface.rst, "Pair coding"), given the receiver's
// copy of D(r - 1), the events of round r - 1 of the patch. Written from the
// specification, not from the receiver's RTL.
//
// A coding other than PAIR is decoded alone (ksc_formal_decode). A PAIR
// payload of `length` bytes with m = |D(r - 1)| needs 3 + m <= 8 x length,
// or it cannot be decoded (the receiver releases it as REFERENCE). Its
// events are the elements of D(r - 1) whose mask bit is set, the j-th
// smallest at stream bit 3 + j, together with N(r), read from bit 3 + m in
// the inner coding of bits 0 to 2 with that coding's fields and stop rules
// over the bits left in the payload. Inner code 0 (NONE) and 7 carry no new
// events.
`include "ksc_assert.svh"

module ksc_formal_pair_decode
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter int unsigned MAX_BITS = 64
) (
    input  logic [           2:0] coding_i,
    input  logic [ KSC_LEN_W-1:0] length_i,
    input  logic [  MAX_BITS-1:0] payload_i,
    input  logic [KSC_WORD_W-1:0] prev_events_i,
    output logic [KSC_WORD_W-1:0] events_o,
    // A PAIR payload too short for its mask
    output logic                  reference_o
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);

  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_COUNT_W-1:0] m;
  logic [9:0] payload_bits;
  logic [9:0] inner_bits;
  logic [2:0] inner;
  logic pair;
  logic [MAX_BITS-1:0] in_length;
  logic [MAX_BITS-1:0] inner_stream;
  logic [KSC_WORD_W-1:0] repeated;

  assign previous = prev_events_i & EventMask;
  assign pair = (coding_i == CODING_PAIR);
  assign payload_bits = {length_i, 3'b000};

  always_comb begin
    logic [KSC_COUNT_W-1:0] j;
    m = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      m = m + KSC_COUNT_W'(previous[i]);
    end
    for (int unsigned p = 0; p < MAX_BITS; p++) begin
      in_length[p] = (10'(p) < payload_bits);
    end
    inner = payload_i[2:0];
    // The mask bits of D(r - 1), in index order
    repeated = '0;
    j = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (previous[i]) begin
        for (int unsigned p = 3; p < MAX_BITS; p++) begin
          if (KSC_COUNT_W'(p) == KSC_COUNT_W'(3) + j) begin
            repeated[i] = payload_i[p] && in_length[p];
          end
        end
        j = j + 1'b1;
      end
    end
    inner_stream = (payload_i & in_length) >> (3 + m);
    inner_bits = (payload_bits >= 10'(3) + 10'(m)) ? payload_bits - 10'(3) - 10'(m) : '0;
  end

  assign reference_o = pair && (10'(3) + 10'(m) > payload_bits);

  // The inner stream decoded alone; NONE and 7 read no field
  logic [KSC_WORD_W-1:0] new_events;
  logic [KSC_WORD_W-1:0] alone_events;

  ksc_formal_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (MAX_BITS)
  ) u_inner (
      .coding_i (inner),
      .bits_i   (((inner == INNER_NONE) || (inner == 3'd7)) ? '0 : inner_bits),
      .payload_i(inner_stream),
      .events_o (new_events),
      .count_o  ()
  );

  ksc_formal_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (MAX_BITS)
  ) u_alone (
      .coding_i (coding_i),
      .bits_i   (payload_bits),
      .payload_i(payload_i),
      .events_o (alone_events),
      .count_o  ()
  );

  assign events_o = !pair ? alone_events : (reference_o ? '0 : (repeated | new_events));

endmodule
