// Segment checker of one link. The framing stage finds headers in the byte
// stream, checks the CRC-7 and the CRC-32 and writes payloads into the
// segment buffer; the window stage applies the replay rules to each segment
// end, decides its NAKs and release record, and sends a descriptor to the
// buffer, which forwards only segments that passed.
`include "ksc_assert.svh"

module ksc_rx_segment
  import ksc_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  ksc_rx_bytes_t                                            bytes_i,
    input  logic                                                     enable_i,
    input  logic            [      KSC_ROUND_W-1:0]                  round_i,
    input  logic            [      KSC_ROUND_W-1:0]                  round_index_i,
    input  logic                                                     round_valid_i,
    input  logic            [  KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round_i,
    input  logic            [  KSC_OPEN_ROUNDS-1:0]                  slot_filled_i,
    input  logic            [  KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due_i,
    input  logic            [  KSC_OPEN_ROUNDS-1:0]                  slot_valid_i,
    input  logic            [      KSC_CYCLE_W-1:0]                  cycle_i,
    input  logic            [                 15:0]                  retry_budget_i,
    // Reconstruction
    output logic                                                     seg_valid_o,
    input  logic                                                     seg_ready_i,
    output ksc_rx_payload_t                                          seg_o,
    // NAKs to the return lane
    output logic                                                     nak_valid_o,
    input  logic                                                     nak_ready_i,
    output logic            [        KSC_SEQ_W-1:0]                  nak_seq_o,
    output logic                                                     nak_report_o,
    // CONTROL segments
    output logic                                                     ack_valid_o,
    output logic            [        KSC_TAG_W-1:0]                  ack_tag_o,
    output logic            [                  7:0]                  ack_status_o,
    output logic                                                     txstat_valid_o,
    output logic            [       KSC_WORD_W-1:0]                  txstat_o,
    // Events
    output logic            [KSC_LINK_COUNTERS-1:0]                  count_o,
    output logic                                                     restart_o,
    output logic                                                     numbering_o
);

  logic [KSC_SEQ_W-1:0] expected;
  logic [KSC_SEQ_WINDOW-1:0] wanted;
  logic [KSC_SEGBUF_INDEX_W:0] free_words;
  logic descriptor_room;
  logic [KSC_SEGBUF_INDEX_W-1:0] reserve_base;
  logic reserve_valid;
  logic [KSC_SEGBUF_INDEX_W-1:0] reserve_words;
  logic [1:0][1:0] write_valid;
  logic [1:0][1:0][KSC_SEGBUF_INDEX_W+2:0] write_addr;
  logic [1:0][7:0] write_data;
  logic end_valid;
  ksc_seg_header_t end_header;
  logic end_crc_ok;
  logic end_search;
  logic end_fits;
  logic [3:0] end_words;
  logic end_skip;
  logic [KSC_COUNT_W-1:0] end_raw_count;
  logic [KSC_WORD_W-1:0] end_payload;
  logic header_bad;
  logic restart;
  logic push_valid;
  logic push_deliver;
  ksc_rx_seg_desc_t push_desc;
  logic [3:0] push_words;
  logic [KSC_LINK_COUNTERS-1:0] window_count;

  ksc_rx_segment_parse u_parse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bytes_i          (bytes_i),
      .expected_i       (expected),
      .wanted_i         (wanted),
      .free_words_i     (free_words),
      .descriptor_room_i(descriptor_room),
      .reserve_base_i   (reserve_base),
      .reserve_valid_o  (reserve_valid),
      .reserve_words_o  (reserve_words),
      .write_valid_o    (write_valid),
      .write_addr_o     (write_addr),
      .write_data_o     (write_data),
      .end_valid_o      (end_valid),
      .end_header_o     (end_header),
      .end_crc_ok_o     (end_crc_ok),
      .end_search_o     (end_search),
      .end_fits_o       (end_fits),
      .end_words_o      (end_words),
      .end_skip_o       (end_skip),
      .end_raw_count_o  (end_raw_count),
      .end_payload_o    (end_payload),
      .header_bad_o     (header_bad),
      .restart_o        (restart)
  );

  ksc_rx_segment_window u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .restart_i      (restart),
      .end_valid_i    (end_valid),
      .end_header_i   (end_header),
      .end_crc_ok_i   (end_crc_ok),
      .end_search_i   (end_search),
      .end_fits_i     (end_fits),
      .end_words_i    (end_words),
      .end_raw_count_i(end_raw_count),
      .end_payload_i  (end_payload),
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
      .wanted_o       (wanted),
      .push_valid_o   (push_valid),
      .push_deliver_o (push_deliver),
      .push_desc_o    (push_desc),
      .push_words_o   (push_words),
      .nak_valid_o    (nak_valid_o),
      .nak_ready_i    (nak_ready_i),
      .nak_seq_o      (nak_seq_o),
      .nak_report_o   (nak_report_o),
      .ack_valid_o    (ack_valid_o),
      .ack_tag_o      (ack_tag_o),
      .ack_status_o   (ack_status_o),
      .txstat_valid_o (txstat_valid_o),
      .txstat_o       (txstat_o),
      .count_o        (window_count),
      .numbering_o    (numbering_o)
  );

  ksc_rx_segbuf u_segbuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_valid_i  (reserve_valid),
      .reserve_words_i  (reserve_words),
      .reserve_base_o   (reserve_base),
      .free_words_o     (free_words),
      .descriptor_room_o(descriptor_room),
      .write_valid_i    (write_valid),
      .write_addr_i     (write_addr),
      .write_data_i     (write_data),
      .push_valid_i     (push_valid),
      .push_deliver_i   (push_deliver),
      .push_desc_i      (push_desc),
      .push_words_i     (push_words),
      .push_skip_i      (end_skip),
      .seg_valid_o      (seg_valid_o),
      .seg_ready_i      (seg_ready_i),
      .seg_o            (seg_o)
  );

  // Counter events
  logic [KSC_LINK_COUNTERS-1:0] count_q;
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      restart_q <= 1'b0;
    end else begin
      count_q <= '0;
      count_q[LCNT_HEADER_BAD] <= header_bad;
      count_q[LCNT_RESTART] <= restart;
      restart_q <= restart;
    end
  end

  assign count_o   = window_count | count_q;
  assign restart_o = restart_q;

  `KSC_ASSERT_KNOWN(OutputsKnown, {seg_valid_o, nak_valid_o, nak_report_o, ack_valid_o,
                                   txstat_valid_o, count_o})
  `KSC_ASSERT(SegHeld, seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(seg_o))
  `KSC_ASSERT(FirstWordHasDesc, seg_valid_o && seg_o.first |-> seg_o.desc.status != REC_UNUSED)
  `KSC_ASSERT(
      ForeignCountersIdle,
      !count_o[LCNT_LANE_DOWN] && !count_o[LCNT_OVERFLOW] && !count_o[LCNT_DISABLED] && !count_o[LCNT_PAIR] && !count_o[LCNT_REFERENCE])

endmodule
