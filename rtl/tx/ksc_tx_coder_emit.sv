// Coder pass two. For each sized round the words it needs are read back from
// the word store (every word for RAW, only words with defects for SPARSE and
// RICE), defects are extracted again eight per cycle, and each slice is turned
// into a run of ones plus up to 128 stream bits for the packer. A PAIR round
// sends its inner code and mask words as literal slices ahead of its new
// events. Rounds without payload pass as a single empty final slice, and the
// whole pass stalls together when the slice queue is full.
`include "ksc_assert.svh"

module ksc_tx_coder_emit
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    round_valid_i,
    output logic                                    round_ready_o,
    input  ksc_coder_round_t                        round_i,
    output logic                                    store_re_o,
    output logic             [KSC_STORE_ADDR_W-1:0] store_raddr_o,
    input  logic             [     KSC_STORE_W-1:0] store_rdata_i,
    input  logic             [      KSC_WORD_W-1:0] prev_rdata_i,
    output logic                                    mask_re_o,
    output logic             [KSC_STORE_ADDR_W-1:0] mask_raddr_o,
    input  logic             [      KSC_WORD_W-1:0] mask_rdata_i,
    output logic                                    slice_valid_o,
    input  logic                                    slice_ready_i,
    output ksc_coder_slice_t                        slice_o,
    output logic                                    free_valid_o,
    output logic             [      KSC_BEAT_W-1:0] free_words_o
);

  // Items of a round in sending order: inner code, mask words, event words
  localparam int unsigned Items = 1 + 2 * KSC_MAX_BEATS;
  localparam int unsigned LiteralLenW = KSC_POS_W + 1;

  typedef struct packed {
    logic                   final_slice;
    logic                   literal;
    logic [LiteralLenW-1:0] literal_length;
    logic [2:0]             code;
    ksc_tx_seg_desc_t       desc;
  } side_t;

  localparam int unsigned SideWidth = $bits(side_t);

  logic                     advance;

  // ---------------------------------------------------------------------------
  // Word sequencer
  // ---------------------------------------------------------------------------

  logic                     loaded_q;
  logic                     events_begun_q;
  logic [        Items-1:0] pending_q;
  logic [        Items-1:0] pending;
  logic [        Items-1:0] item;
  logic [        Items-1:0] pending_rest;
  logic [KSC_MAX_BEATS-1:0] item_word;
  logic [   KSC_BEAT_W-1:0] next_word;
  logic                     has_word;
  logic                     item_header;
  logic                     item_mask;
  logic                     item_events;
  logic                     issue;
  logic                     item_last;
  logic                     read_free;
  logic                     taken;

  always_comb begin
    pending = loaded_q ? pending_q : {round_i.read_mask, round_i.mask_words, round_i.pair};
    has_word = |pending;
    taken = 1'b0;
    for (int index = 0; index < Items; index++) begin
      item[index] = pending[index] && !taken;
      taken = taken || pending[index];
    end
    item_header = item[0];
    item_mask   = |item[KSC_MAX_BEATS:1];
    item_events = |item[Items-1:KSC_MAX_BEATS+1];
    item_word   = item[KSC_MAX_BEATS:1] | item[Items-1:KSC_MAX_BEATS+1];
    next_word   = '0;
    for (int word = 0; word < KSC_MAX_BEATS; word++) begin
      next_word |= item_word[word] ? KSC_BEAT_W'(word) : '0;
    end
    pending_rest = pending & ~item;
  end

  assign item_last = !has_word || (pending_rest == '0);
  assign issue = advance && round_valid_i && read_free;
  assign round_ready_o = issue && item_last;
  assign store_re_o = issue && item_events;
  assign store_raddr_o = round_i.start + KSC_STORE_ADDR_W'(next_word);
  assign mask_re_o = issue && item_mask;
  assign mask_raddr_o = store_raddr_o;
  assign free_valid_o = round_ready_o;
  assign free_words_o = round_i.words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q       <= 1'b0;
      events_begun_q <= 1'b0;
      pending_q      <= '0;
    end else if (issue) begin
      loaded_q       <= !item_last;
      events_begun_q <= !item_last && (events_begun_q || item_events);
      pending_q      <= pending_rest;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage: the store output is held while its word is sliced
  // ---------------------------------------------------------------------------

  logic                                   read_valid_q;
  logic                                   read_has_word_q;
  logic                                   read_header_q;
  logic                                   read_mask_q;
  logic                                   read_pair_q;
  ksc_inner_coding_e                      read_inner_q;
  logic              [KSC_MASK_LEN_W-1:0] read_mask_left_q;
  logic              [    KSC_BEAT_W-1:0] read_beat_q;
  logic                                   read_end_q;
  logic                                   read_restart_q;
  logic              [   KSC_SLICE_W-1:0] read_slice_q;
  logic              [     KSC_POP_W-1:0] read_left_q;
  ksc_tx_seg_desc_t                       read_desc_q;
  logic              [     KSC_POP_W-1:0] read_left;
  logic                                   read_raw;
  logic                                   read_literal;
  logic              [   LiteralLenW-1:0] read_literal_length;
  logic                                   read_last_slice;
  logic              [    KSC_WORD_W-1:0] read_events;
  logic              [    KSC_WORD_W-1:0] read_stored;

  assign read_left = (read_slice_q == '0) ? store_rdata_i[KSC_WORD_W+:KSC_POP_W] : read_left_q;
  assign read_raw = (read_desc_q.coding == CODING_RAW);
  assign read_literal = read_header_q || read_mask_q || (read_has_word_q && read_raw);
  assign read_last_slice = !read_has_word_q || read_literal ||
                           (read_left <= KSC_POP_W'(KSC_SLICE_DEFECTS));
  assign read_free = !read_valid_q || read_last_slice;
  assign read_stored = store_rdata_i[KSC_WORD_W-1:0] & (read_pair_q ? ~prev_rdata_i : '1);

  // PAIR slices its new events as often as the word's events, which is enough
  always_comb begin
    read_events = '0;
    read_literal_length = '0;
    if (read_header_q) begin
      read_events = KSC_WORD_W'(read_inner_q);
      read_literal_length = LiteralLenW'(KSC_INNER_CODING_W);
    end else if (read_mask_q) begin
      read_events = mask_rdata_i;
      read_literal_length = (read_mask_left_q >= KSC_MASK_LEN_W'(KSC_WORD_W)) ?
          LiteralLenW'(KSC_WORD_W) : LiteralLenW'(read_mask_left_q);
    end else if (read_has_word_q) begin
      read_events = read_stored;
      read_literal_length = LiteralLenW'(KSC_WORD_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q     <= 1'b0;
      read_has_word_q  <= 1'b0;
      read_header_q    <= 1'b0;
      read_mask_q      <= 1'b0;
      read_pair_q      <= 1'b0;
      read_inner_q     <= INNER_NONE;
      read_mask_left_q <= '0;
      read_beat_q      <= '0;
      read_end_q       <= 1'b0;
      read_restart_q   <= 1'b0;
      read_slice_q     <= '0;
      read_left_q      <= '0;
      read_desc_q      <= '0;
    end else if (advance) begin
      if (issue) begin
        read_valid_q     <= 1'b1;
        read_has_word_q  <= item_events;
        read_header_q    <= item_header;
        read_mask_q      <= item_mask;
        read_pair_q      <= round_i.pair;
        read_inner_q     <= round_i.inner;
        read_mask_left_q <= round_i.mask_bits - KSC_MASK_LEN_W'({next_word, KSC_POS_W'(0)});
        read_beat_q      <= next_word;
        read_end_q       <= item_last;
        read_restart_q   <= !events_begun_q;
        read_slice_q     <= '0;
        read_desc_q      <= round_i.desc;
      end else if (read_valid_q && !read_last_slice) begin
        read_slice_q   <= read_slice_q + 1'b1;
        read_left_q    <= read_left - KSC_POP_W'(KSC_SLICE_DEFECTS);
        read_restart_q <= 1'b0;
      end else begin
        read_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Extraction
  // ---------------------------------------------------------------------------

  side_t                                         read_side;
  logic                                          ext_valid;
  logic  [       KSC_WORD_W-1:0]                 ext_events;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] ext_index;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] ext_gap;
  logic  [KSC_SLICE_DEFECTS-1:0]                 ext_found;
  logic  [KSC_SLICE_COUNT_W-1:0]                 unused_ext_count;
  side_t                                         ext_side;

  assign read_side.final_slice = read_end_q && read_last_slice;
  assign read_side.literal = read_literal;
  assign read_side.literal_length = read_literal_length;
  assign read_side.code = read_pair_q ? 3'(read_inner_q) : read_desc_q.coding;
  assign read_side.desc = read_desc_q;

  ksc_tx_coder_extract #(
      .SIDE_W(SideWidth)
  ) u_extract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (advance),
      .in_valid_i  (read_valid_q),
      .in_events_i (read_events),
      .in_slice_i  (read_slice_q),
      .in_beat_i   (read_beat_q),
      .in_restart_i(read_restart_q),
      .in_side_i   (read_side),
      .out_valid_o (ext_valid),
      .out_events_o(ext_events),
      .out_index_o (ext_index),
      .out_gap_o   (ext_gap),
      .out_found_o (ext_found),
      .out_count_o (unused_ext_count),
      .out_side_o  (ext_side)
  );

  // ---------------------------------------------------------------------------
  // Codewords and their offsets
  // ---------------------------------------------------------------------------

  logic                                             ext_literal;
  logic                                             ext_sparse;
  logic [                  2:0]                     rice_k;
  logic [                  3:0]                     index_width;
  logic [KSC_SLICE_DEFECTS-1:0][    KSC_STAB_W-1:0] quotient;
  logic [KSC_SLICE_DEFECTS-1:0][    KSC_STAB_W-1:0] remainder;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_CODEWORD_W-1:0] codeword;
  logic [KSC_SLICE_DEFECTS-1:0][  KSC_OFFSET_W-1:0] codeword_length;
  logic [KSC_SLICE_DEFECTS-1:0][  KSC_OFFSET_W-1:0] offset;
  logic [  KSC_CHUNK_LEN_W-1:0]                     slice_length;
  logic [  KSC_RUN_WORDS_W-1:0]                     run_words;
  logic [        KSC_POS_W-1:0]                     run_bits;
  logic [     KSC_OFFSET_W-1:0]                     running;

  assign ext_literal = ext_side.literal;
  assign ext_sparse = (ext_side.code == CODING_SPARSE);
  assign rice_k = ext_side.code;
  assign index_width = ksc_index_width(ext_side.desc.distance);

  always_comb begin
    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      quotient[defect]  = ext_gap[defect] >> rice_k;
      remainder[defect] = ext_gap[defect] & ((KSC_STAB_W'(1) << rice_k) - 1'b1);
      if (ext_sparse) begin
        codeword[defect]        = KSC_CODEWORD_W'(ext_index[defect]);
        codeword_length[defect] = KSC_OFFSET_W'(index_width);
      end else if (defect == 0) begin
        // The unary part of the first gap goes out as a run of ones
        codeword[defect]        = KSC_CODEWORD_W'(remainder[defect]) << 1;
        codeword_length[defect] = KSC_OFFSET_W'(rice_k) + 1'b1;
      end else begin
        codeword[defect] = ((KSC_CODEWORD_W'(1) << quotient[defect]) - 1'b1) |
            (KSC_CODEWORD_W'(remainder[defect]) << (quotient[defect] + 1'b1));
        codeword_length[defect] = KSC_OFFSET_W'(quotient[defect]) + KSC_OFFSET_W'(rice_k) + 1'b1;
      end
      if (!ext_found[defect]) begin
        codeword[defect]        = '0;
        codeword_length[defect] = '0;
      end
    end

    run_words = '0;
    run_bits  = '0;
    if (!ext_sparse && ext_found[0]) begin
      run_words = KSC_RUN_WORDS_W'(quotient[0] >> KSC_POS_W);
      run_bits  = KSC_POS_W'(quotient[0]);
    end

    running = KSC_OFFSET_W'(run_bits);
    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      offset[defect] = running;
      running = running + codeword_length[defect];
    end
    slice_length = KSC_CHUNK_LEN_W'(running);
    if (ext_literal) begin
      slice_length = KSC_CHUNK_LEN_W'(ext_side.literal_length);
      run_words    = '0;
      run_bits     = '0;
    end
  end

  logic                                              code_valid_q;
  side_t                                             code_side_q;
  logic                                              code_literal_q;
  logic  [       KSC_WORD_W-1:0]                     code_events_q;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_CODEWORD_W-1:0] code_word_q;
  logic  [KSC_SLICE_DEFECTS-1:0][  KSC_OFFSET_W-1:0] code_offset_q;
  logic  [  KSC_CHUNK_LEN_W-1:0]                     code_length_q;
  logic  [  KSC_RUN_WORDS_W-1:0]                     code_run_words_q;
  logic  [        KSC_POS_W-1:0]                     code_run_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q     <= 1'b0;
      code_side_q      <= '0;
      code_literal_q   <= 1'b0;
      code_length_q    <= '0;
      code_run_words_q <= '0;
      code_run_bits_q  <= '0;
    end else if (advance) begin
      code_valid_q <= ext_valid;
      if (ext_valid) begin
        code_side_q      <= ext_side;
        code_literal_q   <= ext_literal;
        code_length_q    <= slice_length;
        code_run_words_q <= run_words;
        code_run_bits_q  <= run_bits;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && ext_valid) begin
      code_events_q <= ext_events;
      code_word_q   <= codeword;
      code_offset_q <= offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice assembly
  // ---------------------------------------------------------------------------

  logic [KSC_CHUNK_W-1:0] chunk;

  always_comb begin
    chunk = (KSC_CHUNK_W'(1) << code_run_bits_q) - 1'b1;
    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      chunk |= KSC_CHUNK_W'(code_word_q[defect]) << code_offset_q[defect];
    end
    if (code_literal_q) begin
      chunk = KSC_CHUNK_W'(code_events_q);
    end
  end

  logic             slice_valid_q;
  ksc_coder_slice_t slice_q;

  assign advance = !slice_valid_q || slice_ready_i;

  logic unused_code_literal;
  assign unused_code_literal = ^{code_side_q.literal, code_side_q.literal_length};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_valid_q <= 1'b0;
      slice_q       <= '0;
    end else if (advance) begin
      slice_valid_q <= code_valid_q;
      if (code_valid_q) begin
        slice_q.desc <= code_side_q.desc;
        slice_q.final_slice <= code_side_q.final_slice;
        slice_q.pad_ones    <= (code_side_q.desc.kind == SEG_DATA) &&
                               (code_side_q.code >= CODING_RICE2);
        slice_q.run_words <= code_run_words_q;
        slice_q.length <= code_length_q;
        slice_q.bits <= chunk;
      end
    end
  end

  assign slice_valid_o = slice_valid_q;
  assign slice_o = slice_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(ControlKnown, {round_valid_i, slice_ready_i})
  `KSC_ASSERT(RoundKnown, round_valid_i |-> !$isunknown(round_i))
  `KSC_ASSERT(SliceHeld, slice_valid_o && !slice_ready_i |=> slice_valid_o && $stable(slice_o))
  `KSC_ASSERT(SliceFits, code_valid_q |-> code_length_q <= KSC_CHUNK_LEN_W'(KSC_CHUNK_W))
  // Gaps after the first defect of a slice stay inside one word
  logic [KSC_SLICE_DEFECTS-1:0] inner_gap_short;
  always_comb begin
    inner_gap_short = '1;
    for (int defect = 1; defect < KSC_SLICE_DEFECTS; defect++) begin
      inner_gap_short[defect] = !ext_found[defect] || (quotient[defect] < KSC_STAB_W'(16));
    end
  end

  `KSC_ASSERT(InnerGapsShort, ext_valid && !ext_literal && !ext_sparse |-> &inner_gap_short)
  `KSC_ASSERT(ReadMaskInRound, round_valid_i |-> (round_i.read_mask >> round_i.words) == '0)
  `KSC_ASSERT(MaskWordsInRound, round_valid_i |-> (round_i.mask_words >> round_i.words) == '0)
  `KSC_ASSERT(PairItemsOnlyForPair, round_valid_i && !round_i.pair |-> round_i.mask_words == '0)
  `KSC_ASSERT(PairHasInnerCode,
              round_valid_i && round_i.pair |-> round_i.desc.coding == CODING_PAIR)
  `KSC_ASSERT(LiteralFits,
              read_valid_q && read_literal |-> read_literal_length <= LiteralLenW'(KSC_WORD_W))
  `KSC_ASSERT(MaskLeftPositive, read_valid_q && read_mask_q |-> read_mask_left_q != '0)

endmodule
