// Proof harness of the reference store, cut free under reconstruction's input rules
`include "ksc_assert.svh"

module ksc_formal_ref
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            init_i,
    input logic                                            strobe_i,
    input logic [         KSC_ROUND_W-1:0]                 round_i,
    input logic                                            clear_i,
    input logic                                            capture_start_i,
    input logic [         KSC_PATCH_W-1:0]                 capture_patch_i,
    input logic [         KSC_ROUND_W-1:0]                 capture_round_i,
    input logic [          KSC_DIST_W-1:0]                 capture_distance_i,
    input logic [               LANES-1:0]                 capture_index_valid_i,
    input logic [               LANES-1:0][KSC_STAB_W-1:0] capture_index_i,
    input logic                                            capture_end_i,
    input logic                                            capture_word_valid_i,
    input logic                                            capture_word_first_i,
    input logic                                            capture_word_last_i,
    input logic [          KSC_WORD_W-1:0]                 capture_word_i,
    input logic [         KSC_PATCH_W-1:0]                 lookup_patch_i,
    input logic [    KSC_ROUND_SLOT_W-1:0]                 lookup_slot_i,
    input logic                                            read_i,
    input logic [KSC_RECON_REF_ADDR_W-1:0]                 read_address_next_i,
    input logic [    KSC_ROUND_SLOT_W-1:0]                 track_slot_i,
    input logic [         KSC_PATCH_W-1:0]                 track_patch_i,
    input logic [          KSC_BEAT_W-1:0]                 track_word_i
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned Words = KSC_MAX_BEATS;
  localparam int unsigned BitmapBits = Words * KSC_WORD_W;
  localparam int unsigned AddrW = KSC_RECON_REF_ADDR_W;
  localparam int unsigned SlotW = KSC_ROUND_SLOT_W;

  typedef enum logic [1:0] {
    ENTRY_IDLE = 2'd0,
    ENTRY_FILL = 2'd1,
    ENTRY_FULL = 2'd2
  } entry_state_e;

  // One capture on its way into the store, with the tracked word only
  typedef struct packed {
    entry_state_e           state;
    logic                   words_kind;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_DIST_W-1:0]  distance;
    logic [KSC_COUNT_W-1:0] count;
    logic [Words-1:0]       mask;
    logic [KSC_WORD_W-1:0]  word;
    logic                   lost;
    logic [KSC_BEAT_W-1:0]  words;
    logic                   any_index;
    logic [KSC_STAB_W-1:0]  last_index;
  } entry_t;

  // The latest write to the tracked row
  typedef struct packed {
    logic                   valid;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_DIST_W-1:0]  distance;
    logic [KSC_COUNT_W-1:0] count;
    logic [Words-1:0]       mask;
    logic [KSC_WORD_W-1:0]  word;
  } shadow_t;

  function automatic logic [KSC_COUNT_W-1:0] word_events(input logic [KSC_WORD_W-1:0] word);
    logic [6:0] total;
    total = '0;
    for (int b = 0; b < KSC_WORD_W; b++) begin
      total = total + 7'(word[b]);
    end
    return KSC_COUNT_W'(total);
  endfunction

  logic first;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o(first)
  );

  logic [SlotW-1:0] track_slot;
  logic [KSC_PATCH_W-1:0] track_patch;
  logic [KSC_BEAT_W-1:0] track_word_raw;
  logic [KSC_BEAT_W-1:0] track_word;
  logic [AddrW-1:0] track_address;

  ksc_formal_choice #(
      .WIDTH(SlotW + KSC_PATCH_W + KSC_BEAT_W)
  ) u_track (
      .clk_i  (clk_i),
      .take_i (first),
      .value_i({track_slot_i, track_patch_i, track_word_i}),
      .value_o({track_slot, track_patch, track_word_raw})
  );

  // A word number past the bitmap stands for the last word
  assign track_word = (track_word_raw < KSC_BEAT_W'(Words)) ? track_word_raw :
      KSC_BEAT_W'(Words - 1);
  assign track_address = ksc_recon_ref_address(track_slot, track_patch, track_word);

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------

  logic capture_ready;
  logic patch_settled;
  logic lookup_bypass;
  ksc_recon_ref_tag_t lookup_tag;
  logic [KSC_WORD_W-1:0] read_data;

  ksc_rx_recon_ref #(
      .LANES(LANES)
  ) u_ref (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .strobe_i             (strobe_i),
      .round_i              (round_i),
      .clear_i              (clear_i),
      .capture_start_i      (capture_start_i),
      .capture_patch_i      (capture_patch_i),
      .capture_round_i      (capture_round_i),
      .capture_distance_i   (capture_distance_i),
      .capture_index_valid_i(capture_index_valid_i),
      .capture_index_i      (capture_index_i),
      .capture_end_i        (capture_end_i),
      .capture_word_valid_i (capture_word_valid_i),
      .capture_word_first_i (capture_word_first_i),
      .capture_word_last_i  (capture_word_last_i),
      .capture_word_i       (capture_word_i),
      .capture_ready_o      (capture_ready),
      .settled_o            (),
      .patch_settled_o      (patch_settled),
      .lookup_patch_i       (lookup_patch_i),
      .lookup_slot_i        (lookup_slot_i),
      .lookup_tag_o         (lookup_tag),
      .lookup_bypass_o      (lookup_bypass),
      .read_i               (read_i),
      .read_address_next_i  (read_address_next_i),
      .read_data_o          (read_data)
  );

  // ---------------------------------------------------------------------------
  // Captures in flight
  // ---------------------------------------------------------------------------

  entry_t [Buffers-1:0] entry_q;
  entry_t [Buffers-1:0] entry_next;
  logic next_q;
  logic fill_q;
  logic drain_q;
  logic start;
  logic word_start;
  logic commit;
  entry_t head;
  logic head_lost;
  logic filling;
  logic filling_words;
  logic [LANES-1:0] index_rising;
  logic [KSC_WORD_W-1:0] index_word;
  logic [Words-1:0] index_mask;
  logic [KSC_COUNT_W-1:0] index_count;
  logic [KSC_STAB_W-1:0] index_last;

  // A capture in flight loses its events when its slot is cleared after its
  // start. A strobe in the start cycle is of the capture's own round, by the
  // window rule, so it clears the slot before the capture.
  function automatic logic slot_cleared(input logic [KSC_ROUND_W-1:0] round);
    return clear_i || (strobe_i && (round_i[SlotW-1:0] == round[SlotW-1:0]));
  endfunction

  assign word_start = capture_word_valid_i && capture_word_first_i;
  assign start = capture_start_i || word_start;
  assign filling = entry_q[fill_q].state == ENTRY_FILL;
  assign filling_words = filling && entry_q[fill_q].words_kind;

  // The tag is set when the store's drain writes the last word of the oldest
  // capture, so we take the cycle from the store and check the rest
  assign commit = u_ref.drain_done;
  assign head = entry_q[drain_q];
  assign head_lost = head.lost || slot_cleared(head.round);

  // Indices of this cycle, each above the one before it in its capture
  always_comb begin
    index_rising = '1;
    index_word   = '0;
    index_mask   = '0;
    index_count  = '0;
    index_last   = entry_q[fill_q].last_index;
    for (int lane = 0; lane < LANES; lane++) begin
      if (capture_index_valid_i[lane]) begin
        if ((entry_q[fill_q].any_index || (index_count != '0)) &&
            (capture_index_i[lane] <= index_last)) begin
          index_rising[lane] = 1'b0;
        end
        index_last = capture_index_i[lane];
        index_count = index_count + 1'b1;
        index_mask[capture_index_i[lane][KSC_STAB_W-1-:KSC_BEAT_W]] = 1'b1;
        if (capture_index_i[lane][KSC_STAB_W-1-:KSC_BEAT_W] == track_word) begin
          index_word[capture_index_i[lane][5:0]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    entry_next = entry_q;

    for (int b = 0; b < Buffers; b++) begin
      if (entry_q[b].state != ENTRY_IDLE) begin
        entry_next[b].lost = entry_q[b].lost || slot_cleared(entry_q[b].round);
      end
    end

    if (commit) begin
      entry_next[drain_q].state = ENTRY_IDLE;
    end

    // Indices and the end belong to the index capture that is filling
    if (filling && !entry_q[fill_q].words_kind && !capture_word_valid_i) begin
      entry_next[fill_q].word  = entry_q[fill_q].word | index_word;
      entry_next[fill_q].mask  = entry_q[fill_q].mask | index_mask;
      entry_next[fill_q].count = entry_q[fill_q].count + index_count;
      if (index_count != '0) begin
        entry_next[fill_q].any_index  = 1'b1;
        entry_next[fill_q].last_index = index_last;
      end
      if (capture_end_i) begin
        entry_next[fill_q].state = ENTRY_FULL;
      end
    end

    if (start) begin
      entry_next[next_q] = '0;
      entry_next[next_q].state = ENTRY_FILL;
      entry_next[next_q].words_kind = word_start;
      entry_next[next_q].patch = capture_patch_i;
      entry_next[next_q].round = capture_round_i;
      entry_next[next_q].distance = capture_distance_i;
      entry_next[next_q].lost = clear_i;
    end

    if (capture_word_valid_i) begin
      automatic logic target = capture_word_first_i ? next_q : fill_q;
      automatic logic [KSC_BEAT_W-1:0] at = capture_word_first_i ? '0 : entry_q[fill_q].words;
      if (at == track_word) begin
        entry_next[target].word = capture_word_i;
      end
      entry_next[target].mask[at] = capture_word_i != '0;
      entry_next[target].count = entry_next[target].count + word_events(capture_word_i);
      entry_next[target].words = at + 1'b1;
      if (capture_word_last_i) begin
        entry_next[target].state = ENTRY_FULL;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      next_q  <= 1'b0;
      fill_q  <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      entry_q <= entry_next;
      if (start) begin
        next_q <= !next_q;
        fill_q <= next_q;
      end
      if (commit) begin
        drain_q <= !drain_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latest write to the tracked row
  // ---------------------------------------------------------------------------

  shadow_t shadow_q;
  shadow_t shadow_next;
  shadow_t written;
  shadow_t shown;
  logic head_in_row;
  logic row_cleared;
  logic row_written;
  logic row_busy;
  logic row_busy_q;
  logic row_cleared_q;

  assign head_in_row = (head.round[SlotW-1:0] == track_slot) && (head.patch == track_patch);
  assign row_cleared = clear_i || (strobe_i && (round_i[SlotW-1:0] == track_slot));
  assign row_written = commit && head_in_row;

  always_comb begin
    written.valid = !head_lost;
    written.round = head.round;
    written.distance = head.distance;
    written.count = head.count;
    written.mask = head.mask;
    written.word = head.word;
  end

  // A lookup sees a tag set in its cycle, and a clear from the next cycle on
  assign shown = (row_written && !row_cleared) ? written : shadow_q;

  always_comb begin
    shadow_next = shadow_q;
    if (row_cleared) begin
      shadow_next.valid = 1'b0;
    end else if (row_written) begin
      shadow_next = written;
    end
  end

  always_comb begin
    row_busy = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if ((entry_q[b].state != ENTRY_IDLE) && (entry_q[b].patch == track_patch) &&
          (entry_q[b].round[SlotW-1:0] == track_slot)) begin
        row_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      row_busy_q <= 1'b0;
      row_cleared_q <= 1'b0;
    end else begin
      shadow_q <= shadow_next;
      row_busy_q <= row_busy;
      row_cleared_q <= row_cleared;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic [AddrW-1:0] read_address_q;
  logic read_q;
  logic expect_q;
  logic [KSC_WORD_W-1:0] expect_word_q;
  logic [KSC_WORD_W-1:0] read_data_q;
  logic read_tracked;
  logic read_allowed;

  assign read_tracked = read_i && (read_address_q == track_address);
  assign read_allowed = !row_busy && !row_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_address_q <= '0;
      read_q <= 1'b0;
      expect_q <= 1'b0;
      expect_word_q <= '0;
      read_data_q <= '0;
    end else begin
      read_address_q <= read_address_next_i;
      read_q <= read_i;
      expect_q <= read_tracked && shadow_q.valid && shadow_q.mask[track_word];
      expect_word_q <= shadow_q.word;
      read_data_q <= read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------

  logic [KSC_ROUND_W-1:0] round_last_q;
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_last_q <= '0;
      running_q <= 1'b0;
    end else begin
      round_last_q <= round_i;
      running_q <= 1'b1;
    end
  end

  logic rule_clear_at_strobe;
  logic rule_round_steps;
  logic rule_in_window;
  logic rule_start_when_ready;
  logic rule_one_kind;
  logic rule_start_after_fill;
  logic rule_indices_while_filling;
  logic rule_indices_rising;
  logic rule_indices_in_bitmap;
  logic rule_words_while_filling;
  logic rule_address_in_range;
  logic rule_read_settled;

  // A counter write takes effect at a strobe
  assign rule_clear_at_strobe = !clear_i || strobe_i;
  // The round number moves only at a strobe, by one unless the counter was written
  assign rule_round_steps = !running_q ||
      (strobe_i ? (clear_i || (round_i == round_last_q + 1'b1)) : (round_i == round_last_q));
  // A segment is captured only for the current round or the three before it
  assign rule_in_window = !start || ((round_i - capture_round_i) <= KSC_ROUND_W'(3));
  assign rule_start_when_ready = !start || capture_ready;
  assign rule_one_kind = !(capture_start_i && capture_word_valid_i);
  // The decoder starts a segment when idle or in the cycle it ends the last,
  // and a bitmap segment's words come only while the decoder is idle
  assign rule_start_after_fill = (!capture_start_i || !filling ||
      (!entry_q[fill_q].words_kind && capture_end_i)) && (!word_start || !filling);
  assign rule_indices_while_filling = ((capture_index_valid_i == '0) && !capture_end_i) ||
      (filling && !entry_q[fill_q].words_kind && !capture_word_valid_i);
  // The decoder hands on a segment's indices in ascending order
  assign rule_indices_rising = index_rising == '1;
  assign rule_indices_in_bitmap = (capture_index_valid_i == '0) ||
      (index_last < KSC_STAB_W'(BitmapBits));
  assign rule_words_while_filling = !capture_word_valid_i || capture_word_first_i ||
      (filling_words && (entry_q[fill_q].words < KSC_BEAT_W'(Words)));
  assign rule_address_in_range = {1'b0, read_address_next_i} < (AddrW + 1)'(KSC_REF_WORDS);
  // The PAIR engine reads a row only once the lookup found nothing on its way
  // into it, which is two cycles after its tag was set at the earliest
  assign rule_read_settled = !read_tracked || read_allowed;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic lookup_tracked;
  logic tag_exact;
  logic slot_cleared_shown;
  logic read_exact;
  logic read_held;
  logic patch_settled_exact;
  logic bypass_exact;
  logic patch_busy;
  logic other_busy;

  assign lookup_tracked = (lookup_slot_i == track_slot) && (lookup_patch_i == track_patch);

  // TagExact: a lookup of the row shows the latest write since the slot was
  // cleared, or no reference
  assign tag_exact = !lookup_tracked || ((lookup_tag.valid == shown.valid) && (!shown.valid ||
      ((lookup_tag.round == shown.round) && (lookup_tag.distance == shown.distance) &&
      (lookup_tag.count == shown.count) && (lookup_tag.mask == shown.mask))));

  // SlotCleared: after the strobe of its slot or a counter write the row has no
  // reference, unless a capture sets its tag in this very cycle
  assign slot_cleared_shown = !(lookup_tracked && row_cleared_q && !row_written) ||
      !lookup_tag.valid;

  // ReadExact: a word of the row's mask reads as the latest write gave it, from
  // the address given a cycle ahead; ReadHeld: data holds until the next read
  assign read_exact = !expect_q || (read_data == expect_word_q);
  assign read_held = read_q || (read_data == read_data_q);

  always_comb begin
    patch_busy = 1'b0;
    other_busy = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if ((entry_q[b].state != ENTRY_IDLE) && (entry_q[b].patch == lookup_patch_i)) begin
        patch_busy = 1'b1;
        if (1'(b) != drain_q) begin
          other_busy = 1'b1;
        end
      end
    end
  end

  // PatchSettled and Bypass: nothing on its way into the store for the patch,
  // or only the capture whose tag is set in this cycle
  assign patch_settled_exact = patch_settled == !patch_busy;
  assign bypass_exact = lookup_bypass == (commit && (head.patch == lookup_patch_i) && !other_busy);

  // TagRecent: a reference that a lookup shows is at most four rounds old,
  // and four only in the cycle of the strobe that clears it
  logic tag_recent;

  assign tag_recent = !(lookup_tracked && lookup_tag.valid && !clear_i) ||
      ((round_i - lookup_tag.round) <= KSC_ROUND_W'(4));

  // DrainInTime: the oldest capture, once full, has its tag set within one
  // cycle per word with an event (one cycle without events)
  logic [KSC_BEAT_W-1:0] head_wait_q;
  logic [KSC_BEAT_W-1:0] head_words;
  logic drain_in_time;

  always_comb begin
    head_words = '0;
    for (int w = 0; w < Words; w++) begin
      head_words = head_words + KSC_BEAT_W'(head.mask[w]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else if (commit || (head.state != ENTRY_FULL)) begin
      head_wait_q <= '0;
    end else begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  assign drain_in_time = (!commit || (head.state == ENTRY_FULL)) &&
      ((head.state != ENTRY_FULL) || (head_wait_q == '0) || (head_wait_q < head_words));

  // ---------------------------------------------------------------------------
  // Invariants of the induction, on the store's registers by name
  // ---------------------------------------------------------------------------

  // The drain has written the lowest words of the mask, one per cycle
  logic drain_order;

  always_comb begin
    automatic logic [KSC_BEAT_W-1:0] rank = '0;
    automatic logic [Words-1:0] done = '0;
    for (int w = 0; w < Words; w++) begin
      if (head.mask[w]) begin
        done[w] = rank < head_wait_q;
        rank = rank + 1'b1;
      end
    end
    drain_order = (head.state == ENTRY_FULL) ? (u_ref.written_q[drain_q] == done) :
        (head_wait_q == '0);
  end

  logic pointers_match;
  logic entries_match;
  logic tag_matches;
  logic word_stored;
  logic address_matches;
  logic shadow_shape;
  logic pending;
  logic [KSC_WORD_W-1:0] stored;
  ksc_recon_ref_tag_t row_tag;

  // The oldest capture is at the drain pointer, the next one is taken at the
  // drain pointer only while both are busy, and only the newest can fill
  assign pointers_match = (u_ref.next_q == next_q) && (u_ref.fill_q == fill_q) &&
      (u_ref.drain_q == drain_q) &&
      ((entry_q[drain_q].state != ENTRY_IDLE) || (entry_q[!drain_q].state == ENTRY_IDLE)) &&
      ((next_q == drain_q) == ((entry_q[drain_q].state == ENTRY_IDLE) ||
      (entry_q[!drain_q].state != ENTRY_IDLE))) &&
      ((entry_q[!fill_q].state != ENTRY_FILL)) &&
      ((fill_q != next_q) ||
      ((entry_q[0].state == ENTRY_IDLE) && (entry_q[1].state == ENTRY_IDLE)));

  always_comb begin
    entries_match = 1'b1;
    for (int b = 0; b < Buffers; b++) begin
      if ((2'(u_ref.state_q[b]) != 2'(entry_q[b].state)) ||
          (entry_q[b].state == entry_state_e'(2'd3))) begin
        entries_match = 1'b0;
      end
      if (u_ref.written_q[b] & ~u_ref.nonzero_q[b]) begin
        entries_match = 1'b0;
      end
      if ((u_ref.written_q[b] != '0) &&
          !((entry_q[b].state == ENTRY_FULL) && (1'(b) == drain_q))) begin
        entries_match = 1'b0;
      end
      if (entry_q[b].state != ENTRY_IDLE) begin
        if ((u_ref.patch_q[b] != entry_q[b].patch) || (u_ref.round_q[b] != entry_q[b].round) ||
            (u_ref.distance_q[b] != entry_q[b].distance) ||
            (u_ref.count_q[b] != entry_q[b].count) ||
            (u_ref.nonzero_q[b] != entry_q[b].mask) || (u_ref.cancel_q[b] != entry_q[b].lost) ||
            (u_ref.base_q[b] != ksc_recon_ref_address(
                entry_q[b].round[SlotW-1:0], entry_q[b].patch, '0
            )) || (u_ref.bits_q[b][track_word*KSC_WORD_W+:KSC_WORD_W] != entry_q[b].word) ||
                (entry_q[b].mask[track_word] != (entry_q[b].word != '0))) begin
          entries_match = 1'b0;
        end
        if (entry_q[b].words_kind && (u_ref.word_q[b] != entry_q[b].words)) begin
          entries_match = 1'b0;
        end
        if (entry_q[b].words_kind && (entry_q[b].words > KSC_BEAT_W'(Words))) begin
          entries_match = 1'b0;
        end
        if (!entry_q[b].words_kind && entry_q[b].any_index &&
            (entry_q[b].last_index >= KSC_STAB_W'(BitmapBits))) begin
          entries_match = 1'b0;
        end
        // A capture that is not cancelled is of one of the last four rounds
        if (running_q && !entry_q[b].lost &&
            ((round_last_q - entry_q[b].round) > KSC_ROUND_W'(3))) begin
          entries_match = 1'b0;
        end
        // A capture cancelled by a clear of its row leaves the row without a reference
        if (entry_q[b].lost && (entry_q[b].patch == track_patch) &&
            (entry_q[b].round[SlotW-1:0] == track_slot) && shadow_q.valid) begin
          entries_match = 1'b0;
        end
      end
    end
  end

  // A clear that cancels the newer of two captures of one slot cancels the
  // older one too
  logic lost_in_order;

  assign lost_in_order = (entry_q[0].state == ENTRY_IDLE) || (entry_q[1].state == ENTRY_IDLE) ||
      (entry_q[0].round[SlotW-1:0] != entry_q[1].round[SlotW-1:0]) || !entry_q[!drain_q].lost ||
      entry_q[drain_q].lost;

  assign row_tag = u_ref.tags_q[track_slot][track_patch];
  assign tag_matches = (row_tag.valid == shadow_q.valid) && (!shadow_q.valid ||
      ((row_tag.round == shadow_q.round) && (row_tag.distance == shadow_q.distance) &&
      (row_tag.count == shadow_q.count) && (row_tag.mask == shadow_q.mask)));
  assign shadow_shape = !shadow_q.valid || ((shadow_q.round[SlotW-1:0] == track_slot) &&
      (shadow_q.mask[track_word] == (shadow_q.word != '0)) &&
      (!running_q || ((round_last_q - shadow_q.round) <= KSC_ROUND_W'(3))));

  // The tracked word as the RAM will hold it once the write register is out
  assign pending = u_ref.write_q && (u_ref.write_addr_q == track_address);
  assign stored = pending ? u_ref.write_data_q : u_ref.u_ram.gen_array.words_q[track_address];

  always_comb begin
    if ((head.state == ENTRY_FULL) && head_in_row && u_ref.written_q[drain_q][track_word]) begin
      word_stored = stored == head.word;
    end else begin
      word_stored = !shadow_q.valid || !shadow_q.mask[track_word] || (stored == shadow_q.word);
    end
  end

  // A write of the tracked word on its way to the RAM comes from a capture
  // that was busy with the row in the cycle before
  assign address_matches = (u_ref.read_address_q == read_address_q) && (!pending || row_busy_q) &&
      lost_in_order;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      ClearAtStrobe : assume (rule_clear_at_strobe);
      RoundSteps : assume (rule_round_steps);
      InWindow : assume (rule_in_window);
      StartWhenReady : assume (rule_start_when_ready);
      OneCaptureKind : assume (rule_one_kind);
      StartAfterFill : assume (rule_start_after_fill);
      IndicesWhileFilling : assume (rule_indices_while_filling);
      IndicesRising : assume (rule_indices_rising);
      IndicesInBitmap : assume (rule_indices_in_bitmap);
      WordsWhileFilling : assume (rule_words_while_filling);
      AddressInRange : assume (rule_address_in_range);
      ReadSettled : assume (rule_read_settled);
    end
  end

  TagExact :
  assert property (@(posedge clk_i) !rst_ni || tag_exact);
  SlotCleared :
  assert property (@(posedge clk_i) !rst_ni || slot_cleared_shown);
  ReadExact :
  assert property (@(posedge clk_i) !rst_ni || read_exact);
  ReadHeld :
  assert property (@(posedge clk_i) !rst_ni || !running_q || read_held);
  PatchSettledExact :
  assert property (@(posedge clk_i) !rst_ni || patch_settled_exact);
  BypassExact :
  assert property (@(posedge clk_i) !rst_ni || bypass_exact);
  TagRecent :
  assert property (@(posedge clk_i) !rst_ni || tag_recent);
  PointersMatch :
  assert property (@(posedge clk_i) !rst_ni || pointers_match);
  EntriesMatch :
  assert property (@(posedge clk_i) !rst_ni || entries_match);
  TagMatches :
  assert property (@(posedge clk_i) !rst_ni || tag_matches);
  ShadowShape :
  assert property (@(posedge clk_i) !rst_ni || shadow_shape);
  WordStored :
  assert property (@(posedge clk_i) !rst_ni || word_stored);
  AddressMatches :
  assert property (@(posedge clk_i) !rst_ni || address_matches);
  DrainInTime :
  assert property (@(posedge clk_i) !rst_ni || drain_in_time);
  DrainOrder :
  assert property (@(posedge clk_i) !rst_ni || drain_order);
`else
  `KSC_ASSUME(ClearAtStrobe, rule_clear_at_strobe)
  `KSC_ASSUME(RoundSteps, rule_round_steps)
  `KSC_ASSUME(InWindow, rule_in_window)
  `KSC_ASSUME(StartWhenReady, rule_start_when_ready)
  `KSC_ASSUME(OneCaptureKind, rule_one_kind)
  `KSC_ASSUME(StartAfterFill, rule_start_after_fill)
  `KSC_ASSUME(IndicesWhileFilling, rule_indices_while_filling)
  `KSC_ASSUME(IndicesRising, rule_indices_rising)
  `KSC_ASSUME(IndicesInBitmap, rule_indices_in_bitmap)
  `KSC_ASSUME(WordsWhileFilling, rule_words_while_filling)
  `KSC_ASSUME(AddressInRange, rule_address_in_range)
  `KSC_ASSUME(ReadSettled, rule_read_settled)
  `KSC_ASSERT(TagExact, tag_exact)
  `KSC_ASSERT(SlotCleared, slot_cleared_shown)
  `KSC_ASSERT(ReadExact, read_exact)
  `KSC_ASSERT(ReadHeld, $past(read_i) || $stable(read_data))
  `KSC_ASSERT(PatchSettledExact, patch_settled_exact)
  `KSC_ASSERT(BypassExact, bypass_exact)
  `KSC_ASSERT(TagRecent, tag_recent)
  `KSC_ASSERT(PointersMatch, pointers_match)
  `KSC_ASSERT(EntriesMatch, entries_match)
  `KSC_ASSERT(TagMatches, tag_matches)
  `KSC_ASSERT(ShadowShape, shadow_shape)
  `KSC_ASSERT(WordStored, word_stored)
  `KSC_ASSERT(AddressMatches, address_matches)
  `KSC_ASSERT(DrainInTime, drain_in_time)
  `KSC_ASSERT(DrainOrder, drain_order)
  `KSC_COVER(ReadAfterBypass, read_tracked && expect_q && $past(lookup_bypass && lookup_tracked, 2))
`endif

  logic unused;

  assign unused = ^{init_i, read_held};

endmodule
