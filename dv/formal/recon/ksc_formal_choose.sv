// The coding that the interface specification sends for a DATA round, from
// the payload bytes of all seven codings (doc/interface.rst, "Payload
// codings"): the shortest payload in bytes, ties to the lowest coding number;
// a forced RAW sends RAW, a forced SPARSE sends SPARSE and a forced RICE the
// shortest RICE k (ties to the smaller k), but a forced SPARSE or RICE longer
// than RAW is sent as RAW. Written from the specification, not from the
// coder's RTL, and shared by the specification's encoder and the selection
// proof.
module ksc_formal_choose
  import ksc_pkg::*;
#(
    parameter int unsigned BYTES_W = 12
) (
    input  logic           [KSC_NUM_CODINGS-1:0][BYTES_W-1:0] bytes_i,
    input  ksc_comp_mode_e                                    mode_i,
    output logic           [                2:0]              coding_o,
    output logic           [        BYTES_W-1:0]              length_o
);

  logic [2:0] rice_best;

  always_comb begin
    rice_best = CODING_RICE2;
    for (int unsigned c = CODING_RICE3; c <= CODING_RICE6; c++) begin
      if (bytes_i[c] < bytes_i[rice_best]) begin
        rice_best = 3'(c);
      end
    end
    unique case (mode_i)
      COMP_RAW: coding_o = CODING_RAW;
      COMP_SPARSE: begin
        coding_o = (bytes_i[CODING_SPARSE] > bytes_i[CODING_RAW]) ? CODING_RAW : CODING_SPARSE;
      end
      COMP_RICE: coding_o = (bytes_i[rice_best] > bytes_i[CODING_RAW]) ? CODING_RAW : rice_best;
      default: begin
        coding_o = CODING_RAW;
        for (int unsigned c = CODING_SPARSE; c <= CODING_RICE6; c++) begin
          if (bytes_i[c] < bytes_i[coding_o]) begin
            coding_o = 3'(c);
          end
        end
      end
    endcase
  end

  assign length_o = bytes_i[coding_o];

endmodule
