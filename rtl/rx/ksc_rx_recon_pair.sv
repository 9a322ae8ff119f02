// PAIR decoder of one link. It sizes a PAIR segment from the reference tag,
// then collects the payload, walks the reference words named in the tag's
// mask while its own decoder reads the new events from bit 3 + m, and hands
// the merged event words out in order, as a RAW payload for the RAW path.
// The walk deposits the repeat mask onto each word's events in two stages
// behind the RAM read, one word a cycle.
`include "ksc_assert.svh"

module ksc_rx_recon_pair
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned Lanes = 4
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic               [            2:0]                 inner_i,
    input  logic               [  KSC_LEN_W-1:0]                 length_i,
    input  logic               [ KSC_DIST_W-1:0]                 distance_i,
    input  logic               [KSC_ROUND_W-1:0]                 round_i,
    input  ksc_recon_ref_tag_t                                   tag_i,
    output logic                                                 match_o,
    output logic               [KSC_COUNT_W-1:0]                 bound_o,
    input  logic                                                 start_i,
    input  logic                                                 every_word_i,
    input  logic                                                 word_valid_i,
    output logic                                                 word_ready_o,
    input  logic               [ KSC_WORD_W-1:0]                 word_i,
    input  logic               [            3:0]                 word_bytes_i,
    input  logic                                                 word_last_i,
    output logic                                                 read_o,
    output logic               [ KSC_BEAT_W-1:0]                 read_word_o,
    input  logic               [ KSC_WORD_W-1:0]                 read_data_i,
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output logic               [ KSC_WORD_W-1:0]                 out_word_o,
    output logic                                                 out_last_o,
    input  logic                                                 feed_start_i,
    input  logic                                                 feed_take_i,
    input  logic               [      Lanes-1:0][KSC_STAB_W-1:0] raw_index_i,
    output logic               [      Lanes-1:0][KSC_STAB_W-1:0] index_o,
    output logic               [KSC_COUNT_W-1:0]                 count_o,
    output logic                                                 busy_o
);

  localparam int unsigned Words = KSC_MAX_BEATS;
  localparam int unsigned BitmapW = Words * KSC_WORD_W;
  localparam int unsigned BitW = $clog2(BitmapW + KSC_WORD_W + 8);
  localparam int unsigned RankW = $clog2(KSC_WORD_W) + 1;
  localparam int unsigned Levels = $clog2(KSC_WORD_W);
  localparam int unsigned BoundShift = 13;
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
  logic [3:0] shortest;
  logic [KSC_LEN_W+15:0] product;
  logic [KSC_COUNT_W:0] bound_wide;
  logic [KSC_STAB_W-1:0] stabilizers;

  assign length_bits = {length_i, 3'b000};
  assign needed_bits = (KSC_LEN_W + 4)'(MaskStart) + (KSC_LEN_W + 4)'(tag_i.count);
  assign inner_bits = length_bits - (KSC_LEN_W + 3)'(needed_bits);
  assign inner_coded = (inner_i != 3'(INNER_NONE)) && (inner_i != 3'd7);
  assign shortest = (inner_i == 3'(INNER_SPARSE)) ? ksc_index_width(
      distance_i
  ) : (4'(inner_i) + 4'd1);
  assign product = (KSC_LEN_W + 16)'(inner_bits) * (KSC_LEN_W + 16)'(KSC_RECON_BOUND_RECIPROCAL[shortest]);
  assign stabilizers = ksc_stabilizers(distance_i);

  assign match_o = tag_i.valid && (tag_i.round == round_i - 1'b1) &&
      (tag_i.distance == distance_i) && (needed_bits <= (KSC_LEN_W + 4)'(length_bits));

  always_comb begin
    bound_wide = (KSC_COUNT_W + 1)'(tag_i.count);
    if (inner_coded) begin
      bound_wide = bound_wide + (KSC_COUNT_W + 1)'(product >> BoundShift);
    end
    bound_o = (bound_wide > (KSC_COUNT_W + 1)'(stabilizers)) ? KSC_COUNT_W'(stabilizers) :
        KSC_COUNT_W'(bound_wide);
  end

  // ---------------------------------------------------------------------------
  // Segment state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PAIR_IDLE    = 2'd0,
    PAIR_COLLECT = 2'd1,
    PAIR_MERGE   = 2'd2,
    PAIR_OUT     = 2'd3
  } pair_state_e;

  pair_state_e state_q;
  logic [BitmapW-1:0] payload_q;
  logic [BitmapW-1:0] events_q;
  logic [KSC_BEAT_W-1:0] in_word_q;
  logic [KSC_BEAT_W-1:0] beats_q;
  logic [2:0] inner_q;
  logic [KSC_DIST_W-1:0] distance_q;
  logic [KSC_LEN_W+2:0] inner_bits_q;
  logic [KSC_COUNT_W-1:0] mask_length_q;
  logic [Words-1:0] walk_left_q;
  logic [KSC_COUNT_W-1:0] offset_q;
  logic [KSC_COUNT_W-1:0] count_q;
  logic merge_first_q;
  logic inner_done_q;

  // ---------------------------------------------------------------------------
  // New events from the inner coding
  // ---------------------------------------------------------------------------

  logic inner_start;
  logic inner_valid;
  logic inner_ready;
  logic [KSC_WORD_W-1:0] inner_word;
  logic [3:0] inner_bytes;
  logic inner_last;
  logic [KSC_LEN_W+2:0] inner_left;
  logic [KSC_BEAT_W-1:0] inner_index_q;
  logic [KSC_BEAT_W-1:0] inner_words;
  logic inner_fed_q;
  logic inner_rice;
  logic [Lanes-1:0] new_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] new_index;
  logic inner_done;

  assign inner_words = KSC_BEAT_W'((inner_bits_q + (KSC_LEN_W + 3)'(63)) >> 6);
  assign inner_left  = inner_bits_q - (KSC_LEN_W + 3)'({inner_index_q, 6'b000000});
  assign inner_rice  = inner_q != 3'(INNER_SPARSE);

  // RICE pads with ones and SPARSE with zeros, so the bits that the byte
  // count adds past the stream's end read like more padding
  always_comb begin
    inner_word = bits_from(
        payload_q, BitW'(MaskStart) + BitW'(mask_length_q) + BitW'({inner_index_q, 6'b000000}));
    inner_bytes = 4'd8;
    inner_last = (inner_index_q + 1'b1 == inner_words);
    if (inner_left < (KSC_LEN_W + 3)'(KSC_WORD_W)) begin
      inner_bytes = 4'((inner_left + (KSC_LEN_W + 3)'(7)) >> 3);
      if (inner_rice) begin
        inner_word = inner_word | ~((KSC_WORD_W'(1) << inner_left) - 1'b1);
      end
    end
  end

  assign inner_start = (state_q == PAIR_MERGE) && merge_first_q && !inner_done_q;
  assign inner_valid = (state_q == PAIR_MERGE) && !inner_done_q && !inner_fed_q;

  ksc_rx_recon_decode #(
      .IndexPerCycle(Lanes)
  ) u_inner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (inner_start),
      .coding_i     (inner_q),
      .code_i       (distance_q),
      .word_valid_i (inner_valid),
      .word_ready_o (inner_ready),
      .word_i       (inner_word),
      .word_bytes_i (inner_bytes),
      .word_last_i  (inner_last),
      .index_valid_o(new_valid),
      .index_o      (new_index),
      .done_o       (inner_done)
  );

  logic [BitmapW-1:0] new_bits;

  always_comb begin
    new_bits = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (new_valid[lane]) begin
        new_bits[new_index[lane]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference walk: read, rank the events, deposit the mask bits
  // ---------------------------------------------------------------------------

  logic [Words-1:0] walk_pick;
  logic [KSC_BEAT_W-1:0] walk_word;
  logic read_valid_q;
  logic [KSC_BEAT_W-1:0] read_word_q;
  logic [Levels:0][KSC_WORD_W-1:0][RankW-1:0] scan;
  logic [KSC_WORD_W-1:0][RankW-1:0] rank;
  logic [KSC_WORD_W-1:0] repeat_bits;
  logic deposit_valid_q;
  logic [KSC_BEAT_W-1:0] deposit_word_q;
  logic [KSC_WORD_W-1:0] deposit_data_q;
  logic [KSC_WORD_W-1:0][RankW-1:0] deposit_rank_q;
  logic [KSC_WORD_W-1:0] deposit_repeat_q;
  logic [KSC_WORD_W-1:0] kept;
  logic [BitmapW-1:0] kept_bits;
  logic walk_done;

  assign walk_pick = walk_left_q & (~walk_left_q + 1'b1);

  always_comb begin
    walk_word = '0;
    for (int w = 0; w < Words; w++) begin
      if (walk_pick[w]) begin
        walk_word = walk_word | KSC_BEAT_W'(w);
      end
    end
  end

  assign read_o = (state_q == PAIR_MERGE) && (walk_left_q != '0);
  assign read_word_o = walk_word;

  // Events below each bit, in log depth
  for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_leaf
    assign scan[0][b] = RankW'(read_data_i[b]);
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
      rank[b] = scan[Levels][b-1];
    end
  end

  assign repeat_bits = bits_from(payload_q, BitW'(MaskStart) + BitW'(offset_q));

  always_comb begin
    for (int b = 0; b < KSC_WORD_W; b++) begin
      kept[b] = deposit_data_q[b] && deposit_repeat_q[deposit_rank_q[b][RankW-2:0]];
    end
    kept_bits = '0;
    if (deposit_valid_q) begin
      kept_bits[deposit_word_q*KSC_WORD_W+:KSC_WORD_W] = kept;
    end
  end

  logic inner_finished;

  assign walk_done = (walk_left_q == '0) && !read_valid_q && !deposit_valid_q;
  assign inner_finished = inner_done_q || inner_done;

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  // Records need only the words with an event, and a round without any
  // still gives one word. Bitmap cells take every word.
  logic out_take;
  logic every_q;
  logic [Words-1:0] sent_q;
  logic [Words-1:0] out_candidates;
  logic [Words-1:0] out_left;
  logic [Words-1:0] out_pick;
  logic [KSC_BEAT_W-1:0] out_number;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      out_candidates[w] = every_q ? (KSC_BEAT_W'(w) < beats_q) :
          (events_q[w*KSC_WORD_W+:KSC_WORD_W] != '0);
    end
    if (out_candidates == '0) begin
      out_candidates[0] = 1'b1;
    end
  end

  assign out_left = out_candidates & ~sent_q;
  assign out_pick = out_left & (~out_left + 1'b1);

  always_comb begin
    out_number = '0;
    for (int w = 0; w < Words; w++) begin
      if (out_pick[w]) begin
        out_number = out_number | KSC_BEAT_W'(w);
      end
    end
  end

  assign word_ready_o = (state_q == PAIR_COLLECT);
  assign out_valid_o = (state_q == PAIR_OUT);
  assign out_word_o = events_q[out_number*KSC_WORD_W+:KSC_WORD_W];
  assign out_last_o = (out_left & (out_left - 1'b1)) == '0;
  assign out_take = out_valid_o && out_ready_i;
  assign count_o = count_q;
  assign busy_o = (state_q != PAIR_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PAIR_IDLE;
      payload_q <= '0;
      events_q <= '0;
      in_word_q <= '0;
      beats_q <= '0;
      every_q <= 1'b0;
      sent_q <= '0;
      inner_q <= '0;
      distance_q <= '0;
      inner_bits_q <= '0;
      mask_length_q <= '0;
      walk_left_q <= '0;
      offset_q <= '0;
      count_q <= '0;
      merge_first_q <= 1'b0;
      inner_done_q <= 1'b0;
      inner_index_q <= '0;
      inner_fed_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_word_q <= '0;
      deposit_valid_q <= 1'b0;
      deposit_word_q <= '0;
      deposit_data_q <= '0;
      deposit_rank_q <= '0;
      deposit_repeat_q <= '0;
    end else begin
      read_valid_q <= read_o;
      read_word_q <= walk_word;
      deposit_valid_q <= read_valid_q;
      if (read_valid_q) begin
        deposit_word_q <= read_word_q;
        deposit_data_q <= read_data_i;
        deposit_rank_q <= rank;
        deposit_repeat_q <= repeat_bits;
        offset_q <= offset_q + KSC_COUNT_W'(scan[Levels][KSC_WORD_W-1]);
      end

      unique case (state_q)
        PAIR_IDLE: begin
          if (start_i) begin
            state_q <= PAIR_COLLECT;
            payload_q <= '0;
            events_q <= '0;
            in_word_q <= '0;
            beats_q <= ksc_beats(distance_i);
            every_q <= every_word_i;
            sent_q <= '0;
            inner_q <= inner_i;
            distance_q <= distance_i;
            inner_bits_q <= inner_bits;
            mask_length_q <= tag_i.count;
            walk_left_q <= tag_i.mask;
            offset_q <= '0;
            count_q <= '0;
            inner_index_q <= '0;
            inner_fed_q <= 1'b0;
            inner_done_q <= !inner_coded || (inner_bits == '0);
          end
        end
        PAIR_COLLECT: begin
          if (word_valid_i) begin
            payload_q[in_word_q*KSC_WORD_W+:KSC_WORD_W] <= word_i & byte_mask(word_bytes_i);
            in_word_q <= in_word_q + 1'b1;
            if (word_last_i) begin
              state_q <= PAIR_MERGE;
              merge_first_q <= 1'b1;
            end
          end
        end
        PAIR_MERGE: begin
          merge_first_q <= 1'b0;
          walk_left_q <= walk_left_q & ~walk_pick;
          events_q <= events_q | new_bits | kept_bits;
          if (inner_valid && (inner_start || inner_ready)) begin
            inner_index_q <= inner_index_q + 1'b1;
            if (inner_last) begin
              inner_fed_q <= 1'b1;
            end
          end
          if (inner_done) begin
            inner_done_q <= 1'b1;
          end
          if (walk_done && inner_finished && !merge_first_q) begin
            state_q <= PAIR_OUT;
          end
        end
        PAIR_OUT: begin
          if (out_take) begin
            sent_q  <= sent_q | out_pick;
            count_q <= count_q + KSC_COUNT_W'(word_events(out_word_o));
            if (out_last_o) begin
              state_q <= PAIR_IDLE;
            end
          end
        end
        default: state_q <= PAIR_IDLE;
      endcase
    end
  end

  // The RAW decoder numbers the words it was given, so its indices of a
  // merged PAIR segment get back the word number each word came with
  logic feed_pair_q;
  logic [KSC_BEAT_W-1:0] fed_q;
  logic [Words-1:0][KSC_BEAT_W-1:0] fed_number_q;
  logic [KSC_BEAT_W-1:0] fed_at;

  assign fed_at = feed_start_i ? '0 : fed_q;

  always_comb begin
    index_o = raw_index_i;
    if (feed_pair_q) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        index_o[lane][KSC_STAB_W-1-:KSC_BEAT_W] =
            fed_number_q[raw_index_i[lane][KSC_STAB_W-1-:KSC_BEAT_W]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_pair_q <= 1'b0;
      fed_q <= '0;
      fed_number_q <= '0;
    end else begin
      if (feed_start_i) begin
        feed_pair_q <= feed_take_i;
        fed_q <= '0;
      end
      if (feed_take_i) begin
        fed_number_q[fed_at] <= out_number;
        fed_q <= fed_at + 1'b1;
      end
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {start_i, word_valid_i, out_ready_i})
  `KSC_ASSERT(StartWhenIdle, start_i |-> (state_q == PAIR_IDLE))
  `KSC_ASSERT(StartMatches, start_i |-> match_o)
  `KSC_ASSERT(PayloadFits,
              (state_q == PAIR_COLLECT && word_valid_i) |-> (in_word_q < KSC_BEAT_W'(Words)))
  `KSC_ASSERT(InnerWordsFit, inner_valid |-> (inner_index_q < inner_words))
  `KSC_ASSERT(RanksWithinMask, deposit_valid_q |-> (32'(offset_q) <= 32'(mask_length_q)))
  `KSC_ASSERT(OutAfterMerge, out_valid_o |-> (walk_done && inner_done_q))
  `KSC_ASSERT(OutWordInRound, out_valid_o |-> (out_number < beats_q))
  `KSC_COVER(MergeBoth, state_q == PAIR_MERGE && deposit_valid_q && (new_valid != '0))
  `KSC_COVER(NoReferenceWords, start_i && tag_i.mask == '0)

endmodule
