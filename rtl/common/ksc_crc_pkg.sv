// CRC functions for segments, segment headers and return-lane messages
package ksc_crc_pkg;

  // CRC-32 of IEEE 802.3, bit-reflected, as zlib's crc32 computes it
  localparam int unsigned Crc32Width = 32;
  localparam logic [Crc32Width-1:0] Crc32PolyReflected = 32'hEDB8_8320;
  localparam logic [Crc32Width-1:0] Crc32Init = 32'hFFFF_FFFF;
  localparam logic [Crc32Width-1:0] Crc32FinalXor = 32'hFFFF_FFFF;

  // Header check: x^7 + x^3 + 1 over the 33 header field bits
  localparam int unsigned Crc7Width = 7;
  localparam int unsigned Crc7DataBits = 33;
  localparam logic [Crc7Width-1:0] Crc7Poly = 7'h09;
  localparam logic [Crc7Width-1:0] Crc7Init = 7'h00;

  // Return-lane messages and markers: x^8 + x^2 + x + 1
  localparam int unsigned Crc8Width = 8;
  localparam logic [Crc8Width-1:0] Crc8Poly = 8'h07;
  localparam logic [Crc8Width-1:0] Crc8Init = 8'h00;

  // Running state after one more byte, least significant bit first
  function automatic logic [Crc32Width-1:0] crc32_update_byte(input logic [Crc32Width-1:0] crc,
                                                              input logic [7:0] data);
    logic [Crc32Width-1:0] state;
    state = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) begin
      state = state[0] ? ((state >> 1) ^ Crc32PolyReflected) : (state >> 1);
    end
    return state;
  endfunction

  // Value to send once the last byte has been taken
  function automatic logic [Crc32Width-1:0] crc32_finalize(input logic [Crc32Width-1:0] crc);
    return crc ^ Crc32FinalXor;
  endfunction

  function automatic logic [Crc7Width-1:0] crc7_update_bit(input logic [Crc7Width-1:0] crc,
                                                           input logic data);
    logic feedback;
    feedback = crc[Crc7Width-1] ^ data;
    return {crc[Crc7Width-2:0], 1'b0} ^ (feedback ? Crc7Poly : '0);
  endfunction

  // Header check over the field bits, most significant first
  function automatic logic [Crc7Width-1:0] crc7(input logic [Crc7DataBits-1:0] fields);
    logic [Crc7Width-1:0] crc;
    crc = Crc7Init;
    for (int i = Crc7DataBits - 1; i >= 0; i--) begin
      crc = crc7_update_bit(crc, fields[i]);
    end
    return crc;
  endfunction

  // One byte, most significant bit first
  function automatic logic [Crc8Width-1:0] crc8_update_byte(input logic [Crc8Width-1:0] crc,
                                                            input logic [7:0] data);
    logic [Crc8Width-1:0] state;
    state = crc ^ data;
    for (int i = 0; i < 8; i++) begin
      state = state[Crc8Width-1] ? ((state << 1) ^ Crc8Poly) : (state << 1);
    end
    return state;
  endfunction

endpackage
