// Sequence window, round extension and NAK decision of one link. Every segment
// end is decided in the cycle it arrives: E and the 64 entries below it are
// read and written in that cycle, so back-to-back ends need no bypass. A CRC-32
// failure ahead of E only leaves its number and round as a hint, which turns
// that number pending instead of missing when a later gap covers it, and then
// holds its NAK back unless the retry still fits before the round's cut-off.
// A held NAK becomes a NAK_REPORT, which leaves after every waiting NAK.
`include "ksc_assert.svh"

module ksc_rx_segment_window
  import ksc_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      enable_i,
    input  logic                                                      restart_i,
    // Segment ends
    input  logic                                                      end_valid_i,
    input  ksc_seg_header_t                                           end_header_i,
    input  logic                                                      end_crc_ok_i,
    input  logic                                                      end_search_i,
    input  logic                                                      end_fits_i,
    input  logic             [                  3:0]                  end_words_i,
    input  logic             [      KSC_COUNT_W-1:0]                  end_raw_count_i,
    input  logic             [       KSC_WORD_W-1:0]                  end_payload_i,
    // Timebase
    input  logic             [      KSC_ROUND_W-1:0]                  round_i,
    input  logic             [      KSC_ROUND_W-1:0]                  round_index_i,
    input  logic                                                      round_valid_i,
    input  logic             [  KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round_i,
    input  logic             [  KSC_OPEN_ROUNDS-1:0]                  slot_filled_i,
    input  logic             [  KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due_i,
    input  logic             [  KSC_OPEN_ROUNDS-1:0]                  slot_valid_i,
    input  logic             [      KSC_CYCLE_W-1:0]                  cycle_i,
    input  logic             [                 15:0]                  retry_budget_i,
    // Window state for the header search
    output logic             [        KSC_SEQ_W-1:0]                  expected_o,
    output logic             [   KSC_SEQ_WINDOW-1:0]                  wanted_o,
    // Descriptors to the segment buffer
    output logic                                                      push_valid_o,
    output logic                                                      push_deliver_o,
    output ksc_rx_seg_desc_t                                          push_desc_o,
    output logic             [                  3:0]                  push_words_o,
    // NAKs
    output logic                                                      nak_valid_o,
    input  logic                                                      nak_ready_i,
    output logic             [        KSC_SEQ_W-1:0]                  nak_seq_o,
    output logic                                                      nak_report_o,
    // CONTROL payloads
    output logic                                                      ack_valid_o,
    output logic             [        KSC_TAG_W-1:0]                  ack_tag_o,
    output logic             [                  7:0]                  ack_status_o,
    output logic                                                      txstat_valid_o,
    output logic             [       KSC_WORD_W-1:0]                  txstat_o,
    // Events
    output logic             [KSC_LINK_COUNTERS-1:0]                  count_o,
    output logic                                                      numbering_o
);

  localparam int unsigned Window = KSC_SEQ_WINDOW;
  localparam int unsigned SlotW = $clog2(Window);
  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned RsW = KSC_ROUND_SLOT_W;
  localparam logic [KSC_CYCLE_W-1:0] Cutoff = KSC_CYCLE_W'(KSC_CUTOFF_CYCLES);

  typedef enum logic [1:0] {
    EntryReceived = 2'd0,
    EntryPending  = 2'd1,
    EntryMissing  = 2'd2
  } entry_state_e;

  entry_state_e [Window-1:0] entry_q;
  entry_state_e [Window-1:0] entry_d;
  logic [Window-1:0] nak_request_q;
  logic [Window-1:0] nak_request_d;
  logic [Window-1:0] report_request_q;
  logic [Window-1:0] report_request_d;
  logic [KSC_SEQ_W-1:0] expected_q;
  logic [KSC_SEQ_W-1:0] expected_d;
  logic restart_pending_q;
  logic restart_pending_d;

  // ---------------------------------------------------------------------------
  // Segment classification
  // ---------------------------------------------------------------------------

  ksc_seg_header_t header;
  logic [KSC_SEQ_W-1:0] distance;
  logic ahead;
  logic [SlotW-1:0] slot;
  entry_state_e slot_entry;
  logic [Window-1:0] gap_mask;

  assign header = end_header_i;
  assign distance = header.seq - expected_q;
  assign ahead = !distance[KSC_SEQ_W-1];
  assign slot = header.seq[SlotW-1:0];
  assign slot_entry = entry_q[slot];

  // Numbers E up to the segment's number, exclusive, as window slots. Both
  // bounds are decoded to thermometers, so no slot needs a subtraction.
  logic [Window-1:0] from_expected;
  logic [Window-1:0] below_seq;
  logic gap_wraps;

  assign from_expected = {Window{1'b1}} << expected_q[SlotW-1:0];
  assign below_seq = ~({Window{1'b1}} << slot);

  assign gap_wraps = (slot < expected_q[SlotW-1:0]);
  assign gap_mask = !ahead ? '0 :
      gap_wraps ? (from_expected | below_seq) : (from_expected & below_seq);

  // Round extension. The header's 4 bits are matched against the numbers of
  // the open rounds, youngest first, so after a ROUND write that repeats a
  // number the older round gets no further segments. The order by age only
  // needs the low bits of the current index, which are a register.
  logic [Rounds-1:0] round_match;
  logic [RsW-1:0] match_back;
  logic [RsW-1:0] match_slot;
  logic [KSC_ROUND_TAG_W-1:0] round_ahead;
  logic [KSC_ROUND_W-1:0] full_round;
  logic [KSC_ROUND_W-1:0] full_index;
  logic round_ok;
  logic round_numbering;

  for (genvar back = 0; back < Rounds; back++) begin : gen_round_match
    logic [RsW-1:0] match_at;

    assign match_at = round_index_i[RsW-1:0] - RsW'(back);
    assign round_match[back] = slot_filled_i[match_at] &&
        (slot_round_i[match_at][KSC_ROUND_TAG_W-1:0] == header.round);
  end

  always_comb begin
    match_back = '0;
    for (int back = Rounds - 1; back >= 0; back--) begin
      if (round_match[back]) begin
        match_back = RsW'(back);
      end
    end
  end

  assign match_slot = round_index_i[RsW-1:0] - match_back;
  assign full_round = slot_round_i[match_slot];
  assign full_index = round_index_i - KSC_ROUND_W'(match_back);
  assign round_ahead = header.round - round_i[KSC_ROUND_TAG_W-1:0];
  assign round_ok = round_valid_i && (round_match != '0);
  assign round_numbering = !round_valid_i ||
      ((round_ahead >= 4'd1) && (round_ahead <= 4'd3));

  // Hint of the last CRC-32 failure ahead of E
  logic hint_valid_q;
  logic hint_valid_d;
  logic [KSC_SEQ_W-1:0] hint_seq_q;
  logic [KSC_SEQ_W-1:0] hint_seq_d;
  logic [KSC_ROUND_W-1:0] hint_index_q;
  logic [KSC_ROUND_W-1:0] hint_index_d;
  logic hint_timed_q;
  logic hint_timed_d;
  logic [KSC_SEQ_W-1:0] hint_offset;
  logic hint_live;
  logic [KSC_ROUND_W-1:0] hint_age;
  logic [KSC_ROUND_SLOT_W-1:0] hint_slot;
  logic [KSC_CYCLE_W-1:0] hint_slack;
  logic hint_budget_ok;

  assign hint_offset = hint_seq_q - expected_q;
  assign hint_live = hint_valid_q && !hint_offset[KSC_SEQ_W-1];

  // The retry must fit: now + RETRY_BUDGET <= T(r) - C, with r still open
  assign hint_age = round_index_i - hint_index_q;
  assign hint_slot = hint_index_q[KSC_ROUND_SLOT_W-1:0];
  assign hint_slack = due_i[hint_slot] - Cutoff - cycle_i - KSC_CYCLE_W'(retry_budget_i);
  assign hint_budget_ok = hint_timed_q && round_valid_i && (hint_age <= KSC_ROUND_W'(3)) &&
      slot_valid_i[hint_slot] && !hint_slack[KSC_CYCLE_W-1];

  // Release record of a segment that passed
  ksc_release_rec_e good_status;

  always_comb begin
    unique case (header.kind)
      SEG_DATA: good_status = header.reset ? REC_DATA_RESET : REC_DATA;
      SEG_ERASURE: begin
        unique case (header.coding)
          3'(ERASE_CAUSE_READOUT): good_status = REC_READOUT;
          3'(ERASE_CAUSE_INCOMPLETE): good_status = REC_INCOMPLETE;
          default: good_status = REC_HISTORY;
        endcase
      end
      default:  good_status = REC_DROPPED;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Window rules
  // ---------------------------------------------------------------------------

  logic mark_gap;
  logic clear_window;
  logic set_slot;
  entry_state_e slot_value;
  logic move_expected;
  logic [KSC_SEQ_W-1:0] new_expected;
  logic [KSC_SEQ_W-1:0] moved;
  logic take_hint;
  logic hint_in_gap;
  logic deliver;
  logic corrupted;
  logic delivered;
  logic [KSC_LINK_COUNTERS-1:0] events;

  always_comb begin
    mark_gap = 1'b0;
    clear_window = 1'b0;
    set_slot = 1'b0;
    slot_value = EntryReceived;
    move_expected = 1'b0;
    new_expected = header.seq + 1'b1;
    take_hint = 1'b0;
    deliver = 1'b0;
    corrupted = 1'b0;
    restart_pending_d = restart_pending_q || restart_i;
    events = '0;

    if (end_valid_i) begin
      if (end_crc_ok_i) begin
        events[LCNT_SEGMENTS] = 1'b1;
        if (header.kind == SEG_CONTROL) begin
          // Taken against the old E even while a restart is armed
          new_expected = header.seq;
          if (!enable_i || !ahead) begin
            move_expected = 1'b1;
            clear_window  = 1'b1;
          end else if (distance != '0) begin
            move_expected = 1'b1;
            mark_gap = 1'b1;
          end
        end else if (!end_fits_i) begin
          events[LCNT_BUFFER] = 1'b1;
        end else if (restart_pending_q && !header.replay) begin
          // First original after a restart marker
          restart_pending_d = restart_i;
          move_expected = 1'b1;
          clear_window = 1'b1;
          deliver = enable_i;
        end else if (!enable_i) begin
          if (!header.replay) begin
            move_expected = 1'b1;
            clear_window  = 1'b1;
          end
        end else if (ahead) begin
          // Original or replay ahead
          mark_gap = 1'b1;
          set_slot = 1'b1;
          move_expected = 1'b1;
          deliver = 1'b1;
        end else if (!header.replay) begin
          // Original behind, after an outage of a whole window
          move_expected = 1'b1;
          clear_window = 1'b1;
          deliver = 1'b1;
        end else if (slot_entry != EntryReceived) begin
          set_slot = 1'b1;
          deliver  = 1'b1;
        end else begin
          events[LCNT_DUPLICATE] = 1'b1;
        end
      end else if (end_search_i) begin
        // A search candidate that was not confirmed only frees its words. The
        // search itself goes on and was counted once, when it started.
      end else begin
        // Bad CRC-32 after a good header. E never moves and no NAK is sent,
        // because the header may show any number that passes its check.
        events[LCNT_CRC_BAD] = 1'b1;
        if ((header.kind != SEG_CONTROL) && enable_i && !restart_pending_q) begin
          if (ahead) begin
            take_hint = 1'b1;
            deliver   = 1'b1;
            corrupted = 1'b1;
          end else if (slot_entry == EntryMissing) begin
            set_slot = 1'b1;
            slot_value = EntryPending;
            deliver = 1'b1;
            corrupted = 1'b1;
          end
        end
      end
    end

    // Round window
    delivered = deliver && round_ok && end_fits_i;
    if (deliver && !end_fits_i) begin
      events[LCNT_BUFFER] = 1'b1;
    end else if (deliver && !round_ok) begin
      if (round_numbering) begin
        events[LCNT_NUMBERING] = 1'b1;
      end else begin
        events[LCNT_WINDOW] = 1'b1;
      end
    end
    if (delivered && header.replay && !corrupted) begin
      events[LCNT_REPLAY_OK] = 1'b1;
    end
  end

  // Hint update. A move of E drops the hint once E has passed it, and a
  // cleared window drops it as well.
  assign moved = new_expected - expected_q;
  assign hint_in_gap = mark_gap && hint_live && (hint_offset < distance);

  always_comb begin
    hint_valid_d = hint_live;
    hint_seq_d   = hint_seq_q;
    hint_index_d = hint_index_q;
    hint_timed_d = hint_timed_q;
    if (move_expected && (clear_window || (hint_offset < moved))) begin
      hint_valid_d = 1'b0;
    end
    if (take_hint) begin
      hint_valid_d = 1'b1;
      hint_seq_d   = header.seq;
      hint_index_d = full_index;
      hint_timed_d = round_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_valid_q <= 1'b0;
      hint_seq_q   <= '0;
      hint_index_q <= '0;
      hint_timed_q <= 1'b0;
    end else begin
      hint_valid_q <= hint_valid_d;
      hint_seq_q   <= hint_seq_d;
      hint_index_q <= hint_index_d;
      hint_timed_q <= hint_timed_d;
    end
  end

  // ---------------------------------------------------------------------------
  // NAK requests and output register
  // ---------------------------------------------------------------------------

  // Lowest set bit, with a prefix OR in log depth
  function automatic logic [Window-1:0] first_one(input logic [Window-1:0] value);
    logic [Window-1:0] seen;
    seen = value;
    for (int s = 1; s < Window; s = s * 2) begin
      for (int b = Window - 1; b >= s; b--) begin
        seen[b] = seen[b] | seen[b-s];
      end
    end
    return value & ~(seen << 1);
  endfunction

  logic nak_valid_q;
  logic [KSC_SEQ_W-1:0] nak_seq_q;
  logic nak_report_q;
  logic nak_load;
  logic nak_found;
  logic nak_waiting;
  logic [Window-1:0] nak_source;
  logic nak_upper;
  logic [Window-1:0] nak_upper_first;
  logic [Window-1:0] nak_lower_first;
  logic [Window-1:0] nak_pick;
  logic [SlotW-1:0] nak_slot;

  // Oldest number first: slot E mod 64 holds E - 64, so the slots from E mod
  // 64 upwards come before the ones below it. A slot at or above E mod 64
  // holds a number whose top bit differs from E's.
  // NAKs go before reports
  assign nak_waiting = (nak_request_q != '0);
  assign nak_source = nak_waiting ? nak_request_q : report_request_q;

  assign nak_upper_first = first_one(nak_source & from_expected);
  assign nak_lower_first = first_one(nak_source);
  assign nak_upper = ((nak_source & from_expected) != '0);
  assign nak_pick = nak_upper ? nak_upper_first : nak_lower_first;
  assign nak_found = (nak_source != '0);

  always_comb begin
    nak_slot = '0;
    for (int k = 0; k < Window; k++) begin
      nak_slot = nak_slot | (nak_pick[k] ? SlotW'(k) : '0);
    end
  end

  assign nak_load = nak_found && (!nak_valid_q || nak_ready_i);

  always_comb begin
    entry_d = entry_q;
    nak_request_d = nak_request_q;
    report_request_d = report_request_q;
    if (nak_load && nak_waiting) begin
      nak_request_d = nak_request_q & ~nak_pick;
    end
    if (nak_load && !nak_waiting) begin
      report_request_d = report_request_q & ~nak_pick;
    end
    if (clear_window) begin
      entry_d = '{default: EntryReceived};
      nak_request_d = '0;
      report_request_d = '0;
    end
    if (mark_gap) begin
      for (int i = 0; i < Window; i++) begin
        if (gap_mask[i]) begin
          entry_d[i] = EntryMissing;
          nak_request_d[i] = 1'b1;
          report_request_d[i] = 1'b0;
        end
      end
      if (hint_in_gap) begin
        entry_d[hint_seq_q[SlotW-1:0]] = EntryPending;
        nak_request_d[hint_seq_q[SlotW-1:0]] = hint_budget_ok;
        report_request_d[hint_seq_q[SlotW-1:0]] = !hint_budget_ok;
      end
    end

    // A NAK or report still waiting for a number that has now arrived is not
    // sent. A missing entry turned pending keeps the NAK its gap asked for.
    if (set_slot) begin
      entry_d[slot] = slot_value;
      if (slot_value == EntryReceived) begin
        nak_request_d[slot] = 1'b0;
        report_request_d[slot] = 1'b0;
      end
    end
    expected_d = move_expected ? new_expected : expected_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '{default: EntryReceived};
      nak_request_q <= '0;
      report_request_q <= '0;
      expected_q <= '0;
      restart_pending_q <= 1'b0;
      nak_valid_q <= 1'b0;
      nak_seq_q <= '0;
      nak_report_q <= 1'b0;
    end else begin
      entry_q <= entry_d;
      nak_request_q <= nak_request_d;
      report_request_q <= report_request_d;
      expected_q <= expected_d;
      restart_pending_q <= restart_pending_d;
      if (nak_load) begin
        nak_valid_q  <= 1'b1;
        nak_seq_q    <= {expected_q[KSC_SEQ_W-1] ^ nak_upper, nak_slot};
        nak_report_q <= !nak_waiting;
      end else if (nak_ready_i) begin
        nak_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Missing numbers are reported one per cycle
  // ---------------------------------------------------------------------------

  logic [9:0] missing_todo_q;
  logic [9:0] missing_todo_d;
  logic [SlotW-1:0] missing_new;
  logic [10:0] missing_sum;
  logic missing_event;

  assign missing_event = (missing_todo_q != '0);
  assign missing_new = mark_gap ? distance[SlotW-1:0] - SlotW'(hint_in_gap) : '0;
  assign missing_sum = 11'(missing_todo_q) - 11'(missing_event) + 11'(missing_new);
  assign missing_todo_d = missing_sum[10] ? '1 : missing_sum[9:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missing_todo_q <= '0;
    end else begin
      missing_todo_q <= missing_todo_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  ksc_rx_seg_desc_t desc;

  always_comb begin
    desc = '0;
    desc.kind = header.kind;
    desc.coding = header.coding;
    desc.reset = header.reset;
    desc.patch = header.patch;
    desc.distance = header.distance;
    desc.round = full_round;
    desc.round_index = full_index;
    desc.length = corrupted ? '0 : header.length;
    desc.raw_count = end_raw_count_i;
    desc.status = corrupted ? REC_CORRUPTED : good_status;
    desc.seq = header.seq;
  end

  logic ack_valid_q;
  logic txstat_valid_q;
  logic [KSC_WORD_W-1:0] control_payload_q;
  logic [KSC_LINK_COUNTERS-1:0] count_q;
  logic numbering_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      txstat_valid_q <= 1'b0;
      control_payload_q <= '0;
      count_q <= '0;
      numbering_q <= 1'b0;
    end else begin
      ack_valid_q <= end_valid_i && end_crc_ok_i && (header.kind == SEG_CONTROL) &&
          (header.coding == 3'(CONTROL_WRITE_ACK));
      txstat_valid_q <= end_valid_i && end_crc_ok_i && (header.kind == SEG_CONTROL) &&
          (header.coding == 3'(CONTROL_STATUS));
      if (end_valid_i && end_crc_ok_i && (header.kind == SEG_CONTROL)) begin
        control_payload_q <= end_payload_i;
      end
      count_q <= events;
      count_q[LCNT_MISSING] <= missing_event;
      count_q[LCNT_NAK_SENT] <= nak_valid_q && nak_ready_i && !nak_report_q;
      numbering_q <= events[LCNT_NUMBERING];
    end
  end

  logic unused_check;
  assign unused_check = ^{header.check, round_i[KSC_ROUND_W-1:KSC_ROUND_TAG_W]};

  assign expected_o   = expected_q;

  // Numbers behind E whose retransmission is still wanted
  for (genvar i = 0; i < Window; i++) begin : gen_wanted
    assign wanted_o[i] = (entry_q[i] != EntryReceived);

    `KSC_ASSERT(ReportOnlyPending, report_request_q[i] |-> entry_q[i] == EntryPending)
  end
  assign push_valid_o = end_valid_i && (delivered || (end_words_i != '0));
  assign push_deliver_o = delivered;
  assign push_desc_o = desc;
  assign push_words_o = end_words_i;
  assign nak_valid_o = nak_valid_q;
  assign nak_seq_o = nak_seq_q;
  assign nak_report_o = nak_report_q;
  assign ack_valid_o = ack_valid_q;
  assign ack_tag_o = control_payload_q[7:0];
  assign ack_status_o = control_payload_q[23:16];
  assign txstat_valid_o = txstat_valid_q;
  assign txstat_o = control_payload_q;
  assign count_o = count_q;
  assign numbering_o = numbering_q;

  `KSC_ASSERT_KNOWN(EndKnown, end_valid_i)
  `KSC_ASSERT(MatchOnlyOpen, round_match != '0 |-> round_valid_i)
  `KSC_ASSERT(RoundMatchesHeader,
              end_valid_i && round_ok |->
              full_round[KSC_ROUND_TAG_W-1:0] == header.round)
  `KSC_COVER(OlderRoundShadowed, end_valid_i && ($countones(round_match) > 1))
  `KSC_ASSERT(NakHeld, nak_valid_o && !nak_ready_i |=> nak_valid_o && $stable
                       ({nak_seq_o, nak_report_o}))
  `KSC_ASSERT(
      NakBehindExpected,
      nak_load |-> (KSC_SEQ_W'(expected_q - {expected_q[KSC_SEQ_W-1] ^ nak_upper, nak_slot} - 1'b1) < KSC_SEQ_W'(Window)))
  `KSC_ASSERT(NakPickOneHot, nak_found |-> $onehot(nak_pick) && ((nak_pick & nak_source) != '0))
  `KSC_ASSERT(ReportOrNak, (nak_request_q & report_request_q) == '0)
  `KSC_ASSERT(ReportAfterNaks, nak_load && !nak_waiting |-> nak_request_q == '0)
  `KSC_ASSERT(ReceivedNeverPending,
              end_valid_i && !end_crc_ok_i && !ahead && (slot_entry == EntryReceived) |-> !set_slot)
  `KSC_ASSERT(WordsOnlyWhenFits, end_valid_i && (end_words_i != '0) |-> end_fits_i)
  `KSC_ASSERT(DeliverOnlyOnce,
              set_slot && (slot_value == EntryReceived) && !ahead |-> slot_entry != EntryReceived)
  `KSC_COVER(GapCover, mark_gap && distance > 7'd1)
  `KSC_COVER(ReplayCover, events[LCNT_REPLAY_OK])
  `KSC_COVER(DuplicateCover, events[LCNT_DUPLICATE])
  `KSC_ASSERT(CrcFailKeepsExpected, end_valid_i && !end_crc_ok_i |-> !move_expected)
  `KSC_ASSERT(HintAhead, hint_valid_q |-> !hint_offset[KSC_SEQ_W-1])
  `KSC_COVER(HintPendingCover, hint_in_gap)
  `KSC_COVER(HintNakCover, hint_in_gap && hint_budget_ok)
  `KSC_COVER(HintHeldCover, hint_in_gap && !hint_budget_ok)
  `KSC_COVER(ReportSentCover, nak_valid_o && nak_ready_i && nak_report_o)

endmodule
