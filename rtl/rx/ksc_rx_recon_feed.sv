// Decoder stage of reconstruction: the link's one decoder, the order in which
// it takes segments, and the reference store that every decoded DATA segment
// fills. The front end starts the decoder for its own segments; a PAIR
// segment's merged words come from the PAIR engine, which claims the decoder
// when it takes the segment and starts it once its first merged word is out.
// Status segments put an end marker into the record path once the decoder
// holds no earlier segment, so records and final cells keep the segment order.
`include "ksc_assert.svh"

module ksc_rx_recon_feed
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned DecodeWidth = 4
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Front end: its start, words and segment
    input  logic                                                          fe_start_i,
    input  logic               [                     2:0]                 fe_coding_i,
    input  logic               [          KSC_DIST_W-1:0]                 fe_code_i,
    input  logic                                                          fe_word_valid_i,
    input  logic               [          KSC_WORD_W-1:0]                 fe_word_i,
    input  logic               [                     3:0]                 fe_bytes_i,
    input  logic                                                          fe_last_i,
    input  logic                                                          fe_bitmap_i,
    input  logic                                                          fe_silent_i,
    input  ksc_recon_layout_t                                             fe_layout_i,
    input  logic               [         KSC_PATCH_W-1:0]                 fe_patch_i,
    input  logic               [         KSC_ROUND_W-1:0]                 fe_round_i,
    input  logic                                                          status_push_i,
    output logic                                                          start_ok_o,
    output logic                                                          active_o,
    // PAIR engine: the segment it takes and its merged words
    input  logic                                                          pair_start_i,
    input  logic                                                          pair_owner_i,
    input  logic                                                          pair_silent_i,
    input  logic                                                          pair_valid_i,
    input  logic               [          KSC_WORD_W-1:0]                 pair_word_i,
    input  logic                                                          pair_last_i,
    input  logic               [          KSC_BEAT_W-1:0]                 pair_number_i,
    output logic                                                          pair_take_o,
    output logic                                                          pair_owns_o,
    output logic                                                          pair_pending_o,
    output logic                                                          pair_free_o,
    output logic               [         KSC_PATCH_W-1:0]                 pair_patch_o,
    // Reference store: round, bitmap words, lookups and the engine's reads
    input  logic                                                          strobe_i,
    input  logic               [         KSC_ROUND_W-1:0]                 round_i,
    input  logic                                                          clear_i,
    input  logic                                                          word_capture_i,
    input  logic                                                          word_first_i,
    input  logic                                                          word_last_i,
    input  logic               [          KSC_WORD_W-1:0]                 word_i,
    output logic                                                          capture_ready_o,
    output logic                                                          settled_o,
    output logic                                                          patch_settled_o,
    input  logic               [         KSC_PATCH_W-1:0]                 lookup_patch_i,
    input  logic               [    KSC_ROUND_SLOT_W-1:0]                 lookup_slot_i,
    output ksc_recon_ref_tag_t                                            lookup_tag_o,
    output logic                                                          lookup_bypass_o,
    input  logic                                                          read_i,
    input  logic               [KSC_RECON_REF_ADDR_W-1:0]                 read_address_next_i,
    output logic               [          KSC_WORD_W-1:0]                 read_data_o,
    output logic                                                          pair_decode_start_o,
    // Decoder outputs and the record path
    output logic                                                          word_ready_o,
    output logic               [         DecodeWidth-1:0]                 index_valid_o,
    output logic               [         DecodeWidth-1:0][KSC_STAB_W-1:0] index_o,
    output logic                                                          done_o,
    output logic               [         DecodeWidth-1:0]                 record_valid_o,
    output logic                                                          record_end_o,
    output ksc_recon_layout_t                                             layout_o
);

  localparam int unsigned PendingW = 3;

  logic decode_active_q;
  logic decode_bitmap_q;
  logic decode_silent_q;
  ksc_recon_layout_t decode_layout_q;
  logic [PendingW-1:0] status_pending_q;
  logic status_inject;

  // PAIR segments that own the decoder: the engine's segment until its decoder
  // run starts, and the one whose merged words go in. Their records (or their
  // silent decoding for the reference store) come before any later segment's.
  logic pair_pending_q;
  logic pair_feeding_q;
  logic pair_silent_q;
  ksc_recon_layout_t pair_layout_q;
  logic [KSC_PATCH_W-1:0] pair_patch_q;
  logic [KSC_ROUND_W-1:0] pair_round_q;
  logic [KSC_DIST_W-1:0] pair_distance_q;
  logic [PendingW-1:0] pair_before_q;
  logic pair_owns;
  logic pair_decode_start;
  logic pair_feed;
  logic decode_start;
  logic decode_done;
  logic decode_ready;
  logic [DecodeWidth-1:0] decode_valid;
  logic [DecodeWidth-1:0][KSC_STAB_W-1:0] raw_index;
  logic capture_ready;

  // The decoder takes the next segment in the cycle it ends the previous one.
  // Status markers queued behind a PAIR segment that owns the decoder wait for
  // its records.
  assign pair_owns = pair_pending_q || pair_feeding_q;
  assign status_inject = (status_pending_q != '0) && !decode_active_q &&
      (!pair_owns || (pair_before_q != '0));
  assign start_ok_o = (!decode_active_q || decode_done) && !pair_owns &&
      ((status_pending_q == '0) || ((status_pending_q == PendingW'(1)) && status_inject));

  // The engine's segment starts the decoder once its first word is out, in
  // order behind the earlier segments and their status markers
  assign pair_decode_start = pair_pending_q && !pair_feeding_q && pair_valid_i &&
      (!decode_active_q || decode_done) && capture_ready &&
      ((pair_before_q == '0) || ((pair_before_q == PendingW'(1)) && status_inject));
  assign pair_feed = pair_feeding_q || pair_decode_start;
  assign decode_start = fe_start_i || pair_decode_start;
  assign pair_take_o = pair_feed && pair_valid_i && decode_ready;

  // The engine may take its next segment once this one's decoder run started
  assign pair_free_o = !pair_pending_q || pair_decode_start;
  assign pair_owns_o = pair_owns;
  assign pair_pending_o = pair_pending_q;
  assign pair_patch_o = pair_patch_q;
  assign active_o = decode_active_q;

  assign pair_decode_start_o = pair_decode_start;
  assign capture_ready_o = capture_ready;

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------

  logic decode_word_valid;
  logic [2:0] decode_coding;
  logic [KSC_DIST_W-1:0] decode_code;
  logic [KSC_WORD_W-1:0] decode_word;
  logic [3:0] decode_bytes;
  logic decode_last;

  // The first word goes in with the start. The PAIR engine's words are RAW.
  always_comb begin
    if (pair_owns) begin
      decode_word_valid = pair_valid_i && pair_feed;
      decode_coding = 3'(CODING_RAW);
      decode_code = pair_distance_q;
      decode_word = pair_word_i;
      decode_bytes = 4'(KSC_BYTES_PER_WORD);
      decode_last = pair_last_i;
    end else begin
      decode_word_valid = fe_word_valid_i;
      decode_coding = fe_coding_i;
      decode_code = fe_code_i;
      decode_word = fe_word_i;
      decode_bytes = fe_bytes_i;
      decode_last = fe_last_i;
    end
  end

  ksc_rx_recon_decode #(
      .IndexPerCycle(DecodeWidth)
  ) u_decode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (decode_start),
      .coding_i     (decode_coding),
      .code_i       (decode_code),
      .word_valid_i (decode_word_valid),
      .word_ready_o (decode_ready),
      .word_i       (decode_word),
      .word_bits_i  (KSC_WORD_BITS_W'({decode_bytes, 3'b000})),
      .word_last_i  (decode_last),
      .index_valid_o(decode_valid),
      .index_o      (raw_index),
      .done_o       (decode_done)
  );

  // The decoder numbers the words it was given, so its indices of a PAIR
  // segment get back the word number each merged word came with
  logic feed_pair_q;
  logic [KSC_BEAT_W-1:0] fed_q;
  logic [KSC_MAX_BEATS-1:0][KSC_BEAT_W-1:0] fed_number_q;
  logic [KSC_BEAT_W-1:0] fed_at;

  assign fed_at = decode_start ? '0 : fed_q;

  always_comb begin
    index_o = raw_index;
    if (feed_pair_q) begin
      for (int lane = 0; lane < DecodeWidth; lane++) begin
        index_o[lane][KSC_STAB_W-1-:KSC_BEAT_W] =
            fed_number_q[raw_index[lane][KSC_STAB_W-1-:KSC_BEAT_W]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_pair_q <= 1'b0;
      fed_q <= '0;
      fed_number_q <= '0;
    end else begin
      if (decode_start) begin
        feed_pair_q <= pair_decode_start;
        fed_q <= '0;
      end
      if (pair_take_o) begin
        fed_number_q[fed_at] <= pair_number_i;
        fed_q <= fed_at + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference store, filled by every decoded DATA segment
  // ---------------------------------------------------------------------------

  ksc_rx_recon_ref #(
      .LANES(DecodeWidth)
  ) u_ref (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .strobe_i             (strobe_i),
      .round_i              (round_i),
      .clear_i              (clear_i),
      .capture_start_i      (decode_start),
      .capture_patch_i      (pair_decode_start ? pair_patch_q : fe_patch_i),
      .capture_round_i      (pair_decode_start ? pair_round_q : fe_round_i),
      .capture_distance_i   (pair_decode_start ? pair_distance_q : fe_code_i),
      .capture_index_valid_i(decode_valid),
      .capture_index_i      (index_o),
      .capture_end_i        (decode_done),
      .capture_word_valid_i (word_capture_i),
      .capture_word_first_i (word_first_i),
      .capture_word_last_i  (word_last_i),
      .capture_word_i       (word_i),
      .capture_ready_o      (capture_ready),
      .settled_o            (settled_o),
      .patch_settled_o      (patch_settled_o),
      .lookup_patch_i       (lookup_patch_i),
      .lookup_slot_i        (lookup_slot_i),
      .lookup_tag_o         (lookup_tag_o),
      .lookup_bypass_o      (lookup_bypass_o),
      .read_i               (read_i),
      .read_address_next_i  (read_address_next_i),
      .read_data_o          (read_data_o)
  );

  assign word_ready_o = decode_ready;
  assign index_valid_o = decode_valid;
  assign done_o = decode_done;

  // Records of a record-port segment; a bitmap segment writes its own cells and
  // a silent one only fills the reference store
  assign record_valid_o = (decode_bitmap_q || decode_silent_q) ? '0 : decode_valid;
  assign record_end_o = (decode_done && !decode_bitmap_q && !decode_silent_q) || status_inject;
  assign layout_o = decode_layout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_active_q <= 1'b0;
      decode_bitmap_q <= 1'b0;
      decode_silent_q <= 1'b0;
      decode_layout_q <= '0;
      status_pending_q <= '0;
      pair_pending_q <= 1'b0;
      pair_feeding_q <= 1'b0;
      pair_silent_q <= 1'b0;
      pair_layout_q <= '0;
      pair_patch_q <= '0;
      pair_round_q <= '0;
      pair_distance_q <= '0;
      pair_before_q <= '0;
    end else begin
      if (pair_decode_start) begin
        decode_active_q <= 1'b1;
        decode_bitmap_q <= 1'b0;
        decode_silent_q <= pair_silent_q;
        decode_layout_q <= pair_layout_q;
      end else if (fe_start_i) begin
        decode_active_q <= 1'b1;
        decode_bitmap_q <= fe_bitmap_i;
        decode_silent_q <= fe_silent_i;
        decode_layout_q <= fe_layout_i;
      end else if (decode_done) begin
        decode_active_q <= 1'b0;
      end

      status_pending_q <= status_pending_q + PendingW'(status_push_i) - PendingW'(status_inject);

      if (pair_decode_start) begin
        pair_pending_q <= 1'b0;
        pair_feeding_q <= 1'b1;
      end
      if (pair_take_o && pair_last_i) begin
        pair_feeding_q <= 1'b0;
      end
      if (status_inject && (pair_before_q != '0)) begin
        pair_before_q <= pair_before_q - 1'b1;
      end
      if (pair_start_i) begin
        pair_pending_q <= pair_owner_i;
        pair_silent_q <= pair_silent_i;
        pair_layout_q <= fe_layout_i;
        pair_patch_q <= fe_patch_i;
        pair_round_q <= fe_round_i;
        pair_distance_q <= fe_code_i;
        pair_before_q <= status_pending_q + PendingW'(status_push_i) - PendingW'(status_inject);
      end
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {fe_start_i, pair_start_i, status_push_i})
  `KSC_ASSERT(DecoderFree, decode_start |-> (!decode_active_q || decode_done))
  `KSC_ASSERT(StartTakesWord, decode_start |-> (decode_ready && decode_word_valid))
  `KSC_ASSERT(DoneWhileActive, decode_done |-> decode_active_q)
  `KSC_ASSERT(PendingBounded, !(status_pending_q == '1 && status_push_i))
  `KSC_ASSERT(OneDecoderStart, !(fe_start_i && pair_decode_start))
  `KSC_ASSERT(FrontEndNotWhileOwned, fe_start_i |-> !pair_owns)
  `KSC_ASSERT(PairContextFree, pair_start_i |-> pair_free_o)
  `KSC_ASSERT(PairBeforeBounded, pair_before_q <= status_pending_q)
  `KSC_COVER(StatusBehindDecode, status_push_i && decode_active_q)
  `KSC_COVER(StatusBeforePair, status_inject && pair_owns)
  `KSC_COVER(PairBehindPair, pair_start_i && pair_owns)
  `KSC_COVER(SilentDecode, decode_start && (pair_decode_start ? pair_silent_q : fe_silent_i))

endmodule
