// The segment that the specification's codings give for the round's events,
// taken in the first cycle only, so that later cycles of a proof hold no copy
// of the encoder
module ksc_formal_expect
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1
) (
    input  logic                            clk_i,
    input  logic                            capture_i,
    input  logic           [KSC_WORD_W-1:0] events_i,
    input  ksc_comp_mode_e                  mode_i,
    output logic           [           2:0] coding_o,
    output logic           [ KSC_LEN_W-1:0] length_o,
    output logic           [KSC_WORD_W-1:0] payload_o,
    // Bytes of the payload within its length
    output logic           [KSC_WORD_W-1:0] length_mask_o
);

  logic [2:0] coding;
  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] payload;
  logic [2:0] coding_q;
  logic [KSC_LEN_W-1:0] length_q;
  logic [KSC_WORD_W-1:0] payload_q;

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_encode (
      .force_i       (1'b0),
      .force_coding_i('0),
      .stream_o      (),
      .events_i (events_i),
      .mode_i   (mode_i),
      .coding_o (coding),
      .length_o (length),
      .payload_o(payload),
      .bits_o   (),
      .bytes_o  ()
  );

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      coding_q  <= coding;
      length_q  <= length;
      payload_q <= payload;
    end
  end

  assign coding_o = coding_q;
  assign length_o = length_q;
  assign payload_o = payload_q;
  assign length_mask_o = (length_q >= KSC_LEN_W'(KSC_BYTES_PER_WORD)) ? '1 :
      ((KSC_WORD_W'(1) << {length_q, 3'b000}) - 1'b1);

endmodule
