// Coder bit packer. Slices are appended to a 256-bit accumulator and whole
// 64-bit payload words leave from its bottom. The length sized in pass one
// marks the last word, which is padded (ones for RICE) once the final slice
// is in, and a round with no payload leaves as one empty word.
`include "ksc_assert.svh"

module ksc_tx_coder_pack
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             slice_valid_i,
    output logic             slice_ready_o,
    input  ksc_coder_slice_t slice_i,
    output logic             word_valid_o,
    input  logic             word_ready_i,
    output ksc_tx_payload_t  word_o
);

  localparam int unsigned AccWidth = 2 * KSC_CHUNK_W;
  localparam int unsigned LevelWidth = $clog2(AccWidth + 1);
  localparam logic [LevelWidth-1:0] WordBits = LevelWidth'(KSC_WORD_W);
  // Fill level below which a whole slice always fits
  localparam logic [LevelWidth-1:0] AppendLimit = LevelWidth'(AccWidth - KSC_CHUNK_W);

  logic             [       AccWidth-1:0] acc_q;
  logic             [     LevelWidth-1:0] level_q;
  logic             [KSC_RUN_WORDS_W-1:0] runs_done_q;
  logic                                   flush_q;
  logic                                   open_q;
  logic                                   segment_start;
  logic                                   first_q;
  logic                                   pad_q;
  ksc_tx_seg_desc_t                       desc_q;
  logic             [      KSC_LEN_W-1:0] left_q;

  // ---------------------------------------------------------------------------
  // Word out
  // ---------------------------------------------------------------------------

  logic                                   want_word;
  logic                                   want_last;
  logic                                   emit;
  logic                                   emit_last;
  logic             [     KSC_WORD_W-1:0] pad_mask;

  assign want_last = flush_q && (level_q <= WordBits);
  assign want_word = flush_q || ((level_q >= WordBits) &&
                                 (left_q > KSC_LEN_W'(KSC_BYTES_PER_WORD)));
  assign emit = want_word && word_ready_i;
  assign emit_last = want_last && word_ready_i;

  always_comb begin
    for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
      pad_mask[bit_index] = pad_q && (LevelWidth'(bit_index) >= level_q);
    end

    word_o       = '0;
    word_o.desc  = desc_q;
    word_o.first = first_q;
    word_o.last  = want_last;
    word_o.bytes = want_last ? 4'(left_q) : 4'(KSC_BYTES_PER_WORD);
    word_o.data  = acc_q[KSC_WORD_W-1:0] | (want_last ? pad_mask : '0);
  end

  assign word_valid_o = want_word;

  // ---------------------------------------------------------------------------
  // Append
  // ---------------------------------------------------------------------------

  logic [   AccWidth-1:0] acc_kept;
  logic [ LevelWidth-1:0] level_kept;
  logic                   room;
  logic                   append_run;
  logic                   append_slice;
  logic [KSC_CHUNK_W-1:0] append_bits;
  logic [ LevelWidth-1:0] append_length;

  always_comb begin
    if (emit_last) begin
      acc_kept   = '0;
      level_kept = '0;
    end else if (emit) begin
      acc_kept   = acc_q >> KSC_WORD_W;
      level_kept = level_q - WordBits;
    end else begin
      acc_kept   = acc_q;
      level_kept = level_q;
    end
  end

  assign room = slice_valid_i && (!flush_q || emit_last) && (level_kept <= AppendLimit);
  assign append_run = room && (runs_done_q < slice_i.run_words);
  assign append_slice = room && !append_run;
  assign slice_ready_o = append_slice;
  assign segment_start = (append_run || append_slice) && (!open_q || emit_last);
  assign append_bits = append_run ? KSC_CHUNK_W'({KSC_WORD_W{1'b1}}) :
                       (append_slice ? slice_i.bits : '0);
  assign append_length = append_run ? WordBits : (append_slice ? LevelWidth'(slice_i.length) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      level_q     <= '0;
      runs_done_q <= '0;
      flush_q     <= 1'b0;
      open_q      <= 1'b0;
      first_q     <= 1'b1;
      pad_q       <= 1'b0;
      desc_q      <= '0;
      left_q      <= '0;
    end else begin
      acc_q   <= acc_kept | (AccWidth'(append_bits) << level_kept);
      level_q <= level_kept + append_length;

      if (emit) begin
        first_q <= 1'b0;
        left_q  <= left_q - KSC_LEN_W'(KSC_BYTES_PER_WORD);
      end
      if (emit_last) begin
        flush_q <= 1'b0;
        open_q  <= 1'b0;
      end

      if (segment_start) begin
        open_q  <= 1'b1;
        first_q <= 1'b1;
        desc_q  <= slice_i.desc;
        pad_q   <= slice_i.pad_ones;
        left_q  <= slice_i.desc.length;
      end

      if (append_run) begin
        runs_done_q <= runs_done_q + 1'b1;
      end
      if (append_slice) begin
        runs_done_q <= '0;
        if (slice_i.final_slice) begin
          flush_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(ControlKnown, {slice_valid_i, word_ready_i})
  `KSC_ASSERT(SliceKnown, slice_valid_i |-> !$isunknown(slice_i))
  `KSC_ASSERT(LevelInRange, level_q <= LevelWidth'(AccWidth))
  `KSC_ASSERT(WordHeld, word_valid_o && !word_ready_i |=> word_valid_o && $stable(word_o))
  // A RAW word carries zeros above n, so only its byte count is checked
  logic last_fits;
  assign last_fits = (left_q <= KSC_LEN_W'(KSC_BYTES_PER_WORD)) &&
                     ((desc_q.kind == SEG_DATA && desc_q.coding == CODING_RAW) ||
                      (level_q <= LevelWidth'({left_q, 3'b000})));

  `KSC_ASSERT(LastWordFits, want_last |-> last_fits)
  `KSC_ASSERT(FullWordBelowLength,
              want_word && !want_last |-> left_q > KSC_LEN_W'(KSC_BYTES_PER_WORD))
  `KSC_ASSERT(WordsInSegment, want_word |-> open_q)
  `KSC_ASSERT(NoAppendWhileFlushing, flush_q && !emit_last |-> !slice_ready_o)

endmodule
