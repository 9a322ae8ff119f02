// Proof harness of the sequence window: replays never deliver a segment twice,
// and a good replay never moves E back.
// One sequence number s is chosen in the first cycle, and we note when a
// segment numbered s is delivered with a good CRC. The note is dropped once s
// lies ahead of E again, because from then on s names a new segment. A good
// replay of s may be delivered only while the note is clear. With TX_RULES
// clear every window input is free. With TX_RULES set we also model the
// transmitter's numbers, and a good segment that it could not have sent is
// passed on with a failed CRC-32, which the window must take with any header.
`include "ksc_assert.svh"

module ksc_formal_window
  import ksc_pkg::*;
#(
    // The simulation check of E can be left out to run the other one alone
    parameter bit CHECK_EXPECTED = 1'b1,
    // Good segments follow the transmitter's numbering and retirement rules
    parameter bit TX_RULES = 1'b0
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   init_i,
    input logic            [      KSC_SEQ_W-1:0]                  track_seq_i,
    input logic                                                   enable_i,
    input logic                                                   restart_i,
    input logic                                                   end_valid_i,
    input ksc_seg_header_t                                        end_header_i,
    input logic                                                   end_crc_ok_i,
    input logic                                                   assign_i,
    input logic                                                   send_i,
    input logic                                                   end_search_i,
    input logic                                                   end_fits_i,
    input logic            [                3:0]                  end_words_i,
    input logic            [    KSC_COUNT_W-1:0]                  end_raw_count_i,
    input logic            [     KSC_WORD_W-1:0]                  end_payload_i,
    input logic            [    KSC_ROUND_W-1:0]                  round_i,
    input logic            [    KSC_ROUND_W-1:0]                  round_index_i,
    input logic                                                   round_valid_i,
    input logic            [KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round_i,
    input logic            [KSC_OPEN_ROUNDS-1:0]                  slot_filled_i,
    input logic            [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due_i,
    input logic            [KSC_OPEN_ROUNDS-1:0]                  slot_valid_i,
    input logic            [    KSC_CYCLE_W-1:0]                  cycle_i,
    input logic            [               15:0]                  retry_budget_i,
    input logic                                                   nak_ready_i
);

  localparam logic [KSC_SEQ_W-1:0] Window = KSC_SEQ_W'(KSC_SEQ_WINDOW);

  logic [KSC_SEQ_W-1:0] expected;
  logic end_crc_ok;
  logic push_valid;
  logic push_deliver;
  ksc_rx_seg_desc_t push_desc;
  logic [3:0] push_words;
  logic nak_valid;
  logic [KSC_SEQ_W-1:0] nak_seq;
  logic ack_valid;
  logic [KSC_TAG_W-1:0] ack_tag;
  logic [7:0] ack_status;
  logic txstat_valid;
  logic [KSC_WORD_W-1:0] txstat;
  logic [KSC_LINK_COUNTERS-1:0] count;
  logic numbering;

  // ---------------------------------------------------------------------------
  // Transmitter numbers
  // ---------------------------------------------------------------------------

  // Newest number assigned, newest started on the lanes, and the last
  // original that reached the window with a good CRC. Number n is assigned
  // only once n - 64 has started, so every started number lies at most 63
  // behind the newest. Originals go out once and in order, a copy is sent
  // only of a started number that is not retired (64 or more behind the
  // newest), and a STATUS carries the next number once all have started.
  logic [KSC_SEQ_W-1:0] newest_q;
  logic [KSC_SEQ_W-1:0] sent_q;
  logic [KSC_SEQ_W-1:0] last_original_q;
  logic assign_ok;
  logic assign_now;
  logic send_now;
  logic good_data;
  logic legal;
  logic [KSC_SEQ_W-1:0] seq_age;
  logic [KSC_SEQ_W-1:0] sent_age;
  logic [KSC_SEQ_W-1:0] original_age;
  logic [KSC_SEQ_W-1:0] clamp;

  assign sent_age = newest_q - sent_q;
  assign seq_age = newest_q - end_header_i.seq;
  assign original_age = newest_q - last_original_q;
  assign assign_ok = (sent_age != Window - 1'b1);
  assign assign_now = TX_RULES && assign_i && assign_ok;
  assign send_now = TX_RULES && send_i && (sent_q != newest_q);
  assign good_data = end_valid_i && end_crc_ok_i && (end_header_i.kind != SEG_CONTROL);

  always_comb begin
    legal = 1'b1;
    if (end_valid_i && end_crc_ok_i) begin
      if (end_header_i.kind == SEG_CONTROL) begin
        legal = (end_header_i.seq == newest_q + 1'b1) && (sent_q == newest_q);
      end else if (end_header_i.replay) begin
        legal = (seq_age < Window) && (seq_age >= sent_age);
      end else begin
        legal = (seq_age >= sent_age) && (seq_age < original_age) && (seq_age < Window);
      end
    end
  end

  assign end_crc_ok = end_crc_ok_i && (!TX_RULES || legal);

  // An original more than 63 behind the newest can no longer arrive, so the
  // last original is kept within that range
  assign clamp = newest_q + 1'b1 - Window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '1;
      sent_q <= '1;
      last_original_q <= '1;
    end else begin
      if (assign_now) begin
        newest_q <= newest_q + 1'b1;
      end
      if (send_now) begin
        sent_q <= sent_q + 1'b1;
      end
      if (end_valid_i && end_crc_ok && (end_header_i.kind == SEG_CONTROL)) begin
        last_original_q <= newest_q;
      end else if (good_data && end_crc_ok && !end_header_i.replay) begin
        last_original_q <= end_header_i.seq;
      end else if (assign_now && (original_age >= Window - 1'b1)) begin
        last_original_q <= clamp;
      end
    end
  end

  ksc_rx_segment_window u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .restart_i      (restart_i && !TX_RULES),
      .end_valid_i    (end_valid_i),
      .end_header_i   (end_header_i),
      .end_crc_ok_i   (end_crc_ok),
      .end_search_i   (end_search_i),
      .end_fits_i     (end_fits_i),
      .end_words_i    (end_words_i),
      .end_raw_count_i(end_raw_count_i),
      .end_payload_i  (end_payload_i),
      .round_i        (round_i),
      .round_index_i  (round_index_i),
      .round_valid_i  (round_valid_i),
      .slot_round_i   (slot_round_i),
      .slot_filled_i  (slot_filled_i),
      .due_i          (due_i),
      .slot_valid_i   (slot_valid_i),
      .cycle_i        (cycle_i),
      .retry_budget_i (retry_budget_i),
      .expected_o     (expected),
      .push_valid_o   (push_valid),
      .push_deliver_o (push_deliver),
      .push_desc_o    (push_desc),
      .push_words_o   (push_words),
      .nak_valid_o    (nak_valid),
      .nak_ready_i    (nak_ready_i),
      .nak_seq_o      (nak_seq),
      .ack_valid_o    (ack_valid),
      .ack_tag_o      (ack_tag),
      .ack_status_o   (ack_status),
      .txstat_valid_o (txstat_valid),
      .txstat_o       (txstat),
      .count_o        (count),
      .numbering_o    (numbering)
  );

  // Tracked number
  logic [KSC_SEQ_W-1:0] track_seq;

  ksc_formal_choice #(
      .WIDTH(KSC_SEQ_W)
  ) u_track_seq (
      .clk_i  (clk_i),
      .take_i (init_i),
      .value_i(track_seq_i),
      .value_o(track_seq)
  );

  // Deliveries of s in the current window
  logic good_replay;
  logic track_delivered;
  logic track_ahead;
  logic delivered_q;

  assign good_replay = end_valid_i && end_crc_ok && end_header_i.replay &&
      (end_header_i.kind != SEG_CONTROL);
  assign track_delivered = push_deliver && end_crc_ok && (end_header_i.seq == track_seq);
  assign track_ahead = ((track_seq - expected) < Window);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= 1'b0;
    end else if (track_delivered) begin
      delivered_q <= 1'b1;
    end else if (track_ahead) begin
      delivered_q <= 1'b0;
    end
  end

  // E before the last arrival, and whether that arrival was a good replay
  logic replay_seen_q;
  logic [KSC_SEQ_W-1:0] expected_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_seen_q <= 1'b0;
      expected_before_q <= '0;
    end else begin
      replay_seen_q <= good_replay;
      expected_before_q <= expected;
    end
  end

  // How far E lags the transmitter's next number, up to 64 ("64 or more").
  // After a move E is s + 1 or the STATUS number, both within 64 of the
  // newest, so the lag is read off E. Without a move it grows with each
  // number assigned.
  localparam logic [KSC_SEQ_W-1:0] LagCap = KSC_SEQ_W'(KSC_SEQ_WINDOW);

  logic [KSC_SEQ_W-1:0] lag_q;
  logic assigned_q;
  logic moved;
  logic [KSC_SEQ_W-1:0] lag_kept;
  logic [KSC_SEQ_W-1:0] lag;

  assign moved = (expected != expected_before_q);
  assign lag_kept = (assigned_q && (lag_q != LagCap)) ? lag_q + 1'b1 : lag_q;
  assign lag = moved ? newest_q + 1'b1 - expected : lag_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q <= '0;
      assigned_q <= 1'b0;
    end else begin
      lag_q <= lag;
      assigned_q <= assign_now;
    end
  end

  // Properties
  logic replay_once;
  logic replay_forward;

  // The lag of the last cycle, read off its E and newest number
  logic [KSC_SEQ_W-1:0] lag_seen;

  assign lag_seen = newest_q - KSC_SEQ_W'(assigned_q) + 1'b1 - expected_before_q;

  assign replay_once = !(track_delivered && end_header_i.replay && delivered_q && !track_ahead);
  assign replay_forward = !replay_seen_q || !moved || (lag <= lag_kept);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

`ifdef FORMAL
  ReplayDeliversOnce :
  assert property (@(posedge clk_i) !rst_ni || replay_once);
  ReplayMovesForward :
  assert property (@(posedge clk_i) !rst_ni || replay_forward);

  // Invariants of the transmitter model that make the proof inductive
  if (TX_RULES) begin : gen_tx_invariants
    LagInRange :
    assert property (@(posedge clk_i) !rst_ni || (lag_q <= LagCap));
    LagExact :
    assert property (@(posedge clk_i) !rst_ni || (lag_q == LagCap) || (lag_q == lag_seen));
    SentInRange :
    assert property (@(posedge clk_i) !rst_ni || (sent_age < Window));
    OriginalInRange :
    assert property (@(posedge clk_i) !rst_ni || (original_age <= Window));
  end
`else
  `KSC_ASSERT(ReplayDeliversOnce,
              (track_delivered && end_header_i.replay && !track_ahead) |-> !delivered_q)
  if (CHECK_EXPECTED) begin : gen_expected_check
    `KSC_ASSERT(ReplayMovesForward, replay_seen_q && moved |-> (lag <= lag_kept))
  end
  if (TX_RULES) begin : gen_tx_invariants
    `KSC_ASSERT(LagInRange, lag_q <= LagCap)
    `KSC_ASSERT(LagExact, (lag_q != LagCap) |-> (lag_q == lag_seen))
    `KSC_ASSERT(SentInRange, sent_age < Window)
    `KSC_ASSERT(OriginalInRange, original_age <= Window)
  end
  `KSC_COVER(ReplayDelivered, track_delivered && end_header_i.replay && !track_ahead)
  `KSC_COVER(
      DuplicateRefused,
      good_replay && (end_header_i.seq == track_seq) && delivered_q && !track_ahead && !push_deliver)
`endif

endmodule
