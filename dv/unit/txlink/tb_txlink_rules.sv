// Transmit build at its ports: strobe and TLAST, repeated and carried commits, and the send deadline
`timescale 1ns / 1ps

module tb_txlink_rules;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned BlockWords = 256;
  localparam int unsigned MarkerWords = 4;
  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegSendDeadline = 8'h01;
  localparam logic [7:0] RegCommit = 8'h04;
  localparam logic [7:0] RegPatchBase = 8'h10;
  // Switch round of the first configuration, far enough back that every later commit keeps the
  // rule of four rounds between switch rounds
  localparam logic [15:0] FirstSwitch = 16'hFFF0;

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

  // ---------------------------------------------------------------------------
  // Return lane: markers with mask 01, messages never across a block start
  // ---------------------------------------------------------------------------

  byte unsigned message_bytes[$];
  int unsigned message_lengths[$];
  int unsigned message_left;
  int unsigned return_word;
  logic far_rst_n;

  function automatic void send_message(input byte unsigned message[$]);
    message.push_back(ref_crc8(message));
    foreach (message[i]) message_bytes.push_back(message[i]);
    message_lengths.push_back(message.size());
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
        ret_data <= marker[return_word];
      end else begin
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

  typedef struct {
    int unsigned code;
    bit reset;
    int unsigned events[$];
    bit seen;
    // Deadline reference: the strobe cycle at or before the first beat
    longint unsigned reference;
  } expected_t;

  expected_t expected[int unsigned];  // key patch * 65536 + tag
  logic [639:0] history[16];
  int unsigned patch_code[16];
  bit pending_reset[16];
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
    return patch * 65536 + tag;
  endfunction

  // ---------------------------------------------------------------------------
  // Measurement source
  // ---------------------------------------------------------------------------

  task automatic pulse_strobe();
    round_strobe <= 1'b1;
    @(posedge clk);
    last_strobe = cycle;
    round_strobe <= 1'b0;
  endtask

  // One patch round with random results. With strobe_on_last the next round's strobe is driven
  // with the TLAST beat, so that both fall in the cycle the beat is accepted.
  task automatic send_patch_round(input int unsigned patch, input int unsigned tag,
                                  input bit strobe_on_last);
    int unsigned code;
    int unsigned count;
    int unsigned beats;
    logic [639:0] results;
    logic [639:0] previous;
    expected_t entry;
    code = patch_code[patch];
    count = stabilizers(code);
    beats = (count + 63) / 64;
    results = '0;
    for (int i = 0; i < count; i++) results[i] = ($urandom_range(0, 99) < 8);
    previous = pending_reset[patch] ? '0 : history[patch];
    entry.code = code;
    entry.reset = pending_reset[patch];
    entry.events = {};
    for (int i = 0; i < count; i++) if (results[i] != previous[i]) entry.events.push_back(i);
    entry.seen = 1'b0;
    entry.reference = last_strobe;
    expected[key_of(patch, tag)] = entry;
    history[patch] = results;
    pending_reset[patch] = 1'b0;
    if (!any_tag || tag > latest_tag) latest_tag = tag;
    any_tag = 1'b1;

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
      end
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
  int unsigned send_deadline;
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

    if (segment.kind == 2) begin
      if (!deadline_case) tb_error($sformatf("patch %0d round %0d: DROP", segment.patch, tag));
      return;
    end
    if (segment.kind == 1) begin
      string cause;
      case (segment.coding)
        0: cause = "READOUT";
        1: cause = "INCOMPLETE";
        2: cause = "HISTORY";
        default: cause = "undefined";
      endcase
      tb_error($sformatf("patch %0d round %0d: ERASURE with cause %s, expected DATA with reset flag %0d",
                         segment.patch, tag, cause, expected[key].reset));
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
    if (deadline_case) begin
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

    tb_check(!segment.replay, $sformatf("unexpected replay %h", header));
    tb_check(segment.seq == next_seq % 128, $sformatf("sequence %0d, expected %0d", segment.seq,
                                                      next_seq % 128));
    next_seq = segment.seq + 1;
    $display("tb: seq %0d kind %0d coding %0d reset %0d patch %0d code %0d round %0d in cycles %0d to %0d",
             segment.seq, segment.kind, segment.coding, segment.reset, segment.patch, segment.code,
             segment.round, segment.start, segment.finish);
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
                           input int unsigned compression);
    longint unsigned start;
    start = cycle;
    while (!locked_seen && cycle < start + 20000) @(posedge clk);
    tb_check(locked_seen, "no STATUS segment shows the return lane locked");
    foreach (patches[i]) begin
      write_register(RegPatchBase + patches[i], patch_cfg(codes[i], 1'b0, compression));
      patch_code[patches[i]] = codes[i];
      pending_reset[patches[i]] = 1'b1;
    end
    write_register(RegCommit, 32'(FirstSwitch));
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
  // A span that ends this close to its deadline counts as a check of the edge
  localparam int unsigned EdgeCycles = 4;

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
    send_deadline = 965;
    edge_checks_marker = 0;
    edge_checks_clear = 0;
    late_drops = 0;
    foreach (history[p]) begin
      history[p] = '0;
      patch_code[p] = 0;
      pending_reset[p] = 1'b1;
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
      default: $fatal(1, "tb: unknown case %s", name);
    endcase
    wait_until(cycle + 3000);

    foreach (expected[key]) begin
      tb_check(expected[key].seen, $sformatf("patch %0d round %0d: no segment", key / 65536,
                                             key % 65536));
    end
    if (deadline_case) begin
      $display("tb: deadline edge checks: %0d spans with a marker, %0d without, %0d early DROPs",
               edge_checks_marker, edge_checks_clear, late_drops);
      tb_check(edge_checks_marker != 0 && edge_checks_clear != 0,
               "the deadline edge was not met both with and without a marker in the span");
    end
    tb_finish();
  end

  initial begin
    #20ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
