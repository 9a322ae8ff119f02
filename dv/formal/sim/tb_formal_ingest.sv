// Random rounds, strobes, commits and coder stalls through the ingest harness
`timescale 1ns / 1ps

module tb_formal_ingest;

  import ksc_pkg::*;

  parameter int unsigned CYCLES = 200000;
  // Also check the invariants of the word induction
  parameter bit INDUCTION = 1'b0;

  localparam logic [KSC_ROUND_W-1:0] HalfRange = 16'h8000;

  logic clk;
  logic rst_n;
  logic init;
  logic strobe;
  logic tvalid;
  logic [KSC_WORD_W-1:0] tdata;
  logic tlast;
  ksc_ingest_user_t tuser;
  logic [KSC_TX_TIME_W-1:0] time_now;
  logic evt_ready;
  logic ctrl_enable;
  logic commit;
  logic [KSC_ROUND_W-1:0] commit_round;
  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] staged;

  ksc_formal_ingest #(
      .INDUCTION(INDUCTION)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_i        (init),
      .strobe_i      (strobe),
      .tvalid_i      (tvalid),
      .tdata_i       (tdata),
      .tlast_i       (tlast),
      .tuser_i       (tuser),
      .time_i        (time_now),
      .evt_ready_i   (evt_ready),
      .ctrl_enable_i (ctrl_enable),
      .commit_i      (commit),
      .commit_round_i(commit_round),
      .staged_i      (staged)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Outcomes seen
  int unsigned commits;
  int unsigned picks_new;
  int unsigned picks_settled;
  int unsigned settled_by_strobe;
  int unsigned cuts;
  int unsigned full_cycles;
  int unsigned stall_cycles;
  int unsigned words;

  always @(posedge clk) begin
    if (rst_n && u_harness.commit_q) commits <= commits + 1;
    if (rst_n && u_harness.beat_q && u_harness.model_new) picks_new <= picks_new + 1;
    if (rst_n && u_harness.beat_q && u_harness.model_new && u_harness.tag_after[KSC_ROUND_W-1]) begin
      picks_settled <= picks_settled + 1;
    end
    if (rst_n && u_harness.strobe_settles && !u_harness.tag_settles &&
        !(u_harness.settled_q && !u_harness.cfg.commit)) begin
      settled_by_strobe <= settled_by_strobe + 1;
    end
    if (rst_n && u_harness.strobe_cut) cuts <= cuts + 1;
    if (rst_n && u_harness.queue_count + 2 >= u_harness.QueueDepth) full_cycles <= full_cycles + 1;
    if (rst_n && !u_harness.tready) stall_cycles <= stall_cycles + 1;
    if (rst_n && u_harness.pop) words <= words + 1;
  end

  // Patch settings: mostly enabled at d = 3 or 5, so that rounds have one or
  // two beats, and now and then a larger distance, a disabled patch or a
  // history reset
  function automatic ksc_tx_patch_cfg_t pick_patch();
    ksc_tx_patch_cfg_t patch;
    patch.enable = ($urandom_range(7) != 0);
    unique case ($urandom_range(9))
      0: patch.distance = KSC_DIST_W'($urandom_range(3, 12));
      1: patch.distance = KSC_DIST_W'($urandom);
      2, 3, 4: patch.distance = KSC_DIST_W'(2);
      default: patch.distance = KSC_DIST_W'(1);
    endcase
    patch.comp_mode = ksc_comp_mode_e'($urandom_range(3));
    patch.history_reset = ($urandom_range(7) == 0);
    patch.pair_mode = ksc_pair_mode_e'($urandom_range(3));
    return patch;
  endfunction

  // Switch rounds: at or just after the current round mostly, some just
  // behind it, some far away
  function automatic logic [KSC_ROUND_W-1:0] pick_switch(input logic [KSC_ROUND_W-1:0] round);
    unique case ($urandom_range(15))
      0: return KSC_ROUND_W'($urandom);
      1, 2: return round - KSC_ROUND_W'($urandom_range(1, 4));
      default: return round + KSC_ROUND_W'($urandom_range(0, 5));
    endcase
  endfunction

  // Inputs change at the falling edge. taken_q tells whether the beat offered
  // at the last rising edge was accepted.
  logic taken_q;

  always @(posedge clk) taken_q <= tvalid && u_harness.tready;

  // One beat on the stream, held until taken
  task automatic send_beat(input logic [KSC_PATCH_W-1:0] patch, input logic [KSC_ROUND_W-1:0] tag,
                           input logic last);
    tvalid = 1'b1;
    tdata = {$urandom, $urandom};
    tlast = last;
    tuser.patch = patch;
    tuser.round = tag;
    tuser.erasure = 1'b0;
    do @(negedge clk); while (!taken_q);
    tvalid = 1'b0;
  endtask

  task automatic pulse_strobe();
    strobe = 1'b1;
    @(negedge clk);
    strobe = 1'b0;
  endtask

  task automatic pulse_commit(input logic [KSC_ROUND_W-1:0] round);
    commit = 1'b1;
    commit_round = round;
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      staged[p] = pick_patch();
    end
    @(negedge clk);
    commit = 1'b0;
  endtask

  // Rounds 0 to 3 after a COMMIT for round 0, a strobe, then tag 32,772. The
  // strobe begins round 4, so that beat takes the new version.
  task automatic directed_settle();
    pulse_commit('0);
    for (int tag = 0; tag < 4; tag++) begin
      send_beat(KSC_PATCH_W'(0), KSC_ROUND_W'(tag), 1'b1);
    end
    pulse_strobe();
    send_beat(KSC_PATCH_W'(0), KSC_ROUND_W'(32772), 1'b1);
    repeat (4) @(negedge clk);
  endtask

  // Random traffic. The current round steps at each strobe; tags mostly
  // follow it, sometimes lag it, jump by half the range after silent strobes,
  // or take any value.
  logic [KSC_ROUND_W-1:0] round;
  logic [KSC_PATCH_W-1:0] patch;
  int unsigned beat;
  int unsigned beats;
  int unsigned strobe_gap;
  int unsigned ready_share;
  int unsigned valid_share;
  int unsigned silent;
  bit in_round;
  int unsigned burst_left;

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    commits = 0;
    picks_new = 0;
    picks_settled = 0;
    settled_by_strobe = 0;
    cuts = 0;
    full_cycles = 0;
    stall_cycles = 0;
    words = 0;
    strobe = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    tuser = '0;
    time_now = '0;
    evt_ready = 1'b1;
    ctrl_enable = 1'b1;
    commit = 1'b0;
    commit_round = '0;
    staged = '0;
    round = '0;
    patch = '0;
    beat = 0;
    beats = 1;
    strobe_gap = 8;
    ready_share = 8;
    valid_share = 8;
    silent = 0;
    in_round = 1'b0;
    burst_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init = 1'b0;
    @(negedge clk);
    directed_settle();

    for (int unsigned c = 0; c < CYCLES; c++) begin
      // Stretches of a fast or slow coder, sparse or dense beats, and
      // strobes every few cycles or further apart
      if (c % 3000 == 0) begin
        ready_share = $urandom_range(1, 8);
        valid_share = $urandom_range(2, 8);
        strobe_gap = ($urandom_range(1) == 0) ? $urandom_range(2, 8) : $urandom_range(9, 40);
      end
      time_now = time_now + 1'b1;

      // Coder: a share of ready cycles, and now and then a long stall
      if (burst_left == 0 && $urandom_range(199) == 0) begin
        burst_left = $urandom_range(5, 40);
      end
      if (burst_left != 0) begin
        evt_ready = 1'b0;
        burst_left--;
      end else begin
        evt_ready = ($urandom_range(7) < ready_share);
      end

      ctrl_enable = ($urandom_range(999) != 0) ? ctrl_enable : !ctrl_enable;

      // Commits, and after some of them silent strobes and a jump of the tags
      if (!commit && $urandom_range(399) == 0) begin
        commit = 1'b1;
        commit_round = pick_switch(round);
        for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
          staged[p] = pick_patch();
        end
        if ($urandom_range(1) == 0) begin
          silent = $urandom_range(1, 8);
        end
      end else begin
        commit = 1'b0;
      end

      // Strobes, each starting the next round
      if ($urandom_range(strobe_gap - 1) == 0) begin
        strobe = 1'b1;
        round = round + 1'b1;
        if (silent != 0) begin
          silent--;
          if (silent == 0) begin
            round = round + HalfRange + KSC_ROUND_W'($urandom_range(0, 6));
          end
        end
      end else begin
        strobe = 1'b0;
      end

      // Beats: the rounds of a few patches, one beat at a time, now and then
      // cut short, run long or tagged out of turn
      if (tvalid && !taken_q) begin
        // held until taken
      end else if (silent == 0 && $urandom_range(7) < valid_share) begin
        if (!in_round) begin
          patch = ($urandom_range(3) == 0) ? KSC_PATCH_W'($urandom) : KSC_PATCH_W'($urandom_range(3));
          beats = int'(ksc_beats(u_harness.patch_new_q[patch].distance));
          if (beats == 0) beats = 1;
          beat = 0;
          in_round = 1'b1;
        end
        tvalid = 1'b1;
        tdata = {$urandom, $urandom};
        tuser.patch = patch;
        unique case ($urandom_range(31))
          0: tuser.round = KSC_ROUND_W'($urandom);
          1: tuser.round = round - 1'b1;
          default: tuser.round = round;
        endcase
        tuser.erasure = ($urandom_range(31) == 0);
        unique case ($urandom_range(15))
          0: tlast = 1'b0;
          1: tlast = 1'b1;
          default: tlast = (beat + 1 >= beats);
        endcase
        beat++;
        if (beat >= beats || $urandom_range(15) == 0) begin
          in_round = 1'b0;
        end
      end else begin
        tvalid = 1'b0;
      end
      @(negedge clk);
    end
    $display("%0d commits, %0d new picks, %0d of them settled with the tag in the far half",
             commits, picks_new, picks_settled);
    $display("%0d settled by a strobe, %0d rounds cut by a strobe, %0d words", settled_by_strobe,
             cuts, words);
    $display("%0d cycles with the queue 2 words or less from full, %0d stall cycles", full_cycles, stall_cycles);
    if (commits > 200 && picks_settled > 200 && settled_by_strobe > 50 && cuts > 1000 &&
        full_cycles > 1000 && stall_cycles > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few commits, settled picks, cuts or full queues)");
    end
    $finish;
  end

endmodule
