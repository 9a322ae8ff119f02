// Transmit build with rounds that overrun their period, every segment checked against the stream's rules
`timescale 1ns / 1ps

module tb_txlink_overrun;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;
  import tb_tx_stream_pkg::*;

  localparam int unsigned Patches = 16;
  localparam int unsigned Code = 12;
  localparam int unsigned Beats = 10;
  localparam int unsigned BlockWords = 256;
  localparam int unsigned MarkerWords = 4;
  // SEND_DEADLINE keeps its reset value
  localparam int unsigned SendDeadline = 965;
  localparam int unsigned DefaultRounds = 100;
  localparam int unsigned DrainCycles = 4000;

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

  function automatic void send_write(input byte unsigned tag, input byte unsigned address,
                                     input logic [31:0] data);
    byte unsigned message[$];
    message = '{8'h02, tag, address, data[7:0], data[15:8], data[23:16], data[31:24]};
    message.push_back(ref_crc8(message));
    foreach (message[i]) message_bytes.push_back(message[i]);
    message_lengths.push_back(message.size());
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
            && BlockWords - return_word >= message_lengths[0]) begin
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
  // Expected segments, from the beats and strobes taken at the ports
  // ---------------------------------------------------------------------------

  typedef struct {
    tb_stream_round_t round;
    int unsigned kind;
    // DATA: coding, ERASURE: cause
    int unsigned coding;
    byte unsigned payload[$];
  } expected_t;

  tb_stream_model model = new();
  expected_t expected[$];
  int unsigned compression[Patches];

  function automatic int unsigned index_bits(input int unsigned count);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < count) bits++;
    return bits;
  endfunction

  function automatic int unsigned rice_bits(input int unsigned defects[$], input int unsigned k);
    int unsigned bits;
    int unsigned position;
    bits = 0;
    position = 0;
    foreach (defects[i]) begin
      bits += ((defects[i] - position) >> k) + 1 + k;
      position = defects[i] + 1;
    end
    return bits;
  endfunction

  // Coding by the compression mode: the shortest payload in bytes, ties to the lower number
  function automatic int unsigned pick_coding(input int unsigned mode, input int unsigned count,
                                              input int unsigned defects[$]);
    int unsigned sizes[7];
    int unsigned best;
    sizes[CODING_RAW] = (count + 7) / 8;
    sizes[CODING_SPARSE] = (defects.size() * index_bits(count) + 7) / 8;
    for (int k = 2; k <= 6; k++) sizes[k] = (rice_bits(defects, k) + 7) / 8;
    case (mode)
      COMP_RAW: best = CODING_RAW;
      COMP_SPARSE: best = sizes[CODING_SPARSE] <= sizes[CODING_RAW] ? CODING_SPARSE : CODING_RAW;
      COMP_RICE: begin
        best = CODING_RICE2;
        for (int k = 3; k <= 6; k++) if (sizes[k] < sizes[best]) best = k;
        if (sizes[best] > sizes[CODING_RAW]) best = CODING_RAW;
      end
      default: begin
        best = CODING_RAW;
        for (int c = 1; c <= 6; c++) if (sizes[c] < sizes[best]) best = c;
      end
    endcase
    return best;
  endfunction

  // Payload bit stream, least significant bit first, padded to a byte
  function automatic tb_byte_queue_t encode(input int unsigned coding, input int unsigned count,
                                            input int unsigned defects[$]);
    bit stream[$];
    byte unsigned bytes[$];
    bit pad;
    pad = 1'b0;
    if (coding == CODING_RAW) begin
      bit events[];
      events = new[count];
      foreach (defects[i]) events[defects[i]] = 1'b1;
      foreach (events[i]) stream.push_back(events[i]);
    end else if (coding == CODING_SPARSE) begin
      foreach (defects[i]) begin
        for (int j = 0; j < int'(index_bits(count)); j++) stream.push_back(defects[i][j]);
      end
    end else begin
      int unsigned position;
      position = 0;
      pad = 1'b1;
      foreach (defects[i]) begin
        int unsigned gap;
        gap = defects[i] - position;
        repeat (gap >> coding) stream.push_back(1'b1);
        stream.push_back(1'b0);
        for (int j = 0; j < int'(coding); j++) stream.push_back(gap[j]);
        position = defects[i] + 1;
      end
    end
    while (stream.size() % 8 != 0) stream.push_back(pad);
    for (int i = 0; i < stream.size(); i += 8) begin
      byte unsigned value;
      value = 0;
      for (int j = 0; j < 8; j++) value[j] = stream[i+j];
      bytes.push_back(value);
    end
    return bytes;
  endfunction

  function automatic expected_t expected_segment(input tb_stream_round_t round);
    expected_t entry;
    entry.round = round;
    entry.payload = {};
    case (round.status)
      ROUND_OK: begin
        int unsigned count;
        int unsigned defects[$];
        count = tb_stabilizers(round.code);
        for (int i = 0; i < int'(count); i++) if (round.events[i]) defects.push_back(i);
        entry.kind = SEG_DATA;
        entry.coding = pick_coding(compression[round.patch], count, defects);
        entry.payload = encode(entry.coding, count, defects);
      end
      ROUND_READOUT: begin
        entry.kind = SEG_ERASURE;
        entry.coding = 0;
      end
      ROUND_INCOMPLETE: begin
        entry.kind = SEG_ERASURE;
        entry.coding = 1;
      end
      default: begin
        entry.kind = SEG_ERASURE;
        entry.coding = 2;
      end
    endcase
    return entry;
  endfunction

  // Handshake log
  int unsigned valid_cycles;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && model.stream_enable) begin
      bit taken;
      taken = s_valid === 1'b1 && s_ready === 1'b1;
      if (s_valid === 1'b1) valid_cycles++;
      model.step(cycle, round_strobe === 1'b1, taken, s_data, s_last, s_user);
      while (model.rounds.size() != 0) expected.push_back(expected_segment(model.rounds.pop_front()));
    end
  end

  // ---------------------------------------------------------------------------
  // Link monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned last_slot;
    longint unsigned limit;
    longint unsigned start;
    int unsigned seq;
  } drop_span_t;

  bit aligned;
  int unsigned block_word;
  logic [1:0] block_mask;
  tb_segment_reader reader = new();
  longint unsigned slot;
  longint unsigned segment_slot;
  longint unsigned segment_start;
  drop_span_t drop_spans[$];
  int unsigned next_segment;
  int unsigned original[int unsigned];  // key sequence number: index of its expected segment
  bit locked_seen;
  int unsigned acks_done;
  int unsigned counts[4];
  int unsigned erasures[3];
  int unsigned codings[8];
  int unsigned copies;
  int unsigned drops_checked;
  longint unsigned worst_latency;
  longint unsigned latency_sum;
  int unsigned latency_count;

  function automatic string outcome(input int unsigned kind, input int unsigned coding);
    case (kind)
      SEG_DATA: return $sformatf("DATA coding %0d", coding);
      SEG_ERASURE: return coding == 0 ? "READOUT" : coding == 1 ? "INCOMPLETE" : coding == 2 ? "HISTORY" :
          $sformatf("ERASURE cause %0d", coding);
      SEG_DROP: return "DROP";
      default: return $sformatf("kind %0d", kind);
    endcase
  endfunction

  function automatic void check_segment(input logic [39:0] header, input byte unsigned payload[$],
                                        input expected_t want);
    int unsigned kind;
    int unsigned coding;
    int unsigned patch;
    int unsigned tag;
    longint unsigned limit;
    string name;
    kind = header[39:38];
    coding = header[37:35];
    patch = want.round.patch;
    tag = want.round.tag;
    name = $sformatf("seq %0d, patch %0d round %0d", header[20:14], patch, tag);
    limit = want.round.reference + SendDeadline;
    tb_check(header[32:29] == 4'(patch) && header[24:21] == 4'(tag) && header[28:25] == 4'(want.round.code),
             $sformatf("%s: header %h names patch %0d round %0d distance code %0d", name, header,
                       header[32:29], header[24:21], header[28:25]));
    tb_check(want.round.has_reference, $sformatf("%s: no strobe before its first beat", name));

    if (kind == SEG_DROP) begin
      tb_check(coding == 0 && header[33] == 1'b0 && payload.size() == 0, $sformatf(
               "%s: DROP header %h", name, header));
      drop_spans.push_back('{last_slot: segment_slot + TB_SEGMENT_HEADER_BYTES + want.payload.size()
                             + TB_SEGMENT_CRC_BYTES - 1, limit: limit, start: segment_start,
                             seq: header[20:14]});
      return;
    end

    tb_check(kind == want.kind && coding == want.coding, $sformatf(
             "%s: %s, expected %s (round cycles %0d to %0d, closed in %0d)", name,
             outcome(kind, coding), outcome(want.kind, want.coding), want.round.first_cycle,
             want.round.last_cycle, want.round.close_cycle));
    tb_check(header[33] == (want.kind == SEG_DATA && want.round.reset), $sformatf(
             "%s: reset flag %0d", name, header[33]));
    tb_check(payload == want.payload, $sformatf("%s: payload %p, expected %p", name, payload,
                                                want.payload));
    tb_check(cycle < limit, $sformatf(
             "%s: ends in cycle %0d, deadline cycle %0d (strobe %0d + %0d)", name, cycle, limit,
             want.round.reference, SendDeadline));
    if (kind == SEG_DATA) begin
      longint unsigned latency;
      latency = cycle - want.round.last_cycle;
      latency_sum += latency;
      latency_count++;
      if (latency > worst_latency) worst_latency = latency;
    end
  endfunction

  task automatic segment_done();
    logic [39:0] header;
    byte unsigned payload[$];
    int unsigned kind;
    int unsigned seq;
    header = reader.header();
    payload = reader.payload();
    kind = header[39:38];
    seq = header[20:14];
    tb_check(reader.crc_ok(), $sformatf("CRC-32 failed on %h", header));
    counts[kind]++;

    if (kind == SEG_CONTROL) begin
      if (header[37:35] == 0 && payload.size() == 8) begin
        if (payload[0][1]) locked_seen = 1'b1;
      end else if (header[37:35] == 1 && payload.size() == 4) begin
        tb_check(payload[2] == 0, $sformatf("WRITE_ACK of tag %0d address %0d with status %0d",
                                            payload[0], payload[1], payload[2]));
        acks_done++;
      end else begin
        tb_error($sformatf("CONTROL segment %h", header));
      end
      return;
    end

    // A copy repeats its original
    if (header[34]) begin
      copies++;
      if (!original.exists(seq)) begin
        tb_error($sformatf("replay of seq %0d with no original", seq));
      end else begin
        expected_t want;
        want = expected[original[seq]];
        tb_check(kind == want.kind && header[37:35] == want.coding && payload == want.payload
                 && header[32:29] == 4'(want.round.patch) && header[24:21] == 4'(want.round.tag),
                 $sformatf("replay of seq %0d: header %h", seq, header));
      end
      return;
    end

    if (kind == SEG_ERASURE && header[37:35] < 3) erasures[header[37:35]]++;
    if (kind == SEG_DATA) codings[header[37:35]]++;
    tb_check(seq == next_segment % KSC_SEQ_SPACE, $sformatf("sequence %0d, expected %0d", seq,
                                                           next_segment % KSC_SEQ_SPACE));
    if (next_segment >= expected.size()) begin
      tb_error($sformatf("segment %h with no patch round closed for it", header));
    end else begin
      check_segment(header, payload, expected[next_segment]);
      if (kind == SEG_DROP) original.delete(seq);
      else original[seq] = next_segment;
    end
    next_segment++;
  endtask

  // A DROP stands only for a segment that would have ended late had it started where the DROP
  // did. A short segment's span can end before a longer one that was dropped earlier.
  function automatic void drop_span_end();
    for (int i = drop_spans.size() - 1; i >= 0; i--) begin
      if (drop_spans[i].last_slot == slot) begin
        drops_checked++;
        tb_check(cycle >= drop_spans[i].limit, $sformatf(
                 "DROP of seq %0d from cycle %0d, but its segment from there ends in cycle %0d, before the deadline cycle %0d",
                 drop_spans[i].seq, drop_spans[i].start, cycle, drop_spans[i].limit));
        drop_spans.delete(i);
      end
    end
  endfunction

  task automatic logical_byte(input byte unsigned value);
    case (reader.push(value))
      TB_READ_START: begin
        segment_slot  = slot;
        segment_start = cycle;
      end
      TB_READ_BAD_HEADER: tb_error($sformatf("header check failed: %h", reader.header()));
      TB_READ_DONE: segment_done();
      default: begin
      end
    endcase
    drop_span_end();
    slot++;
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == 8'hF6 && phy[1] == 8'hF6) begin
        aligned = 1'b1;
        block_word = 0;
      end
      if (aligned) begin
        if (block_word == 0) begin
          tb_check(phy[0] == 8'hF6 && phy[1] == 8'hF6, $sformatf("no marker in cycle %0d: %h", cycle,
                                                                 phy));
        end
        if (block_word == 1) block_mask = phy[0][6:5];
        if (block_word >= MarkerWords) begin
          if (block_mask == 2'b11) begin
            logical_byte(phy[0]);
            logical_byte(phy[1]);
          end else begin
            logical_byte(phy[block_mask[0]?0 : 1]);
          end
        end
        block_word = (block_word + 1) % BlockWords;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement source
  // ---------------------------------------------------------------------------

  logic [Patches-1:0][Beats*64-1:0] results;

  // Fresh results with 30 to 70% set, or the last ones with 1 to 4% flipped, so that the
  // events are dense in some rounds and sparse in others
  function automatic void new_results(input int unsigned patch);
    int unsigned percent;
    if ($urandom_range(0, 1) == 0) begin
      percent = $urandom_range(30, 70);
      for (int i = 0; i < Beats * 64; i++) results[patch][i] = $urandom_range(0, 99) < percent;
    end else begin
      percent = $urandom_range(1, 4);
      for (int i = 0; i < Beats * 64; i++) begin
        if ($urandom_range(0, 99) < percent) results[patch][i] = !results[patch][i];
      end
    end
  endfunction

  // One process drives both the strobe and the beats. Strobes come 400 to 406 cycles apart.
  // After each strobe the patches of the new round follow back to back in a random order. A
  // strobe makes the source give up the patch round it is in once the beat it is offering has
  // been taken, so the patches that have not had their turn miss the round.
  task automatic run_rounds(input int unsigned rounds);
    longint unsigned next_strobe;
    int unsigned strobes;
    int unsigned order[$];
    int unsigned tag;
    int unsigned beat;
    bit offering;
    bit new_round;
    next_strobe = cycle + 8;
    strobes = 0;
    offering = 1'b0;
    new_round = 1'b0;
    tag = 0;
    beat = 0;
    order = {};
    forever begin
      bit strobe_now;
      bit taken;
      @(negedge clk);
      strobe_now = strobes < rounds && cycle == next_strobe;
      round_strobe = strobe_now;
      if (!offering && new_round) begin
        new_round = 1'b0;
        tag = strobes - 1;
        order = {};
        for (int p = 0; p < Patches; p++) order.push_back(p);
        order.shuffle();
        beat = 0;
        new_results(order[0]);
      end
      if (!offering && order.size() != 0) begin
        s_data = results[order[0]][64*beat+:64];
        s_last = beat == Beats - 1;
        s_user = '{erasure: 1'b0, patch: 4'(order[0]), round: 16'(tag)};
        offering = 1'b1;
      end
      s_valid = offering;
      if (!offering && strobes == rounds) break;
      #0.1ns;
      taken = offering && s_ready === 1'b1;

      @(posedge clk);
      if (strobe_now) begin
        strobes++;
        next_strobe += $urandom_range(400, 406);
        new_round = 1'b1;
      end
      if (taken) begin
        offering = 1'b0;
        beat++;
        if (beat == Beats) begin
          void'(order.pop_front());
          beat = 0;
          if (order.size() != 0) new_results(order[0]);
        end
      end
    end
    s_valid = 1'b0;
    round_strobe = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic configure();
    longint unsigned start;
    start = cycle;
    while (!locked_seen && cycle < start + 20000) @(posedge clk);
    tb_check(locked_seen, "no STATUS segment shows the return lane locked");
    for (int p = 0; p < Patches; p++) begin
      compression[p] = p % 4;
      send_write(8'(p), KSC_TX_REG_PATCH_BASE + 8'(p), 32'(1 | (Code << 1) | (compression[p] << 5)));
      model.set_patch(p, 1'b1, Code);
    end
    send_write(8'h40, KSC_TX_REG_COMMIT, 32'h0);
    send_write(8'h41, KSC_TX_REG_CTRL, 32'h1);
    start = cycle;
    while (acks_done < Patches + 2 && cycle < start + 20000) @(posedge clk);
    tb_check(acks_done == Patches + 2, $sformatf("%0d WRITE_ACKs for %0d writes", acks_done,
                                                 Patches + 2));
    model.stream_enable = 1'b1;
  endtask

  initial begin
    far_rst_n = 1'b0;
    #1ns far_rst_n = 1'b1;
  end

  initial begin
    int unsigned rounds;
    longint unsigned start;
    longint unsigned finish;
    tb_seed_process(1);
    round_strobe = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    s_last = 1'b0;
    s_user = '0;
    results = '0;
    aligned = 1'b0;
    slot = 0;
    next_segment = 0;
    locked_seen = 1'b0;
    acks_done = 0;
    counts = '{0, 0, 0, 0};
    erasures = '{0, 0, 0};
    codings = '{0, 0, 0, 0, 0, 0, 0, 0};
    copies = 0;
    drops_checked = 0;
    worst_latency = 0;
    latency_sum = 0;
    latency_count = 0;
    valid_cycles = 0;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = DefaultRounds;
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

    configure();
    start = cycle;
    run_rounds(rounds);
    finish = cycle;
    repeat (DrainCycles) @(posedge clk);

    tb_check(next_segment == expected.size(), $sformatf(
             "%0d segments on the lanes for %0d patch rounds closed", next_segment, expected.size()));
    tb_check(drop_spans.size() == 0, $sformatf("%0d DROP spans not closed by the end of the test",
                                               drop_spans.size()));
    tb_check(model.cut_with_beat != 0, "no strobe cut a round in the cycle of a beat");
    $display("rules: %s", model.summary());
    $display("%0d of %0d cycles with TVALID took a beat over %0d rounds in %0d cycles",
             model.beats_taken, valid_cycles, rounds, finish - start);
    $display("strobe cuts with a beat, first beat of another patch 3 cycles later: %0d",
             model.cuts_after(3));
    $display("segments: DATA %0d, READOUT %0d, INCOMPLETE %0d, HISTORY %0d, DROP %0d, CONTROL %0d, %0d copies, %0d DROP spans checked",
             counts[SEG_DATA], erasures[0], erasures[1], erasures[2], counts[SEG_DROP],
             counts[SEG_CONTROL], copies, drops_checked);
    $display("DATA codings: RAW %0d, SPARSE %0d, RICE2 to RICE6 %0d %0d %0d %0d %0d, PAIR %0d", codings[0],
             codings[1], codings[2], codings[3], codings[4], codings[5], codings[6], codings[7]);
    $display(
        "overrun, two lanes: last beat to last byte on the lane: worst %0d, mean %0.1f cycles over %0d DATA segments",
        worst_latency, latency_count != 0 ? real'(latency_sum) / latency_count : 0.0,
        latency_count);
    tb_finish();
  end

  // Configuration, the rounds at 406 cycles at most, and the drain, with room to spare
  initial begin
    int unsigned rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = DefaultRounds;
    #((rounds * 406 + DrainCycles + 30000) * 2.778ns);
    tb_error("time-out");
    tb_finish();
  end

endmodule
