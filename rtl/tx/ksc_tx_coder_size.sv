// Coder pass one. Event words are written to the word store as they arrive
// and split into slices of up to eight defects, and the bit counts of RAW,
// SPARSE and RICE k = 2 to 6 are accumulated per slice, over the events and,
// for PAIR, over the new events (those not in the previous round). After the
// last slice of a round the coding is chosen and the round is handed to pass two.
// Admission is by credit: a word needs a free store entry and a new round a
// free place in the round queue, so nothing after the input stage ever stalls.
`include "ksc_assert.svh"

module ksc_tx_coder_size
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                evt_valid_i,
    output logic                                                                evt_ready_o,
    input  ksc_event_beat_t                                                     evt_i,
    output logic                                                                store_we_o,
    output logic               [KSC_STORE_ADDR_W-1:0]                           store_waddr_o,
    output logic               [     KSC_STORE_W-1:0]                           store_wdata_o,
    output logic                                                                round_valid_o,
    output ksc_coder_round_t                                                    round_o,
    input  logic                                                                free_valid_i,
    input  logic               [      KSC_BEAT_W-1:0]                           free_words_i,
    output logic               [      KSC_WORD_W-1:0]                           prev_wdata_o,
    output logic               [  KSC_MASK_BANKS-1:0]                           mask_we_o,
    output logic               [  KSC_MASK_BANKS-1:0][KSC_MASK_BANK_ADDR_W-1:0] mask_waddr_o,
    output logic               [  KSC_MASK_BANKS-1:0][          KSC_WORD_W-1:0] mask_wdata_o,
    input  logic               [ KSC_MAX_PATCHES-1:0]                           pair_allowed_i,
    output logic                                                                decision_valid_o,
    output ksc_pair_decision_t                                                  decision_o
);

  // Round context carried with every slice
  typedef struct packed {
    logic [KSC_PATCH_W-1:0]      patch;
    logic [KSC_ROUND_W-1:0]      round;
    logic [KSC_DIST_W-1:0]       distance;
    ksc_comp_mode_e              comp_mode;
    logic [KSC_TX_TIME_W-1:0]    strobe_time;
    ksc_round_status_e           status;
    logic                        reset;
    logic                        prev_data;
    ksc_pair_mode_e              pair_mode;
    logic [KSC_STORE_ADDR_W-1:0] start;
    logic [KSC_BEAT_W-1:0]       words;
    logic [KSC_MAX_BEATS-1:0]    nonempty;
    logic [KSC_MAX_BEATS-1:0]    new_nonempty;
  } context_t;

  typedef struct packed {
    logic                 first_slice;
    logic                 final_slice;
    logic [KSC_POP_W-1:0] mask_count;
    context_t             round;
  } side_t;

  localparam int unsigned SideWidth = $bits(side_t);

  function automatic logic [KSC_POP_W-1:0] popcount64(input logic [KSC_WORD_W-1:0] word);
    logic [KSC_POP_W-1:0] total;
    total = '0;
    for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
      total += KSC_POP_W'(word[bit_index]);
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  logic                         accept;
  logic                         store_write;
  logic [KSC_STORE_COUNT_W-1:0] used_q;
  logic [KSC_ROUND_COUNT_W-1:0] rounds_q;
  logic                         credit_ok;
  logic                         input_free;

  assign credit_ok = (used_q < KSC_STORE_COUNT_W'(KSC_STORE_WORDS)) &&
                     (!evt_i.first || (rounds_q < KSC_ROUND_COUNT_W'(KSC_ROUND_QUEUE)));
  assign accept = evt_valid_i && evt_ready_o;
  assign store_write = accept && evt_i.has_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      rounds_q <= '0;
    end else begin
      used_q <= used_q + KSC_STORE_COUNT_W'(store_write) -
                (free_valid_i ? KSC_STORE_COUNT_W'(free_words_i) : '0);
      rounds_q <= rounds_q + KSC_ROUND_COUNT_W'(accept && evt_i.first) -
                  KSC_ROUND_COUNT_W'(free_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage: one slice per cycle
  // ---------------------------------------------------------------------------

  logic                            in_valid_q;
  logic     [      KSC_WORD_W-1:0] in_events_q;
  logic     [     KSC_SLICE_W-1:0] in_slice_q;
  logic     [       KSC_POP_W-1:0] in_left_q;
  logic                            in_last_slice_q;
  logic     [      KSC_BEAT_W-1:0] in_beat_q;
  logic                            in_first_q;
  logic                            in_last_q;
  context_t                        ctx_q;
  context_t                        ctx_d;
  logic     [KSC_STORE_ADDR_W-1:0] wptr_q;
  logic     [       KSC_POP_W-1:0] evt_pop;
  logic     [       KSC_POP_W-1:0] prev_pop;
  logic     [       KSC_POP_W-1:0] left_next;
  logic     [      KSC_WORD_W-1:0] in_prev_q;
  logic     [       KSC_POP_W-1:0] in_mask_count_q;
  logic                            in_stored_q;
  logic     [KSC_STORE_ADDR_W-1:0] in_addr_q;

  assign input_free = !in_valid_q || in_last_slice_q;
  assign evt_ready_o = credit_ok && input_free;
  assign evt_pop = popcount64(evt_i.events);
  assign prev_pop = popcount64(evt_i.prev_events);
  assign left_next = in_left_q - KSC_POP_W'(KSC_SLICE_DEFECTS);

  always_comb begin
    ctx_d = ctx_q;
    if (evt_i.first) begin
      ctx_d.patch        = evt_i.patch;
      ctx_d.round        = evt_i.round;
      ctx_d.distance     = evt_i.distance;
      ctx_d.comp_mode    = evt_i.comp_mode;
      ctx_d.strobe_time  = evt_i.strobe_time;
      ctx_d.start        = wptr_q;
      ctx_d.words        = '0;
      ctx_d.nonempty     = '0;
      ctx_d.new_nonempty = '0;
    end
    ctx_d.status = evt_i.status;
    ctx_d.reset = evt_i.reset;
    ctx_d.prev_data = evt_i.prev_data;
    ctx_d.pair_mode = evt_i.pair_mode;
    if (evt_i.has_events) begin
      ctx_d.words = ctx_d.words + 1'b1;
      ctx_d.nonempty[evt_i.beat] = (evt_pop != '0);
      ctx_d.new_nonempty[evt_i.beat] = |(evt_i.events & ~evt_i.prev_events);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q      <= 1'b0;
      in_slice_q      <= '0;
      in_left_q       <= '0;
      in_last_slice_q <= 1'b0;
      in_beat_q       <= '0;
      in_first_q      <= 1'b0;
      in_last_q       <= 1'b0;
      in_mask_count_q <= '0;
      in_stored_q     <= 1'b0;
      in_addr_q       <= '0;
      ctx_q           <= '0;
      wptr_q          <= '0;
    end else begin
      if (accept) begin
        in_valid_q      <= 1'b1;
        in_slice_q      <= '0;
        in_left_q       <= evt_pop;
        in_last_slice_q <= evt_pop <= KSC_POP_W'(KSC_SLICE_DEFECTS);
        in_beat_q       <= evt_i.beat;
        in_first_q      <= evt_i.first;
        in_last_q       <= evt_i.last;
        in_mask_count_q <= evt_i.has_events ? prev_pop : '0;
        in_stored_q     <= evt_i.has_events;
        in_addr_q       <= wptr_q;
        ctx_q           <= ctx_d;
      end else if (in_valid_q && !in_last_slice_q) begin
        in_slice_q      <= in_slice_q + 1'b1;
        in_left_q       <= left_next;
        in_last_slice_q <= left_next <= KSC_POP_W'(KSC_SLICE_DEFECTS);
        in_first_q      <= 1'b0;
        in_mask_count_q <= '0;
      end else begin
        in_valid_q <= 1'b0;
      end
      if (store_write) begin
        wptr_q <= wptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_events_q <= evt_i.events;
      in_prev_q   <= evt_i.prev_events;
    end
  end

  assign store_we_o    = store_write;
  assign store_waddr_o = wptr_q;
  assign store_wdata_o = {evt_pop, evt_i.events};
  assign prev_wdata_o  = evt_i.prev_events;

  // The mask gather takes each stored word once, from the input stage
  ksc_tx_coder_mask u_mask (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_q && in_slice_q == '0 && in_stored_q),
      .in_first_i  (in_first_q),
      .in_addr_i   (in_addr_q),
      .in_events_i (in_events_q),
      .in_prev_i   (in_prev_q),
      .mask_we_o   (mask_we_o),
      .mask_waddr_o(mask_waddr_o),
      .mask_wdata_o(mask_wdata_o)
  );

  // ---------------------------------------------------------------------------
  // Extraction
  // ---------------------------------------------------------------------------

  side_t                                         in_side;
  logic                                          ext_valid;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] ext_gap;
  logic  [KSC_SLICE_DEFECTS-1:0]                 ext_found;
  logic  [KSC_SLICE_COUNT_W-1:0]                 ext_count;
  side_t                                         ext_side;
  logic  [       KSC_WORD_W-1:0]                 unused_events;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] unused_index;

  assign in_side.first_slice = in_first_q;
  assign in_side.final_slice = in_last_q && in_last_slice_q;
  assign in_side.mask_count  = in_mask_count_q;
  assign in_side.round       = ctx_q;

  ksc_tx_coder_extract #(
      .SIDE_W(SideWidth)
  ) u_extract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (1'b1),
      .in_valid_i  (in_valid_q),
      .in_events_i (in_events_q),
      .in_slice_i  (in_slice_q),
      .in_beat_i   (in_beat_q),
      .in_restart_i(in_first_q),
      .in_side_i   (in_side),
      .out_valid_o (ext_valid),
      .out_events_o(unused_events),
      .out_index_o (unused_index),
      .out_gap_o   (ext_gap),
      .out_found_o (ext_found),
      .out_count_o (ext_count),
      .out_side_o  (ext_side)
  );

  // New events, sliced in step with the events themselves
  logic                                         new_valid;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] new_gap;
  logic [KSC_SLICE_DEFECTS-1:0]                 new_found;
  logic [KSC_SLICE_COUNT_W-1:0]                 new_count;
  logic [       KSC_WORD_W-1:0]                 unused_new_events;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] unused_new_index;
  logic                                         unused_new_side;

  ksc_tx_coder_extract #(
      .SIDE_W(1)
  ) u_extract_new (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (1'b1),
      .in_valid_i  (in_valid_q),
      .in_events_i (in_events_q & ~in_prev_q),
      .in_slice_i  (in_slice_q),
      .in_beat_i   (in_beat_q),
      .in_restart_i(in_first_q),
      .in_side_i   (1'b0),
      .out_valid_o (new_valid),
      .out_events_o(unused_new_events),
      .out_index_o (unused_new_index),
      .out_gap_o   (new_gap),
      .out_found_o (new_found),
      .out_count_o (new_count),
      .out_side_o  (unused_new_side)
  );

  // ---------------------------------------------------------------------------
  // Bit counts
  // ---------------------------------------------------------------------------

  typedef logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] rice_bits_t;

  function automatic logic [KSC_SIZE_BITS_W-1:0] sparse_slice_bits(
      input logic [KSC_SLICE_COUNT_W-1:0] count, input logic [3:0] width);
    return KSC_SIZE_BITS_W'(count) * KSC_SIZE_BITS_W'(width);
  endfunction

  function automatic rice_bits_t rice_slice_bits(
      input logic [KSC_SLICE_COUNT_W-1:0] count,
      input logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] gaps,
      input logic [KSC_SLICE_DEFECTS-1:0] found);
    rice_bits_t bits;
    for (int rice = 0; rice < KSC_RICE_CODINGS; rice++) begin
      bits[rice] = KSC_SIZE_BITS_W'(count) * KSC_SIZE_BITS_W'(KSC_RICE_K_MIN + rice + 1);
      for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
        if (found[defect]) begin
          bits[rice] += KSC_SIZE_BITS_W'(gaps[defect] >> (KSC_RICE_K_MIN + rice));
        end
      end
    end
    return bits;
  endfunction

  logic       [KSC_SIZE_BITS_W-1:0] sparse_bits_q;
  logic       [KSC_SIZE_BITS_W-1:0] sparse_bits_d;
  rice_bits_t                       rice_bits_q;
  rice_bits_t                       rice_bits_d;
  logic       [KSC_SIZE_BITS_W-1:0] new_sparse_bits_q;
  logic       [KSC_SIZE_BITS_W-1:0] new_sparse_bits_d;
  rice_bits_t                       new_rice_bits_q;
  rice_bits_t                       new_rice_bits_d;
  logic       [ KSC_MASK_LEN_W-1:0] mask_bits_q;
  logic       [ KSC_MASK_LEN_W-1:0] mask_bits_d;
  rice_bits_t                       rice_add;
  rice_bits_t                       new_rice_add;
  logic       [                3:0] index_width;

  assign index_width = ksc_index_width(ext_side.round.distance);
  assign rice_add = rice_slice_bits(ext_count, ext_gap, ext_found);
  assign new_rice_add = rice_slice_bits(new_count, new_gap, new_found);

  always_comb begin
    sparse_bits_d = (ext_side.first_slice ? '0 : sparse_bits_q) +
        sparse_slice_bits(ext_count, index_width);
    new_sparse_bits_d = (ext_side.first_slice ? '0 : new_sparse_bits_q) +
        sparse_slice_bits(new_count, index_width);
    mask_bits_d = (ext_side.first_slice ? '0 : mask_bits_q) + KSC_MASK_LEN_W'(ext_side.mask_count);
    for (int rice = 0; rice < KSC_RICE_CODINGS; rice++) begin
      rice_bits_d[rice] = (ext_side.first_slice ? '0 : rice_bits_q[rice]) + rice_add[rice];
      new_rice_bits_d[rice] = (ext_side.first_slice ? '0 : new_rice_bits_q[rice]) +
          new_rice_add[rice];
    end
  end

  logic                             total_valid_q;
  context_t                         total_round_q;
  logic       [KSC_SIZE_BITS_W-1:0] total_sparse_q;
  rice_bits_t                       total_rice_q;
  logic       [KSC_SIZE_BITS_W-1:0] total_new_sparse_q;
  rice_bits_t                       total_new_rice_q;
  logic       [ KSC_MASK_LEN_W-1:0] total_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sparse_bits_q      <= '0;
      rice_bits_q        <= '0;
      new_sparse_bits_q  <= '0;
      new_rice_bits_q    <= '0;
      mask_bits_q        <= '0;
      total_valid_q      <= 1'b0;
      total_round_q      <= '0;
      total_sparse_q     <= '0;
      total_rice_q       <= '0;
      total_new_sparse_q <= '0;
      total_new_rice_q   <= '0;
      total_mask_q       <= '0;
    end else begin
      total_valid_q <= ext_valid && ext_side.final_slice;
      if (ext_valid) begin
        sparse_bits_q     <= sparse_bits_d;
        rice_bits_q       <= rice_bits_d;
        new_sparse_bits_q <= new_sparse_bits_d;
        new_rice_bits_q   <= new_rice_bits_d;
        mask_bits_q       <= mask_bits_d;
      end
      if (ext_valid && ext_side.final_slice) begin
        total_round_q      <= ext_side.round;
        total_sparse_q     <= sparse_bits_d;
        total_rice_q       <= rice_bits_d;
        total_new_sparse_q <= new_sparse_bits_d;
        total_new_rice_q   <= new_rice_bits_d;
        total_mask_q       <= mask_bits_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bytes, the best Rice parameter and the PAIR length
  // ---------------------------------------------------------------------------

  function automatic logic [KSC_SIZE_BYTES_W-1:0] bytes_of(input logic [KSC_SIZE_BITS_W-1:0] bits);
    return bits[KSC_SIZE_BITS_W-1:3] + KSC_SIZE_BYTES_W'(|bits[2:0]);
  endfunction

  logic [KSC_SIZE_BYTES_W-1:0] rice_best_bytes;
  logic [                 2:0] rice_best_coding;

  // Ties keep the smaller k
  always_comb begin
    rice_best_bytes  = bytes_of(total_rice_q[0]);
    rice_best_coding = 3'(KSC_RICE_K_MIN);
    for (int rice = 1; rice < KSC_RICE_CODINGS; rice++) begin
      if (bytes_of(total_rice_q[rice]) < rice_best_bytes) begin
        rice_best_bytes  = bytes_of(total_rice_q[rice]);
        rice_best_coding = 3'(KSC_RICE_K_MIN + rice);
      end
    end
  end

  // Inner coding by bits, ties to the lower code, as a tree of three levels.
  // The PAIR bytes of every candidate are formed beside the comparisons, so
  // the tree only selects them. SPARSE has no bits exactly when there are no
  // new events, since every index is at least 3 bits wide.
  localparam int unsigned InnerCandidates = 1 + KSC_RICE_CODINGS;

  logic              [ InnerCandidates-1:0][ KSC_SIZE_BITS_W-1:0] candidate_bits;
  logic              [ InnerCandidates-1:0][KSC_SIZE_BYTES_W-1:0] candidate_bytes;
  logic              [ InnerCandidates-1:0][                 2:0] candidate_code;
  logic              [                 2:0][ KSC_SIZE_BITS_W-1:0] pair_level_bits;
  logic              [                 2:0][KSC_SIZE_BYTES_W-1:0] pair_level_bytes;
  logic              [                 2:0][                 2:0] pair_level_code;
  logic              [ KSC_SIZE_BITS_W-1:0]                       quad_bits;
  logic              [KSC_SIZE_BYTES_W-1:0]                       quad_bytes;
  logic              [                 2:0]                       quad_code;
  ksc_inner_coding_e                                              inner_coding;
  logic              [KSC_SIZE_BYTES_W-1:0]                       pair_bytes;
  logic              [      KSC_BEAT_W-1:0]                       mask_word_count;

  always_comb begin
    candidate_bits[0] = total_new_sparse_q;
    candidate_code[0] = 3'(INNER_SPARSE);
    for (int rice = 0; rice < KSC_RICE_CODINGS; rice++) begin
      candidate_bits[1+rice] = total_new_rice_q[rice];
      candidate_code[1+rice] = 3'(KSC_RICE_K_MIN + rice);
    end
    for (int candidate = 0; candidate < InnerCandidates; candidate++) begin
      candidate_bytes[candidate] = bytes_of(KSC_SIZE_BITS_W'(KSC_INNER_CODING_W) +
                                            KSC_SIZE_BITS_W'(total_mask_q) +
                                            candidate_bits[candidate]);
    end

    for (int node = 0; node < 3; node++) begin
      if (candidate_bits[2*node] <= candidate_bits[2*node+1]) begin
        pair_level_bits[node]  = candidate_bits[2*node];
        pair_level_bytes[node] = candidate_bytes[2*node];
        pair_level_code[node]  = candidate_code[2*node];
      end else begin
        pair_level_bits[node]  = candidate_bits[2*node+1];
        pair_level_bytes[node] = candidate_bytes[2*node+1];
        pair_level_code[node]  = candidate_code[2*node+1];
      end
    end

    if (pair_level_bits[0] <= pair_level_bits[1]) begin
      quad_bits  = pair_level_bits[0];
      quad_bytes = pair_level_bytes[0];
      quad_code  = pair_level_code[0];
    end else begin
      quad_bits  = pair_level_bits[1];
      quad_bytes = pair_level_bytes[1];
      quad_code  = pair_level_code[1];
    end

    if (quad_bits <= pair_level_bits[2]) begin
      pair_bytes   = quad_bytes;
      inner_coding = ksc_inner_coding_e'(quad_code);
    end else begin
      pair_bytes   = pair_level_bytes[2];
      inner_coding = ksc_inner_coding_e'(pair_level_code[2]);
    end
    if (total_new_sparse_q == '0) begin
      inner_coding = INNER_NONE;
    end
    mask_word_count = KSC_BEAT_W'((total_mask_q + KSC_MASK_LEN_W'(KSC_WORD_W - 1)) >> KSC_POS_W);
  end

  logic                                     pick_valid_q;
  context_t                                 pick_round_q;
  logic              [KSC_SIZE_BYTES_W-1:0] pick_sparse_q;
  logic              [KSC_SIZE_BYTES_W-1:0] pick_rice_q;
  logic              [                 2:0] pick_rice_coding_q;
  logic              [KSC_SIZE_BYTES_W-1:0] pick_pair_q;
  ksc_inner_coding_e                        pick_inner_q;
  logic              [  KSC_MASK_LEN_W-1:0] pick_mask_bits_q;
  logic              [   KSC_MAX_BEATS-1:0] pick_mask_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q       <= 1'b0;
      pick_round_q       <= '0;
      pick_sparse_q      <= '0;
      pick_rice_q        <= '0;
      pick_rice_coding_q <= '0;
      pick_pair_q        <= '0;
      pick_inner_q       <= INNER_NONE;
      pick_mask_bits_q   <= '0;
      pick_mask_words_q  <= '0;
    end else begin
      pick_valid_q <= total_valid_q;
      if (total_valid_q) begin
        pick_round_q       <= total_round_q;
        pick_sparse_q      <= bytes_of(total_sparse_q);
        pick_rice_q        <= rice_best_bytes;
        pick_rice_coding_q <= rice_best_coding;
        pick_pair_q        <= pair_bytes;
        pick_inner_q       <= inner_coding;
        pick_mask_bits_q   <= total_mask_q;
        pick_mask_words_q  <= KSC_MAX_BEATS'((1 << mask_word_count) - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Choice and hand-over to pass two
  // ---------------------------------------------------------------------------

  logic [KSC_SIZE_BYTES_W-1:0] raw_bytes;
  logic                        raw_not_longer_sparse;
  logic                        raw_not_longer_rice;
  logic                        sparse_not_longer_rice;
  logic                        pair_below_raw;
  logic                        pair_below_sparse;
  logic                        pair_below_rice;
  logic                        pair_within_raw;
  logic                        pair_shorter;
  logic                        may_pair;
  logic                        paired;
  logic [                 2:0] coding;
  logic [KSC_SIZE_BYTES_W-1:0] length;
  logic [   KSC_MAX_BEATS-1:0] all_words;

  assign raw_bytes = KSC_SIZE_BYTES_W'(ksc_raw_bytes(pick_round_q.distance));
  assign raw_not_longer_sparse = raw_bytes <= pick_sparse_q;
  assign raw_not_longer_rice = raw_bytes <= pick_rice_q;
  assign sparse_not_longer_rice = pick_sparse_q <= pick_rice_q;
  assign pair_below_raw = pick_pair_q < raw_bytes;
  assign pair_below_sparse = pick_pair_q < pick_sparse_q;
  assign pair_below_rice = pick_pair_q < pick_rice_q;
  assign pair_within_raw = pick_pair_q <= raw_bytes;
  assign all_words = KSC_MAX_BEATS'((1 << pick_round_q.words) - 1);

  // Pair-allowed is sampled here, at the coding decision
  assign may_pair = (pick_round_q.status == ROUND_OK) && pick_round_q.prev_data &&
      !pick_round_q.reset && pair_allowed_i[pick_round_q.patch];

  always_comb begin
    coding = CODING_RAW;
    unique case (pick_round_q.comp_mode)
      COMP_AUTO: begin
        if (raw_not_longer_sparse && raw_not_longer_rice) begin
          coding = CODING_RAW;
        end else if (sparse_not_longer_rice) begin
          coding = CODING_SPARSE;
        end else begin
          coding = pick_rice_coding_q;
        end
      end
      COMP_RAW: coding = CODING_RAW;
      COMP_SPARSE: coding = (pick_sparse_q <= raw_bytes) ? CODING_SPARSE : CODING_RAW;
      COMP_RICE: coding = (pick_rice_q <= raw_bytes) ? pick_rice_coding_q : CODING_RAW;
      default: coding = CODING_RAW;
    endcase

    unique case (coding)
      CODING_RAW: begin
        length = raw_bytes;
        pair_shorter = pair_below_raw;
      end
      CODING_SPARSE: begin
        length = pick_sparse_q;
        pair_shorter = pair_below_sparse;
      end
      default: begin
        length = pick_rice_q;
        pair_shorter = pair_below_rice;
      end
    endcase

    unique case (pick_round_q.pair_mode)
      PAIR_AUTO: paired = may_pair && pair_shorter;
      PAIR_ALWAYS: paired = may_pair && pair_within_raw;
      default: paired = 1'b0;
    endcase

    round_o = '0;
    round_o.desc.patch = pick_round_q.patch;
    round_o.desc.distance = pick_round_q.distance;
    round_o.desc.round = pick_round_q.round;
    round_o.desc.strobe_time = pick_round_q.strobe_time;
    round_o.start = pick_round_q.start;
    round_o.words = pick_round_q.words;
    unique case (pick_round_q.status)
      ROUND_OK: begin
        round_o.desc.kind  = SEG_DATA;
        round_o.desc.reset = pick_round_q.reset;
        if (paired) begin
          round_o.desc.coding = CODING_PAIR;
          round_o.desc.length = KSC_LEN_W'(pick_pair_q);
          round_o.read_mask   = pick_round_q.new_nonempty & all_words;
          round_o.pair        = 1'b1;
          round_o.inner       = pick_inner_q;
          round_o.mask_bits   = pick_mask_bits_q;
          round_o.mask_words  = pick_mask_words_q;
        end else begin
          round_o.desc.coding = coding;
          round_o.desc.length = KSC_LEN_W'(length);
          if (coding == CODING_RAW) begin
            round_o.read_mask = all_words;
          end else begin
            round_o.read_mask = pick_round_q.nonempty & all_words;
          end
        end
      end
      ROUND_READOUT: begin
        round_o.desc.kind   = SEG_ERASURE;
        round_o.desc.coding = ERASE_CAUSE_READOUT;
      end
      ROUND_INCOMPLETE: begin
        round_o.desc.kind   = SEG_ERASURE;
        round_o.desc.coding = ERASE_CAUSE_INCOMPLETE;
      end
      default: begin
        round_o.desc.kind   = SEG_ERASURE;
        round_o.desc.coding = ERASE_CAUSE_HISTORY;
      end
    endcase
  end

  assign round_valid_o = pick_valid_q;
  assign decision_valid_o = pick_valid_q && (pick_round_q.status == ROUND_OK);
  assign decision_o.patch = pick_round_q.patch;
  assign decision_o.paired = paired;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(ControlKnown, {evt_valid_i, free_valid_i})
  `KSC_ASSERT(EventKnown, evt_valid_i |-> !$isunknown(evt_i))
  `KSC_ASSERT(UsedInRange, used_q <= KSC_STORE_COUNT_W'(KSC_STORE_WORDS))
  `KSC_ASSERT(RoundsInRange, rounds_q <= KSC_ROUND_COUNT_W'(KSC_ROUND_QUEUE))
  `KSC_ASSERT(FreeCovered,
              free_valid_i |-> rounds_q != '0 && used_q >= KSC_STORE_COUNT_W'(free_words_i))
  `KSC_ASSERT(DataRoundWhole,
              round_valid_o && pick_round_q.status == ROUND_OK |-> pick_round_q.words == ksc_beats(
              pick_round_q.distance))
  `KSC_ASSERT(LengthInLimit, round_valid_o |-> length <= KSC_SIZE_BYTES_W'(KSC_MAX_PAYLOAD))
  `KSC_ASSERT(WordInRound, accept && evt_i.has_events |-> evt_i.beat < KSC_BEAT_W'(KSC_MAX_BEATS))
  `KSC_ASSERT(NewSlicesInStep, new_valid == ext_valid)
  `KSC_ASSERT(NewWithinEvents, new_valid |-> new_count <= ext_count)
  `KSC_ASSERT(PairNeverReset, decision_valid_o && decision_o.paired |-> !pick_round_q.reset)
  `KSC_ASSERT(
      PairWithinRaw,
      decision_valid_o && decision_o.paired |-> pick_pair_q <= raw_bytes && pick_pair_q != '0)
  `KSC_ASSERT(PairOnlyWhenOn,
              decision_valid_o && decision_o.paired |-> pick_round_q.pair_mode != PAIR_OFF)
  `KSC_ASSERT_KNOWN(PairAllowedKnown, decision_valid_o ? pair_allowed_i : '0)
  `KSC_COVER(PairChosen, decision_valid_o && decision_o.paired)
  `KSC_COVER(PairNone, decision_valid_o && decision_o.paired && pick_inner_q == INNER_NONE)

endmodule
