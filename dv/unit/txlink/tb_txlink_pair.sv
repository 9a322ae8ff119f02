// Transmit build with pair coding on, checked at every coding decision against a model of the
// key rules; +events checks the event words into the coder, +interval the KEY_INTERVAL runs,
// +incomplete the event words around rounds that the ingest closes short or discards
`timescale 1ns / 1ps

module tb_txlink_pair;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Patches = 16;
  localparam int unsigned MaxBits = KSC_MAX_BEATS * KSC_WORD_W;
  localparam int unsigned Period = 600;
  // Decisions this close to the model's pair-ready time are not judged,
  // because the lane monitor sees an original end a few cycles after the
  // framer does
  localparam int unsigned ReadyMargin = 16;

  // Distance code, and the patch size it gives
  int unsigned distance_code = 1;
  int unsigned stabilizers;
  int unsigned beats;
  int unsigned flip_percent = 20;

  logic clk;
  longint unsigned cycle = 0;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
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
  // Model of the key rules
  // ---------------------------------------------------------------------------

  int unsigned nak_wait;
  int unsigned key_interval;
  bit key[Patches];
  int unsigned run[Patches];
  int unsigned outstanding[Patches];
  longint unsigned ended_at[Patches];
  bit ready_model[Patches];
  longint unsigned ready_at[Patches];
  int unsigned decisions;
  int unsigned intervals_reached;
  int unsigned paired_decisions;
  int unsigned allowed_decisions;
  int unsigned unjudged;
  logic [Patches-1:0] allowed_seen;
  logic [Patches-1:0] decided_seen;

  function automatic void set_key(input int unsigned patch);
    key[patch] = 1'b1;
  endfunction

  function automatic void set_key_all();
    foreach (key[p]) key[p] = 1'b1;
  endfunction

  // At each decision the model's flag and pair-ready state give the
  // expected pair-allowed bit
  always @(posedge clk) begin
    if (rst_n === 1'b1 && u_dut.decision_valid) begin
      int unsigned p;
      bit allowed;
      bit ready;
      bit judged;
      p = u_dut.decision.patch;
      allowed = u_dut.pair_allowed[p];
      judged = 1'b1;
      // A run that already has KEY_INTERVAL rounds, also after the register
      // was lowered, sets the flag
      if (run[p] >= key_interval) key[p] = 1'b1;
      ready = ready_model[p];
      if (outstanding[p] == 0 && ended_at[p] != 0) begin
        if (ready ? cycle < ready_at[p] + ReadyMargin :
                    cycle + ReadyMargin > ended_at[p] + nak_wait) begin
          judged = 1'b0;
        end
      end
      if (judged) begin
        tb_check(allowed == (!key[p] && ready), $sformatf(
                 "cycle %0d patch %0d: pair allowed %0d, expected %0d (key %0d, ready %0d)",
                 cycle, p, allowed, !key[p] && ready, key[p], ready));
      end else begin
        unjudged++;
      end
      if (u_dut.decision.paired) begin
        tb_check(allowed, $sformatf("patch %0d paired while not allowed", p));
        paired_decisions++;
        run[p]++;
        if (run[p] >= key_interval) begin
          key[p] = 1'b1;
          intervals_reached++;
        end
      end else begin
        key[p] = 1'b0;
        run[p] = 0;
      end
      // The flag is set for as long as the return lane is not locked
      if (!u_dut.ret_locked) key[p] = 1'b1;
      ready_model[p] = 1'b0;
      decisions++;
      if (allowed) allowed_decisions++;
      allowed_seen[p] = allowed;
      decided_seen[p] = 1'b1;
      outstanding[p]++;
    end
  end

  // Pair-ready comes back once the last original has been off the lanes
  // for NAK_WAIT cycles, and stays until the next decision
  always @(posedge clk) begin
    foreach (ready_model[p]) begin
      if (!ready_model[p] && outstanding[p] == 0 && ended_at[p] != 0 &&
          cycle >= ended_at[p] + nak_wait) begin
        ready_model[p] = 1'b1;
        ready_at[p] = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Return lane
  // ---------------------------------------------------------------------------

  byte unsigned return_queue[$];
  int unsigned return_word;
  bit return_off;
  int unsigned nak_full_count = 0;
  int unsigned bypass_count = 0;
  always @(posedge clk) begin
    if (rst_n === 1'b1 && u_dut.u_ingest.u_history.word_valid_i && u_dut.u_ingest.u_history.out_word_q &&
        u_dut.u_ingest.u_history.out_addr_q == u_dut.u_ingest.u_history.addr_i) begin
      bypass_count++;
    end
  end
  always @(posedge clk) if (rst_n === 1'b1 && u_dut.nak_full) nak_full_count++;

  task automatic send_message(input byte unsigned message[$]);
    message.push_back(ref_crc8(message));
    foreach (message[i]) return_queue.push_back(message[i]);
    // Taken once the queue has drained and the parser has had its cycles
    while (return_queue.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic send_write(input byte unsigned tag, input byte unsigned address,
                            input logic [31:0] data);
    send_message('{8'h02, tag, address, data[7:0], data[15:8], data[23:16], data[31:24]});
  endtask

  always @(posedge clk) begin
    if (return_off) begin
      ret_data <= 8'hFF;
      ret_valid <= 1'b0;
    end else begin
      byte unsigned marker[$];
      ret_valid <= 1'b1;
      marker = '{8'hF6, 8'h20, 8'h00};
      marker.push_back(ref_crc8(marker));
      if (return_word < 4) ret_data <= marker[return_word];
      else if (return_queue.size() != 0) ret_data <= return_queue.pop_front();
      else ret_data <= 8'hFF;
    end
    return_word <= (return_word + 1) % 256;
  end

  // ---------------------------------------------------------------------------
  // Link monitor
  // ---------------------------------------------------------------------------

  bit aligned;
  int unsigned block_word;
  logic [1:0] block_mask;
  tb_segment_reader segments = new();
  int unsigned latest_seq[Patches];
  int unsigned seq_history[Patches][$];
  int unsigned replays_of[int unsigned];
  int unsigned data_segments;
  int unsigned drops;
  int unsigned pair_segments;
  logic [Patches-1:0] dropped;
  byte unsigned last_ack[$];
  int unsigned acks;

  task automatic segment_done();
    logic [39:0] header;
    byte unsigned payload[$];
    int unsigned kind;
    int unsigned patch;
    int unsigned seq;
    bit replay;
    header = segments.header();
    tb_check(segments.crc_ok(), $sformatf("CRC-32 failed on %h", header));
    payload = segments.payload();
    kind = header[39:38];
    patch = header[32:29];
    seq = header[20:14];
    replay = header[34];
    if (kind == 3) begin
      if (header[37:35] == 3'd1) begin
        last_ack = payload;
        acks++;
      end
      return;
    end
    if (replay) begin
      replays_of[seq] = replays_of.exists(seq) ? replays_of[seq] + 1 : 1;
      return;
    end
    latest_seq[patch] = seq;
    seq_history[patch].push_back(seq);
    if (seq_history[patch].size() > 3) void'(seq_history[patch].pop_front());
    if (kind == 0 || kind == 2) begin
      // The original, or the DROP notice in its place, has ended
      tb_check(outstanding[patch] != 0, $sformatf(
               "DATA original of patch %0d without a decision", patch));
      if (outstanding[patch] != 0) outstanding[patch]--;
      if (outstanding[patch] == 0) ended_at[patch] = cycle;
    end
    if (kind == 0) data_segments++;
    if (kind == 0 && header[37:35] == 3'd7) pair_segments++;
    if (kind == 2) begin
      drops++;
      dropped[patch] = 1'b1;
      set_key(patch);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == 8'hF6 && phy[1] == 8'hF6) begin
        aligned = 1'b1;
        block_word = 0;
      end
      if (aligned) begin
        if (block_word == 1) block_mask = phy[0][6:5];
        if (block_word >= 4) begin
          if (block_mask == 2'b11) begin
            if (segments.push(phy[0]) == TB_READ_DONE) segment_done();
            if (segments.push(phy[1]) == TB_READ_DONE) segment_done();
          end else begin
            if (segments.push(phy[block_mask[0]?0 : 1]) == TB_READ_DONE) segment_done();
          end
        end
        block_word = (block_word + 1) % 256;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement source
  // ---------------------------------------------------------------------------

  logic [Patches-1:0][MaxBits-1:0] results;
  // Events of the last round of each patch, and what the ingest must hand
  // the coder with each round: the previous round's events when it holds
  // that round as DATA with the previous tag
  logic [Patches-1:0][MaxBits-1:0] last_events;
  logic [MaxBits-1:0] expected_prev[int unsigned];
  bit expected_prev_data[int unsigned];
  ksc_pair_mode_e expected_mode[int unsigned];
  int unsigned words_checked;
  int unsigned prev_words_checked;
  int unsigned rounds_sent;
  // Round-level rules: the previous round reached the coder as DATA with the
  // previous tag, and what the next round carries
  bit prev_data[Patches];
  int unsigned prev_tag[Patches];
  bit erase_next[Patches];
  bit skip_next[Patches];
  bit reset_next[Patches];
  bit off_now[Patches];
  bit disabled_now[Patches];
  bit hist_valid[Patches];
  ksc_pair_mode_e pair_mode_now;
  // Every round flips the same two stabilizers, so its events repeat
  bit repeat_events;

  // One patch round, with the model's round-level rules. The strobe goes
  // with the first beat when asked, so that rounds can follow back to back.
  // A short round sends its first sent beats only, with TLAST on the last of
  // them or, without tlast, none at all, so that the next beat or strobe
  // closes it. With extra beats the round runs past its last beat without
  // TLAST, and TLAST comes on the last extra beat.
  task automatic send_patch(input int unsigned p, input int unsigned round, input bit strobe,
                            input int unsigned sent = 0, input bit tlast = 1'b1,
                            input int unsigned extra = 0, input bit discarded = 1'b0);
    bit data;
    bit whole;
    int unsigned key;
    int unsigned count;
    logic [MaxBits-1:0] previous;
    count = sent == 0 ? beats : sent;
    whole = count == beats && tlast && extra == 0;
    previous = results[p];

    // Beats of a disabled patch reach neither history, so the model keeps its state
    if (discarded) begin
      for (int b = 0; b < count; b++) begin
        round_strobe <= strobe && b == 0;
        s_valid <= 1'b1;
        s_data <= results[p][64*b+:64];
        s_last <= b == count - 1;
        s_user <= '{erasure: 1'b0, patch: 4'(p), round: 16'(round)};
        @(posedge clk);
        while (!s_ready) begin
          round_strobe <= 1'b0;
          @(posedge clk);
        end
      end
      round_strobe <= 1'b0;
      return;
    end

    if (repeat_events) begin
      results[p] ^= MaxBits'(8'b0010_0100);
    end else begin
      for (int i = 0; i < stabilizers; i++) begin
        if ($urandom_range(0, 99) < flip_percent) results[p][i] = ~results[p][i];
      end
    end

    // A reset round is DATA. Otherwise an unusable measurement history or a
    // tag out of order gives a HISTORY erasure, and the readout flag a
    // READOUT erasure that leaves the history unusable.
    key = p * 65536 + round;
    expected_prev_data[key] = prev_data[p] && prev_tag[p] + 1 == round && !reset_next[p];
    expected_prev[key] = last_events[p];
    expected_mode[key] = off_now[p] ? PAIR_OFF : pair_mode_now;
    if (reset_next[p]) begin
      data = 1'b1;
      hist_valid[p] = 1'b1;
      last_events[p] = results[p];
    end else if (!hist_valid[p] || prev_tag[p] + 1 != round) begin
      data = 1'b0;
      hist_valid[p] = !erase_next[p];
    end else begin
      data = !erase_next[p];
      hist_valid[p] = !erase_next[p];
      last_events[p] = results[p] ^ previous;
    end
    // A round closed short is INCOMPLETE and leaves the history unusable
    if (!whole) begin
      data = 1'b0;
      hist_valid[p] = 1'b0;
    end
    if (!data || !expected_prev_data[key] || off_now[p]) set_key(p);

    for (int b = 0; b < count + extra; b++) begin
      round_strobe <= strobe && b == 0;
      s_valid <= 1'b1;
      s_data <= results[p][64*(b%beats)+:64];
      s_last <= b == count + extra - 1 && (tlast || extra != 0);
      s_user <= '{erasure: erase_next[p], patch: 4'(p), round: 16'(round)};
      @(posedge clk);
      while (!s_ready) begin
        round_strobe <= 1'b0;
        @(posedge clk);
      end
    end
    round_strobe <= 1'b0;
    prev_data[p] = data;
    prev_tag[p] = round;
    erase_next[p] = 1'b0;
    reset_next[p] = 1'b0;
  endtask

  task automatic send_round();
    int unsigned round;
    round = rounds_sent;
    rounds_sent++;
    round_strobe <= 1'b1;
    @(posedge clk);
    round_strobe <= 1'b0;
    for (int p = 0; p < Patches; p++) begin
      if (skip_next[p]) begin
        skip_next[p] = 1'b0;
        continue;
      end
      send_patch(p, round, 1'b0, 0, 1'b1, 0, disabled_now[p]);
    end
    s_valid <= 1'b0;
  endtask

  // Event words into the coder against the model
  always @(posedge clk) begin
    if (rst_n === 1'b1 && u_dut.evt_valid && u_dut.evt_ready && u_dut.evt.has_events) begin
      int unsigned key;
      int unsigned beat;
      key = u_dut.evt.patch * 65536 + u_dut.evt.round;
      beat = u_dut.evt.beat;
      if (!expected_prev_data.exists(key)) begin
        tb_error($sformatf("event word of patch %0d round %0d, which was not sent",
                           u_dut.evt.patch, u_dut.evt.round));
      end else begin
        tb_check(u_dut.evt.prev_data == expected_prev_data[key] &&
                 u_dut.evt.pair_mode == expected_mode[key], $sformatf(
                 "patch %0d round %0d beat %0d: prev_data %0d pair mode %0d, expected %0d and %0d",
                 u_dut.evt.patch, u_dut.evt.round, beat, u_dut.evt.prev_data, u_dut.evt.pair_mode,
                 expected_prev_data[key], expected_mode[key]));
        if (expected_prev_data[key]) begin
          tb_check(u_dut.evt.prev_events == expected_prev[key][64*beat+:64], $sformatf(
                   "patch %0d round %0d beat %0d: previous events %h, expected %h",
                   u_dut.evt.patch, u_dut.evt.round, beat, u_dut.evt.prev_events,
                   expected_prev[key][64*beat+:64]));
          prev_words_checked++;
        end
        words_checked++;
      end
    end
  end

  function automatic bit originals_ended();
    foreach (outstanding[p]) if (outstanding[p] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_rounds(input int unsigned count, input int unsigned spacing = Period);
    repeat (count) begin
      longint unsigned start;
      start = cycle;
      decided_seen = '0;
      dropped = '0;
      send_round();
      while (cycle < start + spacing) @(posedge clk);
    end
  endtask

  // Half a round on, where no decision is near
  task automatic mid_round();
    repeat (Period / 2) @(posedge clk);
  endtask

  task automatic expect_round(input logic [Patches-1:0] expected, input string what);
    tb_check(decided_seen == '1, $sformatf("%s: decisions for patches %h only", what, decided_seen
             ));
    tb_check(allowed_seen == expected, $sformatf(
             "%s: pair allowed %h, expected %h", what, allowed_seen, expected));
  endtask

  task automatic configure(input ksc_pair_mode_e pair_mode);
    pair_mode_now = pair_mode;
    while (!u_dut.ret_locked) @(posedge clk);
    for (int p = 0; p < Patches; p++) begin
      send_write(8'(p), 8'(8'h10 + p), 32'(1 | (distance_code << 1) | (32'(pair_mode) << 8)));
    end
    send_write(8'h40, 8'h04, 32'(rounds_sent));
    send_write(8'h41, 8'h00, 32'h1);
    send_write(8'h42, 8'h06, 32'(nak_wait));
    send_write(8'h43, 8'h05, 32'(key_interval));
    repeat (400) @(posedge clk);
    foreach (reset_next[p]) reset_next[p] = 1'b1;
  endtask

  function automatic logic [Patches-1:0] all_but(input int unsigned patch);
    return ~(Patches'(1) << patch);
  endfunction

  initial begin
    round_strobe = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    s_last = 1'b0;
    s_user = '0;
    results = '0;
    last_events = '0;
    words_checked = 0;
    prev_words_checked = 0;
    void'($value$plusargs("code=%d", distance_code));
    void'($value$plusargs("flips=%d", flip_percent));
    stabilizers = (2 * distance_code + 1) * (2 * distance_code + 1) - 1;
    beats = (stabilizers + 63) / 64;
    rounds_sent = 0;
    return_word = 0;
    return_off = 1'b0;
    nak_wait = 200;
    key_interval = 15;
    aligned = 1'b0;
    foreach (key[p]) begin
      key[p] = 1'b1;
      ready_model[p] = 1'b1;
      ready_at[p] = 0;
      run[p] = 0;
      outstanding[p] = 0;
      ended_at[p] = 0;
      prev_data[p] = 1'b0;
      prev_tag[p] = 0;
      erase_next[p] = 1'b0;
      skip_next[p] = 1'b0;
      reset_next[p] = 1'b0;
      off_now[p] = 1'b0;
      disabled_now[p] = 1'b0;
      hist_valid[p] = 1'b0;
    end
    pair_mode_now = PAIR_ALWAYS;
    repeat_events = 1'b0;
    intervals_reached = 0;
    pair_segments = 0;
    data_segments = 0;
    drops = 0;
    u_clock.release_reset(5);

    // Event words only: erasures, a tag break and, with one patch, rounds
    // back to back
    if ($test$plusargs("events")) begin
      configure(PAIR_ALWAYS);
      run_rounds(3);
      erase_next[1] = 1'b1;
      skip_next[2] = 1'b1;
      run_rounds(4);
      // Patch 3 disabled for five rounds, then enabled again: its first round
      // back has lost its tag order, and no previous events
      begin
        int unsigned switch_round;
        mid_round();
        switch_round = rounds_sent + 1;
        send_write(8'h30, 8'h13, 32'((distance_code << 1) | (PAIR_ALWAYS << 8)));
        send_write(8'h31, 8'h04, 32'(switch_round));
        run_rounds(1);
        for (int r = 0; r < 5; r++) begin
          skip_next[3] = 1'b1;
          if (r == 4) begin
            send_write(8'h32, 8'h13, 32'(1 | (distance_code << 1) | (PAIR_ALWAYS << 8)));
            send_write(8'h33, 8'h04, 32'(switch_round + 5));
          end
          run_rounds(1);
        end
        run_rounds(2);
      end
      mid_round();
      // Patch 0 alone, one round per cycle while TREADY allows
      for (int r = 0; r < 40; r++) begin
        send_patch(0, rounds_sent, 1'b1);
        rounds_sent++;
      end
      s_valid <= 1'b0;
      repeat (2000) @(posedge clk);
      $display("%0d event words checked, %0d with previous events, %0d bypassed reads",
               words_checked, prev_words_checked, bypass_count);
      tb_check(prev_words_checked != 0, "no word carried previous events");
      if (beats == 1) tb_check(bypass_count != 0, "no read met the event history's write");
      tb_finish();
    end

    // Rounds that the ingest closes short or discards, with PAIR_AUTO
    if ($test$plusargs("incomplete")) begin
      configure(PAIR_AUTO);
      run_rounds(3);

      // TLAST early on patch 4, then a HISTORY round flagged as a readout
      // erasure. TLAST missing on patch 5, whose two beats past the round are
      // discarded. Patch 6 stops without TLAST and patch 7's first beat closes
      // it, and patch 15's open round is closed by the next strobe.
      begin
        int unsigned round;
        longint unsigned start;
        start = cycle;
        round = rounds_sent;
        rounds_sent++;
        round_strobe <= 1'b1;
        @(posedge clk);
        round_strobe <= 1'b0;
        for (int p = 0; p < Patches; p++) begin
          case (p)
            4: send_patch(p, round, 1'b0, beats / 2);
            5: send_patch(p, round, 1'b0, 0, 1'b0, 2);
            6, 15: send_patch(p, round, 1'b0, beats / 2, 1'b0);
            default: send_patch(p, round, 1'b0);
          endcase
        end
        s_valid <= 1'b0;
        while (cycle < start + Period) @(posedge clk);
      end
      erase_next[4] = 1'b1;
      run_rounds(4);

      // Patch 3 disabled for three rounds while its beats keep coming
      begin
        int unsigned switch_round;
        mid_round();
        switch_round = rounds_sent + 1;
        send_write(8'h30, 8'h13, 32'((distance_code << 1) | (PAIR_AUTO << 8)));
        send_write(8'h31, 8'h04, 32'(switch_round));
        run_rounds(1);
        disabled_now[3] = 1'b1;
        for (int r = 0; r < 3; r++) begin
          if (r == 2) begin
            send_write(8'h32, 8'h13, 32'(1 | (distance_code << 1) | (PAIR_AUTO << 8)));
            send_write(8'h33, 8'h04, 32'(switch_round + 3));
          end
          run_rounds(1);
        end
        disabled_now[3] = 1'b0;
        run_rounds(3);
      end

      // Patch 0 alone with a strobe on every first beat: every other round
      // stops without TLAST, and the next round's strobe and first beat close it
      mid_round();
      for (int r = 0; r < 12; r++) begin
        if (r % 2 == 0) send_patch(0, rounds_sent, 1'b1, beats / 2, 1'b0);
        else send_patch(0, rounds_sent, 1'b1);
        rounds_sent++;
      end
      s_valid <= 1'b0;
      repeat (2000) @(posedge clk);
      run_rounds(2);
      $display("%0d event words checked, %0d with previous events, %0d decisions", words_checked,
               prev_words_checked, decisions);
      tb_check(prev_words_checked != 0, "no word carried previous events");
      tb_finish();
    end

    if ($test$plusargs("interval")) begin
      // A round that repeats two events is a one-byte PAIR (NONE, mask 11),
      // no longer than RAW at d = 3, so ALWAYS pairs every allowed round
      key_interval = 3;
      repeat_events = 1'b1;
      configure(PAIR_ALWAYS);
      run_rounds(12);
      $display("%0d decisions, %0d paired, KEY_INTERVAL %0d reached %0d times", decisions,
               paired_decisions, key_interval, intervals_reached);
      tb_check(paired_decisions != 0, "no round was paired");
      tb_check(pair_segments == paired_decisions, $sformatf(
               "%0d PAIR segments for %0d paired decisions", pair_segments, paired_decisions));
      tb_check(intervals_reached >= 2 * Patches, $sformatf(
               "KEY_INTERVAL reached %0d times in 12 rounds of 16 patches", intervals_reached));
      tb_finish();
    end

    configure(PAIR_ALWAYS);

    // Reset: the first round of every patch is a key round, then they pair
    run_rounds(1);
    expect_round('0, "first round after reset");
    run_rounds(2);
    expect_round('1, "steady rounds");

    // NAK of patch 2's segment: patch 2 keys, and its retransmission goes out
    begin
      int unsigned seq;
      mid_round();
      seq = latest_seq[2];
      send_message('{8'h01, 8'(seq)});
      set_key(2);
      run_rounds(1);
      expect_round(all_but(2), "after a NAK of patch 2");
      tb_check(replays_of.exists(seq), $sformatf("no retransmission for the NAK of %0d", seq));
      run_rounds(1);
      expect_round('1, "after patch 2's key round");
    end

    // NAK_REPORT of patch 5's segment: patch 5 keys, and nothing is retransmitted
    begin
      int unsigned seq;
      mid_round();
      seq = latest_seq[5];
      send_message('{8'h04, 8'(seq)});
      set_key(5);
      run_rounds(1);
      expect_round(all_but(5), "after a NAK_REPORT of patch 5");
      run_rounds(1);
      expect_round('1, "after patch 5's key round");
      tb_check(!replays_of.exists(seq), $sformatf("NAK_REPORT of %0d retransmitted", seq));
    end

    // A NAK and a NAK_REPORT of entries retired long ago set nothing
    begin
      int unsigned seq;
      run_rounds(4);
      mid_round();
      seq = (latest_seq[0] + 128 - 80) % 128;
      send_message('{8'h04, 8'(seq)});
      send_message('{8'h01, 8'((seq + 1) % 128)});
      run_rounds(1);
      expect_round('1, "after NAKs of retired entries");
      tb_check(!replays_of.exists(seq) && !replays_of.exists((seq + 1) % 128),
               "retired entry retransmitted");
    end

    // LANE message: every patch keys
    mid_round();
    send_message('{8'h03, 8'h03});
    set_key_all();
    run_rounds(1);
    expect_round('0, "after a LANE message");
    run_rounds(1);
    expect_round('1, "after the key rounds that follow a LANE message");

    // Readout erasure of patch 7: no decision in that round or in the HISTORY
    // erasure after it, then a key round
    erase_next[7] = 1'b1;
    run_rounds(1);
    tb_check(decided_seen == all_but(7), "decision for an erased round");
    run_rounds(1);
    tb_check(decided_seen == all_but(7), "decision for the round after an erased round");
    run_rounds(1);
    expect_round(all_but(7), "after an erased round of patch 7");
    run_rounds(1);
    expect_round('1, "after patch 7's key round");

    // Tag break on patch 8: the round after the gap is a HISTORY erasure
    skip_next[8] = 1'b1;
    run_rounds(1);
    run_rounds(1);
    tb_check(decided_seen == all_but(8), "decision for a round with a broken tag");
    run_rounds(1);
    expect_round(all_but(8), "after the tag break of patch 8");
    run_rounds(1);
    expect_round('1, "after patch 8's key round");

    // Pair mode OFF for patch 9 and a history reset of patch 10 from round R,
    // then patch 9 back to ALWAYS five rounds later
    begin
      int unsigned switch_round;
      mid_round();
      switch_round = rounds_sent + 1;
      send_write(8'h50, 8'h19, 32'(1 | (distance_code << 1) | (PAIR_OFF << 8)));
      send_write(8'h51, 8'h1A, 32'(1 | (distance_code << 1) | (1 << 7) | (PAIR_ALWAYS << 8)));
      send_write(8'h53, 8'h04, 32'(switch_round));
      run_rounds(1);
      expect_round('1, "before the switch round");
      off_now[9] = 1'b1;
      reset_next[10] = 1'b1;
      run_rounds(1);
      expect_round(~((Patches'(1) << 9) | (Patches'(1) << 10)),
                   "switch round: patch 9 OFF, patch 10 reset");
      run_rounds(1);
      expect_round(all_but(9), "patch 9 OFF, patch 10 after its reset round");
      run_rounds(2);
      mid_round();
      send_write(8'h54, 8'h19, 32'(1 | (distance_code << 1) | (PAIR_ALWAYS << 8)));
      send_write(8'h56, 8'h1A, 32'(1 | (distance_code << 1) | (PAIR_ALWAYS << 8)));
      send_write(8'h55, 8'h04, 32'(switch_round + 5));
      run_rounds(1);
      expect_round(all_but(9), "patch 9 still OFF");
      off_now[9] = 1'b0;
      run_rounds(1);
      expect_round('1, "patch 9 back to ALWAYS after OFF rounds");
    end

    // DROP notices: a short SEND_DEADLINE drops the round's later segments
    begin
      logic [Patches-1:0] dropped_round;
      mid_round();
      send_write(8'h60, 8'h01, 32'd40);
      run_rounds(1);
      dropped_round = dropped;
      $display("DROP notices of patches %h", dropped_round);
      tb_check(dropped_round != '0 && dropped_round != '1, "no DROP notice, or only DROP notices");
      mid_round();
      send_write(8'h61, 8'h01, 32'(KSC_SEND_DEADLINE_DEFAULT));
      run_rounds(1);
      expect_round(~dropped_round, "after DROP notices");
      run_rounds(1);
      expect_round('1, "after the key rounds that follow DROP notices");
    end

    // NAK queue full: NAKs of the last three segments of patches 0 to 11 fill
    // the queue, so patches 12 to 15 key as well
    begin
      int unsigned full_before;
      longint unsigned first_strobe;
      first_strobe = cycle;
      run_rounds(2, Period / 2);
      full_before = nak_full_count;
      fork
        run_rounds(1);
        begin
          byte unsigned burst[$];
          // The three rounds are half a period apart, so that all 36 segments
          // are still inside SEND_DEADLINE when the burst ends. A NAK of an
          // expired segment is ignored without being queued, and a
          // retransmission takes about five cycles on the lanes against three
          // for a NAK, so the queue fills only late in the burst.
          @(posedge clk iff decided_seen == '1);
          while (!originals_ended()) @(posedge clk);
          for (int n = 0; n < 36; n++) begin
            byte unsigned message[$];
            message = '{8'h01, 8'(seq_history[n%12][n/12])};
            message.push_back(ref_crc8(message));
            burst = {burst, message};
          end
          foreach (burst[i]) return_queue.push_back(burst[i]);
          while (return_queue.size() != 0) @(posedge clk);
          tb_check(cycle < first_strobe + KSC_SEND_DEADLINE_MAX, $sformatf(
                   "NAK burst ended %0d cycles after its oldest round", cycle - first_strobe));
          repeat (20) @(posedge clk);
          set_key_all();
        end
      join
      $display("NAK queue full for %0d NAKs of the burst", nak_full_count - full_before);
      tb_check(nak_full_count != full_before, "the NAK burst never found the queue full");
      run_rounds(1);
      expect_round('0, "after a NAK that found the queue full");
      run_rounds(1);
      expect_round('1, "after the key rounds that follow a full NAK queue");
    end

    // Return lane unlocked for two rounds: every patch keys while it lasts
    mid_round();
    return_off = 1'b1;
    set_key_all();
    repeat (200) @(posedge clk);
    tb_check(!u_dut.ret_locked, "return lane still locked");
    run_rounds(2);
    expect_round('0, "while the return lane is unlocked");
    return_off = 1'b0;
    while (!u_dut.ret_locked) @(posedge clk);
    mid_round();
    run_rounds(1);
    expect_round('0, "first round after the return lane locked again");
    run_rounds(1);
    expect_round('1, "after the key rounds that follow the relock");

    // NAK_WAIT longer than the round period: no round may pair
    mid_round();
    nak_wait = 900;
    send_write(8'h70, 8'h06, 32'(nak_wait));
    run_rounds(3);
    expect_round('0, "NAK_WAIT longer than the period");

    // Back to a short NAK_WAIT: pair-ready rises NAK_WAIT cycles after the end
    begin
      longint unsigned rise;
      mid_round();
      nak_wait = 300;
      send_write(8'h71, 8'h06, 32'(nak_wait));
      run_rounds(2);
      expect_round('1, "NAK_WAIT 300");
      fork
        run_rounds(1);
        begin
          @(posedge clk iff u_dut.decision_valid && u_dut.decision.patch == 4'd3);
          @(posedge clk iff u_dut.pair_allowed[3]);
          rise = cycle;
        end
      join
      $display("pair-ready of patch 3: %0d cycles after its original ended on the lanes",
               rise - ended_at[3]);
      tb_check(rise >= ended_at[3] + nak_wait - ReadyMargin && rise <= ended_at[3] + nak_wait +
               ReadyMargin, $sformatf(
               "pair-ready %0d cycles after the end, NAK_WAIT %0d", rise - ended_at[3], nak_wait));
    end

    // KEY_INTERVAL 0 is refused with status 3, and a valid value is taken
    send_write(8'h72, 8'h05, 32'd0);
    repeat (200) @(posedge clk);
    tb_check(last_ack.size() == 4 && last_ack[0] == 8'h72 && last_ack[1] == 8'h05 &&
             last_ack[2] == 8'd3, $sformatf("WRITE_ACK %p for KEY_INTERVAL 0", last_ack));
    key_interval = 2;
    send_write(8'h73, 8'h05, 32'(key_interval));
    repeat (200) @(posedge clk);
    tb_check(last_ack.size() == 4 && last_ack[0] == 8'h73 && last_ack[2] == 8'd0, $sformatf(
             "WRITE_ACK %p for KEY_INTERVAL 2", last_ack));
    run_rounds(6);

    $display("%0d decisions, %0d allowed, %0d paired, %0d not judged near pair-ready",
             decisions, allowed_decisions, paired_decisions, unjudged);
    $display("%0d DATA segments, %0d of them PAIR, %0d DROP notices", data_segments,
             pair_segments, drops);
    tb_check(pair_segments <= paired_decisions, $sformatf(
             "%0d PAIR segments for %0d paired decisions", pair_segments, paired_decisions));
    tb_finish();
  end


  initial begin
    #20ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
