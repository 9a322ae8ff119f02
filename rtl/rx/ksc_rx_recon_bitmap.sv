// Bitmap cells of reconstruction for a segment on a bitmap port. A RAW payload
// or the PAIR engine's merged words go out as bitmap cells as they come, and
// SPARSE and RICE indices are first set in a 640-bit bitmap that is then sent
// one word a cycle. The FINAL cell follows with the event count.
`include "ksc_assert.svh"

module ksc_rx_recon_bitmap
  import ksc_pkg::*;
#(
    parameter int unsigned LINK = 0,
    parameter int unsigned DecodeWidth = 4
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   clear_i,
    input  logic                                                   collect_i,
    input  logic                                                   send_i,
    input  logic                                                   final_i,
    input  logic                                                   raw_i,
    input  logic                                                   word_valid_i,
    input  logic             [     KSC_WORD_W-1:0]                 word_i,
    input  logic             [                3:0]                 word_bytes_i,
    input  logic             [    DecodeWidth-1:0]                 index_valid_i,
    input  logic             [    DecodeWidth-1:0][KSC_STAB_W-1:0] index_i,
    input  ksc_rx_seg_desc_t                                       desc_i,
    input  logic             [     KSC_SLOT_W-1:0]                 slot_i,
    input  logic                                                   pair_i,
    input  logic             [    KSC_COUNT_W-1:0]                 pair_count_i,
    output logic                                                   enq_o,
    output ksc_cell_t                                              cell_o,
    output logic             [     KSC_WORD_W-1:0]                 raw_word_o,
    output logic                                                   sent_last_o
);

  localparam int unsigned BitmapW = KSC_MAX_BEATS * KSC_WORD_W;

  logic [BitmapW-1:0] bitmap_bits_q;
  logic [KSC_BEAT_W-1:0] bitmap_word_q;
  logic [KSC_COUNT_W-1:0] bitmap_total_q;
  logic [KSC_COUNT_W-1:0] bitmap_arriving;
  logic [KSC_WORD_W-1:0] raw_word;
  ksc_final_info_t bitmap_info;

  always_comb begin
    bitmap_arriving = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      bitmap_arriving = bitmap_arriving + KSC_COUNT_W'(index_valid_i[i]);
    end
  end

  always_comb begin
    raw_word = word_i;
    for (int b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) >= word_bytes_i) begin
        raw_word[8*b+:8] = 8'h00;
      end
    end
  end

  always_comb begin
    bitmap_info = '0;
    bitmap_info.status = desc_i.status;
    bitmap_info.count = pair_i ? pair_count_i : (raw_i ? desc_i.raw_count : bitmap_total_q);
    bitmap_info.distance = desc_i.distance;
    bitmap_info.reset = desc_i.reset;
  end

  always_comb begin
    enq_o = 1'b0;
    cell_o = '0;
    cell_o.tag.link = KSC_LINK_W'(LINK);
    cell_o.tag.patch = desc_i.patch;
    cell_o.tag.slot = slot_i;
    cell_o.tag.round_slot = desc_i.round_index[KSC_ROUND_SLOT_W-1:0];
    cell_o.tag.kind = CELL_BITMAP;
    if (collect_i) begin
      enq_o = raw_i && word_valid_i;
      cell_o.data = raw_word;
    end else if (send_i) begin
      enq_o = 1'b1;
      cell_o.data = bitmap_bits_q[KSC_WORD_W-1:0];
    end else if (final_i) begin
      enq_o = 1'b1;
      cell_o.tag.kind = CELL_FINAL;
      cell_o.tag.last = 1'b1;
      cell_o.data = {bitmap_info, {(KSC_WORD_W - $bits(ksc_final_info_t)) {1'b0}}};
    end
  end

  assign raw_word_o  = raw_word;
  assign sent_last_o = (bitmap_word_q + 1'b1 == ksc_beats(desc_i.distance));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bitmap_bits_q <= '0;
      bitmap_word_q <= '0;
      bitmap_total_q <= '0;
    end else if (clear_i) begin
      bitmap_bits_q <= '0;
      bitmap_word_q <= '0;
      bitmap_total_q <= '0;
    end else if (collect_i) begin
      bitmap_total_q <= bitmap_total_q + bitmap_arriving;
      for (int i = 0; i < DecodeWidth; i++) begin
        if (index_valid_i[i] && !raw_i) begin
          bitmap_bits_q[index_i[i]] <= 1'b1;
        end
      end
    end else if (send_i) begin
      bitmap_bits_q <= bitmap_bits_q >> KSC_WORD_W;
      bitmap_word_q <= bitmap_word_q + 1'b1;
    end
  end

  logic unused;

  assign unused = ^desc_i;

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {clear_i, collect_i, send_i, final_i})
  `KSC_ASSERT(OnePhase, $onehot0({collect_i, send_i, final_i}))
  `KSC_ASSERT(SendWithinRound, send_i |-> (bitmap_word_q < ksc_beats(desc_i.distance)))

endmodule
