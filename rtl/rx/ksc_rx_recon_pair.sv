// PAIR engine of one link: sizes a PAIR segment from its reference tag, then
// merges the reference with the new events while the payload streams in. The
// walk reads the words named in the tag's mask from the start, one a cycle,
// and deposits the repeat mask bits onto their events; the inner decoder reads
// the new events from bit 3 + m as soon as those payload words are in; and
// every merged word goes out, in word order, as soon as both are past it, so
// a segment costs about one cycle per mask word plus a quarter cycle per event
// in the RAW decoder behind it.
`include "ksc_assert.svh"

module ksc_rx_recon_pair
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned Lanes = 4
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic               [                     2:0] inner_i,
    input  logic               [         KSC_PATCH_W-1:0] patch_i,
    input  logic               [           KSC_LEN_W-1:0] length_i,
    input  logic               [          KSC_DIST_W-1:0] distance_i,
    input  logic               [         KSC_ROUND_W-1:0] round_i,
    input  ksc_recon_ref_tag_t                            tag_i,
    output logic                                          match_o,
    output logic               [         KSC_COUNT_W-1:0] inner_bound_o,
    output logic                                          ready_o,
    input  logic                                          start_i,
    input  logic                                          every_word_i,
    input  logic                                          word_valid_i,
    output logic                                          word_ready_o,
    input  logic               [          KSC_WORD_W-1:0] word_i,
    input  logic               [                     3:0] word_bytes_i,
    input  logic                                          word_last_i,
    output logic                                          read_o,
    output logic               [KSC_RECON_REF_ADDR_W-1:0] read_address_next_o,
    input  logic               [          KSC_WORD_W-1:0] read_data_i,
    output logic                                          out_valid_o,
    input  logic                                          out_ready_i,
    output logic               [          KSC_WORD_W-1:0] out_word_o,
    output logic                                          out_last_o,
    output logic               [          KSC_BEAT_W-1:0] out_number_o,
    output logic               [         KSC_COUNT_W-1:0] count_o,
    output logic                                          busy_o
);

  localparam int unsigned Words = KSC_MAX_BEATS;
  localparam int unsigned BitmapW = Words * KSC_WORD_W;
  localparam int unsigned BitW = $clog2(BitmapW + KSC_WORD_W + 8);
  localparam int unsigned RankW = $clog2(KSC_WORD_W);
  localparam int unsigned CountBitsW = RankW + 1;
  localparam int unsigned Levels = $clog2(KSC_WORD_W);
  localparam int unsigned MaskStart = 3;

  function automatic logic [KSC_WORD_W-1:0] byte_mask(input logic [3:0] bytes);
    logic [KSC_WORD_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) < bytes) begin
        mask[8*b+:8] = 8'hFF;
      end
    end
    return mask;
  endfunction

  function automatic logic [6:0] word_events(input logic [KSC_WORD_W-1:0] word);
    logic [6:0] total;
    total = '0;
    for (int b = 0; b < KSC_WORD_W; b++) begin
      total = total + 7'(word[b]);
    end
    return total;
  endfunction

  function automatic logic [KSC_BEAT_W-1:0] hot_word(input logic [Words-1:0] hot);
    logic [KSC_BEAT_W-1:0] number;
    number = '0;
    for (int w = 0; w < Words; w++) begin
      if (hot[w]) begin
        number = number | KSC_BEAT_W'(w);
      end
    end
    return number;
  endfunction

  function automatic logic [KSC_BEAT_W-1:0] lowest_word(input logic [Words-1:0] words);
    return hot_word(words & (~words + 1'b1));
  endfunction

  // 64 bits of the payload from any bit on, by word select and one shift
  function automatic logic [KSC_WORD_W-1:0] bits_from(input logic [BitmapW-1:0] payload,
                                                      input logic [BitW-1:0] start);
    logic [KSC_BEAT_W:0] base;
    logic [2*KSC_WORD_W-1:0] pair;
    base = (KSC_BEAT_W + 1)'(start >> $clog2(KSC_WORD_W));
    pair = '0;
    for (int w = 0; w < Words; w++) begin
      if (base == (KSC_BEAT_W + 1)'(w)) begin
        pair[KSC_WORD_W-1:0] = payload[w*KSC_WORD_W+:KSC_WORD_W];
      end
      if (base + 1'b1 == (KSC_BEAT_W + 1)'(w)) begin
        pair[2*KSC_WORD_W-1:KSC_WORD_W] = payload[w*KSC_WORD_W+:KSC_WORD_W];
      end
    end
    return KSC_WORD_W'(pair >> start[$clog2(KSC_WORD_W)-1:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Sizing
  // ---------------------------------------------------------------------------

  logic [KSC_LEN_W+2:0] length_bits;
  logic [KSC_LEN_W+3:0] needed_bits;
  logic [KSC_LEN_W+2:0] inner_bits;
  logic inner_coded;

  // The mask's start is taken off the length first, so the count meets one
  // subtraction on its way into the bound's multiply
  assign length_bits = {length_i, 3'b000};
  assign needed_bits = (KSC_LEN_W + 4)'(MaskStart) + (KSC_LEN_W + 4)'(tag_i.count);
  assign inner_bits = (length_bits - (KSC_LEN_W + 3)'(MaskStart)) - (KSC_LEN_W + 3)'(tag_i.count);
  assign inner_coded = (inner_i != 3'(INNER_NONE)) && (inner_i != 3'd7);

  assign match_o = tag_i.valid && (tag_i.round == round_i - 1'b1) &&
      (tag_i.distance == distance_i) && (needed_bits <= (KSC_LEN_W + 4)'(length_bits));

  // New events that the inner code's bits can hold. Reconstruction adds the
  // reference's count and caps the sum in the next cycle.
  always_comb begin
    inner_bound_o = '0;
    if (inner_coded) begin
      inner_bound_o = ksc_recon_code_bound(inner_i, distance_i, inner_bits);
    end
  end

  // ---------------------------------------------------------------------------
  // Segment state and payload
  // ---------------------------------------------------------------------------

  logic active_q;
  logic every_q;
  logic [KSC_BEAT_W-1:0] beats_q;
  logic [2:0] inner_q;
  logic [KSC_DIST_W-1:0] distance_q;
  logic [KSC_COUNT_W-1:0] mask_length_q;
  logic [Words-1:0] mask_q;
  logic [BitmapW-1:0] payload_q;
  logic [KSC_BEAT_W:0] in_words_q;
  logic all_in_q;
  logic [KSC_COUNT_W-1:0] count_q;

  logic finishing;
  logic take_word;
  logic [KSC_BEAT_W-1:0] word_at;

  // The first word comes with the start
  assign word_ready_o = start_i || (active_q && !all_in_q);
  assign take_word = word_valid_i && word_ready_o;
  assign word_at = start_i ? '0 : KSC_BEAT_W'(in_words_q);

  // Payload bits below a bit position have all arrived
  function automatic logic payload_has(input logic [BitW-1:0] end_bit);
    return all_in_q || ({1'b0, end_bit} <= (BitW + 1)'({in_words_q, 6'b000000}));
  endfunction

  // ---------------------------------------------------------------------------
  // Inner decoder, fed from a word register
  // ---------------------------------------------------------------------------

  logic [KSC_LEN_W+2:0] inner_bits_q;
  logic [KSC_BEAT_W-1:0] inner_index_q;
  logic [BitW-1:0] inner_at_q;
  logic inner_fed_q;
  logic inner_started_q;
  logic inner_done_q;
  logic inner_high_valid_q;
  logic [KSC_BEAT_W-1:0] inner_high_q;
  logic feed_valid_q;
  logic [KSC_WORD_W-1:0] feed_word_q;
  logic [KSC_WORD_BITS_W-1:0] feed_bits_q;
  logic feed_last_q;

  logic [KSC_BEAT_W-1:0] inner_words;
  logic [KSC_LEN_W+2:0] inner_left;
  logic [KSC_WORD_W-1:0] inner_word;
  logic [KSC_WORD_BITS_W-1:0] inner_word_bits;
  logic inner_last;
  logic [BitW-1:0] inner_end;
  logic feed_load;
  logic inner_start;
  logic inner_ready;
  logic feed_take;
  logic [Lanes-1:0] new_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] new_index;
  logic inner_done;

  assign inner_words = KSC_BEAT_W'((inner_bits_q + (KSC_LEN_W + 3)'(63)) >> 6);
  assign inner_left = inner_bits_q - (KSC_LEN_W + 3)'({inner_index_q, 6'b000000});
  assign inner_word = bits_from(payload_q, inner_at_q);
  assign inner_last = (inner_index_q + 1'b1 == inner_words);
  assign inner_end = inner_at_q + BitW'(inner_word_bits);

  // The last word carries the stream's exact bit count, so the inner decoder
  // reads nothing past the payload's end even where that falls inside a byte
  assign inner_word_bits = (inner_left < (KSC_LEN_W + 3)'(KSC_WORD_W)) ?
      KSC_WORD_BITS_W'(inner_left) : KSC_WORD_BITS_W'(KSC_WORD_W);

  // The word register keeps the payload's shift out of the decoder's cycle
  assign inner_start = feed_valid_q && !inner_started_q;
  assign feed_take = feed_valid_q && inner_ready;
  assign feed_load = active_q && !inner_fed_q && payload_has(inner_end) &&
      (!feed_valid_q || feed_take);

  // A short inner stream that ends in the first payload word goes into the
  // inner decoder from that word in the start cycle. The word register is
  // empty then, so its valid bit picks the source and the start, which
  // follows the reservation's answer, selects nothing.
  logic [KSC_LEN_W+2:0] first_inner_bits;
  logic [5:0] first_at;
  logic first_load;
  logic [KSC_WORD_W-1:0] first_word;

  assign first_inner_bits = inner_bits;
  assign first_at = 6'(KSC_COUNT_W'(MaskStart) + tag_i.count);
  assign first_load = start_i && inner_coded && (inner_bits != '0) &&
      ((KSC_LEN_W + 4)'(needed_bits) + (KSC_LEN_W + 4)'(first_inner_bits) <=
       (KSC_LEN_W + 4)'(KSC_WORD_W));

  assign first_word = (word_i & byte_mask(word_bytes_i)) >> first_at;

  ksc_rx_recon_decode #(
      .IndexPerCycle(Lanes)
  ) u_inner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (inner_start || first_load),
      .coding_i     (feed_valid_q ? inner_q : inner_i),
      .code_i       (feed_valid_q ? distance_q : distance_i),
      .word_valid_i (feed_valid_q || first_load),
      .word_ready_o (inner_ready),
      .word_i       (feed_valid_q ? feed_word_q : first_word),
      .word_bits_i  (feed_valid_q ? feed_bits_q : KSC_WORD_BITS_W'(first_inner_bits)),
      .word_last_i  (feed_valid_q ? feed_last_q : 1'b1),
      .index_valid_o(new_valid),
      .index_o      (new_index),
      .done_o       (inner_done)
  );

  // New events as a bitmap, with the word of the highest one so far
  logic [BitmapW-1:0] new_q;
  logic [Words-1:0] new_nonzero_q;
  logic [BitmapW-1:0] new_bits;
  logic [Words-1:0] new_words;
  logic [KSC_BEAT_W-1:0] new_high;

  always_comb begin
    new_bits  = '0;
    new_words = '0;
    new_high  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (new_valid[lane]) begin
        new_bits[new_index[lane]] = 1'b1;
        new_words[new_index[lane][KSC_STAB_W-1-:KSC_BEAT_W]] = 1'b1;
        new_high = new_index[lane][KSC_STAB_W-1-:KSC_BEAT_W];
      end
    end
  end

  // Every new event of word w is in once a later one is out or the stream ended
  function automatic logic inner_past(input logic [KSC_BEAT_W-1:0] word);
    return inner_done_q || (inner_high_valid_q && (inner_high_q > word));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference walk: read, rank the events, deposit the mask bits
  // ---------------------------------------------------------------------------

  // The RAM holds its read data until the next read, so the rank stage holds a
  // word by reading nothing new. A word moves on into the deposit register once
  // its mask bits are in the payload.
  logic [Words-1:0] walk_left_q;
  logic rank_valid_q;
  logic [KSC_BEAT_W-1:0] rank_word_q;
  logic [KSC_COUNT_W-1:0] offset_q;
  logic deposit_valid_q;
  logic [KSC_BEAT_W-1:0] deposit_word_q;
  logic [KSC_WORD_W-1:0] deposit_data_q;
  logic [KSC_WORD_W-1:0][RankW-1:0] deposit_rank_q;
  logic [KSC_WORD_W-1:0] deposit_repeat_q;

  logic [Words-1:0] walk_from;
  logic [Words-1:0] walk_pick;
  logic [Levels:0][KSC_WORD_W-1:0][CountBitsW-1:0] scan;
  logic [KSC_WORD_W-1:0][RankW-1:0] rank;
  logic [CountBitsW-1:0] rank_events;
  logic [KSC_COUNT_W-1:0] mask_left;
  logic [BitW-1:0] mask_end;
  logic rank_move;
  logic deposit_take;
  logic [KSC_WORD_W-1:0] kept;

  // The walk reads the reference of its own segment, round r - 1 of its patch
  logic [KSC_ROUND_SLOT_W-1:0] start_slot;
  logic [KSC_BEAT_W-1:0] read_word;

  assign start_slot = KSC_ROUND_SLOT_W'(round_i - 1'b1);
  assign walk_from = start_i ? tag_i.mask : walk_left_q;
  assign walk_pick = walk_from & (~walk_from + 1'b1);
  assign read_word = hot_word(walk_pick);

  // The store registers the read address, so the walk gives each address a
  // cycle ahead, from four candidates that the late start and read pick
  // last. With no walk under way the next read is the first word of the
  // segment on the inputs, which hold for at least a cycle before its start.
  logic [Words-1:0] start_rest;
  logic [Words-1:0] walk_rest;
  logic [KSC_RECON_REF_ADDR_W-1:0] start_base;
  logic [KSC_RECON_REF_ADDR_W-1:0] walk_base_q;
  logic [KSC_RECON_REF_ADDR_W-1:0] start_first_address;
  logic [KSC_RECON_REF_ADDR_W-1:0] start_second_address;
  logic [KSC_RECON_REF_ADDR_W-1:0] walk_first_address;
  logic [KSC_RECON_REF_ADDR_W-1:0] walk_second_address;

  assign start_rest = tag_i.mask & (tag_i.mask - 1'b1);
  assign walk_rest = walk_left_q & (walk_left_q - 1'b1);
  assign start_base = ksc_recon_ref_address(start_slot, patch_i, '0);

  assign start_first_address = start_base + KSC_RECON_REF_ADDR_W'(lowest_word(tag_i.mask));
  assign start_second_address = start_base + KSC_RECON_REF_ADDR_W'(lowest_word(start_rest));
  assign walk_first_address = walk_base_q + KSC_RECON_REF_ADDR_W'(lowest_word(walk_left_q));
  assign walk_second_address = walk_base_q + KSC_RECON_REF_ADDR_W'(lowest_word(walk_rest));

  always_comb begin
    read_address_next_o = start_first_address;
    if (start_i) begin
      if (start_rest != '0) begin
        read_address_next_o = start_second_address;
      end
    end else if (read_o) begin
      if (walk_rest != '0) begin
        read_address_next_o = walk_second_address;
      end
    end else if (walk_left_q != '0) begin
      read_address_next_o = walk_first_address;
    end
  end

  // Events below each bit, in log depth
  for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_leaf
    assign scan[0][b] = CountBitsW'(read_data_i[b]);
  end

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_bit
      if (b >= (1 << level)) begin : gen_add
        assign scan[level+1][b] = scan[level][b] + scan[level][b-(1<<level)];
      end else begin : gen_keep
        assign scan[level+1][b] = scan[level][b];
      end
    end
  end

  always_comb begin
    rank[0] = '0;
    for (int b = 1; b < KSC_WORD_W; b++) begin
      rank[b] = RankW'(scan[Levels][b-1]);
    end
  end

  assign rank_events = scan[Levels][KSC_WORD_W-1];

  // A word's mask bits end at most 64 bits past its offset, and never past m
  assign mask_left = mask_length_q - offset_q;
  assign mask_end = BitW'(MaskStart) + BitW'(offset_q) +
      ((mask_left < KSC_COUNT_W'(KSC_WORD_W)) ? BitW'(mask_left) : BitW'(KSC_WORD_W));

  assign rank_move = rank_valid_q && payload_has(mask_end) && (!deposit_valid_q || deposit_take);
  assign read_o = (start_i ? (tag_i.mask != '0) : (active_q && (walk_left_q != '0))) &&
      (!rank_valid_q || rank_move);

  always_comb begin
    for (int b = 0; b < KSC_WORD_W; b++) begin
      kept[b] = deposit_data_q[b] && deposit_repeat_q[deposit_rank_q[b]];
    end
  end

  // ---------------------------------------------------------------------------
  // Merged words out, in word order
  // ---------------------------------------------------------------------------

  // Records take the words with an event, and a round without any still gives
  // one word. Bitmap cells take every word of the round.
  typedef struct packed {
    logic [KSC_WORD_W-1:0] data;
    logic [KSC_BEAT_W-1:0] number;
    logic                  last;
  } out_entry_t;

  localparam int unsigned OutDepth = 3;

  logic [Words-1:0] sent_q;
  logic sent_any_q;
  out_entry_t [OutDepth-1:0] out_q;
  logic [1:0] out_count_q;

  logic [Words-1:0] below_beats;
  logic [Words-1:0] mask_rest;
  logic [Words-1:0] new_rest;
  logic [Words-1:0] mask_hot;
  logic [Words-1:0] new_hot;
  logic from_mask;
  logic [Words-1:0] next_hot;
  logic [KSC_BEAT_W-1:0] next_word;
  logic walk_clear;
  logic empty_round;
  logic emit;
  logic emit_last;
  logic [KSC_WORD_W-1:0] emit_data;
  logic [Words-1:0] second_rest;
  logic [Words-1:0] second_hot;
  logic second_from_mask;
  logic [KSC_BEAT_W-1:0] second_word;
  logic emit_second;
  logic [KSC_WORD_W-1:0] second_data;
  logic out_take;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      below_beats[w] = KSC_BEAT_W'(w) < beats_q;
    end
  end

  assign mask_rest = mask_q & ~sent_q;
  assign new_rest = (every_q ? below_beats : new_nonzero_q) & ~mask_q & ~sent_q;
  assign mask_hot = mask_rest & (~mask_rest + 1'b1);
  assign new_hot = new_rest & (~new_rest + 1'b1);

  // The lower of the next mask word and the next word of new events alone
  assign from_mask = (mask_rest != '0) && ((new_rest == '0) || ((mask_hot & (new_hot - 1'b1)) != '0));
  assign next_hot = from_mask ? mask_hot : new_hot;
  assign next_word = hot_word(next_hot);

  // Nothing left of the reference and no new event at all
  assign walk_clear = (walk_left_q == '0) && !rank_valid_q && !deposit_valid_q;
  assign empty_round = !every_q && !sent_any_q && (mask_rest == '0) && (new_rest == '0) &&
      inner_done_q && walk_clear;

  // Three output entries, so that a word can go out in every cycle without the
  // RAW decoder's ready reaching back into the walk, and a segment's last two
  // words can be merged in one cycle
  assign out_take = (out_count_q != '0) && out_ready_i;

  always_comb begin
    emit = 1'b0;
    if (active_q && (out_count_q != 2'(OutDepth))) begin
      if (empty_round) begin
        emit = 1'b1;
      end else if (next_hot != '0) begin
        emit = inner_past(next_word) && (!from_mask || deposit_valid_q);
      end
    end
  end

  // With the walk and the new events done, a record segment whose last two
  // words are ready merges both, the second a word of new events alone or the
  // mask word in the deposit register, so the next segment starts a cycle early
  assign second_rest = (mask_rest | new_rest) & ~next_hot;
  assign second_hot = second_rest & (~second_rest + 1'b1);
  assign second_word = hot_word(second_hot);
  assign second_from_mask = (mask_rest & ~next_hot) != '0;
  assign emit_second = emit && !every_q && !empty_round && inner_done_q &&
      (walk_left_q == '0) && !rank_valid_q && (second_rest != '0) && (second_rest == second_hot) &&
      (out_count_q <= 2'(OutDepth - 2)) && (!second_from_mask || (!from_mask && deposit_valid_q));
  assign second_data = (second_from_mask ? kept : '0) |
      new_q[second_word*KSC_WORD_W+:KSC_WORD_W];

  assign deposit_take = emit && (from_mask || (emit_second && second_from_mask));

  always_comb begin
    if (every_q) begin
      emit_last = (next_word + 1'b1 == beats_q);
    end else begin
      emit_last = empty_round ||
          (inner_done_q && (((mask_rest | new_rest) & ~next_hot) == '0));
    end
  end

  assign emit_data = (from_mask ? kept : '0) | new_q[next_word*KSC_WORD_W+:KSC_WORD_W];

  out_entry_t [OutDepth-1:0] out_next;
  logic [1:0] out_kept;

  always_comb begin
    out_next = out_q;
    out_kept = out_count_q;
    if (out_take) begin
      for (int i = 0; i < OutDepth - 1; i++) begin
        out_next[i] = out_q[i+1];
      end
      out_kept = out_count_q - 1'b1;
    end
    if (emit) begin
      out_next[out_kept] = '{data: emit_data, number: next_word, last: emit_last};
    end
    if (emit_second) begin
      out_next[out_kept+1'b1] = '{data: second_data, number: second_word, last: 1'b1};
    end
  end

  assign out_valid_o = (out_count_q != '0);
  assign out_word_o = out_q[0].data;
  assign out_last_o = out_q[0].last;
  assign out_number_o = out_q[0].number;
  assign count_o = count_q;
  assign busy_o = active_q || (out_count_q != '0);

  // A new segment may start in the cycle its predecessor's last word is
  // merged; that word and the ones before may still wait in the output entries
  assign finishing = emit && (emit_last || emit_second);
  assign ready_o = !active_q || finishing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      walk_base_q <= '0;
      every_q <= 1'b0;
      beats_q <= '0;
      inner_q <= '0;
      distance_q <= '0;
      mask_length_q <= '0;
      mask_q <= '0;
      payload_q <= '0;
      in_words_q <= '0;
      all_in_q <= 1'b0;
      count_q <= '0;
      inner_bits_q <= '0;
      inner_index_q <= '0;
      inner_at_q <= '0;
      inner_fed_q <= 1'b1;
      inner_started_q <= 1'b0;
      inner_done_q <= 1'b1;
      inner_high_valid_q <= 1'b0;
      inner_high_q <= '0;
      feed_valid_q <= 1'b0;
      feed_word_q <= '0;
      feed_bits_q <= '0;
      feed_last_q <= 1'b0;
      new_q <= '0;
      new_nonzero_q <= '0;
      walk_left_q <= '0;
      rank_valid_q <= 1'b0;
      rank_word_q <= '0;
      offset_q <= '0;
      deposit_valid_q <= 1'b0;
      deposit_word_q <= '0;
      deposit_data_q <= '0;
      deposit_rank_q <= '0;
      deposit_repeat_q <= '0;
      sent_q <= '0;
      sent_any_q <= 1'b0;
      out_q <= '0;
      out_count_q <= '0;
    end else begin
      // Output entries: the oldest leaves, the merged words go in behind
      out_q <= out_next;
      out_count_q <= out_count_q + 2'(emit) + 2'(emit_second) - 2'(out_take);
      if (emit) begin
        sent_q     <= sent_q | next_hot | (emit_second ? second_hot : '0);
        sent_any_q <= 1'b1;
        // Only a bitmap segment's count is used, and it never merges two words
        count_q    <= count_q + KSC_COUNT_W'(word_events(emit_data));
      end
      if (finishing) begin
        active_q <= 1'b0;
      end

      // Walk
      if (read_o) begin
        walk_left_q <= walk_from & ~walk_pick;
        rank_valid_q <= 1'b1;
        rank_word_q <= read_word;
      end else begin
        if (start_i) begin
          walk_left_q <= tag_i.mask;
        end
        if (rank_move) begin
          rank_valid_q <= 1'b0;
        end
      end
      if (deposit_take) begin
        deposit_valid_q <= 1'b0;
      end
      if (rank_move) begin
        deposit_valid_q <= 1'b1;
        deposit_word_q <= rank_word_q;
        deposit_data_q <= read_data_i;
        deposit_rank_q <= rank;
        deposit_repeat_q <= bits_from(payload_q, BitW'(MaskStart) + BitW'(offset_q));
        offset_q <= offset_q + KSC_COUNT_W'(rank_events);
      end

      // Payload
      if (take_word) begin
        payload_q[word_at*KSC_WORD_W+:KSC_WORD_W] <= word_i & byte_mask(word_bytes_i);
        in_words_q <= (KSC_BEAT_W + 1)'(word_at) + 1'b1;
        if (word_last_i) begin
          all_in_q <= 1'b1;
        end
      end

      // Inner words
      if (feed_take) begin
        feed_valid_q <= 1'b0;
        inner_started_q <= 1'b1;
      end
      if (feed_load) begin
        feed_valid_q <= 1'b1;
        feed_word_q <= inner_word;
        feed_bits_q <= inner_word_bits;
        feed_last_q <= inner_last;
        inner_index_q <= inner_index_q + 1'b1;
        inner_at_q <= inner_at_q + BitW'(KSC_WORD_W);
        if (inner_last) begin
          inner_fed_q <= 1'b1;
        end
      end
      if (inner_done) begin
        inner_done_q <= 1'b1;
      end
      if (new_valid != '0) begin
        new_q <= new_q | new_bits;
        new_nonzero_q <= new_nonzero_q | new_words;
        inner_high_valid_q <= 1'b1;
        inner_high_q <= new_high;
      end

      if (start_i) begin
        active_q <= 1'b1;
        walk_base_q <= start_base;
        every_q <= every_word_i;
        beats_q <= ksc_beats(distance_i);
        inner_q <= inner_i;
        distance_q <= distance_i;
        mask_length_q <= tag_i.count;
        mask_q <= tag_i.mask;
        count_q <= '0;
        all_in_q <= take_word && word_last_i;
        inner_bits_q <= inner_bits;
        inner_index_q <= first_load ? KSC_BEAT_W'(1) : '0;
        inner_at_q <= BitW'(MaskStart) + BitW'(tag_i.count);
        inner_fed_q <= !inner_coded || (inner_bits == '0) || first_load;
        inner_started_q <= first_load;
        inner_done_q <= !inner_coded || (inner_bits == '0);
        inner_high_valid_q <= 1'b0;
        feed_valid_q <= 1'b0;
        new_q <= '0;
        new_nonzero_q <= '0;
        offset_q <= '0;
        sent_q <= '0;
        sent_any_q <= 1'b0;
        payload_q <= '0;
        payload_q[KSC_WORD_W-1:0] <= word_i & byte_mask(word_bytes_i);
      end
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {start_i, word_valid_i, out_ready_i})
  `KSC_ASSERT(StartWhenReady, start_i |-> ready_o)
  `KSC_ASSERT(StartMatches, start_i |-> match_o)
  `KSC_ASSERT(StartTakesWord, start_i |-> word_valid_i)
  `KSC_ASSERT(FirstInnerInWord, first_load |-> (word_last_i || (word_bytes_i == 4'd8)))
  `KSC_ASSERT(FeedFreeAtStart, start_i |-> (!feed_valid_q && inner_fed_q))
  `KSC_ASSERT(StartRankFree, start_i |-> !rank_valid_q)
  `KSC_ASSERT(StartInputsHeld, start_i |-> $stable({round_i, patch_i, tag_i.mask}))
  `KSC_ASSERT(ReadAddressAhead,
              read_o |-> ($past(read_address_next_o)
              == (start_i ? start_base : walk_base_q) + KSC_RECON_REF_ADDR_W'(read_word)))
  `KSC_ASSERT(PayloadFits, (take_word && !start_i) |-> (in_words_q < (KSC_BEAT_W + 1)'(Words)))
  `KSC_ASSERT(FeedWordsFit, feed_load |-> (inner_index_q < inner_words))
  `KSC_ASSERT(LastFeedEndsStream,
              (feed_load && inner_last) |-> (32'(inner_word_bits) == 32'(inner_left)))
  `KSC_ASSERT(RanksWithinMask, rank_move |-> (32'(offset_q) + 32'(rank_events) <= 32'(mask_length_q)))
  `KSC_ASSERT(DepositInOrder,
              deposit_take |-> (deposit_word_q == (from_mask ? next_word : second_word)))
  `KSC_ASSERT(WalkBeforeFinish, finishing |-> (inner_done_q && (walk_left_q == '0) && !rank_valid_q))
  `KSC_ASSERT(OutWordInRound, emit |-> (next_word < beats_q))
  `KSC_ASSERT(OutFits, 32'(out_count_q) + 32'(emit) + 32'(emit_second) <= OutDepth + 32'(out_take))
  `KSC_ASSERT(SecondIsLast, emit_second |-> !emit_last)
  `KSC_ASSERT(NewEventsNotSent, (new_valid != '0) |-> ((new_words & sent_q) == '0))
  `KSC_COVER(MergeBoth, deposit_take && ((kept != '0) && (new_q[next_word*KSC_WORD_W+:KSC_WORD_W] != '0)))
  `KSC_COVER(NoReferenceWords, start_i && tag_i.mask == '0)
  `KSC_COVER(NewWordAlone, emit && !from_mask && !every_q && !empty_round)
  `KSC_COVER(WalkWaitsForPayload, rank_valid_q && !payload_has(mask_end))
  `KSC_COVER(WalkWaitsForInner, active_q && from_mask && deposit_valid_q && !inner_past(next_word))
  `KSC_COVER(StartOnFinish, start_i && active_q)
  `KSC_COVER(InnerFromFirstWord, first_load)
  `KSC_COVER(TwoWordsMerged, emit_second)
  `KSC_COVER(SecondFromDeposit, emit_second && second_from_mask)

endmodule
