// Unit test of the defect coder against a behavioural sizer, chooser and encoder
`timescale 1ns / 1ps

module tb_ksc_tx_coder;

  import ksc_pkg::*;
  import ksc_tx_coder_pkg::KSC_STORE_WORDS;
  import ksc_tx_coder_pkg::KSC_ROUND_QUEUE;

  localparam int unsigned NumCodings = 7;
  localparam int unsigned NumSent = 8;
  localparam int unsigned InnerBits = 3;
  localparam int unsigned TimeoutCycles = 400000;

  // ---------------------------------------------------------------------------
  // Reference model, written from the interface specification
  // ---------------------------------------------------------------------------

  function automatic int stabilizer_count(int code);
    int distance;
    distance = 2 * code + 1;
    return distance * distance - 1;
  endfunction

  function automatic int index_bits(int stabilizers);
    int width;
    width = 0;
    while ((1 << width) < stabilizers) width++;
    return width;
  endfunction

  function automatic int beat_count(int code);
    return (stabilizer_count(code) + 63) / 64;
  endfunction

  // Bit counts of the seven codings, RAW first
  function automatic void size_codings(input int code, input int defects[$],
                                       output int bits[NumCodings]);
    int stabilizers;
    int previous;
    int gap;
    stabilizers = stabilizer_count(code);
    bits[0] = stabilizers;
    bits[1] = defects.size() * index_bits(stabilizers);
    for (int k = 2; k <= 6; k++) begin
      bits[k]  = 0;
      previous = -1;
      foreach (defects[i]) begin
        gap = defects[i] - previous - 1;
        bits[k] += (gap >> k) + 1 + k;
        previous = defects[i];
      end
    end
  endfunction

  function automatic int bytes_of(int bits);
    return (bits + 7) / 8;
  endfunction

  function automatic int choose_coding(input int bits[NumCodings], input ksc_comp_mode_e mode);
    int best;
    int best_rice;
    best = 0;
    for (int coding = 1; coding < NumCodings; coding++) begin
      if (bytes_of(bits[coding]) < bytes_of(bits[best])) best = coding;
    end
    best_rice = 2;
    for (int coding = 3; coding < NumCodings; coding++) begin
      if (bytes_of(bits[coding]) < bytes_of(bits[best_rice])) best_rice = coding;
    end
    case (mode)
      COMP_AUTO: return best;
      COMP_RAW: return 0;
      COMP_SPARSE: return (bytes_of(bits[1]) > bytes_of(bits[0])) ? 0 : 1;
      default: return (bytes_of(bits[best_rice]) > bytes_of(bits[0])) ? 0 : best_rice;
    endcase
  endfunction

  // Stream bits of one coding: fields least significant bit first
  function automatic void encode_stream(input int code, input int defects[$], input int coding,
                                        inout bit stream[$]);
    int stabilizers;
    int width;
    int previous;
    int gap;
    int next;
    stabilizers = stabilizer_count(code);
    if (coding == 0) begin
      next = 0;
      for (int index = 0; index < stabilizers; index++) begin
        if (next < defects.size() && defects[next] == index) begin
          stream.push_back(1'b1);
          next++;
        end else begin
          stream.push_back(1'b0);
        end
      end
    end else if (coding == 1) begin
      width = index_bits(stabilizers);
      foreach (defects[i]) begin
        for (int b = 0; b < width; b++) stream.push_back(defects[i][b]);
      end
    end else begin
      previous = -1;
      foreach (defects[i]) begin
        gap = defects[i] - previous - 1;
        repeat (gap >> coding) stream.push_back(1'b1);
        stream.push_back(1'b0);
        for (int b = 0; b < coding; b++) stream.push_back(gap[b]);
        previous = defects[i];
      end
    end
  endfunction

  function automatic void stream_bytes(input bit stream[$], input bit pad,
                                       output byte unsigned payload[$]);
    byte unsigned value;
    payload.delete();
    while (stream.size() % 8 != 0) stream.push_back(pad);
    for (int first = 0; first < stream.size(); first += 8) begin
      value = '0;
      for (int b = 0; b < 8; b++) value[b] = stream[first+b];
      payload.push_back(value);
    end
  endfunction

  // Payload bytes of one independent coding
  function automatic void encode(input int code, input int defects[$], input int coding,
                                 output byte unsigned payload[$]);
    bit stream[$];
    encode_stream(code, defects, coding, stream);
    stream_bytes(stream, coding >= 2, payload);
  endfunction

  // PAIR against the previous round: its new events, mask length and inner coding
  function automatic void new_events(input int previous[$], input int defects[$],
                                     output int fresh[$]);
    fresh.delete();
    foreach (defects[i]) begin
      int hits[$];
      hits = previous.find_first_index(x) with (x == defects[i]);
      if (hits.size() == 0) fresh.push_back(defects[i]);
    end
  endfunction

  function automatic void size_pair(input int code, input int previous[$], input int defects[$],
                                    output int inner, output int inner_bits, output int bits);
    int fresh[$];
    int fresh_bits[NumCodings];
    new_events(previous, defects, fresh);
    inner = 0;
    inner_bits = 0;
    if (fresh.size() > 0) begin
      size_codings(code, fresh, fresh_bits);
      inner = 1;
      inner_bits = fresh_bits[1];
      for (int k = 2; k <= 6; k++) begin
        if (fresh_bits[k] < inner_bits) begin
          inner = k;
          inner_bits = fresh_bits[k];
        end
      end
    end
    bits = InnerBits + previous.size() + inner_bits;
  endfunction

  function automatic void encode_pair(input int code, input int previous[$], input int defects[$],
                                      output byte unsigned payload[$]);
    bit stream[$];
    int fresh[$];
    int inner;
    int inner_bits;
    int bits;
    size_pair(code, previous, defects, inner, inner_bits, bits);
    new_events(previous, defects, fresh);
    for (int b = 0; b < InnerBits; b++) stream.push_back(inner[b]);
    foreach (previous[j]) begin
      int hits[$];
      hits = defects.find_first_index(x) with (x == previous[j]);
      stream.push_back(hits.size() > 0);
    end
    if (inner != 0) encode_stream(code, fresh, inner, stream);
    stream_bytes(stream, inner >= 2, payload);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------

  class expected_segment;
    ksc_tx_seg_desc_t desc;
    byte unsigned payload[$];
    int defects;
    int words;
    longint last_accept;
    int phase;
  endclass

  class expected_sizes;
    int bits[NumCodings];
    int new_bits[NumCodings];
    int mask_bits;
  endclass

  typedef struct {
    int patch;
    bit allowed;
    bit paired;
  } expected_decision_t;

  expected_decision_t decision_q[$];

  ksc_event_beat_t drive_q[$];
  expected_segment segment_q[$];
  expected_segment accept_q[$];
  expected_sizes sizes_q[$];

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic evt_valid;
  logic evt_ready;
  ksc_event_beat_t evt;
  logic seg_valid;
  logic seg_ready;
  ksc_tx_payload_t seg;
  logic [KSC_MAX_PATCHES-1:0] pair_allowed;
  logic decision_valid;
  ksc_pair_decision_t decision;

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  ksc_tx_coder u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .evt_valid_i     (evt_valid),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .pair_allowed_i  (pair_allowed),
      .decision_valid_o(decision_valid),
      .decision_o      (decision),
      .seg_valid_o     (seg_valid),
      .seg_ready_i     (seg_ready),
      .seg_o           (seg)
  );

  // ---------------------------------------------------------------------------
  // Driver, monitor and measurements
  // ---------------------------------------------------------------------------

  longint cycle;
  int errors;
  int input_gap_percent;
  int output_ready_percent;
  int phase;
  int words_in_flight;
  int round_words_left;

  // Per-phase measurements
  longint phase_first_accept;
  longint phase_last_accept;
  longint round_first_accept;
  int phase_rounds;
  int phase_words;
  real worst_rate;
  int worst_rate_defects;
  longint worst_rate_cycles;
  int latency_min;
  int latency_max;
  int coding_seen[2][NumSent];
  int inner_seen[NumCodings];
  int pair_ties;

  expected_segment rate_round;
  int store_used_max;
  int rounds_queued_max;
  byte unsigned got_payload[$];
  ksc_tx_seg_desc_t got_desc;
  bit got_open;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Input: valid never drops while it waits for ready
  initial begin
    tb_ksc_common_pkg::tb_seed_process(1);
    forever @(posedge clk) begin
      if (!rst_n) begin
        evt_valid <= 1'b0;
        evt <= '0;
      end else begin
        if (evt_valid && evt_ready) begin
          void'(drive_q.pop_front());
          if (phase_first_accept < 0) phase_first_accept = cycle;
          phase_last_accept = cycle;
          if (evt.first) begin
            // The previous round took the input from its first word until now
            if (rate_round != null && rate_round.defects > 8 * rate_round.words &&
                input_gap_percent == 0 && output_ready_percent == 100) begin
              real rate;
              rate = real'(rate_round.defects) / real'(cycle - round_first_accept);
              if (rate < worst_rate) begin
                worst_rate = rate;
                worst_rate_defects = rate_round.defects;
                worst_rate_cycles = cycle - round_first_accept;
              end
            end
            rate_round = accept_q[0];
            round_first_accept = cycle;
          end
          if (evt.has_events) phase_words++;
          if (evt.last) begin
            expected_segment head;
            head = accept_q.pop_front();
            head.last_accept = cycle;
            phase_rounds++;
          end
        end
        if (evt_valid && !evt_ready) begin
          evt_valid <= 1'b1;
        end else if (drive_q.size() > 0 && $urandom_range(99) >= input_gap_percent) begin
          evt_valid <= 1'b1;
          evt <= drive_q[0];
        end else begin
          evt_valid <= 1'b0;
        end
      end
    end
  end

  initial begin
    tb_ksc_common_pkg::tb_seed_process(2);
    forever @(posedge clk) begin
      if (!rst_n) begin
        seg_ready <= 1'b0;
      end else begin
        seg_ready <= ($urandom_range(99) < output_ready_percent);
      end
    end
  end

  // Output: collect a segment and compare it with the reference
  always @(posedge clk) begin
    if (rst_n && seg_valid && seg_ready) begin
      if (seg.first != !got_open) fail($sformatf("first flag %0d out of place", seg.first));
      if (seg.first) begin
        got_desc = seg.desc;
        got_payload.delete();
        if (segment_q.size() > 0 && segment_q[0].last_accept >= 0) begin
          int latency;
          latency = int'(cycle - segment_q[0].last_accept);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end else if (seg.desc != got_desc) begin
        fail("descriptor changed inside a segment");
      end
      if (!seg.last && seg.bytes != 4'd8) fail($sformatf("inner word with %0d bytes", seg.bytes));
      for (int b = 0; b < seg.bytes; b++) got_payload.push_back(seg.data[8*b+:8]);
      got_open = !seg.last;
      if (seg.last) check_segment();
    end
  end

  // Pair-allowed for the next decision: only the decided patch's bit carries
  // the expected value, so a decision that reads another bit goes wrong
  function automatic logic [KSC_MAX_PATCHES-1:0] allowed_for_head();
    if (decision_q.size() == 0) return '0;
    return decision_q[0].allowed ? (KSC_MAX_PATCHES'(1) << decision_q[0].patch) :
        ~(KSC_MAX_PATCHES'(1) << decision_q[0].patch);
  endfunction

  // Called from the stimulus, which never adds a round while it is decided
  function automatic void offer_allowed();
    pair_allowed = allowed_for_head();
  endfunction

  always @(posedge clk) begin
    if (rst_n && decision_valid) begin
      if (decision_q.size() == 0) begin
        fail("coding decision with nothing expected");
      end else begin
        if (int'(decision.patch) != decision_q[0].patch || decision.paired != decision_q[0].paired)
        begin
          fail($sformatf(
               "decision: patch %0d paired %0d, expected patch %0d paired %0d",
               decision.patch,
               decision.paired,
               decision_q[0].patch,
               decision_q[0].paired
               ));
        end
        void'(decision_q.pop_front());
        pair_allowed <= allowed_for_head();
      end
    end
  end

  function automatic string hex_bytes(input byte unsigned bytes[$]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02X ", bytes[i])};
    return text;
  endfunction

  task automatic check_segment();
    expected_segment want;
    if (segment_q.size() == 0) begin
      fail("segment with nothing expected");
      return;
    end
    want = segment_q.pop_front();
    if (got_desc != want.desc) begin
      fail($sformatf("descriptor: got %p, expected %p", got_desc, want.desc));
    end
    if (got_payload != want.payload) begin
      fail($sformatf(
           "payload of patch %0d round %0d coding %0d:\n  got      %s\n  expected %s",
           want.desc.patch,
           want.desc.round,
           want.desc.coding,
           hex_bytes(
               got_payload
           ),
           hex_bytes(
               want.payload
           )
           ));
    end
    if (got_desc.kind == SEG_DATA) coding_seen[want.phase][got_desc.coding]++;
    if (got_desc.kind == SEG_DATA && got_desc.coding == CODING_PAIR && got_payload.size() > 0) begin
      if (got_payload[0][2:0] < NumCodings) inner_seen[got_payload[0][2:0]]++;
    end
  endtask

  // Packer word timing. A payload word that is not its segment's last must
  // leave the packer in the first cycle its 64 bits are in and the gate takes
  // it, and once the final slice is in, the rest leave one per cycle. Run
  // words are only counted at their slice's handshake, so the bit count may
  // lag the packer but never leads it.
  int pack_bits;
  int pack_words;
  int pack_length;
  bit pack_final;
  int pack_early_chances;

  always @(posedge clk) begin
    if (!rst_n) begin
      pack_bits   = 0;
      pack_words  = 0;
      pack_length = 0;
      pack_final  = 1'b0;
    end else begin
      if (u_dut.word_ready && !u_dut.word_valid) begin
        if (pack_final) begin
          fail("packer idle with its final slice in");
        end else if (64 * (pack_words + 1) <= pack_bits && 8 * (pack_words + 1) < pack_length) begin
          fail($sformatf(
               "packer holds word %0d of a %0d-byte segment with %0d bits in",
               pack_words,
               pack_length,
               pack_bits
               ));
        end
      end
      if (u_dut.word_ready && !pack_final && 64 * (pack_words + 1) <= pack_bits &&
          8 * (pack_words + 2) >= pack_length) begin
        pack_early_chances++;
      end

      if (u_dut.word_valid && u_dut.word_ready) begin
        pack_words++;
        if (u_dut.word.last) begin
          pack_bits  = 0;
          pack_words = 0;
          pack_final = 1'b0;
        end
      end
      if (u_dut.pack_valid && u_dut.pack_ready) begin
        pack_length = int'(u_dut.pack_slice.desc.length);
        pack_bits += int'(u_dut.pack_slice.length) + 64 * int'(u_dut.pack_slice.run_words);
        if (u_dut.pack_slice.final_slice) pack_final = 1'b1;
      end
    end
  end

  // Credit limits of pass one must be reached by the stalled phases
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_dut.u_size.used_q) > store_used_max) store_used_max = int'(u_dut.u_size.used_q);
      if (int'(u_dut.u_size.rounds_q) > rounds_queued_max) begin
        rounds_queued_max = int'(u_dut.u_size.rounds_q);
      end
    end
  end

  // Bit counts of every coding, taken where pass one finishes a round
  always @(posedge clk) begin
    if (rst_n && u_dut.u_size.total_valid_q) begin
      expected_sizes want;
      int got_bits[NumCodings];
      if (sizes_q.size() == 0) begin
        fail("sized round with nothing expected");
      end else begin
        want = sizes_q.pop_front();
        got_bits[0] = want.bits[0];
        got_bits[1] = int'(u_dut.u_size.total_sparse_q);
        for (int k = 2; k <= 6; k++) got_bits[k] = int'(u_dut.u_size.total_rice_q[k-2]);
        for (int coding = 1; coding < NumCodings; coding++) begin
          if (got_bits[coding] != want.bits[coding]) begin
            fail($sformatf(
                 "coding %0d: %0d bits, expected %0d", coding, got_bits[coding], want.bits[coding]
                 ));
          end
        end
        got_bits[1] = int'(u_dut.u_size.total_new_sparse_q);
        for (int k = 2; k <= 6; k++) got_bits[k] = int'(u_dut.u_size.total_new_rice_q[k-2]);
        for (int coding = 1; coding < NumCodings; coding++) begin
          if (got_bits[coding] != want.new_bits[coding]) begin
            fail($sformatf(
                 "new events in coding %0d: %0d bits, expected %0d",
                 coding,
                 got_bits[coding],
                 want.new_bits[coding]
                 ));
          end
        end
        if (int'(u_dut.u_size.total_mask_q) != want.mask_bits) begin
          fail($sformatf("mask length %0d, expected %0d", u_dut.u_size.total_mask_q, want.mask_bits
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Queue one round: its event words, the bit counts and the segment
  task automatic add_round(input int code, input int defects[$], input ksc_comp_mode_e mode,
                           input ksc_round_status_e status, input bit reset,
                           input int incomplete_kind, input byte unsigned spec_payload[$]);
    int none[$];
    add_pair_round(code, defects, mode, status, reset, incomplete_kind, spec_payload, none, 1'b0,
                   PAIR_OFF, 1'b0, -1, -1);
  endtask

  // The same with the previous round's events, whether they count (prev_data),
  // the pair mode and pair-allowed. A patch of -1 is drawn at random, and
  // want_pair of 0 or 1 is checked against the reference choice.
  task automatic add_pair_round(input int code, input int defects[$], input ksc_comp_mode_e mode,
                                input ksc_round_status_e status, input bit reset,
                                input int incomplete_kind, input byte unsigned spec_payload[$],
                                input int previous[$], input bit prev_data,
                                input ksc_pair_mode_e pair_mode, input bit allowed,
                                input int want_pair, input int patch_choice);
    ksc_event_beat_t word;
    expected_decision_t decision_want;
    int fresh[$];
    int inner;
    int inner_bits;
    int pair_bits;
    int independent_bytes;
    bit paired;
    expected_segment segment;
    expected_sizes sizes;
    int beats;
    int sent_beats;
    int coding;
    int patch;
    int tag;
    int strobe;
    bit closing;
    int next;

    beats = beat_count(code);
    patch = (patch_choice < 0) ? $urandom_range(KSC_MAX_PATCHES - 1) : patch_choice;
    tag = $urandom_range(16'hFFFF);
    strobe = $urandom_range(16'hFFFF);
    sent_beats = beats;
    closing = 1'b0;
    if (status == ROUND_INCOMPLETE) begin
      // 0: early TLAST, 1: all beats, 2: beats then a closing word
      if (incomplete_kind == 0 && beats > 1) sent_beats = $urandom_range(beats - 1, 1);
      if (incomplete_kind == 2) begin
        sent_beats = $urandom_range(beats, 1);
        closing = 1'b1;
      end
    end

    // Defects of the beats that were sent
    while (defects.size() > 0 && defects[$] >= 64 * sent_beats) void'(defects.pop_back());
    while (previous.size() > 0 && previous[$] >= 64 * sent_beats) void'(previous.pop_back());

    segment = new();
    sizes   = new();
    size_codings(code, defects, sizes.bits);
    new_events(previous, defects, fresh);
    size_codings(code, fresh, sizes.new_bits);
    sizes.mask_bits = previous.size();
    size_pair(code, previous, defects, inner, inner_bits, pair_bits);
    segment.desc = '0;
    segment.desc.patch = KSC_PATCH_W'(patch);
    segment.desc.distance = KSC_DIST_W'(code);
    segment.desc.round = KSC_ROUND_W'(tag);
    segment.desc.strobe_time = KSC_TX_TIME_W'(strobe);
    segment.defects = defects.size();
    segment.words = sent_beats;
    segment.last_accept = -1;
    segment.phase = (phase > 0);
    if (status == ROUND_OK) begin
      coding = choose_coding(sizes.bits, mode);
      independent_bytes = bytes_of(sizes.bits[coding]);
      paired = 1'b0;
      if (prev_data && !reset && allowed) begin
        if (pair_mode == PAIR_AUTO) paired = bytes_of(pair_bits) < independent_bytes;
        if (pair_mode == PAIR_ALWAYS) paired = bytes_of(pair_bits) <= bytes_of(sizes.bits[0]);
      end
      if (pair_mode == PAIR_AUTO && prev_data && !reset && allowed && bytes_of(
              pair_bits
          ) == independent_bytes) begin
        pair_ties++;
      end
      if (want_pair >= 0 && paired != want_pair[0]) begin
        fail($sformatf("reference choice: paired %0d, the case expects %0d", paired, want_pair));
      end
      decision_want.patch   = patch;
      decision_want.allowed = allowed;
      decision_want.paired  = paired;
      decision_q.push_back(decision_want);
      offer_allowed();
      segment.desc.kind  = SEG_DATA;
      segment.desc.reset = reset;
      if (paired) begin
        segment.desc.coding = CODING_PAIR;
        segment.desc.length = KSC_LEN_W'(bytes_of(pair_bits));
        encode_pair(code, previous, defects, segment.payload);
        if (segment.payload.size() != bytes_of(pair_bits)) fail("reference PAIR length");
      end else begin
        segment.desc.coding = 3'(coding);
        segment.desc.length = KSC_LEN_W'(independent_bytes);
        encode(code, defects, coding, segment.payload);
        if (segment.payload.size() != independent_bytes) fail("reference length");
      end
      if (spec_payload.size() > 0 && segment.payload != spec_payload) begin
        fail($sformatf(
             "reference encoder disagrees with the specification: %s", hex_bytes(segment.payload)));
      end
    end else begin
      segment.desc.kind = SEG_ERASURE;
      case (status)
        ROUND_READOUT: segment.desc.coding = ERASE_CAUSE_READOUT;
        ROUND_INCOMPLETE: segment.desc.coding = ERASE_CAUSE_INCOMPLETE;
        default: segment.desc.coding = ERASE_CAUSE_HISTORY;
      endcase
    end

    next = 0;
    for (int beat = 0; beat < sent_beats; beat++) begin
      word = '0;
      for (int b = 0; b < 64; b++) begin
        if (next < defects.size() && defects[next] == 64 * beat + b) begin
          word.events[b] = 1'b1;
          next++;
        end
      end
      foreach (previous[i]) begin
        if (previous[i] / 64 == beat) word.prev_events[previous[i]%64] = 1'b1;
      end
      word.prev_data = prev_data;
      word.pair_mode = pair_mode;
      word.patch = KSC_PATCH_W'(patch);
      word.round = KSC_ROUND_W'(tag);
      word.distance = KSC_DIST_W'(code);
      word.comp_mode = mode;
      word.beat = KSC_BEAT_W'(beat);
      word.first = (beat == 0);
      word.has_events = 1'b1;
      word.strobe_time = KSC_TX_TIME_W'(strobe);
      // Status and reset count only on the last word
      word.status = ksc_round_status_e'($urandom_range(3));
      word.reset = $urandom_range(1);
      if (beat == sent_beats - 1 && !closing) begin
        word.last   = 1'b1;
        word.status = status;
        word.reset  = reset && (status == ROUND_OK);
      end
      drive_q.push_back(word);
    end
    if (closing) begin
      word = '0;
      word.patch = KSC_PATCH_W'(patch);
      word.round = KSC_ROUND_W'(tag);
      word.distance = KSC_DIST_W'(code);
      word.comp_mode = mode;
      word.beat = KSC_BEAT_W'(sent_beats);
      word.last = 1'b1;
      word.status = status;
      word.strobe_time = KSC_TX_TIME_W'(strobe);
      word.prev_data = prev_data;
      word.pair_mode = pair_mode;
      drive_q.push_back(word);
    end

    segment_q.push_back(segment);
    accept_q.push_back(segment);
    sizes_q.push_back(sizes);
  endtask

  function automatic void random_defects(input int code, input int density_ppm,
                                         output int defects[$]);
    defects.delete();
    for (int index = 0; index < stabilizer_count(code); index++) begin
      if ($urandom_range(999999) < density_ppm) defects.push_back(index);
    end
  endfunction

  task automatic add_random_round(input int code, input int density_ppm, input int erasure_percent);
    int defects[$];
    byte unsigned none[$];
    ksc_comp_mode_e mode;
    ksc_round_status_e status;
    int pick;
    random_defects(code, density_ppm, defects);
    pick   = $urandom_range(99);
    mode   = (pick < 70) ? COMP_AUTO : ksc_comp_mode_e'($urandom_range(3));
    status = ROUND_OK;
    if ($urandom_range(99) < erasure_percent) status = ksc_round_status_e'($urandom_range(3, 1));
    add_round(code, defects, mode, status, $urandom_range(1), $urandom_range(2), none);
  endtask

  task automatic wait_drained(input string name);
    longint start;
    start = cycle;
    while (drive_q.size() > 0 || segment_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > TimeoutCycles) begin
        fail($sformatf(
             "%s: timed out with %0d words and %0d segments left",
             name,
             drive_q.size(),
             segment_q.size()
             ));
        drive_q.delete();
        segment_q.delete();
        accept_q.delete();
        sizes_q.delete();
        decision_q.delete();
        offer_allowed();
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic start_phase();
    phase_first_accept = -1;
    phase_last_accept = -1;
    phase_rounds = 0;
    phase_words = 0;
    worst_rate = 1.0e9;
    worst_rate_defects = 0;
    worst_rate_cycles = 0;
    latency_min = 1 << 30;
    rate_round = null;
    latency_max = 0;
  endtask

  task automatic report_phase(input string name);
    longint cycles;
    string  worst;
    cycles = phase_last_accept - phase_first_accept + 1;
    if (phase_rounds == 0) return;
    worst = "";
    if (worst_rate < 1.0e8) begin
      worst = $sformatf(
          "  worst %0.2f defects/cycle (%0d in %0d)",
          worst_rate,
          worst_rate_defects,
          worst_rate_cycles
      );
    end
    $display("%s: rounds %0d, cycles/round %0.2f, words/cycle %0.2f, latency %0d..%0d%s", name,
             phase_rounds, real'(cycles) / real'(phase_rounds), real'(phase_words) / real'(cycles),
             latency_min, latency_max, worst);
  endtask

  // ---------------------------------------------------------------------------
  // Worked examples of the specification, section Payload codings
  // ---------------------------------------------------------------------------

  task automatic check_bytes(input string what, input byte unsigned got[$],
                             input byte unsigned want[$]);
    if (got != want) fail($sformatf("%s: %s, expected %s", what, hex_bytes(got), hex_bytes(want)));
  endtask

  task automatic worked_examples();
    int few_defects[$];
    int far_defects[$];
    int bits[NumCodings];
    byte unsigned payload[$];
    byte unsigned none[$];
    byte unsigned raw_large[$];

    few_defects = '{2, 5};
    far_defects = '{0, 311, 312, 623};

    // Reference encoder against the published bytes
    encode(1, few_defects, 3, payload);
    check_bytes("d = 3 RICE3", payload, '{8'h44});
    size_codings(12, far_defects, bits);
    if (bytes_of(bits[4]) != 8 || bytes_of(bits[5]) != 6 || bytes_of(bits[6]) != 5) begin
      fail("d = 25 Rice sizes");
    end
    encode(12, far_defects, 4, payload);
    check_bytes("d = 25 RICE4", payload, '{8'hE0, 8'hFF, 8'hFF, 8'h0C, 8'hFC, 8'hFF, 8'h9F, 8'hFD});
    encode(12, far_defects, 5, payload);
    check_bytes("d = 25 RICE5", payload, '{8'hC0, 8'h7F, 8'h16, 8'hF8, 8'hCF, 8'hFE});

    // Through the coder, in every compression mode
    add_round(1, few_defects, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h24});
    add_round(1, few_defects, COMP_RAW, ROUND_OK, 1'b0, 0, '{8'h24});
    add_round(1, few_defects, COMP_SPARSE, ROUND_OK, 1'b1, 0, '{8'h2A});
    add_round(1, few_defects, COMP_RICE, ROUND_OK, 1'b0, 0, '{8'hE4});
    add_round(12, far_defects, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h00, 8'hDC, 8'h84, 8'hD3, 8'h9B});
    add_round(12, far_defects, COMP_SPARSE, ROUND_OK, 1'b0, 0,
              '{8'h00, 8'hDC, 8'h84, 8'hD3, 8'h9B});
    add_round(12, far_defects, COMP_RICE, ROUND_OK, 1'b0, 0, '{8'h80, 8'h67, 8'h03, 8'h9E, 8'hFD});
    raw_large = {8'h01};
    for (int i = 1; i < 78; i++) raw_large.push_back(8'h00);
    raw_large[311/8] = 8'h80;
    raw_large[312/8] = 8'h01;
    raw_large[623/8] = 8'h80;
    add_round(12, far_defects, COMP_RAW, ROUND_OK, 1'b0, 0, raw_large);
    // An empty round is SPARSE with no payload
    few_defects.delete();
    add_round(12, few_defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none);
    add_round(1, few_defects, COMP_AUTO, ROUND_OK, 1'b1, 0, none);
  endtask

  // Word timing in the packer: RICE2 rounds of 8k + 9 bytes whose last defect
  // sits alone at the start of beat 1, so the final slice comes cycles after
  // the next-to-last word is complete. The first defects end at bit 63.
  task automatic packer_timing();
    int defects[$];
    byte unsigned none[$];
    int counts[2];
    counts = '{18, 41};
    foreach (counts[c]) begin
      defects.delete();
      for (int index = 64 - counts[c]; index <= 64; index++) defects.push_back(index);
      add_round(12, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none);
      add_round(12, defects, COMP_RICE, ROUND_OK, 1'b0, 0, none);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pair coding
  // ---------------------------------------------------------------------------

  // Events of the next round of one patch: fresh events at half the density,
  // and measurement errors at the other half, each an event in this round and
  // again in the next (a time-like pair)
  function automatic void next_round_events(input int code, input int density_ppm,
                                            input int carried[$], output int defects[$],
                                            output int carry[$]);
    bit marks[];
    marks = new[stabilizer_count(code)];
    foreach (carried[i]) marks[carried[i]] ^= 1'b1;
    carry.delete();
    for (int index = 0; index < stabilizer_count(code); index++) begin
      if ($urandom_range(1999999) < density_ppm) marks[index] ^= 1'b1;
      if ($urandom_range(1999999) < density_ppm) begin
        marks[index] ^= 1'b1;
        carry.push_back(index);
      end
    end
    defects.delete();
    foreach (marks[index]) if (marks[index]) defects.push_back(index);
  endfunction

  function automatic void pick_subset(input int from[$], input int keep_percent,
                                      output int subset[$]);
    subset.delete();
    foreach (from[i]) if ($urandom_range(99) < keep_percent) subset.push_back(from[i]);
  endfunction

  task automatic pair_worked_examples();
    int previous[$];
    int same[$];
    int moved[$];
    int bits[NumCodings];
    int inner;
    int inner_bits;
    int pair_bits;
    byte unsigned payload[$];

    previous = '{2, 7, 11, 20};
    same = '{2, 7, 11, 20};
    moved = '{7, 11, 15, 16};

    // Reference encoder against the published bytes, d = 5
    encode_pair(2, previous, same, payload);
    check_bytes("PAIR, round r repeats D(r - 1)", payload, '{8'h78});
    size_codings(2, same, bits);
    if (choose_coding(bits, COMP_AUTO) != 2) fail("repeat example: best independent coding");
    encode(2, same, 2, payload);
    check_bytes("RICE2 of D(r - 1)", payload, '{8'h0C, 8'h8F});
    size_pair(2, previous, moved, inner, inner_bits, pair_bits);
    if (inner != 2 || inner_bits != 9) fail("moved example: inner coding RICE2 in 9 bits");
    encode_pair(2, previous, moved, payload);
    check_bytes("PAIR, two new events", payload, '{8'hB2, 8'h1B});
    encode(2, moved, 2, payload);
    check_bytes("RICE2 of round r", payload, '{8'h6D, 8'hE3});

    // Through the coder: AUTO, then ALWAYS where PAIR only ties
    add_pair_round(2, same, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h78}, previous, 1'b1, PAIR_AUTO, 1'b1,
                   1, -1);
    add_pair_round(2, moved, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h6D, 8'hE3}, previous, 1'b1,
                   PAIR_AUTO, 1'b1, 0, -1);
    add_pair_round(2, moved, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'hB2, 8'h1B}, previous, 1'b1,
                   PAIR_ALWAYS, 1'b1, 1, -1);
  endtask

  // A round that repeats part of D(r - 1) and adds nothing is NONE: 3 bits
  // and the mask, zero padding, at every distance from 3 to 11
  task automatic pair_none_rounds();
    int previous[$];
    int repeats[$];
    byte unsigned none[$];
    byte unsigned payload[$];

    // Six previous events at d = 9, three repeated, in 2 bytes
    previous = '{0, 10, 30, 50, 60, 70};
    repeats  = '{10, 30, 50};
    encode_pair(4, previous, repeats, payload);
    check_bytes("NONE at d = 9", payload, '{8'h70, 8'h00});
    add_pair_round(4, repeats, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h70, 8'h00}, previous, 1'b1,
                   PAIR_AUTO, 1'b1, 1, -1);

    for (int code = 1; code <= 5; code++) begin
      for (int trial = 0; trial < 12; trial++) begin
        random_defects(code, 100000 + 50000 * trial, previous);
        pick_subset(previous, 50, repeats);
        add_pair_round(code, repeats, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1,
                       (trial % 2) ? PAIR_ALWAYS : PAIR_AUTO, 1'b1, -1, -1);
      end
      // Nothing before and nothing now: PAIR is the inner code alone
      previous.delete();
      repeats.delete();
      add_pair_round(code, repeats, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h00}, previous, 1'b1,
                     PAIR_ALWAYS, 1'b1, 1, -1);
    end
  endtask

  // Patches one after another at d = 25, every round paired, each against its
  // own previous round, with the input at full rate
  task automatic pair_back_to_back(input int rounds, input int density_ppm);
    int history[KSC_MAX_PATCHES][$];
    int carry[KSC_MAX_PATCHES][$];
    int defects[$];
    int carried[$];
    byte unsigned none[$];
    for (int patch = 0; patch < KSC_MAX_PATCHES; patch++) begin
      carried.delete();
      next_round_events(12, density_ppm, carried, history[patch], carry[patch]);
    end
    for (int r = 0; r < rounds; r++) begin
      for (int patch = 0; patch < KSC_MAX_PATCHES; patch++) begin
        next_round_events(12, density_ppm, carry[patch], defects, carried);
        add_pair_round(12, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, history[patch], 1'b1,
                       PAIR_ALWAYS, 1'b1, 1, patch);
        history[patch] = defects;
        carry[patch]   = carried;
      end
    end
  endtask

  // PAIR only as short as the best independent coding, ALWAYS against AUTO,
  // and PAIR beyond RAW under ALWAYS
  task automatic pair_ties_and_modes();
    int fresh[$];
    int previous[$];
    int defects[$];
    byte unsigned none[$];

    // d = 3: six previous events, none repeated: 9 bits, RAW is 1 byte
    previous = '{0, 1, 2, 3, 4, 5};
    defects  = '{7};
    add_pair_round(1, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_ALWAYS,
                   1'b1, 0, -1);
    add_pair_round(1, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_AUTO, 1'b1,
                   0, -1);

    // d = 7: PAIR longer than the best independent coding but within RAW
    previous = '{1, 5, 9, 13, 17, 21, 25, 29, 33, 37};
    defects  = '{40};
    add_pair_round(3, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_AUTO, 1'b1,
                   0, -1);
    add_pair_round(3, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_ALWAYS,
                   1'b1, 1, -1);

    // d = 25: one repeat saves a byte against SPARSE
    previous = '{100, 400};
    defects  = '{100, 400};
    add_pair_round(12, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, '{8'h18}, previous, 1'b1, PAIR_AUTO,
                   1'b1, 1, -1);

    // Forced compression modes with AUTO pair: PAIR against the forced coding
    for (int mode = 0; mode < 4; mode++) begin
      add_pair_round(12, defects, ksc_comp_mode_e'(mode), ROUND_OK, 1'b0, 0, '{8'h18}, previous,
                     1'b1, PAIR_AUTO, 1'b1, 1, -1);
      add_pair_round(2, '{7, 11, 15, 16}, ksc_comp_mode_e'(mode), ROUND_OK, 1'b0, 0, none,
                     '{2, 7, 11, 20}, 1'b1, PAIR_AUTO, 1'b1, -1, -1);
      for (int trial = 0; trial < 20; trial++) begin
        int code;
        int random_previous[$];
        int random_round[$];
        code = $urandom_range(12, 1);
        random_defects(code, 1000 * $urandom_range(80, 5), random_previous);
        pick_subset(random_previous, 70, random_round);
        random_defects(code, 10000, fresh);
        random_round = {random_round, fresh};
        random_round.sort();
        random_round = random_round.unique();
        add_pair_round(code, random_round, ksc_comp_mode_e'(mode), ROUND_OK, 1'b0, 0, none,
                       random_previous, 1'b1, PAIR_AUTO, 1'b1, -1, -1);
      end
    end
  endtask

  // A round may pair only with prev_data, without the reset bit and with
  // pair-allowed set, whatever the mode
  task automatic pair_eligibility();
    int previous[$];
    byte unsigned none[$];
    previous = '{3, 200, 401, 600};
    for (int mode = 1; mode <= 2; mode++) begin
      add_pair_round(12, previous, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b0,
                     ksc_pair_mode_e'(mode), 1'b1, 0, -1);
      add_pair_round(12, previous, COMP_AUTO, ROUND_OK, 1'b1, 0, none, previous, 1'b1,
                     ksc_pair_mode_e'(mode), 1'b1, 0, -1);
      add_pair_round(12, previous, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1,
                     ksc_pair_mode_e'(mode), 1'b0, 0, -1);
      add_pair_round(12, previous, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1,
                     ksc_pair_mode_e'(mode), 1'b1, 1, -1);
    end
    add_pair_round(12, previous, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_OFF, 1'b1,
                   0, -1);
    // Erasures make no decision
    for (int status = 1; status <= 3; status++) begin
      add_pair_round(12, previous, COMP_AUTO, ksc_round_status_e'(status), 1'b0, status - 1, none,
                     previous, 1'b1, PAIR_ALWAYS, 1'b1, -1, -1);
    end
  endtask

  // The longest masks at d = 25: 621 previous events is the most that fits
  // in the RAW bytes, and all 624 do not fit
  task automatic pair_largest_mask();
    int previous[$];
    int defects[$];
    byte unsigned none[$];
    previous.delete();
    for (int index = 0; index < 624; index++) previous.push_back(index);
    add_pair_round(12, previous, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_ALWAYS,
                   1'b1, 0, -1);
    defects.delete();
    add_pair_round(12, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_ALWAYS,
                   1'b1, 0, -1);
    for (int trial = 0; trial < 8; trial++) begin
      previous.delete();
      for (int index = 0; index < 624; index++) previous.push_back(index);
      for (int drop = 0; drop < 3; drop++) previous.delete($urandom_range(previous.size() - 1));
      pick_subset(previous, 20 + 10 * trial, defects);
      add_pair_round(12, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_ALWAYS,
                     1'b1, 1, -1);
    end
    // Half the stabilizers, so that masks cross words at odd offsets
    for (int trial = 0; trial < 8; trial++) begin
      random_defects(12, 500000, previous);
      pick_subset(previous, 50, defects);
      add_pair_round(12, defects, COMP_AUTO, ROUND_OK, 1'b0, 0, none, previous, 1'b1, PAIR_ALWAYS,
                     1'b1, -1, -1);
    end
  endtask

  // Patches of random distances round-robin with time-like pairs, every mode
  task automatic pair_random(input int rounds, input int density_ppm, input int erasure_percent);
    int codes[KSC_MAX_PATCHES];
    int history[KSC_MAX_PATCHES][$];
    int carry[KSC_MAX_PATCHES][$];
    int defects[$];
    int carried[$];
    byte unsigned none[$];
    ksc_comp_mode_e mode;
    ksc_pair_mode_e pair_mode;
    ksc_round_status_e status;
    for (int patch = 0; patch < KSC_MAX_PATCHES; patch++) begin
      codes[patch] = $urandom_range(12, 1);
      carried.delete();
      next_round_events(codes[patch], density_ppm, carried, history[patch], carry[patch]);
    end
    for (int r = 0; r < rounds; r++) begin
      int patch;
      patch = r % KSC_MAX_PATCHES;
      next_round_events(codes[patch], density_ppm, carry[patch], defects, carried);
      mode = ($urandom_range(99) < 70) ? COMP_AUTO : ksc_comp_mode_e'($urandom_range(3));
      pair_mode = ($urandom_range(99) < 70) ? PAIR_AUTO : ksc_pair_mode_e'($urandom_range(2));
      status = ROUND_OK;
      if ($urandom_range(99) < erasure_percent) status = ksc_round_status_e'($urandom_range(3, 1));
      add_pair_round(codes[patch], defects, mode, status, $urandom_range(19) == 0, $urandom_range(2
                     ), none, history[patch], $urandom_range(19) != 0, pair_mode, $urandom_range(9
                     ) != 0, -1, patch);
      history[patch] = defects;
      carry[patch]   = carried;
    end
  endtask

  task automatic pair_suite(input int rounds);
    int densities[3];
    longint cycles;
    densities = '{10000, 20000, 40000};

    start_phase();
    pair_worked_examples();
    wait_drained("pair worked examples");
    report_phase("pair worked examples");

    start_phase();
    pair_none_rounds();
    wait_drained("pair NONE rounds");
    report_phase("pair NONE rounds");

    start_phase();
    pair_ties_and_modes();
    pair_eligibility();
    pair_largest_mask();
    wait_drained("pair modes");
    report_phase("pair modes, eligibility and the largest masks");

    // Full rate at 16 patches of d = 25: 360 cycles hold a round of all 16
    phase = 1;
    foreach (densities[p]) begin
      start_phase();
      pair_back_to_back(rounds / 16 + 2, densities[p]);
      wait_drained("pair back to back");
      report_phase($sformatf("d = 25 paired back to back, %0d%%", densities[p] / 10000));
      cycles = phase_last_accept - phase_first_accept + 1;
      if (real'(cycles) / real'(phase_rounds) > 360.0 / 16.0) begin
        fail($sformatf(
             "back to back at %0d%%: %0.2f cycles per round",
             densities[p] / 10000,
             real'(cycles) / real'(phase_rounds)
             ));
      end
    end

    foreach (densities[p]) begin
      start_phase();
      pair_random(rounds, densities[p], 5);
      wait_drained("pair random");
      report_phase($sformatf("random distances with time-like pairs, %0d%%", densities[p] / 10000));
    end

    // The same with stalls on both sides
    start_phase();
    input_gap_percent = 20;
    output_ready_percent = 60;
    pair_random(rounds, 40000, 10);
    wait_drained("pair stalls");
    report_phase("time-like pairs, stalls");
    input_gap_percent = 0;
    output_ready_percent = 100;

    $display("PAIR inner codings sent (NONE SPARSE RICE2..6): %0d %0d %0d %0d %0d %0d %0d",
             inner_seen[0], inner_seen[1], inner_seen[2], inner_seen[3], inner_seen[4],
             inner_seen[5], inner_seen[6]);
    $display("PAIR as long as the independent coding under AUTO: %0d rounds", pair_ties);
    if (coding_seen[1][CODING_PAIR] == 0) fail("PAIR never sent at random");
    if (inner_seen[0] == 0 || inner_seen[1] == 0) fail("PAIR never sent with NONE or SPARSE");
    if (inner_seen[2] + inner_seen[3] + inner_seen[4] + inner_seen[5] + inner_seen[6] == 0) begin
      fail("PAIR never sent with a RICE inner coding");
    end
    if (pair_ties == 0) fail("no PAIR tie under AUTO");
    if (sizes_q.size() != 0) fail($sformatf("%0d sized rounds missing", sizes_q.size()));
    if (decision_q.size() != 0) fail($sformatf("%0d decisions missing", decision_q.size()));
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int rounds;
    int codes[4];
    int densities[4];
    string density_names[4];

    store_used_max = 0;
    rounds_queued_max = 0;
    tb_ksc_common_pkg::tb_seed_process(0);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 150;
    codes = '{1, 2, 4, 12};
    densities = '{0, 10000, 40000, 300000};
    density_names = '{"0%", "1%", "4%", "30%"};

    errors = 0;
    cycle = 0;
    pair_ties = 0;
    offer_allowed();
    phase = 0;
    got_open = 1'b0;
    input_gap_percent = 0;
    output_ready_percent = 100;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    @(posedge clk);

    if ($test$plusargs("pair")) begin
      pair_suite(rounds);
      finish_test();
    end

    start_phase();
    worked_examples();
    wait_drained("worked examples");
    report_phase("worked examples");

    start_phase();
    pack_early_chances = 0;
    packer_timing();
    wait_drained("packer timing");
    report_phase("packer timing");
    if (pack_early_chances == 0) fail("packer timing: no word was complete before its final slice");

    // Full rate, distances by densities
    phase = 1;
    foreach (codes[c]) begin
      foreach (densities[p]) begin
        start_phase();
        for (int r = 0; r < rounds; r++) add_random_round(codes[c], densities[p], 0);
        wait_drained("random");
        report_phase($sformatf("d = %0d, %s", 2 * codes[c] + 1, density_names[p]));
      end
    end

    // Dense words, more than eight defects each
    foreach (codes[c]) begin
      if (codes[c] < 4) continue;
      start_phase();
      for (int r = 0; r < rounds / 2; r++) add_random_round(codes[c], 500000 + 450000 * (r % 2), 0);
      wait_drained("dense");
      report_phase($sformatf("d = %0d, 50%% and 95%%", 2 * codes[c] + 1));
    end

    // Every distance, erasures and stalls on both sides
    start_phase();
    input_gap_percent = 20;
    output_ready_percent = 60;
    for (int r = 0; r < 4 * rounds; r++) begin
      add_random_round($urandom_range(12, 1), 1000 * $urandom_range(300), 20);
    end
    wait_drained("stalls");
    report_phase("all distances, stalls");

    // Long output stalls fill every queue
    start_phase();
    input_gap_percent = 0;
    output_ready_percent = 5;
    for (int r = 0; r < rounds; r++) add_random_round($urandom_range(12, 1), 40000, 10);
    wait_drained("output stalls");
    report_phase("output mostly stalled");

    // Reset in mid-traffic, then traffic again
    input_gap_percent = 0;
    output_ready_percent = 50;
    for (int r = 0; r < rounds; r++) add_random_round($urandom_range(12, 1), 40000, 10);
    repeat ($urandom_range(300, 50)) @(posedge clk);
    @(negedge clk) rst_n = 1'b0;
    drive_q.delete();
    segment_q.delete();
    accept_q.delete();
    sizes_q.delete();
    decision_q.delete();
    offer_allowed();
    got_open = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    #0.1;
    if (evt_ready !== 1'b1) fail("input not ready in the first cycle after reset");
    start_phase();
    output_ready_percent = 100;
    for (int r = 0; r < rounds; r++) add_random_round($urandom_range(12, 1), 40000, 10);
    wait_drained("after reset");
    report_phase("after a reset in traffic");

    $display("pass one peaks: %0d of %0d store words, %0d of %0d rounds", store_used_max,
             KSC_STORE_WORDS, rounds_queued_max, KSC_ROUND_QUEUE);
    if (store_used_max != KSC_STORE_WORDS) fail("word store never filled");
    if (rounds_queued_max != KSC_ROUND_QUEUE) fail("round queue never filled");
    $display("codings sent (RAW SPARSE RICE2..6 PAIR): directed %p, random %p", coding_seen[0],
             coding_seen[1]);
    for (int coding = 0; coding < NumCodings; coding++) begin
      if (coding_seen[1][coding] == 0) fail($sformatf("coding %0d never sent", coding));
    end
    if (sizes_q.size() != 0) fail($sformatf("%0d sized rounds missing", sizes_q.size()));

    finish_test();
  end

endmodule
