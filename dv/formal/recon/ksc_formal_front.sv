// Proof harness of reconstruction's front end and decoder stage, from the
// segment checker's output to the inputs of the record mapper and packer. We
// check there the input rules that pack-records assumes, and the decoder's
// input rules that decode-* assumes. Segments come one word each at distance
// code DIST_CODE under the segment checker's header rules, without PAIR. The
// PAIR engine, the reference store and the bitmap cells are cut free in the
// proof, and the decoder's outputs are taken as decode-* proves them.
`include "ksc_assert.svh"

module ksc_formal_front
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter int unsigned MAX_CYCLES = 4,
    // Adds the specification's decoder and RecordsFit
    parameter bit FIT = 1'b0,
    // Codings of DATA segments, so that a check may be split by coding
    parameter int unsigned CODING_LOW = 0,
    parameter int unsigned CODING_HIGH = 6
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  init_i,
    input logic                                  seg_valid_i,
    input ksc_rx_payload_t                       seg_i,
    input ksc_link_map_t                         map_old_i,
    input ksc_link_map_t                         map_new_i,
    input ksc_rx_version_t                       version_i,
    input logic            [KSC_ROUND_W-1:0]     round_i,
    input logic                                  strobe_i,
    input logic                                  reference_clear_i,
    input logic                                  reserve_ok_i
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam int unsigned Contexts = 4;
  localparam int unsigned OpenPtrW = 3;
  localparam int unsigned RecordsW = KSC_RECON_CELLS_W + 2;
  localparam int unsigned TimeW = $clog2(MAX_CYCLES + 2);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic seg_ready;

  ksc_rx_recon #(
      .LINK(0)
  ) u_recon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seg_valid_i      (seg_valid_i),
      .seg_ready_o      (seg_ready),
      .seg_i            (seg_i),
      .map_old_i        (map_old_i),
      .map_new_i        (map_new_i),
      .version_i        (version_i),
      .round_i          (round_i),
      .round_index_i    (round_i),
      .strobe_i         (strobe_i),
      .reference_clear_i(reference_clear_i),
      .reserve_valid_o  (),
      .reserve_port_o   (),
      .reserve_cells_o  (),
      .reserve_ok_i     (reserve_ok_i),
      .release_valid_o  (),
      .release_port_o   (),
      .release_cells_o  (),
      .enq_valid_o      (),
      .enq_port_o       (),
      .enq_cell_o       (),
      .overflow_o       (),
      .disabled_o       (),
      .aged_o           (),
      .report_valid_o   (),
      .report_seq_o     (),
      .count_pair_o     (),
      .count_reference_o()
  );

  // ---------------------------------------------------------------------------
  // The packer's and the decoder's inputs
  // ---------------------------------------------------------------------------

  logic context_valid;
  logic context_ready;
  ksc_recon_context_t segment;
  logic [Lanes-1:0] record_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] record_index;
  logic record_end;
  ksc_recon_layout_t record_layout;

  assign context_valid = u_recon.context_valid;
  assign context_ready = u_recon.context_ready;
  assign segment = u_recon.segment;
  assign record_valid = u_recon.record_valid;
  assign record_index = u_recon.decode_index;
  assign record_end = u_recon.record_end;
  assign record_layout = u_recon.decode_layout;

  logic decode_start;
  logic [2:0] decode_coding;
  logic decode_word_valid;
  logic [KSC_WORD_W-1:0] decode_word;
  logic [3:0] decode_bytes;
  logic decode_last;
  logic decode_busy;
  logic decode_done;
  logic [Lanes-1:0] index_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] index;

  assign decode_start = u_recon.u_feed.decode_start;
  assign decode_coding = u_recon.u_feed.decode_coding;
  assign decode_word_valid = u_recon.u_feed.decode_word_valid;
  assign decode_word = u_recon.u_feed.decode_word;
  assign decode_bytes = u_recon.u_feed.decode_bytes;
  assign decode_last = u_recon.u_feed.decode_last;
  assign decode_busy = u_recon.u_feed.u_decode.busy_q;
  assign decode_done = u_recon.u_feed.decode_done;
  assign index_valid = u_recon.u_feed.decode_valid;
  assign index = u_recon.u_feed.raw_index;

  // ---------------------------------------------------------------------------
  // Segments open at the packer's inputs, as the pack harness counts them
  // ---------------------------------------------------------------------------

  ksc_recon_context_t [(1<<OpenPtrW)-1:0] open_q;
  logic [OpenPtrW-1:0] open_write_q;
  logic [OpenPtrW-1:0] open_read_q;
  logic [OpenPtrW:0] open_count_q;
  logic [RecordsW-1:0] records_q;

  logic [RecordsW-1:0] arriving;
  logic [RecordsW-1:0] records_after;
  ksc_recon_context_t oldest;

  always_comb begin
    arriving = '0;
    for (int i = 0; i < Lanes; i++) begin
      arriving = arriving + RecordsW'(record_valid[i]);
    end
  end

  assign records_after = records_q + arriving;
  assign oldest = (open_count_q != '0) ? open_q[open_read_q] : segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_write_q <= '0;
      open_read_q <= '0;
      open_count_q <= '0;
      records_q <= '0;
    end else begin
      if (context_valid) begin
        open_q[open_write_q] <= segment;
        open_write_q <= open_write_q + 1'b1;
      end
      if (record_end) begin
        open_read_q <= open_read_q + 1'b1;
        records_q   <= '0;
      end else begin
        records_q <= records_after;
      end
      open_count_q <= open_count_q + (OpenPtrW + 1)'(context_valid) - (OpenPtrW + 1)'(record_end);
    end
  end

  function automatic ksc_recon_layout_t layout_of(input logic [KSC_DIST_W-1:0] code);
    ksc_recon_layout_t layout;
    layout.half = ksc_stabilizers(code) >> 1;
    layout.width = ksc_row_width(code);
    layout.reciprocal = KSC_RECON_ROW_RECIPROCAL[code];
    return layout;
  endfunction

  // The packer's input rules
  logic push_taken;
  logic valid_is_prefix;
  logic records_have_context;
  logic status_has_no_records;
  logic cells_not_zero;
  logic records_fit;
  logic layout_exact;

  assign push_taken = !context_valid || context_ready;
  assign valid_is_prefix = ((record_valid + 1'b1) & record_valid) == '0;
  assign records_have_context = !((record_valid != '0) || record_end) ||
      (open_count_q != '0) || context_valid;
  assign status_has_no_records = (record_valid == '0) || !oldest.status_only;
  assign cells_not_zero = !context_valid || (segment.cells != '0);
  assign records_fit = (records_after < RecordsW'(1 << KSC_COUNT_W)) &&
      ((records_after >> 2) + RecordsW'(records_after[1:0] != '0) <= RecordsW'(oldest.cells));

  always_comb begin
    layout_exact = 1'b1;
    if (record_valid != '0) begin
      layout_exact = (oldest.distance >= KSC_DIST_CODE_MIN) &&
          (oldest.distance <= KSC_DIST_CODE_MAX) && (record_layout == layout_of(oldest.distance));
      for (int i = 0; i < Lanes; i++) begin
        if (record_valid[i] && (record_index[i] >= ksc_stabilizers(oldest.distance))) begin
          layout_exact = 1'b0;
        end
      end
    end
  end

  // The decoder's input rules: a start while idle or in the done cycle, its
  // one word with it, a DATA coding, RAW with exactly the RAW bytes
  logic decoder_free;
  logic start_legal;

  assign decoder_free = !decode_start || !decode_busy || decode_done;
  assign start_legal = !decode_start || (decode_word_valid && decode_last &&
      (decode_coding <= CODING_RICE6) && (decode_coding >= 3'(CODING_LOW)) &&
      (decode_coding <= 3'(CODING_HIGH)) && ((decode_coding == CODING_RAW) ?
      (decode_bytes == 4'(RawBytes)) : (decode_bytes <= 4'(RawBytes))));

  // ---------------------------------------------------------------------------
  // The decoder's segment as the specification decodes it
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0] byte_mask;
  logic [KSC_WORD_W-1:0] expected;
  logic [KSC_COUNT_W-1:0] expected_count;
  logic [2:0] spec_coding;

  always_comb begin
    byte_mask = '0;
    for (int unsigned b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) < decode_bytes) begin
        byte_mask[8*b+:8] = 8'hFF;
      end
    end
  end

  // With one coding the specification's decoder gets it as a constant, so that
  // the other codings' logic drops out of the model. StartLegal checks that the
  // decoder is never given another.
  assign spec_coding = (CODING_LOW == CODING_HIGH) ? 3'(CODING_LOW) : decode_coding;

  ksc_formal_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (RawBits)
  ) u_spec (
      .coding_i (spec_coding),
      .bits_i   (10'({decode_bytes, 3'b000})),
      .payload_i(decode_word[RawBits-1:0] & byte_mask[RawBits-1:0]),
      .events_o (expected),
      .count_o  (expected_count)
  );

  logic active_q;
  logic [KSC_WORD_W-1:0] expected_q;
  logic [KSC_COUNT_W-1:0] expected_count_q;
  logic [KSC_COUNT_W-1:0] seen_q;
  logic any_q;
  logic [KSC_STAB_W-1:0] last_q;
  logic [TimeW-1:0] cycles_q;
  logic rules_held_q;

  logic lanes_exact;
  logic [KSC_COUNT_W-1:0] seen_now;
  logic [KSC_STAB_W-1:0] last_now;
  logic any_now;

  always_comb begin
    lanes_exact = 1'b1;
    seen_now = seen_q;
    last_now = last_q;
    any_now = any_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (index_valid[lane]) begin
        if ((index[lane] >= KSC_STAB_W'(KSC_WORD_W)) || !expected_q[index[lane][5:0]] ||
            (any_now && (index[lane] <= last_now))) begin
          lanes_exact = 1'b0;
        end
        seen_now = seen_now + 1'b1;
        last_now = index[lane];
        any_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      expected_q <= '0;
      expected_count_q <= '0;
      seen_q <= '0;
      any_q <= 1'b0;
      last_q <= '0;
      cycles_q <= '0;
      rules_held_q <= 1'b1;
    end else begin
      rules_held_q <= rules_held_q && decoder_free && start_legal;
      if (decode_start) begin
        active_q <= 1'b1;
        expected_q <= expected;
        expected_count_q <= expected_count;
        seen_q <= '0;
        any_q <= 1'b0;
        last_q <= '0;
        cycles_q <= '0;
      end else begin
        if (decode_done) begin
          active_q <= 1'b0;
        end
        seen_q <= seen_now;
        last_q <= last_now;
        any_q <= any_now;
        if (active_q && cycles_q != '1) begin
          cycles_q <= cycles_q + 1'b1;
        end
      end
    end
  end

  // ExactIndices, QuietWhenIdle and SegmentBounded of decode-*. Without the
  // specification's decoder we take only that its indices lie below n.
  logic decoder_exact;
  logic below_n;

  always_comb begin
    below_n = 1'b1;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (index_valid[lane] && (index[lane] >= KSC_STAB_W'(Stabilizers))) begin
        below_n = 1'b0;
      end
    end
  end

  assign decoder_exact = active_q ? ((FIT ? (lanes_exact && (!decode_done ||
      (seen_now == expected_count_q))) : below_n) && (cycles_q < TimeW'(MAX_CYCLES))) :
      ((index_valid == '0) && !decode_done);

  // ---------------------------------------------------------------------------
  // The segment checker's header rules
  // ---------------------------------------------------------------------------

  logic head_data;
  logic [KSC_COUNT_W-1:0] raw_events;
  logic header_legal;
  logic held_q;
  ksc_rx_payload_t held_word_q;

  assign head_data = (seg_i.desc.status == REC_DATA) || (seg_i.desc.status == REC_DATA_RESET);

  always_comb begin
    raw_events = '0;
    for (int unsigned b = 0; b < Stabilizers; b++) begin
      raw_events = raw_events + KSC_COUNT_W'(seg_i.data[b]);
    end
  end

  // One word per segment, of our distance; a DATA header names one of the
  // seven codings with its own length, and RAW the count of its events
  assign header_legal = seg_i.first && seg_i.last && (seg_i.desc.distance == DIST_CODE) &&
      (!head_data || ((seg_i.desc.coding <= CODING_RICE6) &&
      (seg_i.desc.coding >= 3'(CODING_LOW)) && (seg_i.desc.coding <= 3'(CODING_HIGH)) &&
      (32'(seg_i.bytes) == 32'(seg_i.desc.length)) &&
      ((seg_i.desc.coding == CODING_RAW) ?
      ((seg_i.bytes == 4'(RawBytes)) && (seg_i.desc.raw_count == raw_events)) :
      (seg_i.bytes <= 4'(RawBytes)))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_word_q <= '0;
    end else begin
      held_q <= seg_valid_i && !seg_ready;
      held_word_q <= seg_i;
    end
  end


  // ---------------------------------------------------------------------------
  // Invariants of the induction
  // ---------------------------------------------------------------------------

  // The open segments are the one in the decoder if it has records, the
  // status markers still to go in, and a reserved segment that waits for the
  // decoder, in that order
  logic decoder_records;
  logic waiting;
  logic [OpenPtrW:0] pending;
  logic open_shape;
  logic fifo_matches;
  logic front_matches;
  logic seen_fits;

  assign decoder_records = u_recon.u_feed.decode_active_q && !u_recon.u_feed.decode_bitmap_q &&
      !u_recon.u_feed.decode_silent_q;
  assign waiting = (u_recon.state_q == 4'd3) && !u_recon.silent_q;
  assign pending = (OpenPtrW + 1)'(u_recon.u_feed.status_pending_q);

  always_comb begin
    open_shape = (open_count_q <= (OpenPtrW + 1)'(Contexts)) &&
        (open_count_q == (OpenPtrW + 1)'(decoder_records) + pending + (OpenPtrW + 1)'(waiting)) &&
        (open_write_q - open_read_q == open_count_q[OpenPtrW-1:0]);
    for (int i = 0; i < (1 << OpenPtrW); i++) begin
      if ((OpenPtrW + 1)'(i) < open_count_q) begin
        automatic ksc_recon_context_t entry = open_q[OpenPtrW'(open_read_q+OpenPtrW'(i))];
        automatic logic first = (i == 0) && decoder_records;
        automatic logic newest = ((OpenPtrW + 1)'(i) + 1'b1 == open_count_q) && waiting;
        if ((entry.status_only != !(first || newest)) || (entry.distance != DIST_CODE) ||
            (entry.cells == '0)) begin
          open_shape = 1'b0;
        end
        if (FIT && first && (RecordsW'(expected_count_q) > RecordsW'({entry.cells, 2'b00}))) begin
          open_shape = 1'b0;
        end
        if (FIT && newest && (RecordsW'(expected_count) > RecordsW'({entry.cells, 2'b00}))) begin
          open_shape = 1'b0;
        end
      end
    end
  end

  // The context queue says it is ready from the second cycle after reset on
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  assign fifo_matches = (u_recon.u_pack.u_contexts.count_q <= 3'(Contexts)) &&
      ((u_recon.u_pack.u_contexts.push_ready_q == (u_recon.u_pack.u_contexts.count_q != 3'(Contexts))) ||
      (!settled_q && (u_recon.u_pack.u_contexts.count_q == '0))) &&
      (u_recon.u_pack.u_contexts.pop_valid_q == (u_recon.u_pack.u_contexts.count_q != '0)) &&
      (4'(u_recon.u_pack.u_contexts.count_q) == open_count_q + 4'(u_recon.u_pack.stage1_end_q) +
      4'(u_recon.u_pack.stage2_end_q) + 4'(u_recon.u_pack.stage3_end_q));

  // The front end's registered head while its word waits
  logic head_held;
  logic head_matches;

  assign head_held = (u_recon.state_q == 4'd1) || (u_recon.state_q == 4'd3) ||
      (u_recon.state_q == 4'd2);
  assign head_matches = !head_held ||
      ((u_recon.data_q == ((u_recon.desc_q.status == REC_DATA) ||
      (u_recon.desc_q.status == REC_DATA_RESET))) &&
      (u_recon.raw_q == (u_recon.desc_q.coding == CODING_RAW)) &&
      (!u_recon.data_q || (u_recon.desc_q.coding <= CODING_RICE6)) &&
      (!u_recon.bitmap_q || u_recon.data_q) && (!u_recon.aged_q || !u_recon.enabled_q) &&
      (!u_recon.silent_q || (u_recon.state_q == 4'd3)) &&
      ((u_recon.state_q != 4'd3) || (u_recon.data_q && (u_recon.silent_q || !u_recon.bitmap_q))) &&
      (u_recon.defects_q == ((u_recon.desc_q.coding == CODING_RAW) ? u_recon.desc_q.raw_count :
      ksc_recon_code_bound(u_recon.desc_q.coding, u_recon.desc_q.distance,
      {u_recon.desc_q.length, 3'b000}))) &&
      (!u_recon.data_q || (u_recon.state_q == 4'd2) || !u_recon.words_done_q) &&
      (!u_recon.data_q || !u_recon.words_done_q || (u_recon.state_q != 4'd2)));

  // A bitmap segment runs alone
  logic bitmap_alone;

  assign bitmap_alone = !((u_recon.state_q == 4'd6) || (u_recon.state_q == 4'd7) ||
      (u_recon.state_q == 4'd8)) || (u_recon.data_q && u_recon.bitmap_q && u_recon.enabled_q &&
      !u_recon.silent_q && (open_count_q == '0) && (pending == '0) &&
      (!u_recon.u_feed.decode_active_q || u_recon.u_feed.decode_bitmap_q));

  // Our decoder books, the front end's segment and its held word
  assign front_matches = head_matches && bitmap_alone && rules_held_q && (u_recon.state_q <= 4'd8) &&
      (active_q == u_recon.u_feed.decode_active_q) &&
      (active_q == decode_busy) && !u_recon.u_feed.pair_pending_q &&
      !u_recon.u_feed.pair_feeding_q && !u_recon.pair_q && !u_recon.from_pair_q &&
      !u_recon.pair_fail_q &&
      (!u_recon.u_feed.decode_active_q || (u_recon.u_feed.decode_layout_q == layout_of(DIST_CODE))) &&
      ((u_recon.state_q == 4'd0) || ((u_recon.desc_q.distance == DIST_CODE) &&
      (u_recon.layout_q == layout_of(DIST_CODE)))) &&
      (!((u_recon.state_q == 4'd1) || (u_recon.state_q == 4'd3) ||
      ((u_recon.state_q == 4'd2) && !u_recon.words_done_q)) ||
      (held_q && !u_recon.words_done_q && (held_word_q.desc == u_recon.desc_q))) &&
      (decoder_records ? (records_q == RecordsW'(seen_q)) : (records_q == '0));

  // Indices seen so far are distinct expected ones up to the last
  function automatic logic [KSC_COUNT_W-1:0] events_to(input logic [KSC_WORD_W-1:0] events,
                                                       input logic [KSC_STAB_W-1:0] last);
    logic [KSC_COUNT_W-1:0] total;
    total = '0;
    for (int unsigned b = 0; b < Stabilizers; b++) begin
      if (KSC_STAB_W'(b) <= last) begin
        total = total + KSC_COUNT_W'(events[b]);
      end
    end
    return total;
  endfunction

  function automatic logic [KSC_COUNT_W-1:0] events_all(input logic [KSC_WORD_W-1:0] events);
    logic [KSC_COUNT_W-1:0] total;
    total = '0;
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      total = total + KSC_COUNT_W'(events[b]);
    end
    return total;
  endfunction

  assign seen_fits = !FIT || !active_q || ((expected_count_q == events_all(expected_q)) &&
      (any_q ? ((last_q < KSC_STAB_W'(Stabilizers)) && (seen_q <= events_to(expected_q, last_q))) :
      (seen_q == '0)));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!seg_valid_i || header_legal);
      assume (!held_q || (seg_valid_i && (seg_i == held_word_q)));
      assume (!reserve_ok_i || u_recon.reserve_valid_o);
      assume (!(rules_held_q && decoder_free && start_legal) || decoder_exact);
    end
  end

  PushTaken :
  assert property (@(posedge clk_i) !rst_ni || push_taken);
  ValidIsPrefix :
  assert property (@(posedge clk_i) !rst_ni || valid_is_prefix);
  RecordsHaveContext :
  assert property (@(posedge clk_i) !rst_ni || records_have_context);
  StatusHasNoRecords :
  assert property (@(posedge clk_i) !rst_ni || status_has_no_records);
  CellsNotZero :
  assert property (@(posedge clk_i) !rst_ni || cells_not_zero);
  if (FIT) begin : gen_fit
    RecordsFit :
    assert property (@(posedge clk_i) !rst_ni || records_fit);
  end
  LayoutExact :
  assert property (@(posedge clk_i) !rst_ni || layout_exact);
  DecoderFree :
  assert property (@(posedge clk_i) !rst_ni || decoder_free);
  StartLegal :
  assert property (@(posedge clk_i) !rst_ni || start_legal);
  OpenShape :
  assert property (@(posedge clk_i) !rst_ni || open_shape);
  FifoMatches :
  assert property (@(posedge clk_i) !rst_ni || fifo_matches);
  FrontMatches :
  assert property (@(posedge clk_i) !rst_ni || front_matches);
  SeenFits :
  assert property (@(posedge clk_i) !rst_ni || seen_fits);
`else
  `KSC_ASSUME(HeaderLegal, seg_valid_i |-> header_legal)

  // Round rules of the timebase, which the reference store's TagAge needs.
  // The number steps by one in the strobe's own cycle (any value with a
  // counter write) and strobes are at least the shortest round period apart,
  // so a segment taken inside the round window has its slot written before
  // the strobe that clears it. The proof leaves round and strobe free,
  // because it cuts the reference store free.
  logic [KSC_ROUND_W-1:0] previous_round_q;
  logic round_seen_q;
  logic strobe_seen_q;
  int unsigned since_strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_round_q <= '0;
      round_seen_q <= 1'b0;
      strobe_seen_q <= 1'b0;
      since_strobe_q <= 0;
    end else begin
      previous_round_q <= round_i;
      round_seen_q <= 1'b1;
      if (strobe_i) begin
        strobe_seen_q  <= 1'b1;
        since_strobe_q <= 1;
      end else if (since_strobe_q < KSC_PERIOD_MIN) begin
        since_strobe_q <= since_strobe_q + 1;
      end
    end
  end

  `KSC_ASSUME(
      RoundSteps,
      (round_seen_q && !reference_clear_i) |-> (round_i == previous_round_q + KSC_ROUND_W'(strobe_i)))
  `KSC_ASSUME(ClearWithStrobe, reference_clear_i |-> strobe_i)
  `KSC_ASSUME(StrobesApart, (strobe_i && strobe_seen_q) |-> (since_strobe_q >= KSC_PERIOD_MIN))

  // A later round is a numbering error, which the segment checker discards
  `KSC_ASSUME(SegmentNotAhead, seg_valid_i |-> ksc_round_at_or_after(round_i, seg_i.desc.round))

  // A counter write moves the number and the index alike here
  `KSC_ASSUME(IndexIsNumber, seg_valid_i |-> (seg_i.desc.round_index == seg_i.desc.round))

  `KSC_ASSERT(PushTaken, push_taken)
  `KSC_ASSERT(ValidIsPrefix, valid_is_prefix)
  `KSC_ASSERT(RecordsHaveContext, records_have_context)
  `KSC_ASSERT(StatusHasNoRecords, status_has_no_records)
  `KSC_ASSERT(CellsNotZero, cells_not_zero)
  if (FIT) begin : gen_fit
    `KSC_ASSERT(RecordsFit, records_fit)
  end
  `KSC_ASSERT(LayoutExact, layout_exact)
  `KSC_ASSERT(DecoderFree, decoder_free)
  `KSC_ASSERT(StartLegal, start_legal)
  `KSC_ASSERT(DecoderExact, decoder_exact)
`endif

  logic unused;

  assign unused = ^{seg_ready, decode_last, cycles_q, held_q, held_word_q};

endmodule
