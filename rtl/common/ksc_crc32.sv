// Running CRC-32 over up to BYTES bytes per cycle. Valid bytes are taken in
// lane order and invalid ones are skipped, so any byte mask works. With
// start_i the state restarts from the initial value and this cycle's valid
// bytes are the first of the new message.
`include "ksc_assert.svh"

module ksc_crc32
  import ksc_crc_pkg::*;
#(
    parameter int unsigned BYTES = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [     BYTES-1:0] valid_i,
    input  logic [   8*BYTES-1:0] data_i,
    output logic [Crc32Width-1:0] state_o,
    output logic [Crc32Width-1:0] crc_o
);

  logic [Crc32Width-1:0] crc_q;
  logic [Crc32Width-1:0] crc_d;
  logic [Crc32Width-1:0] stage [BYTES+1];

  // Byte chain
  assign stage[0] = start_i ? Crc32Init : crc_q;

  for (genvar b = 0; b < BYTES; b++) begin : gen_byte
    assign stage[b+1] = valid_i[b] ? crc32_update_byte(stage[b], data_i[8*b+:8]) : stage[b];
  end

  assign crc_d = stage[BYTES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= Crc32Init;
    end else begin
      crc_q <= crc_d;
    end
  end

  assign state_o = crc_q;
  assign crc_o   = crc32_finalize(crc_q);

  `KSC_ASSERT_KNOWN(ControlKnown, {start_i, valid_i})
  `KSC_ASSERT_KNOWN(StateKnown, crc_q)

endmodule
