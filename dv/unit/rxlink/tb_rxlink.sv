// Lane receiver and segment checker against a behavioural transmitter and a window model
module tb_rxlink;
  import ksc_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned lanes = 1;
  int unsigned segments = 300;
  int skew = 0;
  int unsigned offset[2] = '{3, 5};
  bit errors = 1'b0;
  bit restart_test = 1'b0;
  bit budget_fail = 1'b0;
  int unsigned ready_percent = 85;

  logic clk;
  logic rst_n;
  int unsigned error_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference codes, written independently of the design's package
  // ---------------------------------------------------------------------------

  function automatic logic [6:0] ref_crc7(input logic [32:0] fields);
    logic [39:0] dividend;
    dividend = {fields, 7'b0};
    for (int i = 39; i >= 7; i--) begin
      if (dividend[i]) dividend[i-:8] = dividend[i-:8] ^ 8'b1000_1001;
    end
    return dividend[6:0];
  endfunction

  function automatic logic [7:0] ref_crc8(input byte unsigned message[$]);
    logic [15:0] dividend;
    logic [ 7:0] remainder;
    remainder = '0;
    foreach (message[n]) begin
      dividend = {remainder ^ message[n], 8'h00};
      for (int i = 15; i >= 8; i--) begin
        if (dividend[i]) dividend[i-:9] = dividend[i-:9] ^ 9'h107;
      end
      remainder = dividend[7:0];
    end
    return remainder;
  endfunction

  function automatic logic [31:0] ref_crc32(input byte unsigned message[$]);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (message[n]) begin
      for (int i = 0; i < 8; i++) begin
        if (value[0] ^ message[n][i]) value = (value >> 1) ^ 32'hEDB8_8320;
        else value = value >> 1;
      end
    end
    return ~value;
  endfunction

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
    SendPayloadHit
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
    byte unsigned payload[$];
    fate_e fate;

    function automatic void header_bytes(ref byte unsigned bytes[$]);
      logic [39:0] header;
      header[39:38] = 2'(kind);
      header[37:35] = 3'(coding);
      header[34] = replay;
      header[33] = reset;
      header[32:29] = 4'(patch);
      header[28:25] = 4'(distance);
      header[24:21] = 4'(round_tag);
      header[20:14] = 7'(seq);
      header[13:7] = 7'(payload.size());
      header[6:0] = ref_crc7(header[39:7]);
      for (int i = 4; i >= 0; i--) bytes.push_back(header[8*i+:8]);
    endfunction

    function automatic void link_bytes(ref byte unsigned bytes[$]);
      logic [31:0] crc;
      byte unsigned all[$];
      header_bytes(all);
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
    EventRestart
  } event_e;
  event_e event_kind[$];
  segment_c event_segment[$];

  int unsigned restart_blocks[$];
  int unsigned header_hits;

  int unsigned block_bytes;
  logic [15:0] round_now;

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
    foreach (bytes[i]) begin
      stream.push_back(bytes[i]);
      boundary.push_back(i == 0);
    end
    if (seg.fate != SendHeaderHit) begin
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
    seg.replay = 1'b0;
    seg.fate = SendClean;
    seg.round_tag = 4'(round_now[3:0] - 4'($urandom_range(0, 3)));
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
    seg.payload = original.payload;
    seg.fate = SendClean;
    return seg;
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

    next_seq = 0;
    made = 0;
    after_hit = 1'b0;
    append_idle(3 * block_bytes);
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

      // Replays that have fallen due go first
      if (!after_hit && replay_queue.size() != 0 && replay_due[0] <= made) begin
        seg = replay_queue.pop_front();
        void'(replay_due.pop_front());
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

  task automatic model_deliver(input segment_c seg, input bit corrupted);
    expect_c item;
    int unsigned age;
    int unsigned ones;
    item = new();
    age = 4'(round_now[3:0] - 4'(seg.round_tag));
    item.desc = '0;
    item.desc.kind = ksc_seg_kind_e'(seg.kind);
    item.desc.coding = 3'(seg.coding);
    item.desc.reset = seg.reset;
    item.desc.patch = 4'(seg.patch);
    item.desc.distance = 4'(seg.distance);
    item.desc.round = round_now - 16'(age);
    item.desc.length = corrupted ? '0 : 7'(seg.payload.size());
    ones = 0;
    foreach (seg.payload[i]) ones += $countones(seg.payload[i]);
    item.desc.raw_count = 10'(ones);
    item.desc.status = corrupted ? REC_CORRUPTED : status_of(seg);
    if (!corrupted) item.payload = seg.payload;
    expect_seg.push_back(item);
    if (seg.replay && !corrupted) expect_count[LCNT_REPLAY_OK]++;
  endtask

  task automatic run_model();
    model_entry_e entry[128];
    int unsigned expected;
    bit restart_pending;

    expected = 0;
    restart_pending = 1'b0;
    foreach (entry[i]) entry[i] = ModelReceived;

    foreach (event_kind[e]) begin
      segment_c seg;
      int unsigned distance;
      if (event_kind[e] == EventRestart) begin
        restart_pending = 1'b1;
        expect_count[LCNT_RESTART]++;
        continue;
      end
      seg = event_segment[e];
      distance = (seg.seq - expected + 128) % 128;

      if (seg.fate == SendPayloadHit) begin
        expect_count[LCNT_CRC_BAD]++;
        if (seg.kind == 3 || restart_pending) continue;
        if (distance < 64) begin
          for (int n = 0; n < distance; n++) begin
            entry[(expected+n)%128] = ModelMissing;
            expect_nak.push_back((expected + n) % 128);
            expect_count[LCNT_MISSING]++;
          end
          entry[seg.seq] = ModelPending;
          if (!budget_fail) expect_nak.push_back(seg.seq);
          expected = (seg.seq + 1) % 128;
          model_deliver(seg, 1'b1);
        end else if (entry[seg.seq] == ModelMissing) begin
          entry[seg.seq] = ModelPending;
          model_deliver(seg, 1'b1);
        end
        continue;
      end

      expect_count[LCNT_SEGMENTS]++;
      if (seg.kind == 3) begin
        logic [63:0] value;
        value = '0;
        foreach (seg.payload[i]) value[8*i+:8] = seg.payload[i];
        if (seg.coding == 0) expect_txstat.push_back(value);
        else expect_ack.push_back(value[7:0]);
        if (restart_pending) continue;
        if (distance < 64) begin
          for (int n = 0; n < distance; n++) begin
            entry[(expected+n)%128] = ModelMissing;
            expect_nak.push_back((expected + n) % 128);
            expect_count[LCNT_MISSING]++;
          end
        end else begin
          foreach (entry[i]) entry[i] = ModelReceived;
        end
        expected = seg.seq;
        continue;
      end

      if (restart_pending && !seg.replay) begin
        restart_pending = 1'b0;
        foreach (entry[i]) entry[i] = ModelReceived;
        expected = (seg.seq + 1) % 128;
        model_deliver(seg, 1'b0);
      end else if (distance < 64) begin
        for (int n = 0; n < distance; n++) begin
          entry[(expected+n)%128] = ModelMissing;
          expect_nak.push_back((expected + n) % 128);
          expect_count[LCNT_MISSING]++;
        end
        entry[seg.seq] = ModelReceived;
        expected = (seg.seq + 1) % 128;
        model_deliver(seg, 1'b0);
      end else if (!seg.replay) begin
        foreach (entry[i]) entry[i] = ModelReceived;
        expected = (seg.seq + 1) % 128;
        model_deliver(seg, 1'b0);
      end else if (entry[seg.seq] != ModelReceived) begin
        entry[seg.seq] = ModelReceived;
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
  logic [1:0][7:0] phy_data;
  logic [1:0] phy_valid;
  int unsigned position;
  int unsigned block;
  int unsigned marker_hits[$];
  logic [7:0] skew_line[2][$];

  function automatic bit restart_flag(input int unsigned index);
    if (index < KSC_RESTART_BLOCKS) return 1'b1;
    foreach (restart_blocks[i]) begin
      if (index >= restart_blocks[i] && index < restart_blocks[i] + KSC_RESTART_BLOCKS) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [9:0] block_pointer();
    for (int i = 0; i < block_bytes; i++) begin
      if (i >= stream.size() || boundary[i]) return 10'(i);
    end
    return 10'h3FF;
  endfunction

  function automatic byte unsigned next_byte();
    if (stream.size() == 0) return 8'hFF;
    void'(boundary.pop_front());
    return stream.pop_front();
  endfunction

  logic [3:0][7:0] marker_bytes[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= 0;
      block <= 0;
      tx_word <= '1;
    end else begin
      logic [1:0][7:0] word;
      if (position == 0) begin
        logic [9:0] pointer;
        pointer = block_pointer();
        for (int l = 0; l < 2; l++) begin
          byte unsigned head[$];
          logic [7:0] second;
          second = {restart_flag(block), (lanes == 2) ? 2'b11 : 2'b01, 1'(l), 2'b00, pointer[9:8]};
          head = '{8'hF6, second, pointer[7:0]};
          marker_bytes[l] = {8'hF6, second, pointer[7:0], ref_crc8(head)};
          foreach (marker_hits[i]) begin
            if (marker_hits[i] == 2 * block + l) marker_bytes[l][1] = marker_bytes[l][1] ^ 8'h01;
          end
        end
      end
      if (position < 4) begin
        word = {marker_bytes[1][3-position], marker_bytes[0][3-position]};
      end else if (lanes == 2) begin
        word[0] = next_byte();
        word[1] = next_byte();
      end else begin
        word[0] = next_byte();
        word[1] = 8'hFF;
      end
      tx_word  <= word;
      position <= (position == 255) ? 0 : position + 1;
      if (position == 255) block <= block + 1;
    end
  end

  // Bit offset and skew of each lane
  always @(posedge clk) begin
    tx_previous <= tx_word;
    for (int l = 0; l < 2; l++) begin
      logic [15:0] pair;
      int delay;
      pair = {tx_word[l], tx_previous[l]} >> offset[l];
      skew_line[l].push_back(pair[7:0]);
      delay = (l == 1) ? ((skew > 0) ? skew : 0) : ((skew < 0) ? -skew : 0);
      if (skew_line[l].size() > delay) phy_data[l] <= skew_line[l].pop_front();
      else phy_data[l] <= 8'hFF;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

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
    cfg.enable = 1'b1;
    cfg.bad_markers = 4'd3;
    cfg.good_markers = 4'd2;
    cfg.invalid_cycles = 8'd64;
    cfg.retry_budget = 16'd512;
  end

  assign phy_valid = 2'b11;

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
      .round_valid_i (1'b1),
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

  // Every round due far ahead, or already past for the budget test
  always_comb begin
    for (int r = 0; r < 4; r++) due[r] = budget_fail ? cycle : cycle + 24'd100000;
  end

  always @(posedge clk) begin
    seg_ready <= ($urandom_range(0, 99) < ready_percent);
    nak_ready <= ($urandom_range(0, 99) < 90);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned seen_count[KSC_LINK_COUNTERS];
  int unsigned seen_nak[$];
  int unsigned delivered;
  byte unsigned collected[$];
  ksc_rx_seg_desc_t collected_desc;
  int unsigned last_activity;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < KSC_LINK_COUNTERS; i++) if (count[i]) seen_count[i]++;
      if (nak_valid && nak_ready) seen_nak.push_back(nak_seq);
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

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_segment.end_valid) begin
        $display("%0t end seq=%h kind=%0d replay=%b length=%0d crc=%b search=%b fits=%b E=%h",
                 $time, u_segment.end_header.seq, u_segment.end_header.kind,
                 u_segment.end_header.replay, u_segment.end_header.length, u_segment.end_crc_ok,
                 u_segment.end_search, u_segment.end_fits, u_segment.expected);
      end
      if (u_segment.header_bad) $display("%0t header check failed", $time);
      if (rx_bytes.block_start) $display("%0t block start, pointer %0d", $time, rx_bytes.pointer);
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
    int unsigned sorted_want[$];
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
    sorted_seen = seen_nak;
    sorted_want = expect_nak;
    sorted_seen.sort();
    sorted_want.sort();
    if (sorted_seen != sorted_want) begin
      $error("NAKs %p, expected %p", seen_nak, expect_nak);
      error_count++;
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
    if ($value$plusargs("lanes=%d", value)) lanes = value;
    if ($value$plusargs("segments=%d", value)) segments = value;
    if ($value$plusargs("skew=%d", value)) skew = value;
    if ($value$plusargs("offset0=%d", value)) offset[0] = value;
    if ($value$plusargs("offset1=%d", value)) offset[1] = value;
    if ($value$plusargs("ready=%d", value)) ready_percent = value;
    errors = $test$plusargs("errors");
    restart_test = $test$plusargs("restart");
    budget_fail = $test$plusargs("budget_fail");
    trace = $test$plusargs("trace");
    block_bytes = KSC_BLOCK_PAYLOAD_BYTES * lanes;
    round_now = 16'h1237;

    build_stream();
    if (errors) begin
      for (int b = 12; b < stream.size() / block_bytes; b += 7) begin
        marker_hits.push_back(2 * b + (b % 2) * (lanes - 1));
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
    if (error_count == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "time-out");
  end

endmodule
