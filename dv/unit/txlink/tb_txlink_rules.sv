// Transmit build at its ports: strobe and TLAST, commits, long runs, tag jumps, silent stretches and the send deadline
`timescale 1ns / 1ps

module tb_txlink_rules;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned BlockWords = 256;
  localparam int unsigned MarkerWords = 4;
  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegSendDeadline = 8'h01;
  localparam logic [7:0] RegRetryHorizon = 8'h02;
  localparam logic [7:0] RegCommit = 8'h04;
  localparam logic [7:0] RegPatchBase = 8'h10;
  // Switch round of the first configuration, far enough back that every later commit keeps the
  // rule of four rounds between switch rounds
  localparam logic [15:0] FirstSwitch = 16'hFFF0;
  localparam real ClockPeriodNs = 2.778;
  // A span that ends this close to its deadline counts as a check of the edge
  localparam int unsigned EdgeCycles = 4;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no()
  );
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic round_strobe;
  logic s_valid;
  logic s_ready;
  logic [63:0] s_data;
  logic s_last;
  ksc_ingest_user_t s_user;
  logic [1:0][7:0] phy;
  logic [7:0] ret_data;
  logic ret_valid;

  ksc_tx_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (round_strobe),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_o(s_ready),
      .s_axis_tdata_i (s_data),
      .s_axis_tlast_i (s_last),
      .s_axis_tuser_i (s_user),
      .phy_tx_data_o  (phy),
      .ret_rx_data_i  (ret_data),
      .ret_rx_valid_i (ret_valid)
  );

  int unsigned send_deadline;
  int unsigned drop_bytes;

  tb_tx_deadline_check u_deadline (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (round_strobe),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_i(s_ready),
      .s_axis_tlast_i (s_last),
      .s_axis_tuser_i (s_user),
      .phy_tx_data_i  (phy),
      .send_deadline_i(send_deadline),
      .drop_bytes_i   (drop_bytes)
  );

  // ---------------------------------------------------------------------------
  // Return lane: markers with mask 01, messages never across a block start
  // ---------------------------------------------------------------------------

  byte unsigned message_bytes[$];
  int unsigned message_lengths[$];
  int unsigned message_left;
  int unsigned return_word;
  logic far_rst_n;
  // A message placed at a set cycle: its first byte is on the return lane in that cycle
  byte unsigned timed_bytes[$];
  longint unsigned timed_first;
  bit timed_waiting;

  function automatic void send_message(input byte unsigned message[$]);
    message.push_back(ref_crc8(message));
    foreach (message[i]) message_bytes.push_back(message[i]);
    message_lengths.push_back(message.size());
  endfunction

  function automatic void send_message_at(input byte unsigned message[$],
                                         input longint unsigned first);
    message.push_back(ref_crc8(message));
    timed_bytes = message;
    timed_first = first;
    timed_waiting = 1'b1;
  endfunction

  function automatic void send_write(input byte unsigned tag, input byte unsigned address,
                                     input logic [31:0] data);
    send_message('{8'h02, tag, address, data[7:0], data[15:8], data[23:16], data[31:24]});
  endfunction

  always @(posedge clk or negedge far_rst_n) begin
    if (!far_rst_n) begin
      ret_data <= 8'hFF;
      ret_valid <= 1'b0;
      return_word <= 0;
      message_left = 0;
    end else begin
      byte unsigned marker[$];
      ret_valid <= 1'b1;
      marker = '{8'hF6, 8'h20, 8'h00};
      marker.push_back(ref_crc8(marker));
      if (return_word < MarkerWords) begin
        if (timed_waiting && timed_first == cycle + 1) begin
          tb_error($sformatf("testbench: the message for cycle %0d meets a return-lane marker",
                             timed_first));
          timed_waiting = 1'b0;
        end
        ret_data <= marker[return_word];
      end else begin
        if (timed_waiting && timed_first == cycle + 1) begin
          timed_waiting = 1'b0;
          if (message_left != 0 || return_word + timed_bytes.size() > BlockWords) begin
            tb_error($sformatf("testbench: the message for cycle %0d meets a marker or another message",
                               timed_first));
          end else begin
            message_left = timed_bytes.size();
            message_bytes = {timed_bytes, message_bytes};
          end
        end
        if (message_left == 0 && message_lengths.size() != 0
            && message_lengths[0] <= BlockWords - return_word) begin
          message_left = message_lengths.pop_front();
        end
        if (message_left != 0) begin
          ret_data <= message_bytes.pop_front();
          message_left--;
        end else begin
          ret_data <= 8'hFF;
        end
      end
      return_word <= (return_word + 1) % BlockWords;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected patch rounds, from the rules of the measurement stream
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    HISTORY_RESET,
    HISTORY_VALID,
    HISTORY_INVALID
  } history_state_e;

  typedef int unsigned tag_list_t[$];

  typedef struct {
    ksc_seg_kind_e kind;
    ksc_erase_cause_e cause;
    int unsigned code;
    bit reset;
    int unsigned events[$];
    bit seen;
    // Deadline reference: the strobe cycle at or before the first beat
    longint unsigned reference;
  } expected_t;

  // Rounds are counted past 2^16 here, and the tag is their low 16 bits
  localparam int unsigned KeyRounds = 1 << 20;
  expected_t expected[int unsigned];  // key patch * KeyRounds + round
  logic [639:0] history[16];
  int unsigned patch_code[16];
  bit pending_reset[16];
  history_state_e history_state[16];
  logic [15:0] previous_tag[16];
  int unsigned rounds_offered;
  int unsigned rounds_sent;
  int unsigned rounds_discarded;
  // Long runs print only the segments of the rounds named here
  bit quiet;
  int unsigned printed_rounds[$];
  int unsigned latest_tag;
  bit any_tag;
  longint unsigned last_strobe;

  function automatic int unsigned stabilizers(input int unsigned code);
    return (2 * code + 1) * (2 * code + 1) - 1;
  endfunction

  function automatic int unsigned raw_bytes(input int unsigned code);
    return (stabilizers(code) + 7) / 8;
  endfunction

  function automatic int unsigned index_bits(input int unsigned code);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < stabilizers(code)) bits++;
    return bits;
  endfunction

  function automatic int unsigned key_of(input int unsigned patch, input int unsigned tag);
    return patch * KeyRounds + tag;
  endfunction

  // ---------------------------------------------------------------------------
  // Version pick, followed from the strobes and beats driven here
  // ---------------------------------------------------------------------------

  localparam int unsigned HalfRange = 1 << 15;
  localparam int unsigned SettleRounds = 4;

  // Cases that set follow_versions expect a round to be discarded when it takes the old version.
  // They make one commit, so the old version is the one with every patch disabled.
  bit follow_versions;
  bit version_committed;
  logic [15:0] version_switch;
  bit round_known;
  logic [15:0] round_begun;
  bit version_settled;

  function automatic int unsigned rounds_after_switch(input logic [15:0] round);
    return int'(16'(round - version_switch));
  endfunction

  function automatic bit settles(input logic [15:0] round);
    int unsigned after;
    after = rounds_after_switch(round);
    return version_committed && after >= SettleRounds && after < HalfRange;
  endfunction

  // Tags of the beats accepted in the cycle of a strobe, seen at the ports
  int unsigned strobe_beat_tags[$];

  always @(posedge clk) begin
    if (rst_n === 1'b1 && round_strobe === 1'b1 && s_valid === 1'b1 && s_ready === 1'b1) begin
      strobe_beat_tags.push_back(s_user.round);
    end
  end

  function automatic void note_commit(input logic [15:0] round);
    version_committed = 1'b1;
    version_switch = round;
    version_settled = 1'b0;
  endfunction

  function automatic void note_round(input logic [15:0] round);
    round_known = 1'b1;
    round_begun = round;
    if (settles(round)) version_settled = 1'b1;
  endfunction

  // No round is known until the first beat after reset
  function automatic void note_strobe();
    if (round_known) note_round(round_begun + 16'd1);
  endfunction

  // A strobe in the beat's own cycle begins its round before the beat's tag is taken
  function automatic bit takes_new_version(input logic [15:0] tag, input bit strobe_with_beat);
    if (!version_committed) return 1'b0;
    if (version_settled || rounds_after_switch(tag) < HalfRange) return 1'b1;
    return strobe_with_beat && round_known && settles(round_begun + 16'd1);
  endfunction

  // ---------------------------------------------------------------------------
  // Measurement source
  // ---------------------------------------------------------------------------

  task automatic pulse_strobe();
    round_strobe <= 1'b1;
    @(posedge clk);
    last_strobe = cycle;
    round_strobe <= 1'b0;
    note_strobe();
  endtask

  // One patch round with random results. With strobe_on_last the next round's strobe is driven
  // with the TLAST beat, so that both fall in the cycle the beat is accepted.
  task automatic send_patch_round(input int unsigned patch, input int unsigned tag,
                                  input bit strobe_on_last);
    int unsigned code;
    int unsigned count;
    int unsigned beats;
    logic [639:0] results;
    code = patch_code[patch];
    count = stabilizers(code);
    beats = (count + 63) / 64;
    results = '0;
    for (int i = 0; i < count; i++) results[i] = ($urandom_range(0, 99) < 8);
    if (follow_versions && !takes_new_version(16'(tag), strobe_on_last && beats == 1)) begin
      rounds_discarded++;
    end else begin
      expect_round(patch, tag, code, results);
    end
    send_beats(patch, tag, beats, results, strobe_on_last);
  endtask

  // Outcome of a round that is not discarded, and the history it leaves
  function automatic void expect_round(input int unsigned patch, input int unsigned tag,
                                       input int unsigned code, input logic [639:0] results);
    int unsigned count;
    logic [639:0] previous;
    expected_t entry;
    count = stabilizers(code);
    if (pending_reset[patch]) history_state[patch] = HISTORY_RESET;
    previous = history_state[patch] == HISTORY_RESET ? '0 : history[patch];
    entry.kind = SEG_DATA;
    entry.cause = ERASE_CAUSE_HISTORY;
    entry.code = code;
    entry.reset = history_state[patch] == HISTORY_RESET;
    if (history_state[patch] == HISTORY_INVALID
        || (history_state[patch] == HISTORY_VALID && 16'(tag) != previous_tag[patch] + 16'd1)) begin
      entry.kind  = SEG_ERASURE;
      entry.reset = 1'b0;
    end
    history_state[patch] = HISTORY_VALID;
    previous_tag[patch] = 16'(tag);
    rounds_offered++;
    entry.events = {};
    for (int i = 0; i < count; i++) if (results[i] != previous[i]) entry.events.push_back(i);
    entry.seen = 1'b0;
    entry.reference = last_strobe;
    expected[key_of(patch, tag)] = entry;
    history[patch] = results;
    pending_reset[patch] = 1'b0;
    latest_tag = tag;
    any_tag = 1'b1;
  endfunction

  task automatic send_beats(input int unsigned patch, input int unsigned tag,
                            input int unsigned beats, input logic [639:0] results,
                            input bit strobe_on_last);
    // TREADY is read at the falling edge, where it has settled, and the strobe that goes with
    // the TLAST beat is raised there only once the beat will be taken at the next rising edge
    for (int b = 0; b < beats; b++) begin
      bit taken;
      s_valid <= 1'b1;
      s_data  <= results[64*b+:64];
      s_last  <= (b == beats - 1);
      s_user  <= '{erasure: 1'b0, patch: 4'(patch), round: 16'(tag)};
      do begin
        @(negedge clk);
        taken = (s_ready === 1'b1);
        if (taken && strobe_on_last && b == beats - 1) round_strobe = 1'b1;
        @(posedge clk);
      end while (!taken);
      if (strobe_on_last && b == beats - 1) begin
        last_strobe = cycle;
        round_strobe <= 1'b0;
        note_strobe();
      end
      note_round(16'(tag));
    end
  endtask

  // A round of the listed patches. A round whose strobe came with the last beat before it
  // starts without one, and the stream stays valid from one round into the next.
  task automatic send_round(input int unsigned tag, input int unsigned patches[$],
                            input bit strobe_first, input bit strobe_on_last);
    if (strobe_first) pulse_strobe();
    foreach (patches[i]) send_patch_round(patches[i], tag, strobe_on_last && i == patches.size() - 1);
    if (!strobe_on_last) s_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Link monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned kind;
    int unsigned coding;
    bit replay;
    bit reset;
    int unsigned patch;
    int unsigned code;
    int unsigned round;
    int unsigned seq;
    int unsigned length;
    longint unsigned start;
    longint unsigned finish;
  } segment_t;

  bit aligned;
  longint unsigned block_base;
  int unsigned block_word;
  logic [1:0] block_mask;
  tb_segment_reader reader = new();
  longint unsigned segment_start;
  int unsigned next_seq;
  bit locked_seen;
  int unsigned acks[int unsigned];  // key tag * 256 + address: acknowledgements with status 0
  bit deadline_case;
  bit drops_allowed;
  // With proactive copies on, every copy must repeat its original but for the replay flag
  bit copies_allowed;
  byte unsigned originals[int unsigned][$];  // key sequence number: header fields and payload
  int unsigned copies;
  int unsigned edge_checks_marker;
  int unsigned edge_checks_clear;
  int unsigned late_drops;

  function automatic bit stream_bit(input byte unsigned payload[$], input int unsigned k);
    return payload[k/8][k%8];
  endfunction

  function automatic void decode(input int unsigned code, input int unsigned coding,
                                 input byte unsigned payload[$], output int unsigned defects[$]);
    int unsigned bits;
    int unsigned count;
    int unsigned width;
    bits = payload.size() * 8;
    count = stabilizers(code);
    width = index_bits(code);
    defects = {};
    if (coding == 0) begin
      for (int i = 0; i < count && i < bits; i++) if (stream_bit(payload, i)) defects.push_back(i);
    end else if (coding == 1) begin
      int unsigned k;
      k = 0;
      while (k + width <= bits) begin
        int unsigned value;
        value = 0;
        for (int j = 0; j < width; j++) value |= stream_bit(payload, k + j) << j;
        if (defects.size() != 0 && value <= defects[$]) break;
        if (value >= count) break;
        defects.push_back(value);
        k += width;
      end
    end else if (coding <= 6) begin
      int unsigned k;
      int unsigned position;
      k = 0;
      position = 0;
      forever begin
        int unsigned quotient;
        int unsigned gap;
        quotient = 0;
        while (k < bits && stream_bit(payload, k)) begin
          quotient++;
          k++;
        end
        if (k >= bits) break;
        k++;
        if (k + coding > bits) break;
        gap = quotient << coding;
        for (int j = 0; j < coding; j++) gap |= stream_bit(payload, k + j) << j;
        k += coding;
        position += gap;
        if (position >= count) break;
        defects.push_back(position);
        position++;
      end
    end else begin
      tb_error($sformatf("PAIR coding with pair mode OFF"));
    end
  endfunction

  // Block word of a cycle once the lanes are aligned
  function automatic int unsigned word_of(input longint unsigned at);
    return int'((at - block_base) % BlockWords);
  endfunction

  // Last cycle of a span of one-lane logical bytes from its first cycle, and whether a marker
  // falls inside it
  function automatic longint unsigned span_end(input longint unsigned first, input int unsigned bytes,
                                               output bit marker);
    longint unsigned at;
    int unsigned carried;
    at = first;
    carried = 0;
    marker = 1'b0;
    forever begin
      if (word_of(at) >= MarkerWords) begin
        carried++;
        if (carried == bytes) return at;
      end else begin
        marker = 1'b1;
      end
      at++;
    end
  endfunction

  function automatic string outcome(input int unsigned kind, input int unsigned coding,
                                    input bit reset);
    string cause;
    case (kind)
      SEG_DATA: return $sformatf("DATA with reset flag %0d", reset);
      SEG_DROP: return "DROP";
      SEG_ERASURE: begin
        case (coding)
          ERASE_CAUSE_READOUT: cause = "READOUT";
          ERASE_CAUSE_INCOMPLETE: cause = "INCOMPLETE";
          ERASE_CAUSE_HISTORY: cause = "HISTORY";
          default: cause = "undefined";
        endcase
        return {"ERASURE with cause ", cause};
      end
      default: return "CONTROL";
    endcase
  endfunction

  function automatic void check_round(input segment_t segment, input byte unsigned payload[$]);
    int unsigned tag;
    int unsigned key;
    int unsigned defects[$];
    if (!any_tag) begin
      tb_error($sformatf("seq %0d: a segment before any round was sent", segment.seq));
      return;
    end
    tag = latest_tag;
    while (tag[3:0] != segment.round[3:0]) tag--;
    key = key_of(segment.patch, tag);
    if (!expected.exists(key)) begin
      tb_error($sformatf("seq %0d names patch %0d round %0d, which was not sent", segment.seq,
                         segment.patch, tag));
      return;
    end
    tb_check(!expected[key].seen, $sformatf("patch %0d round %0d arrived twice", segment.patch, tag));
    expected[key].seen = 1'b1;
    rounds_sent++;
    if (quiet && tag inside {printed_rounds}) begin
      $display("tb: round %0d: seq %0d kind %0d coding %0d reset %0d patch %0d code %0d in cycles %0d to %0d",
               tag, segment.seq, segment.kind, segment.coding, segment.reset, segment.patch,
               segment.code, segment.start, segment.finish);
    end

    if (segment.kind == SEG_DROP) begin
      if (!deadline_case && !drops_allowed) tb_error($sformatf("patch %0d round %0d: DROP", segment.patch, tag));
      return;
    end
    if (segment.kind != expected[key].kind) begin
      tb_error($sformatf("patch %0d round %0d: %s, expected %s", segment.patch, tag,
                         outcome(segment.kind, segment.coding, segment.reset),
                         outcome(expected[key].kind, expected[key].cause, expected[key].reset)));
      return;
    end
    if (segment.kind == SEG_ERASURE) begin
      tb_check(segment.coding == expected[key].cause && segment.code == expected[key].code
               && !segment.reset, $sformatf(
               "patch %0d round %0d: %s with distance code %0d, expected %s with code %0d",
               segment.patch, tag, outcome(segment.kind, segment.coding, segment.reset),
               segment.code, outcome(expected[key].kind, expected[key].cause, expected[key].reset),
               expected[key].code));
      return;
    end
    tb_check(segment.code == expected[key].code && segment.reset == expected[key].reset, $sformatf(
             "patch %0d round %0d: DATA with distance code %0d and reset flag %0d, expected code %0d and flag %0d",
             segment.patch, tag, segment.code, segment.reset, expected[key].code,
             expected[key].reset));
    decode(segment.code, segment.coding, payload, defects);
    tb_check(defects == expected[key].events, $sformatf(
             "patch %0d round %0d coding %0d: decoded %p, expected %p", segment.patch, tag,
             segment.coding, defects, expected[key].events));
    if (deadline_case || drops_allowed) begin
      tb_check(segment.coding == 0 && segment.length == raw_bytes(segment.code) + 9, $sformatf(
               "patch %0d round %0d: coding %0d, %0d bytes with RAW forced", segment.patch, tag,
               segment.coding, segment.length));
    end
  endfunction

  // Every DATA segment ends before its deadline reference plus SEND_DEADLINE, and a DROP stands
  // only for a segment that could not have ended in time had it started where the DROP did
  function automatic void check_deadline(input segment_t segment);
    int unsigned tag;
    int unsigned key;
    longint unsigned limit;
    longint unsigned finish;
    bit marker;
    string span;
    if (segment.kind == 1) return;
    tag = latest_tag;
    while (tag[3:0] != segment.round[3:0]) tag--;
    key = key_of(segment.patch, tag);
    if (!expected.exists(key)) return;
    limit = expected[key].reference + send_deadline;
    finish = span_end(segment.start, raw_bytes(expected[key].code) + 9, marker);
    if (marker) span = "a marker in its span";
    else span = "no marker in its span";
    if (segment.kind == 0) begin
      tb_check(finish == segment.finish, $sformatf(
               "testbench: seq %0d ran from cycle %0d to %0d, the marker count gives %0d",
               segment.seq, segment.start, segment.finish, finish));
      tb_check(segment.finish < limit, $sformatf(
               "patch %0d round %0d (seq %0d): DATA in cycles %0d to %0d ends late, deadline cycle %0d",
               segment.patch, tag, segment.seq, segment.start, segment.finish, limit));
    end else begin
      if (finish < limit) late_drops++;
      tb_check(finish >= limit, $sformatf(
               "patch %0d round %0d (seq %0d): DROP in cycles %0d to %0d, but the segment would run from %0d to %0d (%s), before its deadline cycle %0d (strobe %0d + %0d)",
               segment.patch, tag, segment.seq, segment.start, segment.finish, segment.start,
               finish, span, limit, expected[key].reference, send_deadline));
    end
    if (finish + EdgeCycles >= limit && finish <= limit + EdgeCycles) begin
      if (marker) edge_checks_marker++;
      else edge_checks_clear++;
      $display("tb: deadline edge, seq %0d kind %0d: span %0d to %0d (%s), deadline cycle %0d",
               segment.seq, segment.kind, segment.start, finish, span, limit);
    end
  endfunction

  // Header and payload without the header check, which a replay changes with its flag
  function automatic tb_byte_queue_t header_fields();
    byte unsigned bytes[$];
    bytes = reader.bytes[0:reader.total-TB_SEGMENT_CRC_BYTES-1];
    bytes[4][6:0] = '0;
    return bytes;
  endfunction

  task automatic segment_done();
    logic [39:0] header;
    byte unsigned payload[$];
    segment_t segment;
    header = reader.header();
    payload = reader.payload();
    segment.kind = header[39:38];
    segment.coding = header[37:35];
    segment.replay = header[34];
    segment.reset = header[33];
    segment.patch = header[32:29];
    segment.code = header[28:25];
    segment.round = header[24:21];
    segment.seq = header[20:14];
    segment.length = reader.total;
    segment.start = segment_start;
    segment.finish = cycle;
    tb_check(reader.crc_ok(), $sformatf("CRC-32 failed on %h", header));

    // Status and write acknowledgements
    if (segment.kind == 3) begin
      if (segment.coding == 0 && payload.size() == 8) begin
        if (payload[0][1]) locked_seen = 1'b1;
      end else if (segment.coding == 1 && payload.size() == 4) begin
        int unsigned key;
        key = payload[0] * 256 + payload[1];
        tb_check(payload[2] == 0, $sformatf("WRITE_ACK of tag %0d address %0d with status %0d",
                                            payload[0], payload[1], payload[2]));
        if (payload[2] == 0) acks[key] = acks.exists(key) ? acks[key] + 1 : 1;
      end else begin
        tb_error($sformatf("CONTROL segment %h", header));
      end
      return;
    end

    if (segment.replay) begin
      byte unsigned bytes[$];
      tb_check(copies_allowed, $sformatf("unexpected replay %h", header));
      bytes = header_fields();
      bytes[0][2] = 1'b0;
      tb_check(originals.exists(segment.seq) && bytes == originals[segment.seq], $sformatf(
               "replay of seq %0d in cycles %0d to %0d does not repeat a DATA or ERASURE original",
               segment.seq, segment.start, segment.finish));
      copies++;
      return;
    end
    if (segment.kind != SEG_DROP) originals[segment.seq] = header_fields();
    else originals.delete(segment.seq);
    tb_check(segment.seq == next_seq % 128, $sformatf("sequence %0d, expected %0d", segment.seq,
                                                      next_seq % 128));
    next_seq = segment.seq + 1;
    if (!quiet) begin
      $display("tb: seq %0d kind %0d coding %0d reset %0d patch %0d code %0d round %0d in cycles %0d to %0d",
               segment.seq, segment.kind, segment.coding, segment.reset, segment.patch, segment.code,
               segment.round, segment.start, segment.finish);
    end
    if (deadline_case) check_deadline(segment);
    check_round(segment, payload);
  endtask

  task automatic parse_byte(input byte unsigned value);
    case (reader.push(value))
      TB_READ_START: segment_start = cycle;
      TB_READ_BAD_HEADER: tb_error($sformatf("header check failed: %h", reader.header()));
      TB_READ_DONE: segment_done();
      default: begin
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == 8'hF6 && phy[1] == 8'hF6) begin
        aligned = 1'b1;
        block_word = 0;
        block_base = cycle;
      end
      if (aligned) begin
        if (block_word == 0) begin
          tb_check(phy[0] == 8'hF6 && phy[1] == 8'hF6, $sformatf("no marker in cycle %0d: %h", cycle,
                                                                 phy));
        end
        if (block_word == 1) block_mask = phy[0][6:5];
        if (block_word >= MarkerWords) begin
          if (block_mask == 2'b11) begin
            parse_byte(phy[0]);
            parse_byte(phy[1]);
          end else begin
            parse_byte(phy[block_mask[0]?0 : 1]);
          end
        end
        block_word = (block_word + 1) % BlockWords;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes through the return lane
  // ---------------------------------------------------------------------------

  int unsigned next_tag;

  task automatic wait_ack(input byte unsigned tag, input byte unsigned address,
                          input int unsigned acks_earlier);
    longint unsigned start;
    int unsigned key;
    key = tag * 256 + address;
    start = cycle;
    while (!(acks.exists(key) && acks[key] > acks_earlier) && cycle < start + 20000) @(posedge clk);
    tb_check(acks.exists(key) && acks[key] > acks_earlier, $sformatf(
             "no WRITE_ACK of tag %0d address %0d", tag, address));
  endtask

  function automatic int unsigned acks_of(input byte unsigned tag, input byte unsigned address);
    int unsigned key;
    key = tag * 256 + address;
    return acks.exists(key) ? acks[key] : 0;
  endfunction

  task automatic write_register(input byte unsigned address, input logic [31:0] data);
    byte unsigned tag;
    int unsigned acks_earlier;
    tag = 8'(next_tag);
    next_tag++;
    acks_earlier = acks_of(tag, address);
    send_write(tag, address, data);
    wait_ack(tag, address, acks_earlier);
  endtask

  function automatic logic [31:0] patch_cfg(input int unsigned code, input bit reset,
                                            input int unsigned compression);
    return 32'(1 | (code << 1) | (compression << 5) | (int'(reset) << 7));
  endfunction

  // Patches enabled at the given codes from the first round on, then the stream enabled
  task automatic configure(input int unsigned patches[$], input int unsigned codes[$],
                           input int unsigned compression,
                           input logic [15:0] switch_round = FirstSwitch);
    longint unsigned start;
    start = cycle;
    while (!locked_seen && cycle < start + 20000) @(posedge clk);
    tb_check(locked_seen, "no STATUS segment shows the return lane locked");
    foreach (patches[i]) begin
      write_register(RegPatchBase + patches[i], patch_cfg(codes[i], 1'b0, compression));
      patch_code[patches[i]] = codes[i];
      pending_reset[patches[i]] = 1'b1;
    end
    write_register(RegCommit, 32'(switch_round));
    note_commit(switch_round);
    write_register(RegCtrl, 32'h1);
  endtask

  task automatic wait_until(input longint unsigned at);
    while (cycle < at) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  localparam int unsigned Period = 600;
  // Rounds start at a fixed period, whatever the register write before each one takes
  localparam int unsigned DeadlinePeriod = 1500;
  localparam int unsigned DeadlineWrite = 600;
  localparam int unsigned DeadlineRounds = 32;

  // Strobe in the cycle of a round's TLAST beat, at d = 25 and d = 9
  task automatic case_strobe_tlast();
    longint unsigned start;
    configure('{0, 1}, '{12, 4}, 0);
    start = cycle;
    send_round(0, '{0, 1}, 1'b1, 1'b0);
    wait_until(start + Period);
    send_round(1, '{0, 1}, 1'b1, 1'b1);
    send_round(2, '{1, 0}, 1'b0, 1'b1);
    start = cycle;
    send_round(3, '{0, 1}, 1'b0, 1'b0);
    wait_until(start + Period);
    start = cycle;
    send_round(4, '{0, 1}, 1'b1, 1'b0);
    wait_until(start + Period);
    send_round(5, '{0, 1}, 1'b1, 1'b0);
  endtask

  // A history reset and a distance change that no round used yet, then a second commit
  task automatic case_commit_reset_carry();
    longint unsigned start;
    configure('{0, 1, 2}, '{2, 2, 4}, 0);
    for (int unsigned tag = 0; tag < 4; tag++) begin
      start = cycle;
      send_round(tag, '{0, 1, 2}, 1'b1, 1'b0);
      wait_until(start + Period);
    end
    write_register(RegPatchBase + 1, patch_cfg(3, 1'b0, 0));
    write_register(RegPatchBase + 2, patch_cfg(4, 1'b1, 0));
    write_register(RegCommit, 32'd5);
    patch_code[1] = 3;
    pending_reset[1] = 1'b1;
    pending_reset[2] = 1'b1;
    for (int unsigned tag = 4; tag < 10; tag++) begin
      start = cycle;
      send_round(tag, '{0}, 1'b1, 1'b0);
      wait_until(start + Period);
    end
    write_register(RegPatchBase + 2, patch_cfg(4, 1'b0, 0));
    write_register(RegCommit, 32'd10);
    for (int unsigned tag = 10; tag < 12; tag++) begin
      start = cycle;
      send_round(tag, '{0, 1, 2}, 1'b1, 1'b0);
      wait_until(start + Period);
    end
  endtask

  // The same COMMIT write twice, acknowledged twice, before its switch round
  task automatic case_commit_repeat();
    longint unsigned start;
    byte unsigned tag;
    int unsigned acks_earlier;
    configure('{0, 1}, '{2, 4}, 0);
    for (int unsigned round = 0; round < 3; round++) begin
      start = cycle;
      send_round(round, '{0, 1}, 1'b1, 1'b0);
      wait_until(start + Period);
    end
    write_register(RegPatchBase + 0, patch_cfg(3, 1'b0, 0));
    write_register(RegPatchBase + 1, patch_cfg(4, 1'b1, 0));
    tag = 8'(next_tag);
    acks_earlier = acks_of(tag, RegCommit);
    write_register(RegCommit, 32'd11);
    start = cycle;
    send_round(3, '{0, 1}, 1'b1, 1'b0);
    wait_until(start + Period);
    send_write(tag, RegCommit, 32'd11);
    wait_ack(tag, RegCommit, acks_earlier + 1);
    for (int unsigned round = 4; round < 13; round++) begin
      if (round == 11) begin
        patch_code[0] = 3;
        pending_reset[0] = 1'b1;
        pending_reset[1] = 1'b1;
      end
      start = cycle;
      send_round(round, '{0, 1}, 1'b1, 1'b0);
      wait_until(start + Period);
    end
  endtask

  // One lane and 16 RAW segments of 87 bytes a round, so the third segment of a round ends
  // near the deadline. The round period is not a multiple of the block, so the markers fall at
  // a different place in every round, and SEND_DEADLINE steps through 305 to 317 in a scrambled
  // order, so that the third segment's span ends on both sides of its deadline, with and
  // without a marker in it.
  task automatic case_deadline_edge();
    int unsigned patches[$];
    int unsigned codes[$];
    longint unsigned start;
    for (int unsigned p = 0; p < 16; p++) begin
      patches.push_back(p);
      codes.push_back(12);
    end
    deadline_case = 1'b1;
    drop_bytes = raw_bytes(12) + 9;
    configure(patches, codes, 1);

    // Wait for one-lane blocks
    send_message('{8'h03, 8'h01});
    start = cycle;
    while (!(aligned && block_word == 2 && block_mask == 2'b01) && cycle < start + 4 * BlockWords)
      @(posedge clk);
    tb_check(block_mask == 2'b01, $sformatf("lane mask %b after the LANE message", block_mask));
    wait_until(cycle + 2 * BlockWords);

    for (int unsigned tag = 0; tag < DeadlineRounds; tag++) begin
      start = cycle;
      send_deadline = 305 + (tag * 5) % 13;
      write_register(RegSendDeadline, 32'(send_deadline));
      tb_check(cycle <= start + DeadlineWrite, $sformatf(
               "testbench: the write of SEND_DEADLINE for round %0d took until cycle %0d", tag, cycle));
      wait_until(start + DeadlineWrite);
      send_round(tag, patches, 1'b1, 1'b0);
      wait_until(start + DeadlinePeriod);
    end
  endtask

  localparam int unsigned LongPeriod = 360;
  localparam int unsigned LongRounds = 32768 + 20;
  localparam int unsigned JumpTag = 32765;
  localparam int unsigned JumpRounds = 26;
  localparam int unsigned SilentStrobes = 32768;
  localparam int unsigned ResumeTag = 32772;
  localparam int unsigned ResumeRounds = 20;
  // LANE cases: eight 87-byte RAW segments a round, the LANE message's last byte 3 cycles after a
  // block start, and the round's strobe and first beat swept across that block
  localparam int unsigned LanePatches = 8;
  localparam int unsigned LaneDeadline = 255;
  localparam int unsigned LaneFirstOffset = 8;
  localparam int unsigned LaneOffsetStep = 12;
  localparam int unsigned LaneOffsets = 18;
  localparam int unsigned LaneDelayStep = 16;
  localparam int unsigned LaneDelays = 5;

  // Rounds of one patch at d = 3, a strobe every 360 cycles and consecutive tags from the switch
  // round 0, for 2^15 rounds and more with no other write, or past the tag's wrap at 2^16
  task automatic case_long_run();
    int unsigned rounds;
    longint unsigned previous_strobe;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = LongRounds;
    quiet = 1'b1;
    printed_rounds = '{0, 1, 2, 32766, 32767, 32768, 32769, 65535, 65536, 65537, rounds - 1};
    configure('{0}, '{1}, 0, 16'd0);
    for (int unsigned tag = 0; tag < rounds; tag++) begin
      longint unsigned start;
      start = cycle;
      send_round(tag, '{0}, 1'b1, 1'b0);
      if (tag != 0) begin
        tb_check(last_strobe == previous_strobe + LongPeriod, $sformatf(
                 "testbench: strobe of round %0d in cycle %0d, %0d after the one before", tag,
                 last_strobe, last_strobe - previous_strobe));
      end
      previous_strobe = last_strobe;
      if (tag % 4096 == 4095) $display("tb: %0d rounds offered by cycle %0d", tag + 1, cycle);
      wait_until(start + LongPeriod);
    end
  endtask

  // Two patches, tags 0 to 5, then a jump to 32,765 and on past 32,768
  task automatic case_tag_jump();
    int unsigned tags[$];
    for (int unsigned tag = 0; tag < 6; tag++) tags.push_back(tag);
    for (int unsigned tag = JumpTag; tag < JumpTag + JumpRounds; tag++) tags.push_back(tag);
    configure('{0, 1}, '{1, 4}, 0, 16'd0);
    foreach (tags[i]) begin
      longint unsigned start;
      start = cycle;
      send_round(tags[i], '{0, 1}, 1'b1, 1'b0);
      wait_until(start + LongPeriod);
    end
  endtask

  // Tags 0 to 3, then 32,768 and 32,769, back to 4 and on from 32,770. The strobe of the fifth
  // round begins round 4, so 32,768 already takes the new version, and every jump of the tag after
  // it is a HISTORY erasure.
  task automatic case_tag_jump_edge();
    follow_versions = 1'b1;
    configure('{0, 1}, '{1, 4}, 0, 16'd0);
    send_rounds('{0, 1, 2, 3, 32768, 32769, 4, 32770, 32771, 32772}, '{0, 1});
    check_rounds(20, 0);
  endtask

  // Rounds of the listed patches, one a strobe
  task automatic send_rounds(input int unsigned tags[$], input int unsigned patches[$]);
    foreach (tags[i]) begin
      longint unsigned start;
      start = cycle;
      send_round(tags[i], patches, 1'b1, 1'b0);
      wait_until(start + LongPeriod);
    end
  endtask

  function automatic tag_list_t tag_range(input int unsigned first, input int unsigned count);
    tag_list_t tags;
    for (int unsigned tag = first; tag < first + count; tag++) tags.push_back(tag);
    return tags;
  endfunction

  // Strobes with no beat
  task automatic silent_strobes(input int unsigned count);
    longint unsigned first;
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned start;
      start = cycle;
      pulse_strobe();
      if (k == 0) first = last_strobe;
      wait_until(start + LongPeriod);
    end
    tb_check(last_strobe == first + longint'(count - 1) * LongPeriod, $sformatf(
             "testbench: %0d silent strobes from cycle %0d to %0d", count, first, last_strobe));
  endtask

  // Guards the version model against a slip that would expect the old version's discards
  task automatic check_rounds(input int unsigned offered, input int unsigned discarded);
    tb_check(rounds_offered == offered && rounds_discarded == discarded, $sformatf(
             "testbench: %0d patch rounds expected and %0d discarded, but the version rule gave %0d and %0d",
             offered, discarded, rounds_offered, rounds_discarded));
  endtask

  // One patch at d = 3 from switch round 0. Rounds 0 to 3, then 2^15 strobes with no beat, then
  // rounds from 32,772 on, one a strobe. The first silent strobe begins round 4, so every later
  // round takes the new version, and 32,772 is a HISTORY erasure behind round 3.
  task automatic case_silent_after_switch();
    follow_versions = 1'b1;
    configure('{0}, '{1}, 0, 16'd0);
    send_rounds(tag_range(0, 4), '{0});
    silent_strobes(SilentStrobes);
    send_rounds(tag_range(ResumeTag, ResumeRounds), '{0});
    check_rounds(4 + ResumeRounds, 0);
  endtask

  // The same tags as the silent case, but at once: 32,772 comes at the fifth strobe, which begins
  // round 4
  task automatic case_jump_at_switch();
    follow_versions = 1'b1;
    configure('{0}, '{1}, 0, 16'd0);
    send_rounds(tag_range(0, 4), '{0});
    send_rounds(tag_range(ResumeTag, ResumeRounds), '{0});
    check_rounds(4 + ResumeRounds, 0);
  endtask

  // Two patches, d = 3 and d = 9, and 12 rounds
  task automatic case_jump_at_switch_2p();
    follow_versions = 1'b1;
    configure('{0, 1}, '{1, 4}, 0, 16'd0);
    send_rounds(tag_range(0, 4), '{0, 1});
    send_rounds(tag_range(ResumeTag, 8), '{0, 1});
    check_rounds(24, 0);
  endtask

  // The fifth strobe in the cycle of the beat of 32,772. That strobe begins round 4, and the beat
  // takes the new version only because the strobe counts for its own pick.
  task automatic case_jump_at_switch_same_cycle();
    longint unsigned start;
    follow_versions = 1'b1;
    configure('{0}, '{1}, 0, 16'd0);
    send_rounds(tag_range(0, 4), '{0});
    start = cycle;
    send_round(ResumeTag, '{0}, 1'b0, 1'b1);
    s_valid <= 1'b0;
    wait_until(start + LongPeriod);
    tb_check(strobe_beat_tags.size() == 1 && strobe_beat_tags[0] == ResumeTag, $sformatf(
             "testbench: beats accepted with a strobe %p, expected only the one of %0d",
             strobe_beat_tags, ResumeTag));
    send_rounds(tag_range(ResumeTag + 1, ResumeRounds - 1), '{0});
    check_rounds(4 + ResumeRounds, 0);
  endtask

  // A first commit for round 5, so the beats of rounds 0 to 4 take the old version and are
  // discarded, but their tags still give the round. Then 2^15 strobes with no beat begin rounds 5
  // to 32,772, and round 9 among them settles the new version. The rounds from 32,773 (R + 2^15)
  // on take it by that alone, and the first one is DATA with the reset flag, since no round of the
  // patch was sent before.
  task automatic case_silent_before_switch();
    follow_versions = 1'b1;
    configure('{0}, '{1}, 0, 16'd5);
    send_rounds(tag_range(0, 5), '{0});
    silent_strobes(SilentStrobes);
    send_rounds(tag_range(5 + SilentStrobes, ResumeRounds), '{0});
    check_rounds(ResumeRounds, 5);
  endtask

  // First cycle of the next block start at least the given number of cycles from now
  function automatic longint unsigned block_start_after(input longint unsigned lead);
    longint unsigned at;
    at = cycle + lead;
    return at + (BlockWords - word_of(at)) % BlockWords;
  endfunction

  task automatic wait_for_mask(input logic [1:0] mask);
    longint unsigned start;
    start = cycle;
    while (!(block_word == 2 && block_mask == mask) && cycle < start + 4 * BlockWords) @(posedge clk);
    tb_check(block_mask == mask, $sformatf("lane mask %b, expected %b", block_mask, mask));
  endtask

  // One round per trial. The LANE message for the new mask ends 3 cycles after block start B, so
  // the block from B + 256 carries the new mask. The round's strobe lies at B + offset and its
  // first beat follows after a delay, both swept so that the round's segments are decided on both
  // sides of B + 256 and end on both sides of their deadline.
  task automatic lane_change_trials(input logic [1:0] from_mask, input logic [1:0] to_mask);
    int unsigned patches[$];
    int unsigned codes[$];
    for (int unsigned p = 0; p < LanePatches; p++) begin
      patches.push_back(p);
      codes.push_back(12);
    end
    drops_allowed = 1'b1;
    drop_bytes = raw_bytes(12) + 9;
    configure(patches, codes, 1);
    send_deadline = LaneDeadline;
    write_register(RegSendDeadline, 32'(LaneDeadline));
    if ($test$plusargs("copies")) begin
      copies_allowed = 1'b1;
      write_register(RegRetryHorizon, 32'h0);
    end

    for (int unsigned trial = 0; trial < LaneOffsets * LaneDelays; trial++) begin
      longint unsigned block_start;
      int unsigned offset;
      int unsigned delay;
      int unsigned drops_before;
      if (block_mask != from_mask) begin
        send_message('{8'h03, 8'(from_mask)});
        wait_for_mask(from_mask);
      end
      offset = LaneFirstOffset + (trial % LaneOffsets) * LaneOffsetStep;
      delay = (trial / LaneOffsets) * LaneDelayStep;
      block_start = block_start_after(2 * BlockWords);
      send_message_at('{8'h03, 8'(to_mask)}, block_start + 1);
      wait_until(block_start + offset - 1);
      drops_before = u_deadline.drops;
      pulse_strobe();
      repeat (delay) @(posedge clk);
      send_round(trial, patches, 1'b0, 1'b0);
      tb_check(last_strobe == block_start + offset, $sformatf(
               "testbench: strobe in cycle %0d, expected %0d", last_strobe, block_start + offset));
      wait_until(block_start + BlockWords + 2);
      tb_check(block_mask == to_mask, $sformatf(
               "block from cycle %0d: lane mask %b, expected %b from the LANE message that ended in cycle %0d",
               block_start + BlockWords, block_mask, to_mask, block_start + 3));
      wait_until(block_start + offset + LaneDeadline + 100);
      $display("tb: trial %0d: LANE %b ends in cycle %0d, strobe %0d, first beat %0d cycles after it, new mask from %0d (strobe + %0d), deadline cycle %0d, %0d DROP notices",
               trial, to_mask, block_start + 3, last_strobe, delay + 1, block_start + BlockWords,
               BlockWords - offset, last_strobe + LaneDeadline, u_deadline.drops - drops_before);
    end
  endtask

  task automatic case_lane_narrow();
    lane_change_trials(2'b11, 2'b01);
  endtask

  task automatic case_lane_widen();
    lane_change_trials(2'b01, 2'b11);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    far_rst_n = 1'b0;
    #1ns far_rst_n = 1'b1;
  end

  initial begin
    string name;
    tb_seed_process(0);
    round_strobe = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    s_last = 1'b0;
    s_user = '0;
    aligned = 1'b0;
    next_seq = 0;
    next_tag = 1;
    locked_seen = 1'b0;
    any_tag = 1'b0;
    latest_tag = 0;
    last_strobe = 0;
    deadline_case = 1'b0;
    drops_allowed = 1'b0;
    copies_allowed = 1'b0;
    copies = 0;
    send_deadline = 965;
    drop_bytes = 0;
    timed_waiting = 1'b0;
    rounds_offered = 0;
    rounds_sent = 0;
    follow_versions = 1'b0;
    version_committed = 1'b0;
    version_switch = '0;
    round_known = 1'b0;
    round_begun = '0;
    version_settled = 1'b0;
    rounds_discarded = 0;
    quiet = 1'b0;
    edge_checks_marker = 0;
    edge_checks_clear = 0;
    late_drops = 0;
    foreach (history[p]) begin
      history[p] = '0;
      patch_code[p] = 0;
      pending_reset[p] = 1'b1;
      history_state[p] = HISTORY_RESET;
      previous_tag[p] = '0;
    end
`ifdef VERILATOR
    // Two-state flops start at zero, so the synchronized reset has to rise
    // before it can fall and reset the flops behind it
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1ns rst_n = 1'b0;
`else
    rst_n = 1'b0;
`endif
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (!$value$plusargs("case=%s", name)) $fatal(1, "tb: no +case= given");
    case (name)
      "strobe_tlast": case_strobe_tlast();
      "commit_reset_carry": case_commit_reset_carry();
      "commit_repeat": case_commit_repeat();
      "deadline_edge": case_deadline_edge();
      "long_run": case_long_run();
      "tag_jump": case_tag_jump();
      "tag_jump_edge": case_tag_jump_edge();
      "silent_after_switch": case_silent_after_switch();
      "silent_before_switch": case_silent_before_switch();
      "jump_at_switch": case_jump_at_switch();
      "jump_at_switch_2p": case_jump_at_switch_2p();
      "jump_at_switch_same_cycle": case_jump_at_switch_same_cycle();
      "lane_narrow": case_lane_narrow();
      "lane_widen": case_lane_widen();
      default: $fatal(1, "tb: unknown case %s", name);
    endcase
    wait_until(cycle + 3000);

    foreach (expected[key]) begin
      tb_check(expected[key].seen, $sformatf("patch %0d round %0d: no segment", key / KeyRounds,
                                             key % KeyRounds));
    end
    $display("tb: %0d patch rounds offered, %0d sent, %0d more offered to be discarded, %0d copies",
             rounds_offered, rounds_sent, rounds_discarded, copies);
    u_deadline.close();
    if (deadline_case) begin
      $display("tb: deadline edge checks: %0d spans with a marker, %0d without, %0d early DROPs",
               edge_checks_marker, edge_checks_clear, late_drops);
      tb_check(edge_checks_marker != 0 && edge_checks_clear != 0,
               "the deadline edge was not met both with and without a marker in the span");
    end
    tb_finish();
  end

  // Long runs get the time of their rounds on top
  initial begin
    int unsigned rounds;
    string name;
    realtime limit;
    limit = 20ms;
    if ($value$plusargs("case=%s", name) && name == "long_run") begin
      if (!$value$plusargs("rounds=%d", rounds)) rounds = LongRounds;
      limit += rounds * LongPeriod * ClockPeriodNs * 1ns;
    end
    if (name == "silent_after_switch" || name == "silent_before_switch") begin
      limit += (SilentStrobes + 2 * ResumeRounds) * LongPeriod * ClockPeriodNs * 1ns;
    end
    #(limit);
    tb_error("time-out");
    tb_finish();
  end

endmodule
