// Header candidates of the segment parser. Every byte of the link ends a
// five-byte window, and we check each window as if it were a header: its
// CRC-7, the field rules and the CRC-32 state after its five bytes. The results
// are registered, so they line up with the bytes that the parser registers.
`include "ksc_assert.svh"

module ksc_rx_segment_candidate
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
#(
    localparam int unsigned Slots = 2
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic            [         Slots-1:0]                 valid_i,
    input  logic            [         Slots-1:0][           7:0] data_i,
    input  logic            [KSC_SEQ_WINDOW-1:0]                 wanted_i,
    output ksc_seg_header_t [         Slots-1:0]                 header_o,
    output logic            [         Slots-1:0]                 good_o,
    output logic            [         Slots-1:0][Crc32Width-1:0] crc_o,
    output logic            [         Slots-1:0]                 wanted_o,
    output logic            [         Slots-1:0]                 original_o
);

  localparam int unsigned HistoryBytes = KSC_HEADER_BYTES - 1;

  // Header field rules of the specification
  function automatic logic header_fields_ok(
      input ksc_seg_kind_e kind, input logic [2:0] coding, input logic [KSC_PATCH_W-1:0] patch,
      input logic [KSC_DIST_W-1:0] distance, input logic [KSC_ROUND_TAG_W-1:0] round,
      input logic [KSC_LEN_W-1:0] length);
    logic distance_ok;
    logic [KSC_LEN_W-1:0] raw_bytes;
    distance_ok = ksc_distance_valid(distance);
    raw_bytes   = ksc_raw_bytes(distance);
    unique case (kind)
      SEG_DATA: begin
        if (coding == 3'(CODING_RAW)) begin
          return distance_ok && (length == raw_bytes);
        end
        if (coding == 3'(CODING_PAIR)) begin
          return distance_ok && (length != '0) && (length <= raw_bytes);
        end
        return distance_ok && (length <= raw_bytes);
      end
      SEG_ERASURE: begin
        return distance_ok && (coding <= 3'(ERASE_CAUSE_HISTORY)) && (length == '0);
      end
      SEG_DROP: begin
        return distance_ok && (coding == '0) && (length == '0);
      end
      default: begin
        if ((patch != '0) || (distance != '0) || (round != '0)) begin
          return 1'b0;
        end
        if (coding == 3'(CONTROL_STATUS)) begin
          return length == KSC_LEN_W'(KSC_STATUS_PAYLOAD);
        end
        if (coding == 3'(CONTROL_WRITE_ACK)) begin
          return length == KSC_LEN_W'(KSC_WRITE_ACK_PAYLOAD);
        end
        return 1'b0;
      end
    endcase
  endfunction

  logic [HistoryBytes-1:0][7:0] history_q;
  logic [HistoryBytes-1:0][7:0] history_d;
  logic [Slots-1:0][KSC_HEADER_BYTES-1:0][7:0] window;
  ksc_seg_header_t [Slots-1:0] cand_header;
  logic [Slots-1:0] cand_good;
  logic [Slots-1:0][Crc32Width-1:0] cand_crc;
  logic [Slots-1:0] cand_wanted;
  logic [Slots-1:0] cand_original;

  // Byte 4 of a window is the newest, byte 0 the header's first
  assign window[0] = {history_q, data_i[0]};
  assign window[1] = {history_q[HistoryBytes-2:0], data_i[0], data_i[1]};

  for (genvar j = 0; j < Slots; j++) begin : gen_candidate
    logic [Crc32Width-1:0] header_crc;
    assign cand_header[j] = ksc_seg_header_t'(window[j]);
    assign cand_good[j] = (crc7(
        cand_header[j][39:7]
    ) == cand_header[j].check) && header_fields_ok(
        cand_header[j].kind,
        cand_header[j].coding,
        cand_header[j].patch,
        cand_header[j].distance,
        cand_header[j].round,
        cand_header[j].length
    );
    always_comb begin
      header_crc = Crc32Init;
      for (int k = KSC_HEADER_BYTES - 1; k >= 0; k--) begin
        header_crc = crc32_update_byte(header_crc, window[j][k]);
      end
    end
    assign cand_crc[j] = header_crc;

    // A retransmission of a number still missing or pending behind E
    assign cand_wanted[j] = cand_header[j].replay && wanted_i[cand_header[j].seq[$clog2(
        KSC_SEQ_WINDOW
    )-1:0]];

    // An original or DROP, which rebases E while a restart is armed
    assign cand_original[j] = !cand_header[j].replay && (cand_header[j].kind != SEG_CONTROL);
  end

  always_comb begin
    history_d = history_q;
    unique case (valid_i)
      2'b01:   history_d = {history_q[HistoryBytes-2:0], data_i[0]};
      2'b11:   history_d = {history_q[HistoryBytes-3:0], data_i[0], data_i[1]};
      default: history_d = history_q;
    endcase
  end

  ksc_seg_header_t [Slots-1:0] cand_header_q;
  logic [Slots-1:0] cand_good_q;
  logic [Slots-1:0][Crc32Width-1:0] cand_crc_q;
  logic [Slots-1:0] cand_wanted_q;
  logic [Slots-1:0] cand_original_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= {HistoryBytes{KSC_IDLE_BYTE}};
      cand_header_q <= '0;
      cand_good_q <= '0;
      cand_crc_q <= '0;
      cand_wanted_q <= '0;
      cand_original_q <= '0;
    end else begin
      history_q <= history_d;
      cand_header_q <= cand_header;
      cand_good_q <= cand_good & valid_i;
      cand_crc_q <= cand_crc;
      cand_wanted_q <= cand_wanted;
      cand_original_q <= cand_original;
    end
  end

  assign header_o = cand_header_q;
  assign good_o = cand_good_q;
  assign crc_o = cand_crc_q;
  assign wanted_o = cand_wanted_q;
  assign original_o = cand_original_q;

  `KSC_ASSERT(SlotZeroFirst, valid_i != 2'b10)

endmodule
