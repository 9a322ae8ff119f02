// Transmit registers and ingest, with the round outcomes the tests expect by
// the measurement stream's rules. +strobe_last puts strobes on TLAST beats,
// +reset_carry commits again before a history reset or distance change was
// used, +commit_repeat applies one COMMIT twice before its switch round, and
// +long_run, +tag_jump and +silent_pending keep a commit in force 2^15 rounds
// and more past its switch round. +commit_settled commits again in the cycle
// a beat's version is picked. +queue_cut and +queue_random hold off the coder
// side and take the expected rounds from the beats and strobes that were taken.
`timescale 1ns / 1ps

module tb_tx_ingest;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;
  import tb_tx_stream_pkg::*;

  localparam int unsigned Patches = KSC_MAX_PATCHES;
  localparam int unsigned MaxBits = KSC_MAX_BEATS * KSC_WORD_W;

  logic clk;
  logic rst_n;
  logic [KSC_TX_TIME_W-1:0] time_count;
  longint unsigned cycle = 0;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_count <= '0;
    else time_count <= time_count + 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic wr_valid;
  logic [KSC_TAG_W-1:0] wr_tag;
  logic [KSC_TX_ADDR_W-1:0] wr_addr;
  logic [31:0] wr_data;
  ksc_tx_cfg_t cfg;
  logic ack_valid;
  logic [KSC_TAG_W-1:0] ack_tag;
  logic [KSC_TX_ADDR_W-1:0] ack_addr;
  logic [7:0] ack_status;

  logic round_strobe;
  logic s_valid;
  logic s_ready;
  logic [KSC_WORD_W-1:0] s_data;
  logic s_last;
  ksc_ingest_user_t s_user;
  logic evt_valid;
  logic evt_ready;
  ksc_event_beat_t evt;
  logic discard;

  ksc_tx_regs u_regs (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wr_valid_i  (wr_valid),
      .wr_tag_i    (wr_tag),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .cfg_o       (cfg),
      .ack_valid_o (ack_valid),
      .ack_ready_i (1'b1),
      .ack_tag_o   (ack_tag),
      .ack_addr_o  (ack_addr),
      .ack_status_o(ack_status)
  );

  ksc_tx_ingest u_ingest (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (round_strobe),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_o(s_ready),
      .s_axis_tdata_i (s_data),
      .s_axis_tlast_i (s_last),
      .s_axis_tuser_i (s_user),
      .cfg_i          (cfg),
      .time_i         (time_count),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready),
      .evt_o          (evt),
      .discard_o      (discard)
  );

  // ---------------------------------------------------------------------------
  // Expected rounds
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_DIST_W-1:0]  code;
    ksc_round_status_e      status;
    logic                   reset;
    logic [MaxBits-1:0]     events;
  } round_t;

  round_t expected[$];
  int unsigned rounds_checked;
  int unsigned acks;
  int unsigned discards;

  // Results of each patch's last round, and the code it was sent at
  logic [Patches-1:0][MaxBits-1:0] results;
  logic [Patches-1:0][MaxBits-1:0] previous;

  function automatic logic [MaxBits-1:0] stabilizer_mask(input logic [KSC_DIST_W-1:0] code);
    logic [MaxBits-1:0] mask;
    mask = '0;
    for (int i = 0; i < int'(ksc_stabilizers(code)); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // Round records as they reach the coder
  round_t current;
  bit in_round;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && evt_valid && evt_ready) begin
      if (evt.first) begin
        if (in_round) tb_error($sformatf("patch %0d round %0d opened inside patch %0d round %0d",
                                         evt.patch, evt.round, current.patch, current.round));
        current = '0;
        current.patch = evt.patch;
        current.round = evt.round;
        current.code = evt.distance;
        in_round = 1'b1;
      end else if (!in_round) begin
        tb_error($sformatf("word of patch %0d round %0d outside a round", evt.patch, evt.round));
      end
      if (evt.has_events) current.events[KSC_WORD_W*evt.beat+:KSC_WORD_W] = evt.events;
      if (evt.last) begin
        current.status = evt.status;
        current.reset = evt.reset;
        in_round = 1'b0;
        check_round(current);
      end
    end
  end

  // A word that is not taken stays as it is
  logic held_valid = 1'b0;
  ksc_event_beat_t held;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (held_valid) begin
        tb_check(evt_valid === 1'b1 && evt === held, $sformatf(
                 "word of patch %0d round %0d beat %0d withdrawn or changed while the coder held off",
                 held.patch, held.round, held.beat));
      end
      held_valid = evt_valid === 1'b1 && evt_ready !== 1'b1;
      held = evt;
    end else begin
      held_valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && ack_valid) begin
      tb_check(ack_status == KSC_WRITE_DONE, $sformatf(
               "WRITE_ACK tag %h address %h status %0d", ack_tag, ack_addr, ack_status));
      acks++;
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && discard) discards++;
  end

  function automatic void check_round(input round_t seen);
    round_t want;
    rounds_checked++;
    if (expected.size() == 0) begin
      tb_error($sformatf("patch %0d round %0d status %0d reached the coder, none expected",
                         seen.patch, seen.round, seen.status));
      return;
    end
    want = expected.pop_front();
    tb_check(seen.patch == want.patch && seen.round == want.round && seen.status == want.status,
             $sformatf("patch %0d round %0d status %0d, expected patch %0d round %0d status %0d",
                       seen.patch, seen.round, seen.status, want.patch, want.round, want.status));
    if (want.status == ROUND_OK) begin
      tb_check(seen.code == want.code && seen.reset == want.reset, $sformatf(
               "patch %0d round %0d: distance code %0d reset %0d, expected %0d and %0d",
               seen.patch, seen.round, seen.code, seen.reset, want.code, want.reset));
      tb_check((seen.events & stabilizer_mask(seen.code)) == want.events, $sformatf(
               "patch %0d round %0d: events %h, expected %h", seen.patch, seen.round,
               seen.events & stabilizer_mask(seen.code), want.events));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected rounds by the rules, from the beats and strobes taken
  // ---------------------------------------------------------------------------

  tb_stream_model model = new();
  bit by_rules = 1'b0;
  int unsigned stall_cycles = 0;
  int unsigned held_beats = 0;
  int unsigned held_beats_most = 0;

  function automatic round_t expected_round(input tb_stream_round_t round);
    round_t want;
    want = '0;
    want.patch = KSC_PATCH_W'(round.patch);
    want.round = KSC_ROUND_W'(round.tag);
    want.code = KSC_DIST_W'(round.code);
    want.status = round.status;
    want.reset = round.reset;
    want.events = round.events;
    return want;
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && by_rules) begin
      bit taken;
      taken = s_valid === 1'b1 && s_ready === 1'b1;
      if (s_valid === 1'b1 && s_ready !== 1'b1) stall_cycles++;
      if (evt_ready !== 1'b1) begin
        if (taken) held_beats++;
        if (held_beats > held_beats_most) held_beats_most = held_beats;
      end else begin
        held_beats = 0;
      end
      model.step(cycle, round_strobe === 1'b1, taken, s_data, s_last, s_user);
      while (model.rounds.size() != 0) expected.push_back(expected_round(model.rounds.pop_front()));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic write(input logic [KSC_TAG_W-1:0] tag, input logic [KSC_TX_ADDR_W-1:0] address,
                       input logic [31:0] data);
    @(negedge clk);
    wr_valid = 1'b1;
    wr_tag   = tag;
    wr_addr  = address;
    wr_data  = data;
    @(negedge clk);
    wr_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  function automatic logic [31:0] patch_cfg(input int unsigned code, input bit history_reset);
    return 32'(1 | (code << 1) | (32'(history_reset) << 7));
  endfunction

  // One cycle of the stream: a beat waits for TREADY, and the strobe goes with it
  task automatic drive(input bit valid, input logic [KSC_WORD_W-1:0] data, input bit last,
                       input ksc_ingest_user_t user, input bit strobe);
    @(negedge clk);
    s_valid = 1'b0;
    round_strobe = 1'b0;
    if (valid) while (!s_ready) @(negedge clk);
    s_valid = valid;
    s_data = data;
    s_last = last;
    s_user = user;
    round_strobe = strobe;
    @(posedge clk);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) drive(1'b0, '0, 1'b0, '0, 1'b0);
  endtask

  task automatic strobe();
    drive(1'b0, '0, 1'b0, '0, 1'b1);
  endtask

  // A patch round of new results at distance code `code`. The strobe goes
  // with the beat `strobe_beat` when it is below the round's beats, and
  // `last_beat` puts TLAST early. The expected outcome is queued first.
  task automatic send_patch(input int unsigned patch, input int unsigned round,
                            input int unsigned code, input ksc_round_status_e status,
                            input bit reset, input int unsigned strobe_beat = 99,
                            input int unsigned last_beat = 99);
    round_t want;
    int unsigned beats;
    beats = ksc_beats(4'(code));
    if (last_beat < beats) beats = last_beat + 1;
    for (int w = 0; w < KSC_MAX_BEATS; w++) begin
      results[patch][KSC_WORD_W*w+:KSC_WORD_W] = {$urandom(), $urandom()};
    end
    want = '0;
    want.patch = 4'(patch);
    want.round = 16'(round);
    want.code = 4'(code);
    want.status = status;
    want.reset = reset;
    want.events = (reset ? results[patch] : results[patch] ^ previous[patch]) &
        stabilizer_mask(4'(code));
    expected.push_back(want);
    for (int b = 0; b < beats; b++) begin
      drive(1'b1, results[patch][KSC_WORD_W*b+:KSC_WORD_W], b == beats - 1,
            '{erasure: 1'b0, patch: 4'(patch), round: 16'(round)}, b == strobe_beat);
    end
    idle(1);
    previous[patch] = results[patch];
  endtask

  // A beat held valid until it is taken, with the strobe raised only in the cycle it is taken.
  // TREADY is read just after the falling edge, where the coder side has changed.
  task automatic take_beat(input logic [KSC_WORD_W-1:0] data, input bit last,
                           input ksc_ingest_user_t user, input bit strobe);
    @(negedge clk);
    round_strobe = 1'b0;
    s_valid = 1'b1;
    s_data = data;
    s_last = last;
    s_user = user;
    forever begin
      #0.1ns;
      if (s_ready === 1'b1) break;
      @(negedge clk);
    end
    round_strobe = strobe;
    @(posedge clk);
  endtask

  // Random beats `first` up to `first` + `count` - 1 of a round, TLAST on beat `last_beat`.
  // The strobe goes with beat `strobe_beat`.
  task automatic send_beats(input int unsigned patch, input int unsigned round,
                            input int unsigned first, input int unsigned count,
                            input int unsigned last_beat, input int unsigned strobe_beat = 99);
    for (int b = first; b < first + count; b++) begin
      take_beat({$urandom(), $urandom()}, b == last_beat,
                '{erasure: 1'b0, patch: 4'(patch), round: 16'(round)}, b == strobe_beat);
    end
  endtask

  // A beat held valid until it is taken, AXI4-Stream style. TREADY is read just after the
  // falling edge, once the strobe process has driven its side of the cycle.
  task automatic offer(input logic [KSC_WORD_W-1:0] data, input bit last,
                       input ksc_ingest_user_t user);
    @(negedge clk);
    s_valid = 1'b1;
    s_data = data;
    s_last = last;
    s_user = user;
    forever begin
      #0.1ns;
      if (s_ready === 1'b1) break;
      @(negedge clk);
    end
    @(posedge clk);
  endtask

  task automatic pause(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      s_valid = 1'b0;
    end
  endtask

  task automatic drain();
    idle(40);
    tb_check(expected.size() == 0, $sformatf("%0d expected rounds never reached the coder",
                                             expected.size()));
    tb_check(!in_round, "a round is still open at the coder");
  endtask

  task automatic expect_no_discards();
    tb_check(discards == 0, $sformatf("%0d beats discarded, none expected", discards));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Patch 0 at d = 25 (10 beats) and patch 1 at d = 9 (2 beats). A strobe on
  // the TLAST beat of a whole round leaves it whole, and on an early TLAST
  // the round is one INCOMPLETE round.
  task automatic strobe_last();
    write(8'h10, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(12, 1'b0));
    write(8'h11, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(4, 1'b0));
    write(8'h12, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h13, KSC_TX_REG_CTRL, 32'd1);

    strobe();
    send_patch(0, 0, 12, ROUND_OK, 1'b1);
    send_patch(1, 0, 4, ROUND_OK, 1'b1);
    strobe();
    send_patch(0, 1, 12, ROUND_OK, 1'b0);
    send_patch(1, 1, 4, ROUND_OK, 1'b0);

    // Round 3's strobe on patch 0's beat 9, then on patch 1's beat 1
    strobe();
    send_patch(1, 2, 4, ROUND_OK, 1'b0);
    send_patch(0, 2, 12, ROUND_OK, 1'b0, 9);
    send_patch(0, 3, 12, ROUND_OK, 1'b0);
    send_patch(1, 3, 4, ROUND_OK, 1'b0, 1);
    send_patch(0, 4, 12, ROUND_OK, 1'b0);
    send_patch(1, 4, 4, ROUND_OK, 1'b0);

    // TLAST on beat 4 of patch 0 with the strobe: one INCOMPLETE round, and
    // the invalid history makes the next a HISTORY erasure
    strobe();
    send_patch(0, 5, 12, ROUND_INCOMPLETE, 1'b0, 4, 4);
    send_patch(0, 6, 12, ROUND_HISTORY, 1'b0);
    send_patch(1, 6, 4, ROUND_HISTORY, 1'b0);
    strobe();
    send_patch(0, 7, 12, ROUND_OK, 1'b0);
    send_patch(1, 7, 4, ROUND_OK, 1'b0);
    drain();
  endtask

  // Patches 0 and 1 at d = 5, 2 at d = 9 and 3 at d = 5. COMMIT 5 changes
  // patch 1's distance and resets patches 2 and 3. Only patch 0 sends rounds
  // 4 to 9, and COMMIT 10 comes before the others use their resets. Patch 3's
  // late round 9 is the first at or after round 5, and round 10 is the first
  // of patches 1 and 2.
  task automatic reset_carry();
    write(8'h20, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(2, 1'b0));
    write(8'h21, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(2, 1'b0));
    write(8'h22, KSC_TX_REG_PATCH_BASE + 8'd2, patch_cfg(4, 1'b0));
    write(8'h23, KSC_TX_REG_PATCH_BASE + 8'd3, patch_cfg(2, 1'b0));
    write(8'h24, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h25, KSC_TX_REG_CTRL, 32'd1);

    for (int r = 0; r < 4; r++) begin
      strobe();
      send_patch(0, r, 2, ROUND_OK, r == 0);
      send_patch(1, r, 2, ROUND_OK, r == 0);
      send_patch(2, r, 4, ROUND_OK, r == 0);
      send_patch(3, r, 2, ROUND_OK, r == 0);
    end

    write(8'h26, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(3, 1'b0));
    write(8'h27, KSC_TX_REG_PATCH_BASE + 8'd2, patch_cfg(4, 1'b1));
    write(8'h28, KSC_TX_REG_PATCH_BASE + 8'd3, patch_cfg(2, 1'b1));
    write(8'h29, KSC_TX_REG_COMMIT, 32'd5);
    for (int r = 4; r < 10; r++) begin
      strobe();
      send_patch(0, r, 2, ROUND_OK, 1'b0);
    end

    write(8'h2A, KSC_TX_REG_PATCH_BASE + 8'd2, patch_cfg(4, 1'b0));
    write(8'h2B, KSC_TX_REG_PATCH_BASE + 8'd3, patch_cfg(2, 1'b0));
    write(8'h2C, KSC_TX_REG_COMMIT, 32'd10);
    send_patch(3, 9, 2, ROUND_OK, 1'b1);
    strobe();
    send_patch(0, 10, 2, ROUND_OK, 1'b0);
    send_patch(1, 10, 3, ROUND_OK, 1'b1);
    send_patch(2, 10, 4, ROUND_OK, 1'b1);
    send_patch(3, 10, 2, ROUND_OK, 1'b0);
    strobe();
    send_patch(0, 11, 2, ROUND_OK, 1'b0);
    send_patch(1, 11, 3, ROUND_OK, 1'b0);
    send_patch(2, 11, 4, ROUND_OK, 1'b0);
    send_patch(3, 11, 2, ROUND_OK, 1'b0);
    drain();
  endtask

  // Patch 0 at d = 5 and patch 1 at d = 9. COMMIT 11 (d = 7 for patch 0, a
  // history reset of patch 1) arrives twice with the same tag, as the
  // receiver's forwarding sends it again when its WRITE_ACK is lost.
  task automatic commit_repeat();
    write(8'h30, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(2, 1'b0));
    write(8'h31, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(4, 1'b0));
    write(8'h32, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h33, KSC_TX_REG_CTRL, 32'd1);
    for (int r = 0; r < 3; r++) begin
      strobe();
      send_patch(0, r, 2, ROUND_OK, r == 0);
      send_patch(1, r, 4, ROUND_OK, r == 0);
    end

    write(8'h34, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(3, 1'b0));
    write(8'h35, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(4, 1'b1));
    write(8'h36, KSC_TX_REG_COMMIT, 32'd11);
    strobe();
    send_patch(0, 3, 2, ROUND_OK, 1'b0);
    send_patch(1, 3, 4, ROUND_OK, 1'b0);
    write(8'h36, KSC_TX_REG_COMMIT, 32'd11);
    for (int r = 4; r < 11; r++) begin
      strobe();
      send_patch(0, r, 2, ROUND_OK, 1'b0);
      send_patch(1, r, 4, ROUND_OK, 1'b0);
    end
    for (int r = 11; r < 13; r++) begin
      strobe();
      send_patch(0, r, 3, ROUND_OK, r == 11);
      send_patch(1, r, 4, ROUND_OK, r == 11);
    end
    drain();
    tb_check(acks == 8, $sformatf("%0d WRITE_ACKs for 8 writes", acks));
  endtask

  // Patch 0 at d = 3 (one beat), COMMIT 0, then one round per strobe with
  // tags 0 to 2^15 + 19 and no write. Every round is DATA of the committed
  // version, also from tag 2^15 on, where tag - R reads negative.
  task automatic long_run();
    int unsigned rounds;
    rounds = 32'h8000 + 20;
    write(8'h40, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(1, 1'b0));
    write(8'h41, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h42, KSC_TX_REG_CTRL, 32'd1);
    for (int unsigned r = 0; r < rounds; r++) begin
      strobe();
      send_patch(0, r, 1, ROUND_OK, r == 0);
    end
    drain();
    expect_no_discards();
    tb_check(rounds_checked == rounds, $sformatf(
             "%0d rounds reached the coder, %0d sent", rounds_checked, rounds));
  endtask

  // Patches 0 and 1 at d = 3 and 5 after COMMIT 0, tags 0 to 5, then a jump
  // to 32,765 that runs on past 32,768. The first round after the jump is a
  // HISTORY erasure, as the tag does not follow the last one, and the rest
  // are DATA.
  task automatic tag_jump();
    write(8'h48, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(1, 1'b0));
    write(8'h49, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(2, 1'b0));
    write(8'h4A, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h4B, KSC_TX_REG_CTRL, 32'd1);
    for (int r = 0; r < 6; r++) begin
      strobe();
      send_patch(0, r, 1, ROUND_OK, r == 0);
      send_patch(1, r, 2, ROUND_OK, r == 0);
    end
    for (int r = 32765; r < 32775; r++) begin
      strobe();
      send_patch(0, r, 1, (r == 32765) ? ROUND_HISTORY : ROUND_OK, 1'b0);
      send_patch(1, r, 2, (r == 32765) ? ROUND_HISTORY : ROUND_OK, 1'b0);
    end
    drain();
    expect_no_discards();
  endtask

  // COMMIT 6 changes patch 1 from d = 3 to d = 5, enables patch 2 and resets
  // patch 3's history. Patch 0 sends every round and takes round 10, which
  // settles the pick. Patches 1 to 3 are silent in rounds 6 to 11. Patch 1
  // comes back in round 12, and patches 2 and 3 only after a tag jump to
  // 32,780, which lies more than 2^15 past the switch round. Each gets its
  // pending reset in its first round.
  task automatic silent_pending();
    write(8'h50, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(1, 1'b0));
    write(8'h51, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(1, 1'b0));
    write(8'h52, KSC_TX_REG_PATCH_BASE + 8'd3, patch_cfg(1, 1'b0));
    write(8'h53, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h54, KSC_TX_REG_CTRL, 32'd1);
    for (int r = 0; r < 5; r++) begin
      strobe();
      send_patch(0, r, 1, ROUND_OK, r == 0);
      send_patch(1, r, 1, ROUND_OK, r == 0);
      send_patch(3, r, 1, ROUND_OK, r == 0);
    end

    write(8'h55, KSC_TX_REG_PATCH_BASE + 8'd1, patch_cfg(2, 1'b0));
    write(8'h56, KSC_TX_REG_PATCH_BASE + 8'd2, patch_cfg(1, 1'b0));
    write(8'h57, KSC_TX_REG_PATCH_BASE + 8'd3, patch_cfg(1, 1'b1));
    write(8'h58, KSC_TX_REG_COMMIT, 32'd6);
    for (int r = 5; r < 12; r++) begin
      strobe();
      send_patch(0, r, 1, ROUND_OK, 1'b0);
    end
    strobe();
    send_patch(0, 12, 1, ROUND_OK, 1'b0);
    send_patch(1, 12, 2, ROUND_OK, 1'b1);

    for (int r = 32780; r < 32783; r++) begin
      strobe();
      send_patch(0, r, 1, (r == 32780) ? ROUND_HISTORY : ROUND_OK, 1'b0);
      send_patch(1, r, 2, (r == 32780) ? ROUND_HISTORY : ROUND_OK, 1'b0);
      send_patch(2, r, 1, ROUND_OK, r == 32780);
      send_patch(3, r, 1, ROUND_OK, r == 32780);
    end
    drain();
    expect_no_discards();
  endtask

  // Patch 0 at d = 3 after COMMIT 0 runs rounds 0 to 9, which settles the
  // pick. COMMIT 12 moves it to d = 5, and round 10's beat is accepted in the
  // cycle the COMMIT is applied, so its version is picked in the cycle of the
  // commit pulse. Rounds 10 and 11 still take the version of COMMIT 0.
  task automatic commit_settled();
    write(8'h60, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(1, 1'b0));
    write(8'h61, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h62, KSC_TX_REG_CTRL, 32'd1);
    for (int r = 0; r < 10; r++) begin
      strobe();
      send_patch(0, r, 1, ROUND_OK, r == 0);
    end

    write(8'h63, KSC_TX_REG_PATCH_BASE + 8'd0, patch_cfg(2, 1'b0));
    strobe();
    fork
      write(8'h64, KSC_TX_REG_COMMIT, 32'd12);
      send_patch(0, 10, 1, ROUND_OK, 1'b0);
    join
    strobe();
    send_patch(0, 11, 1, ROUND_OK, 1'b0);
    strobe();
    send_patch(0, 12, 2, ROUND_OK, 1'b1);
    strobe();
    send_patch(0, 13, 2, ROUND_OK, 1'b0);
    drain();
    expect_no_discards();
  endtask

  localparam int unsigned CutStarts = 40;
  localparam int unsigned CutStall = 60;
  localparam int unsigned RandomRounds = 3000;

  bit random_running = 1'b0;
  bit stimulus_done;
  bit strobes_stopped = 1'b0;
  bit coder_stopped = 1'b0;

  // The coder side takes no word for `stall` cycles from cycle `start` on
  task automatic hold_coder(input int unsigned start, input int unsigned stall);
    repeat (start) @(negedge clk);
    evt_ready = 1'b0;
    repeat (stall) @(negedge clk);
    evt_ready = 1'b1;
  endtask

  // Patches 4 and 9 at d = 25. In each trial the coder side stops taking words in a set cycle
  // and holds off for 60 cycles. Patch 4 sends round r and patch 9 beats 0 to k - 1 of round r,
  // and the strobe of round r + 1 comes in the cycle patch 9's beat k is taken. Patch 4's round
  // r + 1 is offered from the third cycle after that, then patch 9's round r + 1. By the rules
  // the strobe ends patch 9's round r INCOMPLETE, beat k opens a round that patch 4's first
  // beat ends INCOMPLETE, and patch 9's round r + 1 is a HISTORY erasure. The trials run k
  // from 1 to 8 against stop cycles 0 to 39, so the cut meets the queue at every fill.
  task automatic queue_cut();
    int unsigned round;
    int unsigned trials;
    int unsigned paired;
    write(8'h70, KSC_TX_REG_PATCH_BASE + 8'd4, patch_cfg(12, 1'b0));
    write(8'h71, KSC_TX_REG_PATCH_BASE + 8'd9, patch_cfg(12, 1'b0));
    write(8'h72, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h73, KSC_TX_REG_CTRL, 32'd1);
    model.set_patch(4, 1'b1, 12);
    model.set_patch(9, 1'b1, 12);
    model.stream_enable = 1'b1;
    by_rules = 1'b1;

    strobe();
    send_beats(4, 0, 0, 10, 9);
    send_beats(9, 0, 0, 10, 9);
    idle(4);
    round = 1;
    trials = 0;
    paired = 0;
    for (int start = 0; start < CutStarts; start++) begin
      for (int k = 1; k < 9; k++) begin
        int unsigned cuts;
        cuts = model.cut_with_beat;
        fork
          hold_coder(start, CutStall);
          begin
            strobe();
            send_beats(4, round, 0, 10, 9);
            send_beats(9, round, 0, k, 9);
            send_beats(9, round, k, 1, 9, k);
            idle(2);
            send_beats(4, round + 1, 0, 10, 9);
            send_beats(9, round + 1, 0, 10, 9);
            idle(1);
          end
        join
        idle(4);
        trials++;
        if (model.cut_with_beat == cuts + 1) paired++;
        round += 2;
      end
    end
    drain();
    expect_no_discards();

    $display("rules: %s", model.summary());
    $display("%0d trials, %0d with patch 9's beat taken with the strobe; first beat of another patch after the cut, cycles:count%s",
             trials, paired, model.cut_summary());
    $display("%0d cycles with a beat refused, at most %0d beats taken in one stretch with the coder side held off",
             stall_cycles, held_beats_most);
    tb_check(model.closed[ROUND_OK] == 2 * trials + 2 && model.closed[ROUND_INCOMPLETE] == 2 * trials
             && model.closed[ROUND_HISTORY] == trials, "the trials did not give two DATA rounds, two INCOMPLETE rounds and one HISTORY round each");
    tb_check(paired == trials, $sformatf(
             "patch 9's beat was taken with the strobe in %0d of %0d trials", paired, trials));
    tb_check(model.cuts_after(3) != 0, "patch 4's first beat was never taken three cycles after the cut");
    tb_check(stall_cycles != 0, "TREADY never went low while the coder side held off");
  endtask

  task automatic random_strobes();
    while (!stimulus_done) begin
      int unsigned pick;
      int unsigned gap;
      pick = $urandom_range(0, 99);
      if (pick < 30) gap = $urandom_range(2, 8);
      else if (pick < 80) gap = $urandom_range(9, 40);
      else gap = $urandom_range(41, 150);
      @(negedge clk);
      round_strobe = 1'b1;
      @(negedge clk);
      round_strobe = 1'b0;
      repeat (gap - 2) @(negedge clk);
    end
  endtask

  // Stretches with the coder side held off, taking about one word in three, or taking every word
  task automatic random_coder();
    while (!stimulus_done) begin
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 35) begin
        repeat ($urandom_range(1, 50)) begin
          @(negedge clk);
          evt_ready = 1'b0;
        end
      end else if (pick < 75) begin
        repeat ($urandom_range(10, 60)) begin
          @(negedge clk);
          evt_ready = $urandom_range(0, 2) == 0;
        end
      end else begin
        repeat ($urandom_range(1, 20)) begin
          @(negedge clk);
          evt_ready = 1'b1;
        end
      end
    end
    @(negedge clk);
    evt_ready = 1'b1;
  endtask

  // Patch rounds in random order. Tags mostly follow on, and sometimes repeat, jump or go
  // back. A round may end with an early TLAST, miss its TLAST and run on, stop half-way for
  // the next one, or carry the readout erasure flag, and a few go to disabled patches.
  task automatic random_source(input int unsigned rounds, input int unsigned patches[$],
                               input int unsigned disabled[$]);
    int unsigned next_tag[Patches];
    foreach (next_tag[p]) next_tag[p] = 0;
    for (int i = 0; i < rounds; i++) begin
      int unsigned patch;
      int unsigned tag;
      int unsigned beats;
      int unsigned count;
      int unsigned last_beat;
      int unsigned flag_beat;
      int unsigned pick;
      if ($urandom_range(0, 99) < 30) pause($urandom_range(1, 4));
      if ($urandom_range(0, 99) < 5) patch = disabled[$urandom_range(0, disabled.size() - 1)];
      else patch = patches[$urandom_range(0, patches.size() - 1)];

      tag = next_tag[patch];
      pick = $urandom_range(0, 99);
      if (pick < 6 && tag > 0) tag = tag - 1;
      else if (pick < 12) tag = tag + $urandom_range(1, 3);
      else if (pick < 15 && tag > 1) tag = tag - 2;
      next_tag[patch] = tag + 1;

      if (model.patch_enable[patch]) beats = tb_beats_of(model.patch_code[patch]);
      else beats = $urandom_range(1, KSC_MAX_BEATS);
      count = beats;
      last_beat = beats - 1;
      pick = $urandom_range(0, 99);
      if (pick < 8 && beats > 1) begin
        count = $urandom_range(1, beats - 1);
        last_beat = count - 1;
      end else if (pick < 13) begin
        count = beats + $urandom_range(1, 2);
        last_beat = count - 1;
      end else if (pick < 25 && beats > 1) begin
        count = $urandom_range(1, beats - 1);
        last_beat = KSC_MAX_BEATS + 2;
      end
      flag_beat = ($urandom_range(0, 99) < 5) ? $urandom_range(0, count - 1) : KSC_MAX_BEATS + 2;

      for (int b = 0; b < count; b++) begin
        offer({$urandom(), $urandom()}, b == last_beat,
              '{erasure: b == flag_beat, patch: 4'(patch), round: 16'(tag)});
      end
    end
    pause(1);
  endtask

  // Eight patches from d = 3 to d = 25, random strobes and a randomly throttled coder side
  task automatic queue_random();
    int unsigned patches[$] = '{0, 1, 2, 3, 4, 5, 9, 12};
    int unsigned codes[$] = '{12, 1, 4, 11, 12, 6, 12, 2};
    int unsigned disabled[$] = '{7, 15};
    foreach (patches[i]) begin
      write(8'(8'h80 + i), KSC_TX_REG_PATCH_BASE + 8'(patches[i]), patch_cfg(codes[i], 1'b0));
      model.set_patch(patches[i], 1'b1, codes[i]);
    end
    write(8'h8E, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h8F, KSC_TX_REG_CTRL, 32'd1);
    model.stream_enable = 1'b1;
    by_rules = 1'b1;

    stimulus_done = 1'b0;
    random_running = 1'b1;
    random_source(RandomRounds, patches, disabled);
    stimulus_done = 1'b1;
    wait (strobes_stopped && coder_stopped);

    // A strobe closes the round left open at the end
    strobe();
    drain();

    $display("rules: %s", model.summary());
    $display("first beat of another patch after a strobe cut with a beat, cycles:count%s",
             model.cut_summary());
    $display("%0d cycles with a beat refused, at most %0d beats taken in one stretch with the coder side held off, %0d discard pulses",
             stall_cycles, held_beats_most, discards);
    tb_check(model.cut_with_beat != 0, "no strobe cut a round in the cycle of a beat");
    tb_check(stall_cycles != 0, "TREADY never went low");
  endtask

  // The strobes and the coder side of the random test draw from generators of their own
  initial begin
    tb_seed_process(2);
    wait (random_running);
    random_strobes();
    strobes_stopped = 1'b1;
  end

  initial begin
    tb_seed_process(3);
    wait (random_running);
    random_coder();
    coder_stopped = 1'b1;
  end

  initial begin
    wr_valid = 1'b0;
    evt_ready = 1'b1;
    stimulus_done = 1'b0;
    wr_tag = '0;
    wr_addr = '0;
    wr_data = '0;
    round_strobe = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    s_last = 1'b0;
    s_user = '0;
    results = '0;
    previous = '0;
    in_round = 1'b0;
    rounds_checked = 0;
    acks = 0;
    discards = 0;
    tb_seed_process(1);
    u_clock.release_reset(5);
    repeat (2) @(posedge clk);

    if ($test$plusargs("strobe_last")) strobe_last();
    else if ($test$plusargs("reset_carry")) reset_carry();
    else if ($test$plusargs("commit_repeat")) commit_repeat();
    else if ($test$plusargs("long_run")) long_run();
    else if ($test$plusargs("tag_jump")) tag_jump();
    else if ($test$plusargs("silent_pending")) silent_pending();
    else if ($test$plusargs("commit_settled")) commit_settled();
    else if ($test$plusargs("queue_cut")) queue_cut();
    else if ($test$plusargs("queue_random")) queue_random();
    else tb_error("no test named");
    $display("%0d rounds checked", rounds_checked);
    tb_finish();
  end

  initial begin
    #1ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
