// Proof harness of the coder's segment gate (the last part of ksc_tx_coder),
// with a tracked word. The packer's words come from free inputs under its
// output rules: a word is held until the gate takes it, only a last word is
// short, and a segment has at most as many words as the longest payload
// needs. Any word may be tracked as it enters, and it must leave unchanged
// after exactly the words stored ahead of it. A segment that has started to leave keeps seg_valid_o up until its
// last word, and a word offered to the framer is held until taken.
//
// The proof cuts the packer's output (word_valid and word in coder.sby) and
// the harness assumes it equal to its own offer, so pass one, pass two and the
// packer drop out. The invariants tie the gate's count, pointers, stored last
// flags and the tracked word's slot to our books.
`include "ksc_assert.svh"

module ksc_formal_gate
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            init_i,
    input logic            offer_i,
    input ksc_tx_payload_t word_i,
    input logic            track_i,
    input logic            seg_ready_i
);

  localparam int unsigned GateDepth = (KSC_MAX_PAYLOAD + KSC_BYTES_PER_WORD - 1) /
      KSC_BYTES_PER_WORD;
  localparam int unsigned CountW = $clog2(GateDepth + 1);
  localparam int unsigned SlotW = $clog2(GateDepth);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic unused_evt_ready;
  logic unused_decision_valid;
  ksc_pair_decision_t unused_decision;
  logic seg_valid;
  ksc_tx_payload_t seg;

  ksc_tx_coder u_coder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (1'b0),
      .evt_ready_o     (unused_evt_ready),
      .evt_i           ('0),
      .pair_allowed_i  ('0),
      .decision_valid_o(unused_decision_valid),
      .decision_o      (unused_decision),
      .seg_valid_o     (seg_valid),
      .seg_ready_i     (seg_ready_i),
      .seg_o           (seg)
  );

  // ---------------------------------------------------------------------------
  // The packer's words under its output rules
  // ---------------------------------------------------------------------------

  logic offer_valid_q;
  ksc_tx_payload_t offer_q;
  logic [CountW-1:0] in_words_q;
  ksc_tx_payload_t form;
  logic push;
  logic pop;
  logic load;

  assign push = offer_valid_q && u_coder.word_ready;
  assign pop = seg_valid && seg_ready_i;
  assign load = offer_i && (!offer_valid_q || push);

  // The longest segment ends at its GateDepth-th word, and only a last word
  // is short
  always_comb begin
    form = word_i;
    if ((push ? (offer_q.last ? '0 : in_words_q + 1'b1) : in_words_q) ==
        CountW'(GateDepth - 1)) begin
      form.last = 1'b1;
    end
    if (!form.last || form.bytes > 4'(KSC_BYTES_PER_WORD)) begin
      form.bytes = 4'(KSC_BYTES_PER_WORD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      in_words_q <= '0;
    end else begin
      if (load) begin
        offer_valid_q <= 1'b1;
        offer_q <= form;
      end else if (push) begin
        offer_valid_q <= 1'b0;
      end
      if (push) begin
        in_words_q <= offer_q.last ? '0 : in_words_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Our books: stored words, stored last flags, the tracked word
  // ---------------------------------------------------------------------------

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] ends_q;
  logic out_open_q;
  logic tracked_q;
  logic [CountW-1:0] ahead_q;
  ksc_tx_payload_t tracked_word_q;
  logic start_tracking;
  logic through;
  logic ours;

  // A word that enters an empty gate while the framer takes a word passes
  // straight through
  assign through = (count_q == '0) && push && pop;
  assign start_tracking = push && track_i && !tracked_q;
  assign ours = (tracked_q && ahead_q == '0 && pop) || (start_tracking && through);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ends_q <= '0;
      out_open_q <= 1'b0;
      tracked_q <= 1'b0;
      ahead_q <= '0;
      tracked_word_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      ends_q <= ends_q + CountW'(push && offer_q.last) - CountW'(pop && seg.last);
      if (pop) begin
        out_open_q <= !seg.last;
      end
      if (start_tracking && !through) begin
        tracked_q <= 1'b1;
        ahead_q <= count_q - CountW'(pop);
        tracked_word_q <= offer_q;
      end else if (tracked_q && pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // The framer's word held while it waits
  logic waiting_q;
  ksc_tx_payload_t waiting_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_word_q <= '0;
    end else begin
      waiting_q <= seg_valid && !seg_ready_i;
      waiting_word_q <= seg;
    end
  end

  logic word_exact;
  logic segment_contiguous;
  logic segment_held;

  assign word_exact = !ours || (seg == (tracked_q ? tracked_word_q : offer_q));
  assign segment_contiguous = !out_open_q || seg_valid;
  assign segment_held = !waiting_q || (seg_valid && seg == waiting_word_q);

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------

  function automatic logic [SlotW-1:0] slot_after(input logic [SlotW-1:0] slot,
                                                  input logic [CountW-1:0] steps);
    logic [CountW:0] sum;
    sum = (CountW + 1)'(slot) + (CountW + 1)'(steps);
    if (sum >= (CountW + 1)'(GateDepth)) begin
      sum = sum - (CountW + 1)'(GateDepth);
    end
    return SlotW'(sum);
  endfunction

  logic [CountW-1:0] stored_ends;
  logic open_at_tail;
  logic books_match;
  logic tracked_in_slot;

  always_comb begin
    stored_ends = '0;
    for (int unsigned i = 0; i < GateDepth; i++) begin
      if (CountW'(i) < count_q) begin
        stored_ends += CountW'(u_coder.gate_q[slot_after(u_coder.gate_rptr_q, CountW'(i))].last);
      end
    end

    // The open input segment's words are the newest ones, after the last end
    open_at_tail = (in_words_q <= count_q) && (ends_q == '0 || in_words_q < count_q);
    for (int unsigned i = 0; i < GateDepth; i++) begin
      if (CountW'(i) < in_words_q && CountW'(i) < count_q) begin
        open_at_tail = open_at_tail &&
            !u_coder.gate_q[slot_after(u_coder.gate_rptr_q, count_q - CountW'(i + 1))].last;
      end
    end
    if (ends_q != '0 && in_words_q < count_q) begin
      open_at_tail = open_at_tail &&
          u_coder.gate_q[slot_after(u_coder.gate_rptr_q, count_q - in_words_q - 1'b1)].last;
    end
  end

  // Count, pointers and flags agree, the stored last flags are our ends, and
  // a segment that is leaving has its last word stored
  assign books_match = (u_coder.gate_count_q == count_q) &&
      (count_q <= CountW'(GateDepth)) &&
      (u_coder.gate_rptr_q < SlotW'(GateDepth)) &&
      (u_coder.gate_wptr_q == slot_after(u_coder.gate_rptr_q, count_q)) &&
      (u_coder.gate_full_q == (count_q == CountW'(GateDepth))) &&
      (u_coder.gate_ends_q == ends_q) && (stored_ends == ends_q) &&
      (!out_open_q || ends_q != '0) &&
      (in_words_q <= CountW'(GateDepth - 1)) &&
      (!offer_valid_q || offer_q.last || in_words_q < CountW'(GateDepth - 1)) &&
      (ends_q != '0 || count_q == in_words_q) && open_at_tail;

  assign tracked_in_slot = !tracked_q ||
      ((ahead_q < count_q) &&
       (u_coder.gate_q[slot_after(u_coder.gate_rptr_q, ahead_q)] == tracked_word_q));

`ifdef FORMAL
  always_comb begin
    assume (u_coder.word_valid == offer_valid_q);
    assume (u_coder.word == offer_q);
  end

  WordExact :
  assert property (@(posedge clk_i) !rst_ni || word_exact);
  SegmentContiguous :
  assert property (@(posedge clk_i) !rst_ni || segment_contiguous);
  SegmentHeld :
  assert property (@(posedge clk_i) !rst_ni || segment_held);
  BooksMatch :
  assert property (@(posedge clk_i) !rst_ni || books_match);
  TrackedInSlot :
  assert property (@(posedge clk_i) !rst_ni || tracked_in_slot);
`else
  `KSC_ASSERT(WordExact, word_exact)
  `KSC_ASSERT(SegmentContiguous, out_open_q |-> seg_valid)
  `KSC_ASSERT(SegmentHeld, seg_valid && !seg_ready_i |=> seg_valid && $stable(seg))
  `KSC_ASSERT(BooksMatch, books_match)
  `KSC_ASSERT(TrackedInSlot, tracked_in_slot)
`endif

endmodule
