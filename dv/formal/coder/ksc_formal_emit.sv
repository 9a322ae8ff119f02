// Proof harness of the coder's pass two (ksc_tx_coder_emit) with the slice
// queue of ksc_tx_coder, at d = 3 or 5 where a round is one event word. The
// harness offers sized rounds and plays the word store, the previous-round
// ring and the mask ring, and a tracked round's slices, as they leave the
// queue, must carry the specification's stream of its coding bit for bit at
// a free tracked position, with its descriptor, padding and total length.
//
// The proof cuts the round queue's output, the three ring read ports and the
// packer's ready (cutpoint in coder.sby), and the harness assumes them equal
// to its own values, so pass one, the rings and the packer are left out.
// With PAIR set a round may be sent as PAIR: the inner code, the repeat mask
// and N(r) in the inner coding. The invariants place each slice of the
// tracked round in the queue or a pipeline stage, as the item it is.
`include "ksc_assert.svh"

module ksc_formal_emit
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter bit                    PAIR      = 1'b0,
    // Invariants of pass two's pipeline for the induction: at d = 3 every
    // item of a round is a single slice, at d = 5 an event word takes up to
    // three
    parameter bit                    INDUCTION = 1'b0
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 init_i,
    input logic                                 offer_i,
    input logic             [   KSC_WORD_W-1:0] events_i,
    input logic             [   KSC_WORD_W-1:0] prev_i,
    input logic             [              1:0] status_i,
    input logic             [              2:0] coding_i,
    input logic                                 pair_i,
    input logic             [              2:0] inner_i,
    input ksc_tx_seg_desc_t                     desc_i,
    input logic             [KSC_STORE_ADDR_W-1:0] start_i,
    input logic                                 track_i,
    input logic             [              7:0] position_i,
    input logic             [  KSC_STORE_W-1:0] other_word_i,
    input logic             [   KSC_WORD_W-1:0] other_prev_i,
    input logic             [   KSC_WORD_W-1:0] other_mask_i,
    input logic                                 pack_ready_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);
  localparam int unsigned StreamW = 128;
  localparam int unsigned BitsW = 12;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic unused_evt_ready;
  logic unused_decision_valid;
  ksc_pair_decision_t unused_decision;
  logic unused_seg_valid;
  ksc_tx_payload_t unused_seg;

  ksc_tx_coder u_coder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (1'b0),
      .evt_ready_o     (unused_evt_ready),
      .evt_i           ('0),
      .pair_allowed_i  ('0),
      .decision_valid_o(unused_decision_valid),
      .decision_o      (unused_decision),
      .seg_valid_o     (unused_seg_valid),
      .seg_ready_i     (1'b0),
      .seg_o           (unused_seg)
  );

  // ---------------------------------------------------------------------------
  // The specification's streams of the offered events
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0] events;
  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_WORD_W-1:0] new_events;
  logic [2:0] coding;
  logic [2:0] inner;
  logic [KSC_WORD_W-1:0] mask;
  logic [KSC_STAB_W-1:0] m;
  logic [BitsW-1:0] form_bits;
  logic [BitsW-1:0] alone_bits;
  logic [BitsW-1:0] pair_bits;
  logic send_pair;
  logic [2:0] alone_coding;

  assign events = events_i & EventMask;
  assign previous = prev_i & EventMask;
  assign new_events = events & ~previous;
  assign inner = (new_events == '0) ? 3'(INNER_NONE) :
      ((inner_i == 3'(INNER_NONE) || inner_i > 3'(INNER_RICE6)) ? 3'(INNER_SPARSE) : inner_i);

  // A coding whose stream does not fit the RAW bytes is never chosen, so
  // such an offer goes out as RAW, and PAIR only within the RAW bytes
  ksc_formal_emit_stream #(
      .DIST_CODE(DIST_CODE)
  ) u_alone (
      .events_i(events),
      .prev_i  (previous),
      .coding_i((coding_i < 3'(KSC_NUM_CODINGS)) ? coding_i : 3'(CODING_RAW)),
      .inner_i (inner),
      .stream_o(),
      .bits_o  (alone_bits),
      .pad_o   (),
      .mask_o  (),
      .m_o     ()
  );

  ksc_formal_emit_stream #(
      .DIST_CODE(DIST_CODE)
  ) u_pair (
      .events_i(events),
      .prev_i  (previous),
      .coding_i(3'(CODING_PAIR)),
      .inner_i (inner),
      .stream_o(),
      .bits_o  (pair_bits),
      .pad_o   (),
      .mask_o  (mask),
      .m_o     (m)
  );

  assign alone_coding = (coding_i < 3'(KSC_NUM_CODINGS) && alone_bits <= BitsW'(RawBits)) ?
      coding_i : 3'(CODING_RAW);
  assign send_pair = PAIR && pair_i && (pair_bits <= BitsW'(RawBits));
  assign coding = send_pair ? 3'(CODING_PAIR) : alone_coding;

  ksc_formal_emit_stream #(
      .DIST_CODE(DIST_CODE)
  ) u_form (
      .events_i(events),
      .prev_i  (previous),
      .coding_i(coding),
      .inner_i (inner),
      .stream_o(),
      .bits_o  (form_bits),
      .pad_o   (),
      .mask_o  (),
      .m_o     ()
  );

  // ---------------------------------------------------------------------------
  // The round offered to pass two, held until taken
  // ---------------------------------------------------------------------------

  logic offer_valid_q;
  ksc_coder_round_t offer_q;
  logic [KSC_STORE_W-1:0] offer_word_q;
  logic [KSC_WORD_W-1:0] offer_prev_q;
  logic [KSC_WORD_W-1:0] offer_mask_q;
  ksc_coder_round_t form;
  logic load;
  logic taken;

  assign taken = offer_valid_q && u_coder.round_ready;
  assign load = offer_i && (!offer_valid_q || taken);

  always_comb begin
    form = '0;
    form.desc = desc_i;
    form.desc.distance = DIST_CODE;
    form.start = start_i;
    if (status_i == 2'd0) begin
      form.desc.kind = SEG_DATA;
      form.desc.coding = coding;
      form.desc.length = (coding == 3'(CODING_RAW)) ? KSC_LEN_W'(RawBytes) :
          KSC_LEN_W'((form_bits + BitsW'(7)) >> 3);
      form.words = KSC_BEAT_W'(1);
      if (send_pair) begin
        form.desc.reset = 1'b0;
        form.pair = 1'b1;
        form.inner = ksc_inner_coding_e'(inner);
        form.mask_bits = KSC_MASK_LEN_W'(m);
        form.mask_words = KSC_MAX_BEATS'(m != '0);
        form.read_mask = KSC_MAX_BEATS'(new_events != '0);
      end else begin
        form.read_mask = KSC_MAX_BEATS'(coding == 3'(CODING_RAW) || events != '0);
      end
    end else begin
      // Erasure rounds carry their cause and no payload
      form.desc.kind = SEG_ERASURE;
      form.desc.coding = 3'(status_i - 2'd1);
      form.desc.length = '0;
      form.words = KSC_BEAT_W'(pair_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      offer_word_q <= '0;
      offer_prev_q <= '0;
      offer_mask_q <= '0;
    end else begin
      if (load) begin
        offer_valid_q <= 1'b1;
        offer_q <= form;
        offer_word_q <= {KSC_POP_W'($countones(events)), events};
        offer_prev_q <= previous;
        offer_mask_q <= mask;
      end else if (taken) begin
        offer_valid_q <= 1'b0;
      end
    end
  end

  // The rings: the offered round's words at its start, anything elsewhere,
  // each read port holding its data until the next read
  logic [KSC_STORE_W-1:0] store_rdata_q;
  logic [KSC_WORD_W-1:0] prev_rdata_q;
  logic [KSC_WORD_W-1:0] mask_rdata_q;

  always_ff @(posedge clk_i) begin
    if (u_coder.store_re) begin
      store_rdata_q <= (u_coder.store_raddr == offer_q.start) ? offer_word_q : other_word_i;
      prev_rdata_q <= (u_coder.store_raddr == offer_q.start) ? offer_prev_q : other_prev_i;
    end
    if (u_coder.mask_re) begin
      mask_rdata_q <= (u_coder.mask_raddr == offer_q.start) ? offer_mask_q : other_mask_i;
    end
  end

  // ---------------------------------------------------------------------------
  // The tracked round at the queue's output
  // ---------------------------------------------------------------------------

  localparam int unsigned CountW = 5;

  logic pop;
  ksc_coder_slice_t slice;
  logic [CountW-1:0] in_flight_q;
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  ksc_tx_seg_desc_t track_desc_q;
  logic [KSC_WORD_W-1:0] track_events_q;
  logic [KSC_WORD_W-1:0] track_prev_q;
  logic [2:0] track_inner_q;
  logic [7:0] track_position_q;
  logic [BitsW-1:0] track_sent_q;
  localparam int unsigned PoppedW = (DIST_CODE == 1) ? 2 : 3;

  logic [PoppedW-1:0] track_popped_q;
  logic start_tracking;
  logic ours;

  assign pop = u_coder.pack_valid && pack_ready_i;
  assign slice = u_coder.pack_slice;
  assign start_tracking = load && track_i && !tracking_q;
  assign ours = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      track_desc_q <= '0;
      track_events_q <= '0;
      track_prev_q <= '0;
      track_inner_q <= '0;
      track_position_q <= '0;
      track_sent_q <= '0;
      track_popped_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CountW'(load) - CountW'(pop && slice.final_slice);
      if (start_tracking) begin
        tracking_q <= 1'b1;
        ahead_q <= in_flight_q - CountW'(pop && slice.final_slice);
        track_desc_q <= form.desc;
        track_events_q <= (status_i == 2'd0) ? events : '0;
        track_prev_q <= previous;
        track_inner_q <= inner;
        track_position_q <= position_i;
        track_sent_q <= '0;
        track_popped_q <= '0;
      end else if (tracking_q && pop) begin
        if (ours) begin
          track_sent_q <= track_sent_q + BitsW'({slice.run_words, 6'b000000}) + BitsW'(slice.length);
          track_popped_q <= track_popped_q + 1'b1;
          tracking_q <= !slice.final_slice;
        end else if (slice.final_slice) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // The tracked round's stream, from its own events (an erasure has none)
  logic [StreamW-1:0] track_stream;
  logic [BitsW-1:0] track_stream_bits;
  logic [BitsW-1:0] track_bits;
  logic track_stream_pad;
  logic track_pad;

  ksc_formal_emit_stream #(
      .DIST_CODE(DIST_CODE)
  ) u_track (
      .events_i(track_events_q),
      .prev_i  (track_prev_q),
      .coding_i(track_desc_q.coding),
      .inner_i (track_inner_q),
      .stream_o(track_stream),
      .bits_o  (track_stream_bits),
      .pad_o   (track_stream_pad),
      .mask_o  (),
      .m_o     ()
  );

  assign track_bits = (track_desc_q.kind == SEG_DATA) ? track_stream_bits : '0;
  assign track_pad = (track_desc_q.kind == SEG_DATA) && track_stream_pad;

  // The slice of the tracked round that leaves now
  logic [BitsW-1:0] run_end;
  logic [BitsW-1:0] slice_end;
  logic [BitsW-1:0] position;
  logic above_clear;
  logic slice_exact;

  assign position = BitsW'(track_position_q);
  assign run_end = track_sent_q + BitsW'({slice.run_words, 6'b000000});
  assign slice_end = run_end + BitsW'(slice.length);

  always_comb begin
    above_clear = 1'b1;
    for (int unsigned b = 0; b < KSC_CHUNK_W; b++) begin
      if (b >= int'(slice.length) && slice.bits[b]) begin
        above_clear = 1'b0;
      end
    end
    slice_exact = (slice.desc == track_desc_q) && (slice.pad_ones == track_pad) && above_clear &&
        (slice.length <= KSC_CHUNK_LEN_W'(KSC_CHUNK_W)) && (slice_end <= track_bits) &&
        (!slice.final_slice || slice_end == track_bits);
    if (position >= track_sent_q && position < run_end) begin
      slice_exact = slice_exact && track_stream[position];
    end
    if (position >= run_end && position < slice_end) begin
      slice_exact = slice_exact && (slice.bits[position-run_end] == track_stream[position]);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction (d = 3 without PAIR: one slice per round)
  // ---------------------------------------------------------------------------

  localparam int unsigned SideWidth = 1 + 1 + KSC_POS_W + 1 + 3 + $bits(ksc_tx_seg_desc_t);

  logic t_data;
  logic t_raw;
  logic t_has_word;
  logic [KSC_WORD_W-1:0] t_item;
  logic [SideWidth-1:0] t_side;
  ksc_coder_slice_t t_slice;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] t_index;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] t_gap;
  logic [KSC_SLICE_COUNT_W-1:0] t_count;
  logic [KSC_SLICE_DEFECTS-1:0] t_found;
  logic [7:0][KSC_POS_W-1:0] t_base;

  function automatic logic word_legal(input logic [KSC_STORE_W-1:0] word);
    return ((word[KSC_WORD_W-1:0] & ~EventMask) == '0) &&
        (word[KSC_WORD_W+:KSC_POP_W] == KSC_POP_W'($countones(word[KSC_WORD_W-1:0])));
  endfunction

  always_comb begin
    t_data = track_desc_q.kind == SEG_DATA;
    t_raw = t_data && track_desc_q.coding == 3'(CODING_RAW);
    t_has_word = t_data && (t_raw || track_events_q != '0);
    t_item = t_has_word ? track_events_q : '0;
    t_side = {1'b1, t_has_word && t_raw, t_has_word ? (KSC_POS_W + 1)'(KSC_WORD_W) :
              (KSC_POS_W + 1)'(0), track_desc_q.coding, track_desc_q};
    t_slice = '0;
    t_slice.desc = track_desc_q;
    t_slice.final_slice = 1'b1;
    t_slice.pad_ones = track_pad;
    t_slice.length = KSC_CHUNK_LEN_W'(track_bits);
    t_slice.bits = t_data ? track_stream : '0;

    // Defects of the word in order, their gaps, and set bits below each byte
    t_count = '0;
    t_index = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (t_item[i]) begin
        for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
          if (t_count == KSC_SLICE_COUNT_W'(d)) begin
            t_index[d] = KSC_STAB_W'(i);
          end
        end
        t_count = t_count + 1'b1;
      end
    end
    for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
      t_found[d] = KSC_SLICE_COUNT_W'(d) < t_count;
      t_gap[d] = (d == 0) ? t_index[0] : t_index[d] - t_index[d-1] - 1'b1;
    end
    for (int unsigned b = 0; b < 8; b++) begin
      t_base[b] = KSC_POS_W'($countones(t_item & ((KSC_WORD_W'(1) << (8 * b)) - 1'b1)));
    end
  end

  // Stages in age order after the queue: slice, code, gap, pick, rank, read, offer
  localparam int unsigned Stages = 7;

  logic [Stages-1:0] stage_valid;
  logic [Stages-1:0] stage_final;
  logic [Stages-1:0] stage_tracked;
  logic [Stages-1:0] stage_match;
  logic [CountW-1:0] stage_rounds;
  logic [CountW-1:0] older;
  logic [1:0] queue_slot;
  logic queue_final;
  logic structure_ok;
  logic tracked_ok;

  always_comb begin
    stage_valid = {offer_valid_q, u_coder.u_emit.read_valid_q, u_coder.u_emit.u_extract.rank_valid_q,
                   u_coder.u_emit.u_extract.pick_valid_q, u_coder.u_emit.u_extract.gap_valid_q,
                   u_coder.u_emit.code_valid_q, u_coder.u_emit.slice_valid_q};
    stage_final = {1'b1, 1'b1, u_coder.u_emit.u_extract.rank_side_q[SideWidth-1],
                   u_coder.u_emit.u_extract.pick_side_q[SideWidth-1],
                   u_coder.u_emit.u_extract.gap_side_q[SideWidth-1],
                   u_coder.u_emit.code_side_q.final_slice, u_coder.u_emit.slice_q.final_slice};

    stage_match[0] = (u_coder.u_emit.slice_q == t_slice);
    stage_match[1] = (u_coder.u_emit.code_side_q == t_side) &&
        (u_coder.u_emit.code_length_q == KSC_CHUNK_LEN_W'(track_bits)) &&
        (u_coder.u_emit.code_run_words_q == '0) && (u_coder.u_emit.chunk == track_stream);
    stage_match[2] = (u_coder.u_emit.u_extract.gap_side_q == t_side) &&
        (u_coder.u_emit.u_extract.gap_events_q == t_item) &&
        (u_coder.u_emit.u_extract.gap_found_q == t_found) &&
        (u_coder.u_emit.u_extract.gap_count_q == t_count);
    stage_match[3] = (u_coder.u_emit.u_extract.pick_side_q == t_side) &&
        (u_coder.u_emit.u_extract.pick_events_q == t_item) &&
        (u_coder.u_emit.u_extract.pick_found_q == t_found) &&
        (u_coder.u_emit.u_extract.pick_count_q == t_count) &&
        u_coder.u_emit.u_extract.pick_restart_q;
    for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
      if (t_found[d]) begin
        stage_match[2] = stage_match[2] && (u_coder.u_emit.u_extract.gap_index_q[d] == t_index[d]) &&
            (u_coder.u_emit.u_extract.gap_gap_q[d] == t_gap[d]);
        stage_match[3] = stage_match[3] && (u_coder.u_emit.u_extract.pick_index_q[d] == t_index[d]);
      end
    end
    stage_match[4] = (u_coder.u_emit.u_extract.rank_side_q == t_side) &&
        (u_coder.u_emit.u_extract.rank_events_q == t_item) &&
        (u_coder.u_emit.u_extract.rank_base_q == t_base) &&
        (u_coder.u_emit.u_extract.rank_slice_q == '0) && (u_coder.u_emit.u_extract.rank_beat_q == '0) &&
        u_coder.u_emit.u_extract.rank_restart_q;
    stage_match[5] = (u_coder.u_emit.read_has_word_q == t_has_word) &&
        (u_coder.u_emit.read_desc_q == track_desc_q) &&
        (!t_has_word || store_rdata_q == {KSC_POP_W'($countones(track_events_q)), track_events_q});
    stage_match[6] = (offer_q.desc == track_desc_q) &&
        (offer_q.read_mask == KSC_MAX_BEATS'(t_has_word)) &&
        (!t_has_word || offer_word_q == {KSC_POP_W'($countones(track_events_q)), track_events_q});

    // Position of the tracked round: ahead_q rounds are older
    stage_rounds = CountW'(u_coder.slices_count_q);
    stage_tracked = '0;
    older = CountW'(u_coder.slices_count_q);
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      stage_tracked[stage] = stage_valid[stage] && (older == ahead_q);
      older = older + CountW'(stage_valid[stage]);
    end
    stage_rounds = older;

    queue_slot = u_coder.slices_rptr_q + 2'(ahead_q);
    queue_final = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      if (3'(i) < u_coder.slices_count_q) begin
        queue_final = queue_final && u_coder.slices_q[u_coder.slices_rptr_q + 2'(i)].final_slice;
      end
    end

    structure_ok = (in_flight_q == stage_rounds) && ((stage_valid & ~stage_final) == '0) &&
        queue_final && (u_coder.slices_count_q <= 3'd4) &&
        (u_coder.slices_full_q == (u_coder.slices_count_q == 3'd4)) &&
        (u_coder.slices_wptr_q == u_coder.slices_rptr_q + 2'(u_coder.slices_count_q)) &&
        !u_coder.u_emit.loaded_q && !u_coder.u_emit.events_begun_q &&
        (!offer_valid_q || (!offer_q.pair && offer_q.mask_words == '0 &&
                            offer_q.read_mask[KSC_MAX_BEATS-1:1] == '0 && word_legal(offer_word_q))) &&
        (!u_coder.u_emit.read_valid_q ||
         (u_coder.u_emit.read_slice_q == '0 && u_coder.u_emit.read_end_q &&
          u_coder.u_emit.read_restart_q && !u_coder.u_emit.read_header_q &&
          !u_coder.u_emit.read_mask_q && !u_coder.u_emit.read_pair_q &&
          u_coder.u_emit.read_beat_q == '0 &&
          (!u_coder.u_emit.read_has_word_q || word_legal(store_rdata_q)))) &&
        (!u_coder.u_emit.u_extract.rank_valid_q ||
         (u_coder.u_emit.u_extract.rank_slice_q == '0 && u_coder.u_emit.u_extract.rank_restart_q)) &&
        (!u_coder.u_emit.u_extract.pick_valid_q || u_coder.u_emit.u_extract.pick_restart_q);

    // The tracked round is one the harness can offer
    tracked_ok = !tracking_q || ((ahead_q < in_flight_q) && (track_sent_q == '0) &&
        ((track_events_q & ~EventMask) == '0) && ((track_prev_q & ~EventMask) == '0) &&
        (track_desc_q.distance == DIST_CODE) &&
        (t_data ? (track_desc_q.coding < 3'(KSC_NUM_CODINGS) &&
                   (t_raw || track_stream_bits <= BitsW'(RawBits))) :
                  (track_desc_q.kind == SEG_ERASURE && track_desc_q.coding < 3'd3 &&
                   track_events_q == '0)) &&
        ((ahead_q < CountW'(u_coder.slices_count_q)) ?
         (u_coder.slices_q[queue_slot] == t_slice) :
         ((stage_tracked & ~stage_match) == '0)));
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction with PAIR (d = 3): a round is up to three
  // items (inner code, mask, events), each a single slice
  // ---------------------------------------------------------------------------

  localparam logic [1:0] ItemEmpty = 2'd0;
  localparam logic [1:0] ItemHeader = 2'd1;
  localparam logic [1:0] ItemMask = 2'd2;
  localparam logic [1:0] ItemEvents = 2'd3;
  localparam int unsigned Items = 1 + 2 * KSC_MAX_BEATS;
  localparam int unsigned Entries = 4 + 6;

  logic [KSC_WORD_W-1:0] p_mask;
  logic [KSC_STAB_W-1:0] p_m;
  logic p_pair;
  logic p_has_mask;
  logic p_has_events;
  logic [1:0] p_items;
  logic [2:0][1:0] p_kind;
  logic [2:0] p_code;
  logic [KSC_WORD_W-1:0] p_new;

  ksc_formal_emit_stream #(
      .DIST_CODE(DIST_CODE)
  ) u_track_mask (
      .events_i(track_events_q),
      .prev_i  (track_prev_q),
      .coding_i(3'(CODING_PAIR)),
      .inner_i (track_inner_q),
      .stream_o(),
      .bits_o  (),
      .pad_o   (),
      .mask_o  (p_mask),
      .m_o     (p_m)
  );

  always_comb begin
    p_pair = t_data && track_desc_q.coding == 3'(CODING_PAIR);
    p_new = track_events_q & ~track_prev_q;
    p_has_mask = p_pair && p_m != '0;
    p_has_events = p_pair ? (p_new != '0) : t_has_word;
    p_code = p_pair ? track_inner_q : track_desc_q.coding;
    p_kind = '0;
    if (p_pair) begin
      p_kind[0] = ItemHeader;
      p_kind[1] = p_has_mask ? ItemMask : ItemEvents;
      p_kind[2] = ItemEvents;
      p_items = 2'd1 + 2'(p_has_mask) + 2'(p_has_events);
    end else begin
      p_kind[0] = t_has_word ? ItemEvents : ItemEmpty;
      p_items = 2'd1;
    end
  end

  // What an item of the tracked round looks like in each stage
  function automatic logic [BitsW-1:0] item_offset(input logic [1:0] kind);
    unique case (kind)
      ItemMask: return BitsW'(KSC_INNER_CODING_W);
      ItemEvents: return p_pair ? BitsW'(KSC_INNER_CODING_W) + BitsW'(p_m) : '0;
      default: return '0;
    endcase
  endfunction

  function automatic logic [BitsW-1:0] item_length(input logic [1:0] kind);
    unique case (kind)
      ItemHeader: return BitsW'(KSC_INNER_CODING_W);
      ItemMask: return BitsW'(p_m);
      ItemEvents: return track_bits - item_offset(kind);
      default: return '0;
    endcase
  endfunction

  function automatic ksc_coder_slice_t item_slice(input logic [1:0] index);
    ksc_coder_slice_t expected;
    logic [1:0] kind;
    logic [StreamW-1:0] keep;
    kind = p_kind[index];
    keep = (StreamW'(1) << item_length(kind)) - 1'b1;
    expected = '0;
    expected.desc = track_desc_q;
    expected.final_slice = (index == p_items - 1'b1);
    expected.pad_ones = track_pad;
    expected.length = KSC_CHUNK_LEN_W'(item_length(kind));
    expected.bits = t_data ? ((track_stream >> item_offset(kind)) & keep) : '0;
    return expected;
  endfunction

  function automatic logic [KSC_WORD_W-1:0] item_events(input logic [1:0] kind);
    unique case (kind)
      ItemHeader: return KSC_WORD_W'(track_inner_q);
      ItemMask: return p_mask;
      ItemEvents: return p_pair ? p_new : track_events_q;
      default: return '0;
    endcase
  endfunction

  function automatic logic [SideWidth-1:0] item_side(input logic [1:0] index);
    logic [1:0] kind;
    logic literal;
    logic [KSC_POS_W:0] literal_length;
    kind = p_kind[index];
    literal = (kind == ItemHeader) || (kind == ItemMask) || (kind == ItemEvents && t_raw);
    unique case (kind)
      ItemHeader: literal_length = (KSC_POS_W + 1)'(KSC_INNER_CODING_W);
      ItemMask: literal_length = (KSC_POS_W + 1)'(p_m);
      ItemEvents: literal_length = (KSC_POS_W + 1)'(KSC_WORD_W);
      default: literal_length = '0;
    endcase
    return {index == p_items - 1'b1, literal, literal_length, p_code, track_desc_q};
  endfunction

  function automatic logic [KSC_SLICE_COUNT_W-1:0] ones(input logic [KSC_WORD_W-1:0] word);
    return KSC_SLICE_COUNT_W'($countones(word));
  endfunction

  function automatic logic [KSC_STAB_W-1:0] defect_index(input logic [KSC_WORD_W-1:0] word,
                                                         input int unsigned defect);
    logic [KSC_SLICE_COUNT_W-1:0] seen;
    logic [KSC_STAB_W-1:0] index;
    seen = '0;
    index = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (word[i]) begin
        if (seen == KSC_SLICE_COUNT_W'(defect)) begin
          index = KSC_STAB_W'(i);
        end
        seen = seen + 1'b1;
      end
    end
    return index;
  endfunction

  function automatic logic extract_match(input logic [KSC_WORD_W-1:0] word,
                                         input logic [KSC_SLICE_DEFECTS-1:0] found,
                                         input logic [KSC_SLICE_COUNT_W-1:0] count,
                                         input logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] index);
    logic result;
    result = (found == KSC_SLICE_DEFECTS'((1 << ones(word)) - 1)) && (count == ones(word));
    for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
      if (KSC_SLICE_COUNT_W'(d) < ones(word)) begin
        result = result && (index[d] == defect_index(word, d));
      end
    end
    return result;
  endfunction

  function automatic logic gap_match(input logic [KSC_WORD_W-1:0] word,
                                     input logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] gap);
    logic result;
    result = 1'b1;
    for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
      if (KSC_SLICE_COUNT_W'(d) < ones(word)) begin
        result = result && (gap[d] == ((d == 0) ? defect_index(word, 0) :
            defect_index(word, d) - defect_index(word, d - 1) - 1'b1));
      end
    end
    return result;
  endfunction

  // Entries in age order: the queue from its head, then the slice, code, gap,
  // pick, rank and read stages
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0] entry_final;
  logic [Entries-1:0] entry_tracked;
  logic [Entries-1:0][1:0] entry_item;
  logic [Entries-1:0] entry_match;
  logic [CountW-1:0] finals;
  logic [CountW-1:0] trailing;
  logic [1:0] tracked_seen;
  logic [Items-1:0] offer_items;
  logic [Items-1:0] expected_pending;
  logic [1:0] offer_count;
  logic pair_structure_ok;
  logic pending_shape_ok;
  logic offer_shape_ok;
  logic tracked_segment_ok;
  logic offer_matches_track;
  logic pair_tracked_ok;

  function automatic logic [Items-1:0] items_of(input ksc_coder_round_t round);
    return {round.read_mask, round.mask_words, round.pair};
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      entry_valid[i] = 3'(i) < u_coder.slices_count_q;
      entry_final[i] = u_coder.slices_q[u_coder.slices_rptr_q + 2'(i)].final_slice;
    end
    entry_valid[9:4] = {u_coder.u_emit.read_valid_q, u_coder.u_emit.u_extract.rank_valid_q,
                        u_coder.u_emit.u_extract.pick_valid_q, u_coder.u_emit.u_extract.gap_valid_q,
                        u_coder.u_emit.code_valid_q, u_coder.u_emit.slice_valid_q};
    entry_final[9:4] = {u_coder.u_emit.read_end_q, u_coder.u_emit.u_extract.rank_side_q[SideWidth-1],
                        u_coder.u_emit.u_extract.pick_side_q[SideWidth-1],
                        u_coder.u_emit.u_extract.gap_side_q[SideWidth-1],
                        u_coder.u_emit.code_side_q.final_slice, u_coder.u_emit.slice_q.final_slice};

    // Rounds ahead are counted by final slices, and the tracked round's
    // entries are its items from the number already out
    finals = '0;
    trailing = '0;
    tracked_seen = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      entry_tracked[e] = tracking_q && entry_valid[e] && (finals == ahead_q);
      entry_item[e] = track_popped_q + tracked_seen;
      tracked_seen = tracked_seen + 2'(entry_tracked[e]);
      if (entry_valid[e]) begin
        trailing = entry_final[e] ? '0 : trailing + 1'b1;
        finals = finals + CountW'(entry_final[e]);
      end
    end

    for (int unsigned i = 0; i < 4; i++) begin
      entry_match[i] = u_coder.slices_q[u_coder.slices_rptr_q + 2'(i)] == item_slice(entry_item[i]);
    end
    entry_match[4] = u_coder.u_emit.slice_q == item_slice(entry_item[4]);
    entry_match[5] = (u_coder.u_emit.code_side_q == item_side(entry_item[5])) &&
        (u_coder.u_emit.code_length_q == item_slice(entry_item[5]).length) &&
        (u_coder.u_emit.code_run_words_q == '0) &&
        (u_coder.u_emit.chunk == item_slice(entry_item[5]).bits);
    entry_match[6] = (u_coder.u_emit.u_extract.gap_side_q == item_side(entry_item[6])) &&
        (u_coder.u_emit.u_extract.gap_events_q == item_events(p_kind[entry_item[6]])) &&
        extract_match(item_events(p_kind[entry_item[6]]), u_coder.u_emit.u_extract.gap_found_q,
                      u_coder.u_emit.u_extract.gap_count_q, u_coder.u_emit.u_extract.gap_index_q) &&
        gap_match(item_events(p_kind[entry_item[6]]), u_coder.u_emit.u_extract.gap_gap_q);
    entry_match[7] = (u_coder.u_emit.u_extract.pick_side_q == item_side(entry_item[7])) &&
        (u_coder.u_emit.u_extract.pick_events_q == item_events(p_kind[entry_item[7]])) &&
        extract_match(item_events(p_kind[entry_item[7]]), u_coder.u_emit.u_extract.pick_found_q,
                      u_coder.u_emit.u_extract.pick_count_q, u_coder.u_emit.u_extract.pick_index_q);
    entry_match[8] = (u_coder.u_emit.u_extract.rank_side_q == item_side(entry_item[8])) &&
        (u_coder.u_emit.u_extract.rank_events_q == item_events(p_kind[entry_item[8]]));
    for (int unsigned b = 0; b < 8; b++) begin
      entry_match[8] = entry_match[8] && (u_coder.u_emit.u_extract.rank_base_q[b] ==
          KSC_POS_W'($countones(item_events(p_kind[entry_item[8]]) &
                                ((KSC_WORD_W'(1) << (8 * b)) - 1'b1))));
    end
    entry_match[9] = (u_coder.u_emit.read_header_q == (p_kind[entry_item[9]] == ItemHeader)) &&
        (u_coder.u_emit.read_mask_q == (p_kind[entry_item[9]] == ItemMask)) &&
        (u_coder.u_emit.read_has_word_q == (p_kind[entry_item[9]] == ItemEvents)) &&
        (u_coder.u_emit.read_pair_q == p_pair) && (u_coder.u_emit.read_desc_q == track_desc_q) &&
        (u_coder.u_emit.read_end_q == (entry_item[9] == p_items - 1'b1)) &&
        (!p_pair || (3'(u_coder.u_emit.read_inner_q) == track_inner_q &&
                     u_coder.u_emit.read_mask_left_q == KSC_MASK_LEN_W'(p_m))) &&
        (p_kind[entry_item[9]] != ItemEvents ||
         (store_rdata_q == {KSC_POP_W'($countones(track_events_q)), track_events_q} &&
          (!p_pair || prev_rdata_q == track_prev_q))) &&
        (p_kind[entry_item[9]] != ItemMask || mask_rdata_q == p_mask);

    // The offered round: its items, and those still to issue
    offer_items = items_of(offer_q);
    offer_count = 2'(offer_q.pair) + 2'(offer_q.mask_words != '0) + 2'(offer_q.read_mask != '0);
    if (!offer_q.pair) begin
      offer_count = 2'd1;
    end
    expected_pending = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (2'(i) >= track_popped_q + tracked_seen && 2'(i) < p_items) begin
        unique case (p_kind[i])
          ItemHeader: expected_pending[0] = 1'b1;
          ItemMask: expected_pending[1] = 1'b1;
          ItemEvents: expected_pending[KSC_MAX_BEATS+1] = 1'b1;
          default: ;
        endcase
      end
    end

    pair_structure_ok = (in_flight_q == finals + CountW'(offer_valid_q)) &&
        (u_coder.slices_count_q <= 3'd4) &&
        (u_coder.slices_full_q == (u_coder.slices_count_q == 3'd4)) &&
        (u_coder.slices_wptr_q == u_coder.slices_rptr_q + 2'(u_coder.slices_count_q)) &&
        !u_coder.u_emit.events_begun_q &&
        (!u_coder.u_emit.loaded_q || offer_valid_q) &&
        (trailing == (u_coder.u_emit.loaded_q ?
                      CountW'(offer_count) - CountW'($countones(u_coder.u_emit.pending_q)) : '0)) &&
        pending_shape_ok && offer_shape_ok &&
        (!u_coder.u_emit.read_valid_q ||
         (u_coder.u_emit.read_slice_q == '0 && u_coder.u_emit.read_restart_q &&
          u_coder.u_emit.read_beat_q == '0 &&
          (!u_coder.u_emit.read_has_word_q || word_legal(store_rdata_q)) &&
          (!u_coder.u_emit.read_mask_q ||
           (u_coder.u_emit.read_mask_left_q != '0 &&
            u_coder.u_emit.read_mask_left_q <= KSC_MASK_LEN_W'(Stabilizers) &&
            (mask_rdata_q >> u_coder.u_emit.read_mask_left_q) == '0)))) &&
        (!u_coder.u_emit.u_extract.rank_valid_q ||
         (u_coder.u_emit.u_extract.rank_slice_q == '0 && u_coder.u_emit.u_extract.rank_restart_q &&
          u_coder.u_emit.u_extract.rank_beat_q == '0 &&
          (u_coder.u_emit.u_extract.rank_events_q & ~EventMask) == '0)) &&
        (!u_coder.u_emit.u_extract.pick_valid_q || u_coder.u_emit.u_extract.pick_restart_q);

    pair_tracked_ok = !tracking_q || (tracked_segment_ok &&
        (track_popped_q + tracked_seen <= p_items) &&
        (track_sent_q == ((track_popped_q == '0) ? '0 : item_offset(p_kind[track_popped_q]))) &&
        (track_popped_q < p_items) &&
        ((entry_tracked & ~entry_match) == '0) &&
        // Items not yet in the pipeline are still to issue from the offer
        ((track_popped_q + tracked_seen == p_items) ?
         (finals > ahead_q) :
         (finals == ahead_q && offer_matches_track &&
          (u_coder.u_emit.loaded_q ? (u_coder.u_emit.pending_q == expected_pending) :
                                     (track_popped_q + tracked_seen == '0)))));
  end

  // The tracked segment's own fields and the offer that holds it, as both
  // checks read them
  assign tracked_segment_ok = (ahead_q < in_flight_q) &&
      ((track_events_q & ~EventMask) == '0) && ((track_prev_q & ~EventMask) == '0) &&
      (track_desc_q.distance == DIST_CODE) &&
      (t_data ? ((p_pair ? (track_stream_bits <= BitsW'(RawBits) &&
                            ((p_new == '0) == (track_inner_q == 3'(INNER_NONE))) &&
                            track_inner_q <= 3'(INNER_RICE6) && !track_desc_q.reset) :
                           (track_desc_q.coding < 3'(KSC_NUM_CODINGS) &&
                            (t_raw || track_stream_bits <= BitsW'(RawBits))))) :
                (track_desc_q.kind == SEG_ERASURE && track_desc_q.coding < 3'd3 &&
                 track_events_q == '0));
  assign offer_matches_track = offer_valid_q && (offer_q.desc == track_desc_q) &&
      (offer_q.pair == p_pair) &&
      (!p_pair || (3'(offer_q.inner) == track_inner_q &&
                   offer_q.mask_bits == KSC_MASK_LEN_W'(p_m) && offer_prev_q == track_prev_q &&
                   offer_mask_q == p_mask)) &&
      (offer_q.read_mask == KSC_MAX_BEATS'(p_has_events)) &&
      (!p_has_events || offer_word_q == {KSC_POP_W'($countones(track_events_q)), track_events_q});

  // Loaded slices and the offered round, as both checks read them
  assign pending_shape_ok = !u_coder.u_emit.loaded_q || (u_coder.u_emit.pending_q != '0 &&
      (u_coder.u_emit.pending_q & ~offer_items) == '0 &&
      (!u_coder.u_emit.pending_q[0] || !offer_q.pair) &&
      (!u_coder.u_emit.pending_q[1] || u_coder.u_emit.pending_q[KSC_MAX_BEATS+1] ||
       offer_q.read_mask == '0));
  assign offer_shape_ok = !offer_valid_q || (offer_q.mask_words[KSC_MAX_BEATS-1:1] == '0 &&
      offer_q.read_mask[KSC_MAX_BEATS-1:1] == '0 &&
      (offer_q.pair || offer_q.mask_words == '0) &&
      (offer_q.mask_words == '0) == (offer_q.mask_bits == '0) &&
      offer_q.mask_bits <= KSC_MASK_LEN_W'(Stabilizers) &&
      (offer_q.pair || offer_q.mask_bits == '0) &&
      word_legal(offer_word_q) &&
      (!offer_q.pair || (offer_mask_q >> offer_q.mask_bits) == '0));

  // ---------------------------------------------------------------------------
  // Invariants for the induction at d = 5: an event word of up to 24 defects
  // goes out as up to three slices, so each entry is a slice of an item
  // ---------------------------------------------------------------------------

  localparam int unsigned SliceNumberW = 3;
  localparam int unsigned DefectNumberW = 5;
  localparam int unsigned ListW = 3 * 8;

  logic [KSC_WORD_W-1:0] w_events;
  logic [6:0] w_ones;
  logic [1:0] w_event_slices;
  logic [SliceNumberW-1:0] w_total;
  logic [2:0][ListW-1:0][KSC_STAB_W-1:0] w_list;
  logic [3:0][BitsW-1:0] w_prefix;
  logic [CountW-1:0] w_rounds;
  logic w_read_final;
  logic w_read_open;

  // Defects of the tracked round's header, mask and event words in order,
  // and the stream bits of the first 8s new defects
  always_comb begin
    logic [DefectNumberW-1:0] seen;
    logic [KSC_STAB_W-1:0] below;
    logic [BitsW-1:0] running;
    logic [KSC_WORD_W-1:0] word;

    w_events = p_pair ? p_new : (t_has_word ? track_events_q : '0);
    w_ones = 7'($countones(track_events_q));
    w_event_slices = (w_ones > 7'd16) ? 2'd3 : (w_ones > 7'd8) ? 2'd2 : 2'd1;
    if (p_kind[p_items-1'b1] == ItemEvents && !t_raw) begin
      w_total = SliceNumberW'(p_items) - 1'b1 + SliceNumberW'(w_event_slices);
    end else begin
      w_total = SliceNumberW'(p_items);
    end

    w_list = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      word = (k == 0) ? KSC_WORD_W'(track_inner_q) : (k == 1) ? p_mask : w_events;
      seen = '0;
      for (int unsigned i = 0; i < Stabilizers; i++) begin
        if (word[i]) begin
          for (int unsigned n = 0; n < ListW; n++) begin
            if (seen == DefectNumberW'(n)) begin
              w_list[k][n] = KSC_STAB_W'(i);
            end
          end
          seen = seen + 1'b1;
        end
      end
    end

    w_prefix = '0;
    seen = '0;
    below = '0;
    running = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (w_events[i]) begin
        if (seen == DefectNumberW'(8)) w_prefix[1] = running;
        if (seen == DefectNumberW'(16)) w_prefix[2] = running;
        if (p_code == 3'(CODING_SPARSE)) begin
          running = running + BitsW'(ksc_index_width(DIST_CODE));
        end else begin
          running = running + BitsW'((KSC_STAB_W'(i) - below) >> p_code) + BitsW'(p_code) + 1'b1;
        end
        below = KSC_STAB_W'(i) + 1'b1;
        seen = seen + 1'b1;
      end
    end
    if (seen <= DefectNumberW'(8)) w_prefix[1] = running;
    if (seen <= DefectNumberW'(16)) w_prefix[2] = running;
    w_prefix[3] = running;
  end

  function automatic logic [1:0] slice_item(input logic [SliceNumberW-1:0] number);
    return (number < SliceNumberW'(p_items)) ? 2'(number) : p_items - 1'b1;
  endfunction

  function automatic logic [1:0] slice_part(input logic [SliceNumberW-1:0] number);
    return (number < SliceNumberW'(p_items)) ? '0 : 2'(number - (SliceNumberW'(p_items) - 1'b1));
  endfunction

  function automatic logic [1:0] slice_kind(input logic [SliceNumberW-1:0] number);
    return p_kind[slice_item(number)];
  endfunction

  function automatic logic [BitsW-1:0] slice_offset(input logic [SliceNumberW-1:0] number);
    if (number >= w_total) begin
      return track_bits;
    end
    if (slice_kind(number) == ItemEvents && !t_raw) begin
      return item_offset(ItemEvents) + w_prefix[slice_part(number)];
    end
    return item_offset(slice_kind(number));
  endfunction

  function automatic ksc_coder_slice_t part_slice(input logic [SliceNumberW-1:0] number);
    ksc_coder_slice_t expected;
    logic [BitsW-1:0] length;
    logic [StreamW-1:0] keep;
    length = slice_offset(number + 1'b1) - slice_offset(number);
    keep = (StreamW'(1) << length) - 1'b1;
    expected = '0;
    expected.desc = track_desc_q;
    expected.final_slice = (number == w_total - 1'b1);
    expected.pad_ones = track_pad;
    expected.length = KSC_CHUNK_LEN_W'(length);
    expected.bits = t_data ? ((track_stream >> slice_offset(number)) & keep) : '0;
    return expected;
  endfunction

  function automatic logic [SideWidth-1:0] part_side(input logic [SliceNumberW-1:0] number);
    logic [SideWidth-1:0] side;
    side = item_side(slice_item(number));
    side[SideWidth-1] = (number == w_total - 1'b1);
    return side;
  endfunction

  function automatic logic [1:0] list_of(input logic [1:0] kind);
    return (kind == ItemHeader) ? 2'd0 : (kind == ItemMask) ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [6:0] kind_ones(input logic [1:0] kind);
    return 7'($countones(item_events(kind)));
  endfunction

  // Defect 8s + d of the item, its index and its gap
  function automatic logic part_found(input logic [SliceNumberW-1:0] number, input int unsigned defect);
    return 7'({slice_part(number), 3'(defect)}) < kind_ones(slice_kind(number));
  endfunction

  function automatic logic [KSC_STAB_W-1:0] part_index(input logic [SliceNumberW-1:0] number,
                                                       input int unsigned defect);
    return w_list[list_of(slice_kind(number))][{slice_part(number), 3'(defect)}];
  endfunction

  function automatic logic [KSC_STAB_W-1:0] part_gap(input logic [SliceNumberW-1:0] number,
                                                     input int unsigned defect);
    logic [4:0] n;
    n = {slice_part(number), 3'(defect)};
    return (n == '0) ? w_list[list_of(slice_kind(number))][0] :
        w_list[list_of(slice_kind(number))][n] - w_list[list_of(slice_kind(number))][n-1'b1] - 1'b1;
  endfunction

  function automatic logic part_extract(input logic [SliceNumberW-1:0] number,
                                        input logic [KSC_SLICE_DEFECTS-1:0] found,
                                        input logic [KSC_SLICE_COUNT_W-1:0] count,
                                        input logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] index);
    logic result;
    logic [KSC_SLICE_COUNT_W-1:0] expected_count;
    expected_count = '0;
    result = 1'b1;
    for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
      result = result && (found[d] == part_found(number, d)) &&
          (!part_found(number, d) || index[d] == part_index(number, d));
      expected_count = expected_count + KSC_SLICE_COUNT_W'(part_found(number, d));
    end
    return result && (count == expected_count);
  endfunction

  function automatic logic part_gaps(input logic [SliceNumberW-1:0] number,
                                     input logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] gap);
    logic result;
    result = 1'b1;
    for (int unsigned d = 0; d < KSC_SLICE_DEFECTS; d++) begin
      result = result && (!part_found(number, d) || gap[d] == part_gap(number, d));
    end
    return result;
  endfunction

  logic [Entries-1:0] part_tracked;
  logic [Entries-1:0][SliceNumberW-1:0] part_number;
  logic [Entries-1:0] part_match;
  logic [Entries-1:0] part_final;
  logic [CountW-1:0] part_finals;
  logic [CountW-1:0] part_trailing;
  logic [SliceNumberW-1:0] part_seen;
  logic [SliceNumberW-1:0] part_issued;
  logic [Items-1:0] part_pending;
  logic [6:0] read_ones;
  logic wide_structure_ok;
  logic wide_tracked_ok;

  always_comb begin
    part_final = entry_final;
    part_final[9] = u_coder.u_emit.read_end_q && u_coder.u_emit.read_last_slice;
    w_read_open = u_coder.u_emit.read_valid_q && u_coder.u_emit.read_end_q &&
        !u_coder.u_emit.read_last_slice;

    part_finals = '0;
    part_trailing = '0;
    part_seen = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      part_tracked[e] = tracking_q && entry_valid[e] && (part_finals == ahead_q);
      part_number[e] = SliceNumberW'(track_popped_q) + part_seen;
      part_seen = part_seen + SliceNumberW'(part_tracked[e]);
      if (entry_valid[e]) begin
        part_trailing = part_final[e] ? '0 : part_trailing + 1'b1;
        part_finals = part_finals + CountW'(part_final[e]);
      end
    end
    w_read_final = part_tracked[9] && (slice_item(part_number[9]) == p_items - 1'b1);

    for (int unsigned i = 0; i < 4; i++) begin
      part_match[i] = u_coder.slices_q[u_coder.slices_rptr_q + 2'(i)] == part_slice(part_number[i]);
    end
    part_match[4] = u_coder.u_emit.slice_q == part_slice(part_number[4]);
    part_match[5] = (u_coder.u_emit.code_side_q == part_side(part_number[5])) &&
        (u_coder.u_emit.code_length_q == part_slice(part_number[5]).length) &&
        (u_coder.u_emit.code_run_words_q == '0) &&
        (u_coder.u_emit.chunk == part_slice(part_number[5]).bits);
    part_match[6] = (u_coder.u_emit.u_extract.gap_side_q == part_side(part_number[6])) &&
        (u_coder.u_emit.u_extract.gap_events_q == item_events(slice_kind(part_number[6]))) &&
        part_extract(part_number[6], u_coder.u_emit.u_extract.gap_found_q,
                     u_coder.u_emit.u_extract.gap_count_q, u_coder.u_emit.u_extract.gap_index_q) &&
        part_gaps(part_number[6], u_coder.u_emit.u_extract.gap_gap_q);
    part_match[7] = (u_coder.u_emit.u_extract.pick_side_q == part_side(part_number[7])) &&
        (u_coder.u_emit.u_extract.pick_events_q == item_events(slice_kind(part_number[7]))) &&
        (u_coder.u_emit.u_extract.pick_restart_q == (slice_part(part_number[7]) == '0)) &&
        part_extract(part_number[7], u_coder.u_emit.u_extract.pick_found_q,
                     u_coder.u_emit.u_extract.pick_count_q, u_coder.u_emit.u_extract.pick_index_q) &&
        // The previous defect carried into a later slice of a word
        (slice_part(part_number[7]) == '0 || !part_found(part_number[7], 0) ||
         (part_tracked[6] && u_coder.u_emit.u_extract.next_base_q ==
          part_index(part_number[7] - 1'b1, 7) + 1'b1));
    part_match[8] = (u_coder.u_emit.u_extract.rank_side_q == part_side(part_number[8])) &&
        (u_coder.u_emit.u_extract.rank_events_q == item_events(slice_kind(part_number[8]))) &&
        (u_coder.u_emit.u_extract.rank_slice_q == KSC_SLICE_W'(slice_part(part_number[8]))) &&
        (u_coder.u_emit.u_extract.rank_restart_q == (slice_part(part_number[8]) == '0)) &&
        (slice_part(part_number[8]) == '0 || part_tracked[7]);
    for (int unsigned b = 0; b < 8; b++) begin
      part_match[8] = part_match[8] && (u_coder.u_emit.u_extract.rank_base_q[b] ==
          KSC_POS_W'($countones(item_events(slice_kind(part_number[8])) &
                                ((KSC_WORD_W'(1) << (8 * b)) - 1'b1))));
    end
    part_match[9] = (u_coder.u_emit.read_header_q == (slice_kind(part_number[9]) == ItemHeader)) &&
        (u_coder.u_emit.read_mask_q == (slice_kind(part_number[9]) == ItemMask)) &&
        (u_coder.u_emit.read_has_word_q == (slice_kind(part_number[9]) == ItemEvents)) &&
        (u_coder.u_emit.read_pair_q == p_pair) && (u_coder.u_emit.read_desc_q == track_desc_q) &&
        (u_coder.u_emit.read_end_q == (slice_item(part_number[9]) == p_items - 1'b1)) &&
        (u_coder.u_emit.read_slice_q == KSC_SLICE_W'(slice_part(part_number[9]))) &&
        (u_coder.u_emit.read_restart_q == (slice_part(part_number[9]) == '0)) &&
        (slice_part(part_number[9]) == '0 ||
         (part_tracked[8] && u_coder.u_emit.read_left_q ==
          KSC_POP_W'(w_ones - 7'({slice_part(part_number[9]), 3'b000})))) &&
        (!p_pair || (3'(u_coder.u_emit.read_inner_q) == track_inner_q &&
                     u_coder.u_emit.read_mask_left_q == KSC_MASK_LEN_W'(p_m))) &&
        (slice_kind(part_number[9]) != ItemEvents ||
         (store_rdata_q == {KSC_POP_W'($countones(track_events_q)), track_events_q} &&
          (!p_pair || prev_rdata_q == track_prev_q))) &&
        (slice_kind(part_number[9]) != ItemMask || mask_rdata_q == p_mask);

    // Items issued from the offer, each a single slice ahead of the events
    part_issued = SliceNumberW'(track_popped_q) + part_seen;
    part_pending = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (SliceNumberW'(i) >= part_issued && 2'(i) < p_items) begin
        unique case (p_kind[i])
          ItemHeader: part_pending[0] = 1'b1;
          ItemMask: part_pending[1] = 1'b1;
          ItemEvents: part_pending[KSC_MAX_BEATS+1] = 1'b1;
          default: ;
        endcase
      end
    end

    read_ones = 7'(store_rdata_q[KSC_WORD_W+:KSC_POP_W]);
    w_rounds = part_finals + CountW'(offer_valid_q) + CountW'(w_read_open);

    wide_structure_ok = (in_flight_q == w_rounds) &&
        (u_coder.slices_count_q <= 3'd4) &&
        (u_coder.slices_full_q == (u_coder.slices_count_q == 3'd4)) &&
        (u_coder.slices_wptr_q == u_coder.slices_rptr_q + 2'(u_coder.slices_count_q)) &&
        !u_coder.u_emit.events_begun_q &&
        (!u_coder.u_emit.loaded_q || offer_valid_q) &&
        (u_coder.u_emit.loaded_q ?
         (!w_read_open && part_trailing == CountW'(offer_count) -
          CountW'($countones(u_coder.u_emit.pending_q))) :
         (w_read_open || part_trailing == '0)) &&
        pending_shape_ok && offer_shape_ok &&
        (PAIR || (!offer_q.pair && !u_coder.u_emit.loaded_q && !u_coder.u_emit.read_header_q &&
                  !u_coder.u_emit.read_mask_q && !u_coder.u_emit.read_pair_q)) &&
        (!u_coder.u_emit.read_valid_q ||
         (u_coder.u_emit.read_beat_q == '0 &&
          (!u_coder.u_emit.read_has_word_q || u_coder.u_emit.read_end_q) &&
          u_coder.u_emit.read_restart_q == (u_coder.u_emit.read_slice_q == '0) &&
          (u_coder.u_emit.read_slice_q == '0 ||
           (u_coder.u_emit.read_has_word_q && !u_coder.u_emit.read_literal &&
            u_coder.u_emit.read_slice_q < 3'd3 &&
            read_ones > 7'({u_coder.u_emit.read_slice_q, 3'b000}) &&
            7'(u_coder.u_emit.read_left_q) ==
            read_ones - 7'({u_coder.u_emit.read_slice_q, 3'b000}))) &&
          (!u_coder.u_emit.read_has_word_q || word_legal(store_rdata_q)) &&
          (!u_coder.u_emit.read_mask_q ||
           (u_coder.u_emit.read_mask_left_q != '0 &&
            u_coder.u_emit.read_mask_left_q <= KSC_MASK_LEN_W'(Stabilizers) &&
            (mask_rdata_q >> u_coder.u_emit.read_mask_left_q) == '0)))) &&
        (!u_coder.u_emit.u_extract.rank_valid_q ||
         (u_coder.u_emit.u_extract.rank_beat_q == '0 &&
          u_coder.u_emit.u_extract.rank_restart_q == (u_coder.u_emit.u_extract.rank_slice_q == '0) &&
          (u_coder.u_emit.u_extract.rank_events_q & ~EventMask) == '0));

    wide_tracked_ok = !tracking_q || (tracked_segment_ok &&
        (part_issued <= w_total) &&
        (SliceNumberW'(track_popped_q) < w_total) &&
        (track_sent_q == slice_offset(SliceNumberW'(track_popped_q))) &&
        ((part_tracked & ~part_match) == '0) &&
        // Slices not yet in the pipeline come from the read stage or the offer
        ((part_issued == w_total) ? (part_finals > ahead_q) :
         (w_read_final ? (part_finals == ahead_q && w_read_open) :
          (part_finals + CountW'(w_read_open) == ahead_q &&
           (offer_matches_track &&
            (u_coder.u_emit.loaded_q ? (u_coder.u_emit.pending_q == part_pending) :
                                       (part_issued == '0)))))));
  end

  // A slice offered to the packer is held until taken
  logic waiting_q;
  ksc_coder_slice_t waiting_slice_q;
  logic slice_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_slice_q <= '0;
    end else begin
      waiting_q <= u_coder.pack_valid && !pack_ready_i;
      waiting_slice_q <= slice;
    end
  end

  assign slice_held = !waiting_q || (u_coder.pack_valid && slice == waiting_slice_q);

`ifdef FORMAL
  // The cut nets follow the harness
  always_comb begin
    assume (u_coder.round_valid == offer_valid_q);
    assume (u_coder.round == offer_q);
    assume (u_coder.store_rdata == store_rdata_q);
    assume (u_coder.prev_rdata == prev_rdata_q);
    assume (u_coder.mask_rdata == mask_rdata_q);
    assume (u_coder.pack_ready == pack_ready_i);
  end

  SliceStream :
  assert property (@(posedge clk_i) !rst_ni || !(ours && pop) || slice_exact);
  SliceHeld :
  assert property (@(posedge clk_i) !rst_ni || slice_held);
  if (INDUCTION && DIST_CODE == 1 && !PAIR) begin : gen_induction
    StructureMatches :
    assert property (@(posedge clk_i) !rst_ni || structure_ok);
    TrackedMatches :
    assert property (@(posedge clk_i) !rst_ni || tracked_ok);
  end
  if (INDUCTION && DIST_CODE == 1 && PAIR) begin : gen_pair_induction
    PairStructureMatches :
    assert property (@(posedge clk_i) !rst_ni || pair_structure_ok);
    PairTrackedMatches :
    assert property (@(posedge clk_i) !rst_ni || pair_tracked_ok);
  end
  if (INDUCTION && DIST_CODE != 1) begin : gen_wide_induction
    WideStructureMatches :
    assert property (@(posedge clk_i) !rst_ni || wide_structure_ok);
    WideTrackedMatches :
    assert property (@(posedge clk_i) !rst_ni || wide_tracked_ok);
  end
`else
  `KSC_ASSERT(SliceStream, ours && pop |-> slice_exact)
  `KSC_ASSERT(SliceHeld, u_coder.pack_valid && !pack_ready_i |=> u_coder.pack_valid &&
              $stable(u_coder.pack_slice))
  if (INDUCTION && DIST_CODE == 1 && !PAIR) begin : gen_induction
    `KSC_ASSERT(StructureMatches, structure_ok)
    `KSC_ASSERT(TrackedMatches, tracked_ok)
  end
  if (INDUCTION && DIST_CODE == 1 && PAIR) begin : gen_pair_induction
    `KSC_ASSERT(PairStructureMatches, pair_structure_ok)
    `KSC_ASSERT(PairTrackedMatches, pair_tracked_ok)
  end
  if (INDUCTION && DIST_CODE != 1) begin : gen_wide_induction
    `KSC_ASSERT(WideStructureMatches, wide_structure_ok)
    `KSC_ASSERT(WideTrackedMatches, wide_tracked_ok)
  end
`endif

endmodule

// The stream of one round in a given coding, as the specification writes it:
// RAW is the event word, SPARSE and RICE k come from ksc_formal_encode with
// the coding forced, and PAIR is the inner code, the repeat mask and N(r) in
// the inner coding from bit 3 + m. Also the padding rule and the mask.
module ksc_formal_emit_stream
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1
) (
    input  logic [KSC_WORD_W-1:0] events_i,
    input  logic [KSC_WORD_W-1:0] prev_i,
    input  logic [           2:0] coding_i,
    input  logic [           2:0] inner_i,
    output logic [         127:0] stream_o,
    output logic [          11:0] bits_o,
    output logic                  pad_o,
    output logic [KSC_WORD_W-1:0] mask_o,
    output logic [KSC_STAB_W-1:0] m_o
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned StreamW = 128;
  localparam int unsigned BitsW = 12;

  logic [KSC_WORD_W-1:0] new_events;
  logic [KSC_WORD_W-1:0] alone_stream;
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] alone_bits;
  logic [KSC_WORD_W-1:0] new_stream;
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] new_bits;
  logic [2:0] alone_coding;

  assign new_events = events_i & ~prev_i;
  assign alone_coding = (coding_i == 3'(CODING_PAIR)) ? 3'(CODING_RAW) : coding_i;

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_alone (
      .events_i      (events_i),
      .mode_i        (COMP_AUTO),
      .force_i       (1'b1),
      .force_coding_i(alone_coding),
      .coding_o      (),
      .length_o      (),
      .payload_o     (),
      .stream_o      (alone_stream),
      .bits_o        (alone_bits),
      .bytes_o       ()
  );

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_new (
      .events_i      (new_events),
      .mode_i        (COMP_AUTO),
      .force_i       (1'b1),
      .force_coding_i((inner_i == 3'(INNER_NONE)) ? 3'(CODING_SPARSE) : inner_i),
      .coding_o      (),
      .length_o      (),
      .payload_o     (),
      .stream_o      (new_stream),
      .bits_o        (new_bits),
      .bytes_o       ()
  );

  // Repeat mask: bit j for the j-th smallest index of D(r - 1)
  always_comb begin
    mask_o = '0;
    m_o = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (prev_i[i]) begin
        for (int unsigned j = 0; j < Stabilizers; j++) begin
          if (KSC_STAB_W'(j) == m_o) begin
            mask_o[j] = events_i[i];
          end
        end
        m_o = m_o + 1'b1;
      end
    end
  end

  logic [StreamW-1:0] new_part;

  always_comb begin
    new_part = '0;
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      new_part[b] = new_stream[b] && (inner_i != 3'(INNER_NONE)) && (BitsW'(b) < new_bits[inner_i]);
    end
    stream_o = '0;
    if (coding_i == 3'(CODING_PAIR)) begin
      bits_o = BitsW'(KSC_INNER_CODING_W) + BitsW'(m_o) +
          ((inner_i == 3'(INNER_NONE)) ? '0 : new_bits[inner_i]);
      stream_o = StreamW'(inner_i) | (StreamW'(mask_o) << KSC_INNER_CODING_W) |
          (new_part << (KSC_INNER_CODING_W + 32'(m_o)));
      pad_o = inner_i >= 3'(INNER_RICE2);
    end else if (coding_i == 3'(CODING_RAW)) begin
      // A RAW slice is the whole event word, zeros above n
      bits_o = BitsW'(KSC_WORD_W);
      stream_o = StreamW'(events_i);
      pad_o = 1'b0;
    end else begin
      bits_o = alone_bits[coding_i];
      for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
        stream_o[b] = alone_stream[b] && (BitsW'(b) < alone_bits[coding_i]);
      end
      pad_o = coding_i >= 3'(CODING_RICE2);
    end
  end

endmodule
