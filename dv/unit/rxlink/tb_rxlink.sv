// Lane receiver and segment checker against a behavioural transmitter and a window model
module tb_rxlink;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned lanes = 1;
  int unsigned segments = 300;
  int skew = 0;
  int unsigned offset[2] = '{3, 5};
  bit errors = 1'b0;
  bit restart_test = 1'b0;
  // Round slots whose due cycle has already passed, so a held NAK stays held
  logic [3:0] budget_fail_slots = 4'h0;
  string directed = "";
  int unsigned ready_percent = 85;
  bit round_test = 1'b0;
  bit enable_test = 1'b0;
  int unsigned good_markers = 2;
  int unsigned bad_markers = 3;
  // Idle bytes ahead of the length sweep, which move its segments to the other
  // byte of the cycle on two lanes
  int unsigned sweep_lead = 0;

  // Lane loss and relock: the lanes in use are lost from block outage_first on,
  // by PHY valid low until block valid_block or by bad_markers bad markers, and
  // their data comes back with block outage_resume.
  typedef enum int {
    OutageNone,
    OutagePhy,
    OutageMarker,
    OutageMidSegment
  } outage_e;
  outage_e outage = OutageNone;
  int unsigned outage_first;
  int unsigned valid_block;
  int unsigned outage_resume;
  int unsigned down_blocks = 3;
  int unsigned lost_originals = 3;
  // Idle blocks from outage_resume on; with 0 after a marker outage, data
  // resumes in the block whose markers lock the lanes again
  int unsigned relock_idle = 1;

  // Mask change: lane 1 is lost and comes back while the return lane steers the
  // transmitter from two lanes to one and back
  bit mask_test = 1'b0;
  bit false_candidates = 1'b0;
  bit replay_idle_hits = 1'b0;
  int unsigned false_planted;

  // Stream positions between which the reader takes nothing, so that the buffer fills
  int unsigned reader_hold_from = 0;
  int unsigned reader_hold_to = 0;

  logic clk;
  logic rst_n;
  int unsigned error_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference sizes, written independently of the design's package
  // ---------------------------------------------------------------------------

  function automatic int unsigned raw_bytes_of(input int unsigned code);
    int unsigned d;
    d = 2 * code + 1;
    return (d * d - 1 + 7) / 8;
  endfunction

  function automatic int unsigned stabilizers_of(input int unsigned code);
    int unsigned d;
    d = 2 * code + 1;
    return d * d - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Segments as the transmitter builds them
  // ---------------------------------------------------------------------------

  typedef enum int {
    SendClean,
    SendLost,
    SendHeaderHit,
    SendPayloadHit,
    SendCut,
    SendHeaderAlias,
    SendLengthAlias,
    SendLengthLong
  } fate_e;

  class segment_c;
    int unsigned kind;
    int unsigned coding;
    bit replay;
    bit reset;
    int unsigned patch;
    int unsigned distance;
    int unsigned round_tag;
    int unsigned seq;
    // Number in the header as received; a header alias shows another one
    int unsigned shown_seq;
    byte unsigned payload[$];
    fate_e fate;
    // A replay of an original that never arrived
    bit of_lost;
    // Follows a hit idle byte, so the header search reaches it
    bit searched;
    // Passes both checks but finds no room in the segment buffer
    bit buffer_lost;
    // Bytes added to the length of a SendLengthLong header
    int unsigned length_extra;
    // Never framed: a SendLengthLong segment whose span ends after the next
    // segment, or a clean one that a false header in its own payload pushes out
    bit unseen;

    function automatic void header_bytes(ref byte unsigned bytes[$], input int unsigned number);
      logic [39:0] header;
      header[39:38] = 2'(kind);
      header[37:35] = 3'(coding);
      header[34] = replay;
      header[33] = reset;
      header[32:29] = 4'(patch);
      header[28:25] = 4'(distance);
      header[24:21] = 4'(round_tag);
      header[20:14] = 7'(number);
      header[13:7] = 7'(payload.size());
      header[6:0] = ref_crc7(header[39:7]);
      for (int i = 4; i >= 0; i--) bytes.push_back(header[8*i+:8]);
    endfunction

    function automatic void link_bytes(ref byte unsigned bytes[$]);
      logic [31:0] crc;
      byte unsigned all[$];
      header_bytes(all, seq);
      foreach (payload[i]) all.push_back(payload[i]);
      crc = ref_crc32(all);
      for (int i = 0; i < 4; i++) all.push_back(crc[8*i+:8]);
      bytes = all;
    endfunction
  endclass

  // Logical byte stream; boundary marks a header's first byte or an idle byte
  byte unsigned stream[$];
  bit boundary[$];
  int unsigned idle_hits[$];

  // Model events in stream order
  typedef enum int {
    EventSegment,
    EventRestart,
    EventDisable,
    EventEnable
  } event_e;
  event_e event_kind[$];
  segment_c event_segment[$];

  // Stream positions where the transmitter changes the receiver's enable, and
  // where it holds the stream for a lane change
  int unsigned toggle_at[$];
  bit toggle_value[$];
  int unsigned hold_at[$];

  int unsigned restart_blocks[$];
  int unsigned header_hits;

  int unsigned block_bytes;
  logic [15:0] round_now;

  // Open rounds as the timebase shows them: the current index, and per round
  // slot (index mod 4) the round number it holds. Without a ROUND write slot
  // (index - k) mod 4 holds round_now - k.
  logic [15:0] index_now;
  logic [3:0][15:0] open_round;
  logic [3:0] open_filled;

  task automatic open_rounds(input int unsigned numbers[4]);
    for (int k = 0; k < 4; k++) open_round[2'(index_now - 16'(k))] = 16'(numbers[k]);
    open_filled = 4'hF;
    round_now = 16'(numbers[0]);
  endtask

  // Round extension: the youngest open round whose number ends in the tag, or
  // else a numbering error when the tag is 1 to 3 ahead of the current number
  // and a window error otherwise
  typedef enum int {
    ExtendOk,
    ExtendNumbering,
    ExtendWindow
  } extend_e;

  function automatic extend_e extend_round(input int unsigned tag, output logic [15:0] number,
                                           output int unsigned back);
    int unsigned ahead;
    number = '0;
    back = 99;
    for (int k = 0; k < 4; k++) begin
      logic [1:0] slot;
      slot = 2'(index_now - 16'(k));
      if (open_filled[slot] && open_round[slot][3:0] == 4'(tag)) begin
        number = open_round[slot];
        back = k;
        return ExtendOk;
      end
    end
    ahead = 4'(4'(tag) - round_now[3:0]);
    return (ahead >= 1 && ahead <= 3) ? ExtendNumbering : ExtendWindow;
  endfunction

  task automatic append_idle(input int unsigned count);
    repeat (count) begin
      stream.push_back(8'hFF);
      boundary.push_back(1'b1);
    end
  endtask

  task automatic append_segment(input segment_c seg);
    byte unsigned bytes[$];
    seg.link_bytes(bytes);
    if (seg.fate == SendLost) return;
    if (seg.fate == SendHeaderHit) begin
      bytes[2] = bytes[2] ^ 8'h10;
      header_hits++;
    end
    if (seg.fate == SendPayloadHit) bytes[bytes.size()-2] = bytes[bytes.size()-2] ^ 8'h04;
    if (seg.fate == SendHeaderAlias) begin
      // A header hit that still passes its check: the CRC-32 stays that of the
      // number sent, so only the check over the whole segment fails
      byte unsigned shown[$];
      seg.header_bytes(shown, seg.shown_seq);
      for (int i = 0; i < 5; i++) bytes[i] = shown[i];
    end
    if (seg.fate == SendLengthAlias) begin
      // The CRC-7 polynomial on the last header byte keeps the check passing and
      // flips the lowest length bit. One byte short, the receiver frames the
      // next header one byte early and counts a header-check failure there,
      // unless the last CRC-32 byte left over is 0xFF, which reads as idle. One
      // byte long, the segment ends on the first byte of the next header, which
      // the search takes with no header-check failure.
      bytes[4] = bytes[4] ^ 8'h89;
      if (seg.payload.size() % 2 == 1 && bytes[bytes.size()-1] != 8'hFF) header_hits++;
    end
    if (seg.fate == SendLengthLong) begin
      // A header hit in several bits that still passes its check, with a
      // length too long by length_extra bytes
      logic [39:0] header;
      for (int i = 0; i < 5; i++) header[8*(4-i)+:8] = bytes[i];
      header[13:7] = header[13:7] + 7'(seg.length_extra);
      header[6:0]  = ref_crc7(header[39:7]);
      for (int i = 0; i < 5; i++) bytes[i] = header[8*(4-i)+:8];
    end
    foreach (bytes[i]) begin
      stream.push_back(bytes[i]);
      boundary.push_back(i == 0);
    end
    if (seg.fate != SendHeaderHit && !seg.unseen) begin
      event_kind.push_back(EventSegment);
      event_segment.push_back(seg);
    end
  endtask

  function automatic segment_c new_segment(input int unsigned kind, input int unsigned seq);
    segment_c seg;
    int unsigned length;
    seg = new();
    seg.kind = kind;
    seg.seq = seq;
    seg.shown_seq = seq;
    seg.replay = 1'b0;
    seg.fate = SendClean;
    seg.round_tag = 4'(round_now[3:0] - 4'($urandom_range(0, 3)));
    if (round_test && kind != 3 && $urandom_range(0, 7) == 0) begin
      // Too old for the window, or ahead of its strobe
      seg.round_tag = 4'(round_now[3:0] - 4'($urandom_range(4, 15)));
    end
    if (kind == 3) begin
      seg.coding = $urandom_range(0, 1);
      seg.patch = 0;
      seg.distance = 0;
      seg.round_tag = 0;
      seg.reset = 1'b0;
      length = (seg.coding == 0) ? 8 : 4;
      repeat (length) seg.payload.push_back(8'($urandom));
      return seg;
    end
    seg.patch = $urandom_range(0, 15);
    seg.distance = $urandom_range(1, 12);
    seg.reset = ($urandom_range(0, 9) == 0);
    if (kind == 0) begin
      seg.coding = $urandom_range(0, 6);
      if (seg.coding == 0) begin
        int unsigned bits;
        bits   = stabilizers_of(seg.distance);
        length = raw_bytes_of(seg.distance);
        for (int i = 0; i < length; i++) begin
          byte unsigned value;
          value = 8'($urandom) & 8'($urandom);
          for (int b = 0; b < 8; b++) if (8 * i + b >= bits) value[b] = 1'b0;
          seg.payload.push_back(value);
        end
      end else begin
        length = $urandom_range(0, raw_bytes_of(seg.distance));
        repeat (length) seg.payload.push_back(8'($urandom));
      end
    end else if (kind == 1) begin
      seg.coding = $urandom_range(0, 2);
    end else begin
      seg.coding = 0;
    end
    return seg;
  endfunction

  function automatic segment_c replay_of(input segment_c original);
    segment_c seg;
    seg = new();
    seg.kind = original.kind;
    seg.coding = original.coding;
    seg.replay = 1'b1;
    seg.reset = original.reset;
    seg.patch = original.patch;
    seg.distance = original.distance;
    seg.round_tag = original.round_tag;
    seg.seq = original.seq;
    seg.shown_seq = original.seq;
    seg.payload = original.payload;
    seg.fate = SendClean;
    seg.of_lost = (original.fate == SendLost);
    return seg;
  endfunction

  // A header-hit segment whose payload holds a header with a good CRC-7 and a
  // number just ahead, whose body reaches over the next original's header
  function automatic void plant_false_header(segment_c seg);
    logic [39:0] fake;
    int unsigned length;
    int unsigned at;
    seg.kind = 0;
    seg.coding = 1;
    seg.distance = 12;
    length = $urandom_range(12, 40);
    seg.payload.delete();
    repeat (length) seg.payload.push_back(8'($urandom));
    fake[39:38] = 2'd0;
    fake[37:35] = 3'd1;
    fake[34:33] = 2'b00;
    fake[32:29] = 4'($urandom);
    fake[28:25] = 4'd12;
    fake[24:21] = 4'(seg.round_tag);
    fake[20:14] = 7'(seg.seq + $urandom_range(1, 4));
    fake[13:7] = 7'($urandom_range(60, 78));
    fake[6:0] = ref_crc7(fake[39:7]);
    at = $urandom_range(0, length - 5);
    for (int i = 0; i < 5; i++) seg.payload[at+i] = fake[8*(4-i)+:8];
    false_planted++;
  endfunction

  // A false header with a good CRC-7 written into a payload at byte at
  function automatic void put_false_header(segment_c seg, input int unsigned at,
                                           input int unsigned number, input int unsigned length,
                                           input bit replay);
    logic [39:0] fake;
    fake[39:38] = 2'd0;
    fake[37:35] = 3'd1;
    fake[34] = replay;
    fake[33] = 1'b0;
    fake[32:29] = 4'($urandom);
    fake[28:25] = 4'd12;
    fake[24:21] = 4'(seg.round_tag);
    fake[20:14] = 7'(number);
    fake[13:7] = 7'(length);
    fake[6:0] = ref_crc7(fake[39:7]);
    for (int i = 0; i < 5; i++) seg.payload[at+i] = fake[8*(4-i)+:8];
  endfunction

  // Idle up to byte offset of the next block, so that a marker falls where a case wants it
  task automatic pad_to_block_offset(input int unsigned offset);
    append_idle((2 * block_bytes + offset - (stream.size() % block_bytes)) % block_bytes);
  endtask

  // A SPARSE original at d = 25 with a payload of random bytes
  function automatic segment_c sparse_original(input int unsigned seq, input int unsigned length);
    segment_c seg;
    seg = new_segment(0, seq);
    seg.round_tag = round_now[3:0];
    seg.coding = 1;
    seg.distance = 12;
    seg.payload.delete();
    repeat (length) seg.payload.push_back(8'($urandom));
    originals[seq] = seg;
    return seg;
  endfunction

  // Windows of five bytes after the header of a segment that pass the CRC-7.
  // Only the CRC-7 is tested, so this also counts windows that fail the field
  // rules or lie out of the search range.
  function automatic int unsigned false_headers_in(input segment_c seg);
    byte unsigned bytes[$];
    logic [39:0] window;
    int unsigned count;
    count = 0;
    seg.link_bytes(bytes);
    for (int last = 5; last < bytes.size(); last++) begin
      for (int i = 0; i < 5; i++) window[8*(4-i)+:8] = bytes[last-4+i];
      if (ref_crc7(window[39:7]) == window[6:0]) count++;
    end
    return count;
  endfunction

  function automatic bit holds_false_header(input segment_c seg);
    return false_headers_in(seg) != 0;
  endfunction

  // Test stream: originals in order with gaps, hits, replays, CONTROL and restarts
  task automatic build_stream();
    int unsigned next_seq;
    segment_c history[$];
    segment_c seg;
    int unsigned replay_due[$];
    segment_c replay_queue[$];
    int unsigned made;
    bit after_hit;
    bit outage_planned;
    bit disabled_once;
    bit enabled_again;
    bit mask_planned;

    next_seq = 0;
    outage_planned = 1'b0;
    disabled_once = 1'b0;
    enabled_again = 1'b0;
    mask_planned = 1'b0;
    made = 0;
    after_hit = 1'b0;
    // Idle until every lane has locked
    append_idle(((good_markers > 2) ? good_markers + 1 : 3) * block_bytes);
    event_kind.push_back(EventRestart);
    event_segment.push_back(null);

    while (made < segments) begin
      int unsigned pick;

      // Restart of the transmitter at a block boundary
      if (restart_test && made == segments / 2) begin
        int unsigned pad;
        pad = (block_bytes - (stream.size() % block_bytes)) % block_bytes;
        append_idle(pad + block_bytes);
        restart_blocks.push_back(stream.size() / block_bytes);
        event_kind.push_back(EventRestart);
        event_segment.push_back(null);
        next_seq = 0;
        history.delete();
        replay_due.delete();
        replay_queue.delete();
      end

      // Receiver disabled for a stretch, with idle around both changes
      if (enable_test && !disabled_once && made >= segments / 3) begin
        disabled_once = 1'b1;
        append_idle(250);
        toggle_at.push_back(stream.size());
        toggle_value.push_back(1'b0);
        event_kind.push_back(EventDisable);
        event_segment.push_back(null);
        append_idle(250);
      end
      if (enable_test && !enabled_again && made >= segments / 2) begin
        enabled_again = 1'b1;
        append_idle(250);
        toggle_at.push_back(stream.size());
        toggle_value.push_back(1'b1);
        event_kind.push_back(EventEnable);
        event_segment.push_back(null);
        append_idle(250);
      end

      // Lane 1 lost and back again; the transmitter waits at each hold
      if (mask_test && !mask_planned && made >= segments / 3) begin
        mask_planned = 1'b1;
        append_idle(4);
        hold_at.push_back(stream.size());
        append_idle(4);
      end
      if (mask_test && mask_planned && hold_at.size() == 1 && made >= 2 * segments / 3) begin
        append_idle(4);
        hold_at.push_back(stream.size());
        append_idle(4);
      end

      // Lane loss: the outage starts two blocks ahead
      if (outage != OutageNone && !outage_planned && !after_hit && made >= 2 * segments / 5) begin
        int unsigned cut_at;
        outage_planned = 1'b1;
        outage_first   = stream.size() / block_bytes + 2;
        if (outage == OutageMarker) begin
          outage_resume = outage_first + bad_markers + good_markers - 1;
        end else begin
          valid_block   = outage_first + down_blocks;
          outage_resume = valid_block + good_markers;
        end
        cut_at = outage_first * block_bytes;

        // A lost and a hit original whose NAKs come before the loss and whose
        // replays come after the relock, so they need the window kept
        for (int i = 0; i < 2; i++) begin
          seg = new_segment(0, next_seq);
          next_seq = (next_seq + 1) % 128;
          seg.fate = (i == 0) ? SendLost : SendPayloadHit;
          append_segment(seg);
          replay_queue.push_back(replay_of(seg));
          replay_due.push_back(made + lost_originals + 2);
          made++;
          append_idle(2);
        end

        // A segment cut by the loss after its header
        if (outage == OutageMidSegment) begin
          byte unsigned bytes[$];
          int unsigned received;
          do begin
            seg = new_segment(0, next_seq);
            seg.link_bytes(bytes);
          end while (bytes.size() < 16);
          next_seq = (next_seq + 1) % 128;
          received = $urandom_range(6, bytes.size() - 2);
          append_idle(cut_at - received - stream.size());
          seg.fate = SendCut;
          append_segment(seg);
          replay_queue.push_back(replay_of(seg));
          replay_due.push_back(made + lost_originals + 3);
          made++;
        end

        // Idle through the loss and relock_idle blocks after it; the originals
        // sent meanwhile never arrive
        append_idle((outage_resume + relock_idle) * block_bytes - stream.size());
        repeat (lost_originals) begin
          seg = new_segment($urandom_range(0, 2), next_seq);
          next_seq = (next_seq + 1) % 128;
          seg.fate = SendLost;
          append_segment(seg);
          replay_queue.push_back(replay_of(seg));
          replay_due.push_back(made + $urandom_range(2, 6));
          made++;
        end
        after_hit = 1'b0;
        continue;
      end

      // Replays that have fallen due go first
      if (!after_hit && replay_queue.size() != 0 && replay_due[0] <= made) begin
        seg = replay_queue.pop_front();
        void'(replay_due.pop_front());
        if (replay_idle_hits && seg.of_lost && $urandom_range(0, 99) < 50) begin
          // A hit idle byte right before the replay of a lost original
          idle_hits.push_back(stream.size());
          stream.push_back(8'hFF ^ 8'(1 << $urandom_range(0, 7)));
          boundary.push_back(1'b1);
          seg.searched = 1'b1;
        end
        append_segment(seg);
        made++;
        append_idle($urandom_range(0, 2));
        continue;
      end

      pick = $urandom_range(0, 99);
      if (!after_hit && pick < 8) begin
        seg = new_segment(3, next_seq);
      end else begin
        int unsigned kind;
        kind = (pick < 80) ? 0 : (pick < 92) ? 1 : 2;
        seg = new_segment(kind, next_seq);
        next_seq = (next_seq + 1) % 128;
        if (errors && !after_hit) begin
          int unsigned roll;
          roll = $urandom_range(0, 99);
          if (roll < 4) seg.fate = SendLost;
          else if (roll < 8) seg.fate = SendHeaderHit;
          else if (roll < 12) seg.fate = SendPayloadHit;
          if (false_candidates && seg.fate == SendHeaderHit) plant_false_header(seg);
        end
        if (errors && seg.fate != SendClean) begin
          replay_queue.push_back(replay_of(seg));
          replay_due.push_back(made + $urandom_range(3, 8));
        end else if (errors && $urandom_range(0, 99) < 5 && !after_hit) begin
          replay_queue.push_back(replay_of(seg));
          replay_due.push_back(made + $urandom_range(3, 8));
        end
      end
      append_segment(seg);
      made++;
      after_hit = (seg.fate == SendHeaderHit);
      if (errors && !after_hit && $urandom_range(0, 99) < 3) begin
        // A hit idle byte right before the next original
        idle_hits.push_back(stream.size());
        stream.push_back(8'hFF ^ 8'(1 << $urandom_range(0, 7)));
        boundary.push_back(1'b1);
        after_hit = 1'b1;
      end else begin
        append_idle($urandom_range(0, 2));
      end
    end
    append_idle(2 * block_bytes);
  endtask

  // ---------------------------------------------------------------------------
  // Directed streams
  // ---------------------------------------------------------------------------

  // Outcome worked out by hand from the replay rules for each directed stream
  int unsigned want_deliveries;
  int unsigned want_duplicates;
  int unsigned want_missing;
  int unsigned want_naks[$];
  int unsigned want_reports[$];
  segment_c originals[128];

  // An original of number seq in the round age rounds back, sent with a fate
  task automatic send_original(input int unsigned seq, input int unsigned age, input fate_e fate);
    segment_c seg;
    seg = new_segment(0, seq);
    seg.round_tag = 4'(round_now[3:0] - 4'(age));
    seg.fate = fate;
    originals[seq] = seg;
    append_segment(seg);
    append_idle(3);
  endtask

  // An original whose header shows round tag
  task automatic send_tagged(input int unsigned seq, input int unsigned tag);
    segment_c seg;
    seg = new_segment(0, seq);
    seg.round_tag = 4'(tag);
    originals[seq] = seg;
    append_segment(seg);
    append_idle(3);
  endtask

  task automatic send_originals(input int unsigned first, input int unsigned last);
    for (int unsigned n = first; n <= last; n++) send_original(n, 0, SendClean);
  endtask

  // A retransmission or proactive copy of an original, with a fate
  task automatic send_copy(input int unsigned seq, input fate_e fate, input int unsigned shown);
    segment_c seg;
    seg = replay_of(originals[seq]);
    seg.fate = fate;
    seg.shown_seq = shown;
    append_segment(seg);
    append_idle(3);
  endtask

  task automatic send_status(input int unsigned next);
    segment_c seg;
    seg = new_segment(3, next);
    seg.coding = 0;
    seg.payload.delete();
    repeat (KSC_STATUS_PAYLOAD) seg.payload.push_back(8'($urandom));
    append_segment(seg);
    append_idle(3);
  endtask

  task automatic send_restart();
    int unsigned pad;
    pad = (block_bytes - (stream.size() % block_bytes)) % block_bytes;
    append_idle(pad + block_bytes);
    restart_blocks.push_back(stream.size() / block_bytes);
    event_kind.push_back(EventRestart);
    event_segment.push_back(null);
  endtask

  task automatic build_directed();
    segment_c seg;
    append_idle(3 * block_bytes);
    event_kind.push_back(EventRestart);
    event_segment.push_back(null);

    if (directed == "case2") begin
      // E = 6 after 0 to 5. Segment 6 arrives with a bad payload under a
      // header that shows 69, the farthest number ahead. Moving E to 70 would
      // put the copy of 5 ahead of E.
      send_originals(0, 5);
      seg = new_segment(0, 6);
      seg.fate = SendHeaderAlias;
      seg.shown_seq = 69;
      originals[6] = seg;
      append_segment(seg);
      append_idle(3);
      send_copy(5, SendClean, 5);
      send_originals(7, 12);
      send_copy(6, SendClean, 6);
      // 12 originals, the retransmission of 6 and the corrupted record
      want_deliveries = 14;
      want_duplicates = 1;
      want_missing = 1;
      want_naks = '{6};
    end else if (directed == "case2a") begin
      // E = 68 after 0 to 67, so 5 is 63 behind. The copies of 66 and 67
      // arrive with bad payloads under headers that show exactly E and E + 1.
      // Moving E by one for each would put the copy of 5 ahead of E.
      send_originals(0, 67);
      send_copy(66, SendHeaderAlias, 68);
      send_copy(67, SendHeaderAlias, 69);
      send_copy(5, SendClean, 5);
      // 69 is the hint: lost, then pending when 70 opens its gap, and NAKed
      // because its round leaves room for the retry
      send_original(68, 0, SendClean);
      send_original(69, 0, SendLost);
      send_original(70, 0, SendClean);
      send_copy(69, SendClean, 69);
      // 70 originals, two corrupted records and the retransmission of 69
      want_deliveries = 73;
      want_duplicates = 1;
      want_missing = 0;
      want_naks = '{69};
    end else if (directed == "hint_budget") begin
      // Run with the due cycles of round slot 3 (age 0) in the past
      send_originals(0, 9);

      // Hinted round with room: pending, NAKed
      send_original(10, 1, SendPayloadHit);
      send_original(11, 0, SendClean);

      // Hinted round without room: pending, held, while 13 is NAKed
      send_original(12, 0, SendPayloadHit);
      send_original(13, 0, SendLost);
      send_original(14, 0, SendClean);

      // Behind E: a missing entry turns pending, a received one stays
      send_copy(13, SendPayloadHit, 13);
      send_copy(11, SendPayloadHit, 11);
      send_copy(10, SendClean, 10);
      send_copy(13, SendClean, 13);
      send_copy(12, SendClean, 12);
      send_copy(12, SendClean, 12);

      // A header alias of 17 in a round without room holds back the NAK of
      // the lost 17, and 15 is NAKed unconditionally
      seg = new_segment(0, 15);
      seg.round_tag = 4'(round_now[3:0]);
      seg.fate = SendHeaderAlias;
      seg.shown_seq = 17;
      originals[15] = seg;
      append_segment(seg);
      append_idle(3);
      send_original(16, 0, SendClean);
      send_original(17, 0, SendLost);
      send_original(18, 1, SendClean);

      // A round outside the window: no record and no NAK
      send_original(19, 6, SendPayloadHit);
      send_original(20, 0, SendClean);

      // A STATUS that opens the gap over a hint with room
      send_original(21, 2, SendPayloadHit);
      send_status(22);
      send_copy(21, SendClean, 21);
      send_originals(22, 24);
      // 18 originals, records of 10, 12, 13 (behind), 15 (shown as 17) and 21,
      // and the replays of 10, 13, 12 and 21
      want_deliveries = 27;
      want_duplicates = 1;
      want_missing = 2;
      want_naks = '{10, 13, 15, 21};
      // The held NAKs of 12 and 17, and of 19, whose round is outside the
      // window, go out as NAK_REPORTs
      want_reports = '{12, 17, 19};
    end else if (directed == "report_budget") begin
      // Run with the due cycles of round slot 3 (age 0) in the past. A CRC
      // failure whose retry fits is NAKed, one too late is reported instead.
      send_originals(0, 4);
      send_original(5, 1, SendPayloadHit);
      send_original(6, 0, SendClean);
      send_original(7, 0, SendPayloadHit);
      send_original(8, 0, SendClean);
      send_copy(5, SendClean, 5);

      // A lost number is NAKed whatever its round, beside a late hint
      send_original(9, 0, SendLost);
      send_original(10, 0, SendPayloadHit);
      send_original(11, 0, SendClean);
      // 0 to 4, 6, 8 and 11, the records of 5, 7 and 10, and the replay of 5
      want_deliveries = 12;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{5, 9};
      want_reports = '{7, 10};
    end else if (directed == "round_write_back") begin
      // ROUND written with 1 during round 4 at L > P: rounds 2, 3 and 4 are
      // still open beside the new round 1. Tags 4, 3 and 2 take their own
      // rounds and slots, and 0, 15 and 5 match no open round and are not
      // 1 to 3 ahead of 1, so they are outside the window.
      open_rounds('{1, 4, 3, 2});
      send_tagged(0, 1);
      send_tagged(1, 4);
      send_tagged(2, 3);
      send_tagged(3, 2);
      send_tagged(4, 0);
      send_tagged(5, 15);
      send_tagged(6, 5);
      want_deliveries = 4;
      want_duplicates = 0;
      want_missing = 0;
      want_naks = '{};
    end else if (directed == "round_write_forward") begin
      // ROUND written with 8 during round 4 at L > P: rounds 2, 3 and 4 stay
      // open beside round 8, each in its own slot. Tags 9 and 11 are 1 and 3
      // ahead (numbering), and 7, 5 and 12 are outside the window.
      open_rounds('{8, 4, 3, 2});
      send_tagged(0, 8);
      send_tagged(1, 4);
      send_tagged(2, 3);
      send_tagged(3, 2);
      send_tagged(4, 7);
      send_tagged(5, 5);
      send_tagged(6, 9);
      send_tagged(7, 11);
      send_tagged(8, 12);
      want_deliveries = 4;
      want_duplicates = 0;
      want_missing = 0;
      want_naks = '{};
    end else if (directed == "round_write_repeat") begin
      // Round 19 (0x13), then ROUND written with 3, round 4, and ROUND
      // written with 3 again: tag 3 matches three open rounds and goes to
      // the youngest, the current round 3. Tag 4 is round 4, tags 5 and 6
      // are numbering errors and tag 2 is outside the window.
      open_rounds('{3, 4, 3, 19});
      send_tagged(0, 3);
      send_tagged(1, 4);
      send_tagged(2, 5);
      send_tagged(3, 6);
      send_tagged(4, 2);
      want_deliveries = 2;
      want_duplicates = 0;
      want_missing = 0;
      want_naks = '{};
    end else if (directed == "pair_headers") begin
      // PAIR headers are valid with a length of 1 to the RAW bytes of their
      // distance. One of length 0 and one a byte over RAW fail the field
      // rules, so their numbers go missing.
      send_originals(0, 3);
      for (int unsigned n = 4; n <= 9; n++) begin
        int unsigned length;
        if (n == 7 || n == 9) begin
          send_original(n, 0, SendClean);
          continue;
        end
        seg = new_segment(0, n);
        seg.coding = 7;
        seg.reset = 1'b0;
        length = (n == 4) ? 1 : (n == 6) ? 0 : raw_bytes_of(seg.distance) + ((n == 8) ? 1 : 0);
        seg.payload.delete();
        repeat (length) seg.payload.push_back(8'($urandom));
        seg.unseen = (n == 6 || n == 8);
        if (seg.unseen) header_hits++;
        originals[n] = seg;
        append_segment(seg);
        append_idle(3);
      end
      // 0 to 5, 7 and 9
      want_deliveries = 8;
      want_duplicates = 0;
      want_missing = 2;
      want_naks = '{6, 8};
    end else if (directed == "restart_armed") begin
      // While the restart is armed, a replay and a STATUS are taken against
      // the old E = 10, and the first original then rebases E
      send_originals(0, 9);
      // Past the restart markers of power-up, so this restart counts again
      if (stream.size() < 10 * block_bytes) append_idle(10 * block_bytes - stream.size());
      send_restart();
      send_copy(9, SendClean, 9);
      send_status(13);
      // Room for the three NAKs to leave before the rebase clears the window
      append_idle(40);
      send_original(3, 0, SendClean);
      send_originals(4, 6);
      want_deliveries = 14;
      want_duplicates = 1;
      want_missing = 3;
      want_naks = '{10, 11, 12};
    end else if (directed == "missing_burst") begin
      // Short DROP notices right behind a gap, while its missing numbers are
      // still being counted
      send_originals(0, 3);
      for (int unsigned n = 4; n <= 9; n++) send_original(n, 0, SendLost);
      send_original(10, 0, SendClean);
      for (int unsigned n = 11; n <= 14; n++) begin
        seg = new_segment(2, n);
        append_segment(seg);
      end
      append_idle(3);
      send_originals(15, 16);
      want_deliveries = 11;
      want_duplicates = 0;
      want_missing = 6;
      want_naks = '{4, 5, 6, 7, 8, 9};
    end else if (directed == "search_four_false") begin
      // The header of 10 is hit and its payload holds four false candidates,
      // each covering the real header of 11. A block starts inside 10.
      send_originals(0, 9);
      pad_to_block_offset(block_bytes - 30);
      seg = sparse_original(10, 44);
      for (int i = 0; i < 4; i++) put_false_header(seg, 1 + 7 * i, 12 + i, 78, 1'b0);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(2);
      seg = sparse_original(11, 6);
      append_segment(seg);
      append_idle(3);
      send_originals(12, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      want_deliveries = 17;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{10};
    end else if (directed == "search_inside_real") begin
      // One false candidate covers the real header of 11, and a second one
      // starts inside 11 itself
      send_originals(0, 9);
      pad_to_block_offset(40);
      seg = sparse_original(10, 20);
      put_false_header(seg, 3, 13, 78, 1'b0);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(2);
      seg = sparse_original(11, 24);
      put_false_header(seg, 4, 14, 78, 1'b0);
      append_segment(seg);
      append_idle(3);
      send_originals(12, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      want_deliveries = 17;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{10};
    end else if (directed == "search_length_long" || directed == "search_length_short") begin
      // The header of 10 passes its check with a length one byte too long (or
      // short), and 11 follows with no idle byte between them
      send_originals(0, 9);
      pad_to_block_offset(40);
      seg = sparse_original(10, (directed == "search_length_long") ? 20 : 21);
      seg.fate = SendLengthAlias;
      append_segment(seg);
      seg = sparse_original(11, 12);
      append_segment(seg);
      append_idle(3);
      send_originals(12, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      // 16 originals, the record of 10 and its retransmission
      want_deliveries = 18;
      want_duplicates = 0;
      want_missing = 0;
      want_naks = '{10};
    end else if (directed == "search_length_far" || directed == "search_length_five") begin
      // The header of 10 passes its check with a length 32 bytes too long, and
      // 11 follows with no idle byte, wholly inside the false span. Five bytes
      // too long, 10 is a CRC-32 failure that ends on the last byte of the
      // header of 11.
      send_originals(0, 9);
      pad_to_block_offset(40);
      seg = sparse_original(10, 20);
      seg.fate = SendLengthLong;
      seg.length_extra = (directed == "search_length_far") ? 32 : 5;
      seg.unseen = (directed == "search_length_far");
      append_segment(seg);
      seg = sparse_original(11, 12);
      append_segment(seg);
      append_idle(3);
      send_originals(12, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      // 16 originals and the retransmission of 10, and for five bytes the
      // record of 10 as well
      want_deliveries = (directed == "search_length_far") ? 17 : 18;
      want_duplicates = 0;
      want_missing = (directed == "search_length_far") ? 1 : 0;
      want_naks = '{10};
    end else if (directed == "search_length_sweep") begin
      // Headers of originals that pass their check with a length 1 to 32 bytes
      // too long, each followed with no idle byte by a clean original of 21
      // bytes on the lanes and then by its own retransmission. Up to 20 bytes
      // too long the hit original ends first, as a CRC-32 failure with a
      // record. From 21 bytes on the clean one ends first and the hit one is
      // never framed, so its number is missing. Either way the clean one is
      // delivered once and only the hit number is NAKed.
      send_originals(0, 9);
      pad_to_block_offset(40);
      append_idle(sweep_lead);
      want_deliveries = 10;
      want_missing = 0;
      want_naks.delete();
      for (int unsigned extra = 1; extra <= 32; extra++) begin
        int unsigned hit;
        hit = 8 + 2 * extra;
        seg = sparse_original(hit, 20);
        seg.fate = SendLengthLong;
        seg.length_extra = extra;
        seg.unseen = (extra >= 21);
        append_segment(seg);
        // The clean original is followed beside the false header, where a
        // newer candidate replaces it, so a random false header in its own
        // payload would cost it. Such payloads are drawn again.
        do begin
          seg = sparse_original(hit + 1, 12);
        end while (holds_false_header(
            seg
        ));
        append_segment(seg);
        append_idle(3);
        send_copy(hit, SendClean, hit);
        want_naks.push_back(hit);
        if (extra >= 21) begin
          want_deliveries += 2;
          want_missing++;
        end else begin
          want_deliveries += 3;
        end
      end
      want_duplicates = 0;
    end else if (directed == "search_beside_clean") begin
      // Three false candidates in the payload of a clean 10. The header of 10
      // was taken at its place, so none of them replaces it.
      send_originals(0, 9);
      pad_to_block_offset(40);
      seg = sparse_original(10, 40);
      for (int i = 0; i < 3; i++) put_false_header(seg, 1 + 8 * i, 12 + i, 78, 1'b0);
      append_segment(seg);
      append_idle(2);
      send_originals(11, 16);
      want_deliveries = 17;
      want_duplicates = 0;
      want_missing = 0;
      want_naks.delete();
    end else if (directed == "search_false_in_clean") begin
      // The header of 10 passes its check with a length 20 bytes too long, and
      // a clean 11 follows inside the false span. A false header with number
      // 13 starts 7 bytes into 11, ends 8 bytes before the span does, and
      // replaces 11 beside the header of 10. 10 then fails its CRC-32 and the
      // false header goes on as the search, which 12 ends. So 11 is never
      // framed, 12 marks 10 pending and 11 missing, and both retransmissions
      // are delivered. Every other false header in 10 and 11 is drawn away.
      send_originals(0, 9);
      pad_to_block_offset(40);
      do begin
        seg = sparse_original(10, 20);
      end while (holds_false_header(
          seg
      ));
      seg.fate = SendLengthLong;
      seg.length_extra = 20;
      append_segment(seg);
      do begin
        seg = sparse_original(11, 12);
        put_false_header(seg, 2, 13, 78, 1'b0);
      end while (false_headers_in(
          seg
      ) != 1);
      seg.unseen = 1'b1;
      append_segment(seg);
      append_idle(3);
      send_originals(12, 14);
      send_copy(10, SendClean, 10);
      send_copy(11, SendClean, 11);
      send_originals(15, 16);
      // 15 originals, the record of 10 and both retransmissions
      want_deliveries = 18;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{10, 11};
    end else if (directed == "search_replay_behind") begin
      // 7 is lost. The header of 10 is hit, its payload holds a false replay
      // of 7, and the real retransmission of 7 follows 10.
      send_originals(0, 6);
      seg = sparse_original(7, 8);
      seg.fate = SendLost;
      append_segment(seg);
      send_originals(8, 9);
      pad_to_block_offset(40);
      seg = sparse_original(10, 20);
      put_false_header(seg, 2, 7, 78, 1'b1);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(2);
      seg = replay_of(originals[7]);
      append_segment(seg);
      append_idle(3);
      send_originals(11, 13);
      send_copy(10, SendClean, 10);
      send_originals(14, 15);
      want_deliveries = 16;
      want_duplicates = 0;
      want_missing = 2;
      want_naks = '{7, 10};
    end else if (directed == "search_lane_loss" || directed == "search_lane_loss_clean") begin
      // The lanes are lost while a search follows a false candidate in 10 (or,
      // in the clean case, right after 10 arrived intact). The originals 11 to
      // 30 are sent during the loss, and the data resumes with 31 in the first
      // block after the relock, 21 numbers ahead of E.
      int unsigned cut_at;
      int unsigned resume_at;
      outage = OutagePhy;
      send_originals(0, 9);
      outage_first = stream.size() / block_bytes + 2;
      valid_block = outage_first + down_blocks;
      outage_resume = valid_block + good_markers;
      cut_at = outage_first * block_bytes;
      resume_at = (valid_block + good_markers - 1) * block_bytes;
      if (directed == "search_lane_loss") begin
        seg = sparse_original(10, 40);
        put_false_header(seg, 1, 12, 78, 1'b0);
        seg.fate = SendHeaderHit;
        append_idle(cut_at - 11 - stream.size());
      end else begin
        seg = sparse_original(10, 20);
        append_idle(cut_at - 40 - stream.size());
      end
      append_segment(seg);
      append_idle(resume_at - stream.size());
      send_originals(31, 50);
      want_deliveries = (directed == "search_lane_loss") ? 30 : 31;
      want_duplicates = 0;
      want_missing = (directed == "search_lane_loss") ? 21 : 20;
      want_naks.delete();
      for (int unsigned n = (directed == "search_lane_loss") ? 10 : 11; n <= 30; n++) begin
        want_naks.push_back(n);
      end
    end else if (directed == "search_same_cycle_even" || directed == "search_same_cycle_odd") begin
      // Two false candidates are open when a corrupted idle byte 19 and the real
      // header of 11 right behind it make two candidates at adjacent positions:
      // 19 08 02 C2 C0 passes the CRC-7 and shows number 10 or 11. On two lanes
      // the even case puts both positions in one cycle.
      send_originals(0, 9);
      pad_to_block_offset((directed == "search_same_cycle_even") ? 40 : 41);
      seg = sparse_original(10, 30);
      put_false_header(seg, 1, 12, 78, 1'b0);
      put_false_header(seg, 8, 13, 78, 1'b0);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(2);
      stream.push_back(8'h19);
      boundary.push_back(1'b1);
      seg = new_segment(0, 11);
      seg.coding = 1;
      seg.reset = 1'b0;
      seg.patch = 0;
      seg.distance = 1;
      seg.round_tag = 6;
      seg.payload.delete();
      originals[11] = seg;
      append_segment(seg);
      append_idle(3);
      send_originals(12, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      want_deliveries = 17;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{10};
    end else if (directed == "search_buffer_full") begin
      // The reader stops while fill originals of 3 words each (or none) queue
      // up, and a search then follows a false candidate of 78 bytes in the hit
      // segment and the real header of the next one behind it. With +plain
      // nothing is hit and both segments are parsed at their own headers.
      int fill;
      int fill_bytes;
      bit plain;
      int unsigned first;
      fill = 16;
      fill_bytes = 24;
      plain = $test$plusargs("plain");
      void'($value$plusargs("fill=%d", fill));
      void'($value$plusargs("fill_bytes=%d", fill_bytes));
      send_originals(0, 9);
      // Original 9 can be 78 bytes long and still be queued when the reader
      // stops, so it gets time to drain first
      append_idle(128);
      pad_to_block_offset(20);
      reader_hold_from = stream.size();
      for (int unsigned n = 10; n < 10 + fill; n++) begin
        seg = sparse_original(n, fill_bytes);
        append_segment(seg);
        append_idle(3);
      end
      first = 10 + fill;
      seg   = sparse_original(first, 20);
      if (!plain) begin
        put_false_header(seg, 1, first + 2, 78, 1'b0);
        seg.fate = SendHeaderHit;
      end
      append_segment(seg);
      append_idle(2);
      seg = sparse_original(first + 1, 6);
      // A second candidate needs 10 words more than its own payload, which 18
      // fill segments no longer leave
      seg.buffer_lost = !plain && fill_bytes == 24 && fill >= 18;
      append_segment(seg);
      append_idle(100);
      reader_hold_to = stream.size();
      // Room is judged at the header for the whole length, so the reader
      // must free up to 10 words before the next original starts
      append_idle(100);
      send_originals(first + 2, first + 4);
      send_copy(first, SendClean, first);
      send_originals(first + 5, first + 6);
      want_deliveries = seg.buffer_lost ? fill + 16 : fill + 17;
      want_duplicates = plain ? 1 : 0;
      want_missing = seg.buffer_lost ? 2 : plain ? 0 : 1;
      if (plain) want_naks.delete();
      else want_naks = seg.buffer_lost ? '{first, first + 1} : '{first};
    end else if (directed == "search_marker_pointer") begin
      // A block starts inside the hit segment 10 before any candidate is open,
      // so its pointer ends the search, and the false candidate further on in
      // 10 is never followed
      send_originals(0, 9);
      pad_to_block_offset(block_bytes - 8);
      seg = sparse_original(10, 30);
      put_false_header(seg, 20, 12, 78, 1'b0);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(2);
      send_originals(11, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      want_deliveries = 17;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{10};
    end else if (directed == "search_status") begin
      // A STATUS carrying N = 11 follows the hit segment 10, whose payload
      // holds a false candidate covering it
      send_originals(0, 9);
      pad_to_block_offset(40);
      seg = sparse_original(10, 20);
      put_false_header(seg, 2, 13, 78, 1'b0);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(2);
      send_status(11);
      send_originals(11, 14);
      send_copy(10, SendClean, 10);
      send_originals(15, 16);
      want_deliveries = 17;
      want_duplicates = 0;
      want_missing = 1;
      want_naks = '{10};
    end else if (directed == "search_restart") begin
      // The transmitter restarts at E = 40 and the header of its new 0 is hit.
      // The new numbers lie behind the old E, so no candidate can show them.
      send_originals(0, 39);
      if (stream.size() < 10 * block_bytes) append_idle(10 * block_bytes - stream.size());
      send_restart();
      seg = sparse_original(0, 20);
      seg.fate = SendHeaderHit;
      append_segment(seg);
      append_idle(3);
      send_originals(1, 20);
      want_deliveries = 60;
      want_duplicates = 0;
      want_missing = 0;
      want_naks.delete();
    end else begin
      $fatal(1, "unknown directed stream %s", directed);
    end
    append_idle(2 * block_bytes);
  endtask

  // ---------------------------------------------------------------------------
  // Window model
  // ---------------------------------------------------------------------------

  typedef enum int {
    ModelReceived,
    ModelPending,
    ModelMissing
  } model_entry_e;

  class expect_c;
    ksc_rx_seg_desc_t desc;
    byte unsigned payload[$];
  endclass

  expect_c expect_seg[$];
  int unsigned expect_nak[$];
  int unsigned expect_report[$];
  // NAKs that a clear of the window may have withdrawn before they went out
  int unsigned withdrawable_nak[$];
  logic [7:0] expect_ack[$];
  logic [63:0] expect_txstat[$];
  int unsigned expect_count[KSC_LINK_COUNTERS];

  function automatic ksc_release_rec_e status_of(input segment_c seg);
    if (seg.kind == 0) return seg.reset ? REC_DATA_RESET : REC_DATA;
    if (seg.kind == 2) return REC_DROPPED;
    if (seg.coding == 0) return REC_READOUT;
    if (seg.coding == 1) return REC_INCOMPLETE;
    return REC_HISTORY;
  endfunction

  // Rounds back from the current index, or 99 outside the open rounds
  function automatic int unsigned age_of(input segment_c seg);
    logic [15:0] number;
    int unsigned back;
    void'(extend_round(seg.round_tag, number, back));
    return back;
  endfunction

  task automatic model_deliver(input segment_c seg, input bit corrupted);
    expect_c item;
    extend_e extended;
    logic [15:0] number;
    int unsigned back;
    int unsigned ones;
    extended = extend_round(seg.round_tag, number, back);
    if (extended != ExtendOk) begin
      if (extended == ExtendNumbering) expect_count[LCNT_NUMBERING]++;
      else expect_count[LCNT_WINDOW]++;
      return;
    end
    item = new();
    item.desc = '0;
    item.desc.kind = ksc_seg_kind_e'(seg.kind);
    item.desc.coding = 3'(seg.coding);
    item.desc.reset = seg.reset;
    item.desc.patch = 4'(seg.patch);
    item.desc.distance = 4'(seg.distance);
    item.desc.round = number;
    item.desc.round_index = index_now - 16'(back);
    item.desc.length = corrupted ? '0 : 7'(seg.payload.size());
    ones = 0;
    foreach (seg.payload[i]) ones += $countones(seg.payload[i]);
    item.desc.raw_count = 10'(ones);
    item.desc.status = corrupted ? REC_CORRUPTED : status_of(seg);
    item.desc.seq = 7'(seg.shown_seq);
    if (!corrupted) item.payload = seg.payload;
    expect_seg.push_back(item);
    if (seg.replay && !corrupted) expect_count[LCNT_REPLAY_OK]++;
  endtask

  // The arrival table of the replay rules, one event at a time
  model_entry_e entry[128];
  int unsigned expected;
  int unsigned model_event;
  int unsigned gap_nak[$];
  int unsigned gap_event[$];
  bit hint_valid;
  int unsigned hint_seq;
  int unsigned hint_age;

  function automatic bit ahead_of_expected(input int unsigned number);
    return ((number - expected + 128) % 128) < 64;
  endfunction

  // now + RETRY_BUDGET <= T(r) - C, for a round that is still open
  function automatic bit hint_retry_fits();
    int unsigned slot;
    slot = (index_now - hint_age) % 4;
    return hint_age <= 3 && !budget_fail_slots[slot];
  endfunction

  // E up to number, exclusive, become missing and are NAKed, except the
  // hinted number, which becomes pending and is NAKed only if its retry fits,
  // and otherwise reported
  task automatic open_gap(input int unsigned number);
    while (expected != number) begin
      if (hint_valid && expected == hint_seq) begin
        entry[expected] = ModelPending;
        if (hint_retry_fits()) begin
          expect_nak.push_back(expected);
          gap_nak.push_back(expected);
          gap_event.push_back(model_event);
        end else begin
          expect_report.push_back(expected);
        end
      end else begin
        entry[expected] = ModelMissing;
        expect_nak.push_back(expected);
        gap_nak.push_back(expected);
        gap_event.push_back(model_event);
        expect_count[LCNT_MISSING]++;
      end
      expected = (expected + 1) % 128;
    end
  endtask

  // A good segment ahead is received and E moves past it; a CONTROL sets E to N
  task automatic move_to(input int unsigned number, input bit received);
    open_gap(number);
    if (received) begin
      entry[number] = ModelReceived;
      expected = (number + 1) % 128;
    end
    if (hint_valid && !ahead_of_expected(hint_seq)) hint_valid = 1'b0;
  endtask

  // A clear withdraws the NAKs that still wait to go out. They leave one
  // every few cycles, so we take the NAKs of gaps opened by the last
  // WithdrawEvents arrivals before the clear as possibly withdrawn.
  localparam int unsigned WithdrawEvents = 8;

  task automatic clear_to(input int unsigned new_expected);
    foreach (gap_nak[i]) begin
      if (model_event - gap_event[i] < WithdrawEvents) withdrawable_nak.push_back(gap_nak[i]);
    end
    gap_nak.delete();
    gap_event.delete();
    foreach (entry[i]) entry[i] = ModelReceived;
    expected   = new_expected;
    hint_valid = 1'b0;
  endtask

  task automatic run_model();
    bit restart_pending;
    bit enabled;

    expected = 0;
    hint_valid = 1'b0;
    restart_pending = 1'b0;
    enabled = 1'b1;
    foreach (entry[i]) entry[i] = ModelReceived;

    foreach (event_kind[e]) begin
      segment_c seg;
      int unsigned number;
      model_event = e;
      if (event_kind[e] == EventRestart) begin
        restart_pending = 1'b1;
        expect_count[LCNT_RESTART]++;
        continue;
      end
      if (event_kind[e] == EventDisable || event_kind[e] == EventEnable) begin
        enabled = (event_kind[e] == EventEnable);
        continue;
      end
      seg = event_segment[e];

      // Header check good, CRC-32 fails: E never moves, no NAK of its own
      if (seg.fate inside {SendPayloadHit, SendCut, SendHeaderAlias, SendLengthAlias, SendLengthLong}) begin
        expect_count[LCNT_CRC_BAD]++;
        number = seg.shown_seq;
        if (seg.kind == 3 || restart_pending || !enabled) continue;
        if (ahead_of_expected(number)) begin
          hint_valid = 1'b1;
          hint_seq   = number;
          hint_age   = age_of(seg);
          model_deliver(seg, 1'b1);
        end else if (entry[number] == ModelMissing) begin
          entry[number] = ModelPending;
          model_deliver(seg, 1'b1);
        end
        continue;
      end

      // The search takes a replay behind E only when its entry is missing or pending. A
      // replay whose original a restart cleared is skipped there and counted nowhere.
      if (seg.searched && enabled && !restart_pending && !ahead_of_expected(seg.seq) &&
          entry[seg.seq] == ModelReceived) begin
        continue;
      end

      expect_count[LCNT_SEGMENTS]++;
      number = seg.seq;
      if (seg.buffer_lost) begin
        expect_count[LCNT_BUFFER]++;
        continue;
      end

      // Good CONTROL carrying N, against the old E while a restart is armed
      if (seg.kind == 3) begin
        logic [63:0] value;
        value = '0;
        foreach (seg.payload[i]) value[8*i+:8] = seg.payload[i];
        if (seg.coding == 0) expect_txstat.push_back(value);
        else expect_ack.push_back(value[7:0]);
        if (enabled && ahead_of_expected(number)) move_to(number, 1'b0);
        else clear_to(number);
        continue;
      end

      if (restart_pending && !seg.replay) begin
        // First original or DROP after a restart marker
        restart_pending = 1'b0;
        clear_to((number + 1) % 128);
        if (enabled) model_deliver(seg, 1'b0);
      end else if (!enabled) begin
        // Disabled: originals still move E, nothing is delivered or NAKed
        if (!seg.replay) clear_to((number + 1) % 128);
      end else if (ahead_of_expected(number)) begin
        // Original, DROP or replay ahead
        move_to(number, 1'b1);
        model_deliver(seg, 1'b0);
      end else if (!seg.replay) begin
        clear_to((number + 1) % 128);
        model_deliver(seg, 1'b0);
      end else if (entry[number] != ModelReceived) begin
        entry[number] = ModelReceived;
        model_deliver(seg, 1'b0);
      end else begin
        expect_count[LCNT_DUPLICATE]++;
      end
    end
    expect_count[LCNT_NAK_SENT] = expect_nak.size();
  endtask

  // ---------------------------------------------------------------------------
  // Lane transmitter model
  // ---------------------------------------------------------------------------

  logic [1:0][7:0] tx_word;
  logic [1:0][7:0] tx_previous;
  logic [1:0] tx_invalid;
  logic [1:0] tx_invalid_previous;
  logic [1:0][7:0] phy_data;
  logic [1:0] phy_valid;
  int unsigned position;
  int unsigned block;
  int unsigned marker_hits[$];
  logic [7:0] skew_line[2][$];
  bit skew_invalid[2][$];

  // Lanes in use, the mask the transmitter applies and the one a LANE message asked for
  logic [1:0] tx_mask;
  logic [1:0] pending_mask;
  int unsigned mask_blocks;
  logic [1:0] lane_dead;
  int unsigned sent_bytes;
  int unsigned tx_cycle;
  bit holding;
  int unsigned hold_blocks;
  int unsigned holds_done;
  int unsigned enable_due[$];
  bit enable_due_value[$];

  function automatic bit restart_flag(input int unsigned index);
    if (index < KSC_RESTART_BLOCKS) return 1'b1;
    foreach (restart_blocks[i]) begin
      if (index >= restart_blocks[i] && index < restart_blocks[i] + KSC_RESTART_BLOCKS) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [9:0] block_pointer();
    int unsigned capacity;
    capacity = KSC_BLOCK_PAYLOAD_BYTES * $countones(tx_mask);
    for (int i = 0; i < capacity; i++) begin
      if (i >= stream.size() || boundary[i]) return 10'(i);
    end
    return 10'h3FF;
  endfunction

  function automatic byte unsigned next_byte();
    if (hold_at.size() != 0 && sent_bytes == hold_at[0]) begin
      holding = 1'b1;
      return 8'hFF;
    end
    if (stream.size() == 0) return 8'hFF;
    if (toggle_at.size() != 0 && sent_bytes == toggle_at[0]) begin
      // Applied once everything before it has reached the window
      void'(toggle_at.pop_front());
      enable_due.push_back(tx_cycle + 60);
      enable_due_value.push_back(toggle_value.pop_front());
    end
    sent_bytes++;
    void'(boundary.pop_front());
    return stream.pop_front();
  endfunction

  // PHY valid low on the lanes in use during a planned loss, or on a dead lane
  function automatic logic [1:0] invalid_lanes(input int unsigned index);
    logic [1:0] result;
    result = lane_dead;
    if ((outage == OutagePhy || outage == OutageMidSegment) && index >= outage_first &&
        index < valid_block) begin
      result = result | ((lanes == 2) ? 2'b11 : 2'b01);
    end
    return result;
  endfunction

  // Holds: lose lane 1 once the stream is idle, and go on after a block in
  // one-lane mode; then bring it back and go on after two blocks in two-lane mode
  task automatic hold_step();
    if (!holding) return;
    hold_blocks++;
    if (holds_done == 0) begin
      if (hold_blocks == 1) lane_dead[1] = 1'b1;
      if (tx_mask == 2'b01 && mask_blocks >= 1) holding = 1'b0;
    end else begin
      if (hold_blocks == 1) lane_dead[1] = 1'b0;
      if (tx_mask == 2'b11 && mask_blocks >= 2) holding = 1'b0;
    end
    if (holding && hold_blocks > 40) begin
      $error("transmitter still holding after %0d blocks, mask %b", hold_blocks, tx_mask);
      error_count++;
      holding = 1'b0;
    end
    if (!holding) begin
      void'(hold_at.pop_front());
      hold_blocks = 0;
      holds_done++;
    end
  endtask

  logic [3:0][7:0] marker_bytes[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= 0;
      block <= 0;
      tx_word <= '1;
      tx_invalid <= '0;
      tx_cycle = 0;
      tx_mask = (lanes == 2) ? 2'b11 : 2'b01;
      pending_mask = '0;
      mask_blocks = 0;
      lane_dead = '0;
      sent_bytes = 0;
      holding = 1'b0;
      hold_blocks = 0;
      holds_done = 0;
    end else begin
      logic [1:0][7:0] word;
      tx_cycle++;
      if (position == 0) begin
        logic [9:0] pointer;
        // A LANE message applies from the next block start
        if (pending_mask != '0 && pending_mask != tx_mask) begin
          tx_mask = pending_mask;
          mask_blocks = 0;
          lane_requests = 0;
        end else begin
          mask_blocks++;
        end
        hold_step();
        pointer = block_pointer();
        for (int l = 0; l < 2; l++) begin
          byte unsigned head[$];
          logic [7:0] second;
          second = {restart_flag(block), tx_mask, 1'(l), 2'b00, pointer[9:8]};
          head = '{8'hF6, second, pointer[7:0]};
          marker_bytes[l] = {8'hF6, second, pointer[7:0], ref_crc8(head)};
          foreach (marker_hits[i]) begin
            if (marker_hits[i] == 2 * block + l) marker_bytes[l][1] = marker_bytes[l][1] ^ 8'h01;
          end
        end
      end
      if (position < 4) begin
        word = {marker_bytes[1][3-position], marker_bytes[0][3-position]};
      end else if (tx_mask == 2'b11) begin
        word[0] = next_byte();
        word[1] = next_byte();
      end else begin
        word[0] = next_byte();
        word[1] = 8'hFF;
      end
      tx_word <= word;
      tx_invalid <= invalid_lanes(block);
      position <= (position == 255) ? 0 : position + 1;
      if (position == 255) block <= block + 1;
    end
  end

  // Bit offset and skew of each lane
  always @(posedge clk) begin
    tx_previous <= tx_word;
    tx_invalid_previous <= tx_invalid;
    for (int l = 0; l < 2; l++) begin
      logic [15:0] pair;
      int delay;
      pair = {tx_word[l], tx_previous[l]} >> offset[l];
      skew_line[l].push_back(pair[7:0]);
      skew_invalid[l].push_back(tx_invalid[l] && tx_invalid_previous[l]);
      delay = (l == 1) ? ((skew > 0) ? skew : 0) : ((skew < 0) ? -skew : 0);
      if (skew_line[l].size() > delay) begin
        logic [7:0] data;
        bit invalid;
        data = skew_line[l].pop_front();
        invalid = skew_invalid[l].pop_front();
        phy_data[l]  <= invalid ? 8'hFF : data;
        phy_valid[l] <= !invalid;
      end else begin
        phy_data[l]  <= 8'hFF;
        phy_valid[l] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic random_nak_ready;
  logic reader_held;
  logic return_nak_ready;
  logic [7:0] ret_data;
  logic unused_fwd_ready;
  logic unused_report_drop;
  logic enable_now;
  ksc_rx_cfg_t cfg;
  ksc_rx_bytes_t rx_bytes;
  logic [1:0] lane_up;
  ksc_lane_mask_t mask_seen;
  logic lane_down;
  logic [23:0] cycle;
  logic [3:0][23:0] due;
  logic seg_valid;
  logic seg_ready;
  ksc_rx_payload_t seg;
  logic nak_valid;
  logic nak_ready;
  logic [6:0] nak_seq;
  logic nak_report;
  logic ack_valid;
  logic [7:0] ack_tag;
  logic [7:0] ack_status;
  logic txstat_valid;
  logic [63:0] txstat;
  logic [KSC_LINK_COUNTERS-1:0] count;
  logic restart;
  logic numbering;

  always_comb begin
    cfg = '0;
    cfg.enable = enable_now;
    cfg.bad_markers = 4'(bad_markers);
    cfg.good_markers = 4'(good_markers);
    cfg.invalid_cycles = 8'd64;
    cfg.retry_budget = 16'd512;
  end

  ksc_rx_lane u_lane (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phy_rx_data_i (phy_data),
      .phy_rx_valid_i(phy_valid),
      .cfg_i         (cfg),
      .bytes_o       (rx_bytes),
      .lane_up_o     (lane_up),
      .mask_seen_o   (mask_seen),
      .lane_down_o   (lane_down)
  );

  ksc_rx_segment u_segment (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bytes_i       (rx_bytes),
      .enable_i      (cfg.enable),
      .round_i       (round_now),
      .round_index_i (index_now),
      .round_valid_i (1'b1),
      .slot_round_i  (open_round),
      .slot_filled_i (open_filled),
      .due_i         (due),
      .slot_valid_i  (4'hF),
      .cycle_i       (cycle),
      .retry_budget_i(cfg.retry_budget),
      .seg_valid_o   (seg_valid),
      .seg_ready_i   (seg_ready),
      .seg_o         (seg),
      .nak_valid_o   (nak_valid),
      .nak_ready_i   (nak_ready),
      .nak_seq_o     (nak_seq),
      .nak_report_o  (nak_report),
      .ack_valid_o   (ack_valid),
      .ack_tag_o     (ack_tag),
      .ack_status_o  (ack_status),
      .txstat_valid_o(txstat_valid),
      .txstat_o      (txstat),
      .count_o       (count),
      .restart_o     (restart),
      .numbering_o   (numbering)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  // Every round due far ahead, or already past for the budget tests
  always_comb begin
    for (int r = 0; r < 4; r++) due[r] = budget_fail_slots[r] ? cycle : cycle + 24'd100000;
  end

  assign reader_held = sent_bytes >= reader_hold_from && sent_bytes < reader_hold_to;

  initial begin
    tb_seed_process(1);
    forever @(posedge clk) begin
      seg_ready <= ($urandom_range(0, 99) < ready_percent) && !reader_held;
      random_nak_ready <= ($urandom_range(0, 99) < 90);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned ret_position;
  bit ret_locked;
  byte unsigned ret_recent[$];
  byte unsigned ret_message[$];
  int unsigned ret_lane_in_block;
  bit ret_need_all_block;
  bit ret_need_any;
  logic [1:0] wanted;
  logic need_lane;
  logic need_lane_q;
  logic [1:0] wanted_q;
  logic [1:0] wanted_at_start;
  int unsigned lane_messages;
  int unsigned lane_requests;
  int unsigned lane_blocks_needed;
  int unsigned return_naks[$];
  int unsigned return_reports[$];
  logic [1:0] lane_up_q;
  int unsigned lane_falls[2];
  int unsigned lane_down_pulses;
  int unsigned numbering_pulses;
  int unsigned seen_count[KSC_LINK_COUNTERS];
  int unsigned seen_nak[$];
  int unsigned seen_report[$];
  int unsigned delivered;
  byte unsigned collected[$];
  ksc_rx_seg_desc_t collected_desc;
  int unsigned last_activity;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < KSC_LINK_COUNTERS; i++) if (count[i]) seen_count[i]++;
      if (nak_valid && nak_ready && !nak_report) seen_nak.push_back(nak_seq);
      if (nak_valid && nak_ready && nak_report) seen_report.push_back(nak_seq);
      if (ack_valid) begin
        if (expect_ack.size() == 0) begin
          $error("unexpected acknowledgement tag %0h", ack_tag);
          error_count++;
        end else begin
          logic [7:0] want;
          want = expect_ack.pop_front();
          if (ack_tag !== want) begin
            $error("acknowledgement tag %0h, expected %0h", ack_tag, want);
            error_count++;
          end
        end
      end
      if (txstat_valid) begin
        if (expect_txstat.size() == 0 || txstat !== expect_txstat[0]) begin
          $error("transmitter status %016h not expected", txstat);
          error_count++;
        end
        if (expect_txstat.size() != 0) void'(expect_txstat.pop_front());
      end
      if (seg_valid && seg_ready) begin
        last_activity = cycle;
        if (seg.first) begin
          collected.delete();
          collected_desc = seg.desc;
        end
        for (int b = 0; b < seg.bytes; b++) collected.push_back(seg.data[8*b+:8]);
        if (seg.last) check_segment();
      end
    end
  end

  // Optional trace of segment ends and framing events
  bit trace;
  int unsigned takeovers;
  int unsigned evictions;

  int unsigned second_candidates;
  bit second_active_q;


  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_segment.end_valid) begin
        $display("%0t end seq=%h kind=%0d replay=%b length=%0d crc=%b search=%b fits=%b E=%h",
                 $time, u_segment.end_header.seq, u_segment.end_header.kind,
                 u_segment.end_header.replay, u_segment.end_header.length, u_segment.end_crc_ok,
                 u_segment.end_search, u_segment.end_fits, u_segment.expected);
      end
      if (u_segment.header_bad) $display("%0t header check failed", $time);
      if (rx_bytes.block_start) begin
        $display("%0t block start, pointer %0d, restart %b, mask %b", $time, rx_bytes.pointer,
                 rx_bytes.restart, rx_bytes.lane_mask);
      end
    end
  end

  task automatic check_segment();
    expect_c want;
    ksc_rx_seg_desc_t got;
    delivered++;
    if (expect_seg.size() == 0) begin
      $error("segment delivered with nothing expected: %p", collected_desc);
      error_count++;
      return;
    end
    want = expect_seg.pop_front();
    got  = collected_desc;
    // The RAW count is defined for DATA payloads only
    if (want.desc.kind != SEG_DATA || want.desc.status == REC_CORRUPTED) begin
      got.raw_count = '0;
      want.desc.raw_count = '0;
    end
    if (got !== want.desc || collected != want.payload) begin
      $error("segment %0d: got %p with %0d bytes, expected %p with %0d bytes", delivered, got,
             collected.size(), want.desc, want.payload.size());
      error_count++;
    end
  endtask

  task automatic final_checks();
    int unsigned sorted_seen[$];
    if (directed != "") begin
      sorted_seen = seen_nak;
      sorted_seen.sort();
      if (delivered != want_deliveries || seen_count[LCNT_DUPLICATE] != want_duplicates ||
          seen_count[LCNT_MISSING] != want_missing || sorted_seen != want_naks) begin
        $error(
            "%s: %0d delivered, %0d duplicates, %0d missing, NAKs %p; expected %0d, %0d, %0d, %p",
            directed, delivered, seen_count[LCNT_DUPLICATE], seen_count[LCNT_MISSING], sorted_seen,
            want_deliveries, want_duplicates, want_missing, want_naks);
        error_count++;
      end
      sorted_seen = seen_report;
      sorted_seen.sort();
      if (sorted_seen != want_reports) begin
        $error("%s: NAK_REPORTs %p, expected %p", directed, sorted_seen, want_reports);
        error_count++;
      end
    end
    if (expect_seg.size() != 0) begin
      $error("%0d expected segments never delivered, next %p", expect_seg.size(),
             expect_seg[0].desc);
      error_count++;
    end
    if (expect_ack.size() != 0 || expect_txstat.size() != 0) begin
      $error("%0d acknowledgements and %0d status payloads missing", expect_ack.size(),
             expect_txstat.size());
      error_count++;
    end
    // Every NAK seen was owed, and every owed NAK not seen may have been
    // withdrawn by a clear
    begin
      int unsigned owed[$];
      int unsigned unseen[$];
      bit ok;
      ok   = 1'b1;
      owed = expect_nak;
      foreach (seen_nak[i]) begin
        int found[$];
        found = owed.find_first_index(x) with (x == seen_nak[i]);
        if (found.size() == 0) ok = 1'b0;
        else owed.delete(found[0]);
      end
      unseen = withdrawable_nak;
      foreach (owed[i]) begin
        int found[$];
        found = unseen.find_first_index(x) with (x == owed[i]);
        if (found.size() == 0) ok = 1'b0;
        else unseen.delete(found[0]);
      end
      if (!ok) begin
        $error("NAKs %p, expected %p, of which a clear may have withdrawn %p", seen_nak,
               expect_nak, withdrawable_nak);
        error_count++;
      end else if (owed.size() != 0) begin
        $display("%0d NAKs withdrawn by a clear of the window: %p", owed.size(), owed);
        expect_count[LCNT_NAK_SENT] -= owed.size();
      end
    end
    begin
      int unsigned sorted_want[$];
      sorted_seen = seen_report;
      sorted_want = expect_report;
      sorted_seen.sort();
      sorted_want.sort();
      if (sorted_seen != sorted_want) begin
        $error("NAK_REPORTs %p, expected %p", seen_report, expect_report);
        error_count++;
      end
    end
    for (int i = 0; i < KSC_LINK_COUNTERS; i++) begin
      if (i == LCNT_HEADER_BAD) continue;
      if (seen_count[i] != expect_count[i]) begin
        ksc_link_counter_e which;
        which = ksc_link_counter_e'(i);
        $error("counter %s: %0d, expected %0d", which.name(), seen_count[i], expect_count[i]);
        error_count++;
      end
    end
    for (int l = 0; l < 2; l++) begin
      int unsigned want;
      want = 0;
      if (outage != OutageNone && (l == 0 || lanes == 2)) want = 1;
      if (mask_test && l == 1) want = 1;
      if (lane_falls[l] != want) begin
        $error("lane %0d went down %0d times, expected %0d", l, lane_falls[l], want);
        error_count++;
      end
    end
    if (lane_down_pulses + 1 < lane_falls[0] + lane_falls[1] ||
        lane_down_pulses > lane_falls[0] + lane_falls[1]) begin
      $error("%0d lane-down events for %0d lane losses", lane_down_pulses,
             lane_falls[0] + lane_falls[1]);
      error_count++;
    end
    if (numbering_pulses != expect_count[LCNT_NUMBERING]) begin
      $error("%0d numbering events, expected %0d", numbering_pulses, expect_count[LCNT_NUMBERING]);
      error_count++;
    end
    if (lane_up !== ((lanes == 2) ? 2'b11 : 2'b11)) begin
      $error("lanes up %b at the end", lane_up);
      error_count++;
    end
    if (mask_test) begin
      if (return_naks != seen_nak || return_reports != seen_report) begin
        $error("return lane NAKs %p and NAK_REPORTs %p, handed over %p and %p", return_naks,
               return_reports, seen_nak, seen_report);
        error_count++;
      end
      if (lane_blocks_needed < 2 || holds_done != 2 || tx_mask != 2'b11) begin
        $error("mask change incomplete: %0d blocks owed a LANE message, %0d holds, mask %b",
               lane_blocks_needed, holds_done, tx_mask);
        error_count++;
      end
    end
    if (seen_count[LCNT_HEADER_BAD] != header_hits + idle_hits.size()) begin
      $error("counter LCNT_HEADER_BAD: %0d, expected %0d", seen_count[LCNT_HEADER_BAD],
             header_hits + idle_hits.size());
      error_count++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int value;
    tb_seed_process(0);
    if ($value$plusargs("lanes=%d", value)) lanes = value;
    if ($value$plusargs("segments=%d", value)) segments = value;
    if ($value$plusargs("skew=%d", value)) skew = value;
    if ($value$plusargs("offset0=%d", value)) offset[0] = value;
    if ($value$plusargs("offset1=%d", value)) offset[1] = value;
    if ($value$plusargs("ready=%d", value)) ready_percent = value;
    if ($value$plusargs("sweep_lead=%d", value)) sweep_lead = value;
    errors = $test$plusargs("errors");
    restart_test = $test$plusargs("restart");
    if ($test$plusargs("budget_fail")) budget_fail_slots = 4'hF;
    if ($value$plusargs("budget_fail_slots=%h", value)) budget_fail_slots = 4'(value);
    void'($value$plusargs("directed=%s", directed));
    trace = $test$plusargs("trace");
    round_test = $test$plusargs("round");
    enable_test = $test$plusargs("disable");
    mask_test = $test$plusargs("mask");
    false_candidates = $test$plusargs("false_candidates");
    replay_idle_hits = $test$plusargs("replay_idle_hits");
    if ($value$plusargs("good=%d", value)) good_markers = value;
    if ($value$plusargs("bad=%d", value)) bad_markers = value;
    if ($value$plusargs("down=%d", value)) down_blocks = value;
    if ($value$plusargs("relock_idle=%d", value)) relock_idle = value;
    begin
      string name;
      if ($value$plusargs("outage=%s", name)) begin
        if (name == "phy") outage = OutagePhy;
        else if (name == "marker") outage = OutageMarker;
        else if (name == "mid") outage = OutageMidSegment;
        else $fatal(1, "unknown outage %s", name);
      end
    end
    if (mask_test) lanes = 2;
    block_bytes = KSC_BLOCK_PAYLOAD_BYTES * lanes;
    // Index and number differ, and agree mod 4 so that the budget tests'
    // slot 3 is the current round
    index_now   = 16'h0A5B;
    open_rounds('{16'h1237, 16'h1236, 16'h1235, 16'h1234});

    if (directed != "") build_directed();
    else build_stream();
    if (errors) begin
      for (int b = 12; b < stream.size() / block_bytes; b += 7) begin
        // Single hits stay clear of a planned loss and its relock
        if (outage != OutageNone && b + 2 >= outage_first && b <= outage_resume + 2) continue;
        marker_hits.push_back(2 * b + (b % 2) * (lanes - 1));
      end
    end
    if (outage == OutageMarker) begin
      for (int b = outage_first; b < outage_first + bad_markers; b++) begin
        marker_hits.push_back(2 * b);
        if (lanes == 2) marker_hits.push_back(2 * b + 1);
      end
    end
    run_model();
    $display("stream of %0d bytes, %0d model events, %0d deliveries and %0d NAKs expected",
             stream.size(), event_kind.size(), expect_seg.size(), expect_nak.size());

    rst_n = 1'b0;
    #23 rst_n = 1'b1;

    wait (stream.size() == 0);
    repeat (3000) @(posedge clk);
    final_checks();
    $display("%0d segments delivered, %0d NAKs, %0d errors", delivered, seen_nak.size(),
             error_count);
    $display(
        "window %0d, numbering %0d, lane losses %0d/%0d, LANE messages %0d, second candidates %0d, takeovers %0d, evictions %0d, false headers %0d",
        seen_count[LCNT_WINDOW], seen_count[LCNT_NUMBERING], lane_falls[0], lane_falls[1],
        lane_messages, second_candidates, takeovers, evictions, false_planted);
    if (error_count == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "time-out");
  end

  // ---------------------------------------------------------------------------
  // Return lane and lane checks, kept after the stimulus so that the random
  // streams of the other tests stay as they were
  // ---------------------------------------------------------------------------

  // Receiver enable, changed a fixed time after its stream position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_now <= 1'b1;
    end else if (enable_due.size() != 0 && tx_cycle >= enable_due[0]) begin
      void'(enable_due.pop_front());
      enable_now <= enable_due_value.pop_front();
    end
  end

  // Return lane; in the mask test it also carries the NAKs

  assign nak_ready = mask_test ? return_nak_ready : random_nak_ready;

  ksc_rx_return_tx u_return (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .nak_valid_i  (nak_valid && mask_test),
      .nak_ready_o  (return_nak_ready),
      .nak_seq_i    (nak_seq),
      .nak_report_i (nak_report),
      .report_valid_i(1'b0),
      .report_seq_i (7'd0),
      .report_drop_o(unused_report_drop),
      .fwd_valid_i  (1'b0),
      .fwd_ready_o  (unused_fwd_ready),
      .fwd_tag_i    (8'h00),
      .fwd_addr_i   (8'h00),
      .fwd_data_i   (32'h0),
      .lane_up_i    (lane_up),
      .lane_allow_i (2'b11),
      .mask_seen_i  (mask_seen),
      .ret_tx_data_o(ret_data)
  );

  // ---------------------------------------------------------------------------
  // Return lane: markers, messages, and a LANE message in every block while
  // the received mask differs from the wanted one
  // ---------------------------------------------------------------------------


  assign wanted = lane_up & 2'b11;
  assign need_lane = (lane_up != '0) && (wanted != '0) && (wanted != mask_seen);

  function automatic int unsigned message_bytes(input byte unsigned kind);
    if (kind == 8'h02) return 8;
    return 3;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_position = 0;
      ret_locked   = 1'b0;
      ret_recent.delete();
      ret_message.delete();
      ret_lane_in_block = 0;
      ret_need_all_block = 1'b1;
      ret_need_any = 1'b0;
      need_lane_q <= 1'b0;
      wanted_q <= '0;
    end else begin
      byte unsigned value;
      need_lane_q <= need_lane;
      wanted_q <= wanted;
      value = ret_data;
      ret_recent.push_back(value);
      if (ret_recent.size() > 4) void'(ret_recent.pop_front());
      if (!ret_locked) begin
        // The first marker gives the block position
        if (ret_recent.size() == 4 && ret_recent[0] == 8'hF6 && ref_crc8(
                '{ret_recent[0], ret_recent[1], ret_recent[2]}
            ) == ret_recent[3]) begin
          ret_locked = 1'b1;
          ret_position = 4;
          ret_need_all_block = 1'b0;
        end
      end else begin
        if (ret_position < 4) begin
          if (ret_position == 3 && (ret_recent[0] != 8'hF6 || ref_crc8(
                  '{ret_recent[0], ret_recent[1], ret_recent[2]}
              ) != ret_recent[3])) begin
            $error("return lane marker %p is not valid", ret_recent);
            error_count++;
          end
        end else if (ret_message.size() != 0 || value != 8'hFF) begin
          ret_message.push_back(value);
          if (ret_message.size() == 1 && !(value inside {8'h01, 8'h02, 8'h03, 8'h04})) begin
            $error("return lane message type %02h", value);
            error_count++;
            ret_message.delete();
          end else if (ret_message.size() == 1 && value == 8'h03) begin
            wanted_at_start = wanted_q;
            ret_lane_in_block++;
          end else if (ret_message.size() == message_bytes(ret_message[0])) begin
            byte unsigned body[$];
            body = ret_message[0:ret_message.size()-2];
            if (ref_crc8(body) != ret_message[ret_message.size()-1]) begin
              $error("return lane message %p has a bad check", ret_message);
              error_count++;
            end else if (ret_message[0] == 8'h01) begin
              return_naks.push_back(ret_message[1]);
            end else if (ret_message[0] == 8'h04) begin
              return_reports.push_back(ret_message[1]);
            end else if (ret_message[0] == 8'h03) begin
              lane_messages++;
              if (trace) $display("%0t LANE message %02b", $time, ret_message[1]);
              if (ret_message[1] != 8'(wanted_at_start)) begin
                $error("LANE message asks for %02b, wanted %02b", ret_message[1], wanted_at_start);
                error_count++;
              end
              // The first two of each change are taken as lost, so the
              // message has to come again in the following blocks
              if (mask_test && holding) begin
                lane_requests++;
                if (lane_requests > 2) pending_mask = ret_message[1][1:0];
              end
            end
            ret_message.delete();
          end
        end

        // Block end: a LANE message is owed when the masks differed all block long
        ret_need_all_block &= need_lane_q;
        ret_need_any |= need_lane_q;
        if (ret_position == 255) begin
          if (trace) begin
            $display("%0t return block: LANE owed %b, any %b, sent %0d", $time, ret_need_all_block,
                     ret_need_any, ret_lane_in_block);
          end
          if (ret_need_all_block) lane_blocks_needed++;
          if (ret_need_all_block && ret_lane_in_block != 1) begin
            $error("return block without its LANE message while the masks differ");
            error_count++;
          end
          if (!ret_need_any && ret_lane_in_block != 0) begin
            $error("LANE message in a block where the masks agree");
            error_count++;
          end
          if (ret_lane_in_block > 1) begin
            $error("%0d LANE messages in one return block", ret_lane_in_block);
            error_count++;
          end
          ret_lane_in_block = 0;
          ret_need_all_block = 1'b1;
          ret_need_any = 1'b0;
        end
        ret_position = (ret_position + 1) % 256;
      end
    end
  end

  // Lane status: falls once per loss and lane, and numbering pulses

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_up_q <= '0;
    end else begin
      lane_up_q <= lane_up;
      for (int l = 0; l < 2; l++) if (lane_up_q[l] && !lane_up[l]) lane_falls[l]++;
      if (lane_down) lane_down_pulses++;
      if (numbering) numbering_pulses++;
    end
  end


  // Search candidates followed while an older one was unconfirmed
  always @(posedge clk) begin
    bit second_active;
    second_active = u_segment.u_parse.track_q[!u_segment.u_parse.lead_q].active;
    if (rst_n && u_segment.u_parse.dropped &&
        u_segment.u_parse.track_d[u_segment.u_parse.lead_d].active)
      takeovers++;
    if (rst_n && u_segment.u_parse.evicted) evictions++;
    if (rst_n && second_active && !second_active_q) second_candidates++;
    second_active_q <= second_active;
  end

endmodule
