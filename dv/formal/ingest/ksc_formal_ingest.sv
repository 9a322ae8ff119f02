// Proof harness of the transmit ingest: queue room, whole rounds and the version pick
`include "ksc_assert.svh"

module ksc_formal_ingest
  import ksc_pkg::*;
#(
    // Adds the invariants that the induction of the word properties needs
    parameter bit INDUCTION = 1'b0
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          init_i,
    input logic                                          strobe_i,
    input logic                                          tvalid_i,
    input logic              [         KSC_WORD_W-1:0]   tdata_i,
    input logic                                          tlast_i,
    input ksc_ingest_user_t                              tuser_i,
    input logic              [      KSC_TX_TIME_W-1:0]   time_i,
    input logic                                          evt_ready_i,
    // Transmit registers: CTRL, and COMMIT with the staged patch settings
    input logic                                          ctrl_enable_i,
    input logic                                          commit_i,
    input logic              [        KSC_ROUND_W-1:0]   commit_round_i,
    input ksc_tx_patch_cfg_t [    KSC_MAX_PATCHES-1:0]   staged_i
);

  // The design's queue depth, which DepthMatches checks
  localparam int unsigned QueueDepth = 10;
  localparam logic [KSC_ROUND_W-1:0] SettleMin = KSC_ROUND_W'(4);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // ---------------------------------------------------------------------------
  // Transmit registers
  // ---------------------------------------------------------------------------

  // The registers refuse a COMMIT while a staged patch is enabled with a
  // distance out of range, so such a patch is taken as disabled here.
  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] staged;

  always_comb begin
    staged = staged_i;
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      if (!ksc_distance_valid(staged_i[p].distance)) begin
        staged[p].enable = 1'b0;
      end
    end
  end

  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] patch_old_q;
  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] patch_new_q;
  logic [KSC_ROUND_W-1:0] switch_round_q;
  logic switch_valid_q;
  logic commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patch_old_q <= '0;
      patch_new_q <= '0;
      switch_round_q <= '0;
      switch_valid_q <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit_i;
      if (commit_i) begin
        patch_old_q <= patch_new_q;
        patch_new_q <= staged;
        switch_round_q <= commit_round_i;
        switch_valid_q <= 1'b1;
      end
    end
  end

  ksc_tx_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = ctrl_enable_i;
    cfg.patch_old = patch_old_q;
    cfg.patch_new = patch_new_q;
    cfg.switch_round = switch_round_q;
    cfg.switch_valid = switch_valid_q;
    cfg.commit = commit_q;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic tready;
  logic evt_valid;
  ksc_event_beat_t evt;
  logic discard;

  ksc_tx_ingest u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .round_strobe_i (strobe_i),
      .s_axis_tvalid_i(tvalid_i),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (tdata_i),
      .s_axis_tlast_i (tlast_i),
      .s_axis_tuser_i (tuser_i),
      .cfg_i          (cfg),
      .time_i         (time_i),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready_i),
      .evt_o          (evt),
      .discard_o      (discard)
  );

  logic accept;
  logic pop;

  assign accept = tvalid_i && tready;
  assign pop = evt_valid && evt_ready_i;

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------

  logic held_q;
  ksc_event_beat_t held_word_q;
  logic mon_open_q;
  logic [KSC_PATCH_W-1:0] mon_patch_q;
  logic [KSC_ROUND_W-1:0] mon_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_word_q <= '0;
      mon_open_q <= 1'b0;
      mon_patch_q <= '0;
      mon_round_q <= '0;
    end else begin
      held_q <= evt_valid && !evt_ready_i;
      held_word_q <= evt;
      if (pop) begin
        mon_open_q <= !evt.last;
        mon_patch_q <= evt.patch;
        mon_round_q <= evt.round;
      end
    end
  end

  // For the testbench's counts
  logic [31:0] queue_count;
  logic strobe_cut;

  assign queue_count = 32'(u_ingest.queue_count_q);
  assign strobe_cut = u_ingest.dec_strobe_q && u_ingest.close_valid;

  logic depth_ok;
  logic queue_fits;
  logic opens_ok;
  logic in_round_ok;

  assign depth_ok = 32'(u_ingest.QueueDepth) == QueueDepth;
  assign queue_fits = 32'(u_ingest.queue_count_q) + 32'(u_ingest.push_count) <= 32'(QueueDepth);
  assign opens_ok = !pop || mon_open_q || (evt.first && evt.has_events);
  assign in_round_ok = !pop || !mon_open_q ||
      (!evt.first && (evt.patch == mon_patch_q) && (evt.round == mon_round_q));

  // ---------------------------------------------------------------------------
  // Invariants of the word induction
  // ---------------------------------------------------------------------------

  // Every word waiting in the queue or the event stage fits the round state
  // that the words before it leave, starting from our monitor's, and the
  // state after the last of them is the decision stage's open round.
  typedef struct packed {
    logic                   open;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
  } ksc_round_mark_t;

  function automatic logic word_fits(input ksc_round_mark_t state, input ksc_event_beat_t word);
    if (state.open) begin
      return !word.first && (word.patch == state.patch) && (word.round == state.round);
    end
    return word.first && word.has_events;
  endfunction

  function automatic ksc_round_mark_t mark_after(input ksc_event_beat_t word);
    ksc_round_mark_t mark;
    mark.open = !word.last;
    mark.patch = word.patch;
    mark.round = word.round;
    return mark;
  endfunction

  logic pointers_ok;
  logic chain_ok;

  // Queue places count from the read pointer and wrap at the depth
  function automatic int unsigned queue_place(input int unsigned pointer, input int unsigned offset);
    return (pointer + offset >= QueueDepth) ? pointer + offset - QueueDepth : pointer + offset;
  endfunction

  if (INDUCTION) begin : gen_induction
    ksc_round_mark_t [QueueDepth:0] mark;
    logic [QueueDepth-1:0] entry_ok;
    ksc_round_mark_t close_mark;
    ksc_round_mark_t word_mark;
    logic stage_ok;
    logic open_ok;

    assign mark[0] = {mon_open_q, mon_patch_q, mon_round_q};

    for (genvar i = 0; i < QueueDepth; i++) begin : gen_entry
      ksc_event_beat_t word;
      logic queued;

      assign word = u_ingest.queue_q[queue_place(32'(u_ingest.queue_rptr_q), i)];
      assign queued = 32'(u_ingest.queue_count_q) > i;
      assign entry_ok[i] = !queued || word_fits(mark[i], word);
      assign mark[i+1] = queued ? mark_after(word) : mark[i];
    end

    assign close_mark = u_ingest.out_close_q ? mark_after(u_ingest.out_close_word_q) : mark[QueueDepth];
    assign word_mark = u_ingest.out_word_q ? mark_after(u_ingest.out_word) : close_mark;
    assign stage_ok = (!u_ingest.out_close_q || word_fits(mark[QueueDepth], u_ingest.out_close_word_q)) &&
        (!u_ingest.out_word_q || word_fits(close_mark, u_ingest.out_word));
    assign open_ok = (word_mark.open == u_ingest.open_q) && (!u_ingest.open_q ||
        ((word_mark.patch == u_ingest.open_patch_q) && (word_mark.round == u_ingest.open_tag_q)));

    assign pointers_ok = (32'(u_ingest.queue_count_q) <= QueueDepth) &&
        (32'(u_ingest.queue_rptr_q) < QueueDepth) &&
        (32'(u_ingest.queue_wptr_q) == queue_place(32'(u_ingest.queue_rptr_q), 32'(u_ingest.queue_count_q)));
    assign chain_ok = (&entry_ok) && stage_ok && open_ok;
  end else begin : gen_no_induction
    assign pointers_ok = 1'b1;
    assign chain_ok = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Version model
  // ---------------------------------------------------------------------------

  // A beat accepted or a strobe seen in one cycle meets the configuration of
  // the next, where the ingest picks the beat's version, so the model works
  // one cycle behind the inputs. A commit pulse in that cycle starts the
  // count of begun rounds afresh, and the beat and strobe of the cycle
  // already count for the new versions.
  logic beat_q;
  logic strobe_q;
  ksc_ingest_user_t user_q;
  logic known_q;
  logic [KSC_ROUND_W-1:0] begun_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      strobe_q <= 1'b0;
      user_q <= '0;
    end else begin
      beat_q <= accept;
      strobe_q <= strobe_i;
      if (accept) begin
        user_q <= tuser_i;
      end
    end
  end

  logic [KSC_ROUND_W-1:0] strobe_round;
  logic [KSC_ROUND_W-1:0] strobe_after;
  logic [KSC_ROUND_W-1:0] tag_after;
  logic strobe_settles;
  logic tag_settles;
  logic settled;
  logic model_new;
  ksc_tx_patch_cfg_t version;

  assign strobe_round = begun_q + 1'b1;
  assign strobe_after = strobe_round - cfg.switch_round;
  assign tag_after = user_q.round - cfg.switch_round;
  assign strobe_settles = strobe_q && known_q && !strobe_after[KSC_ROUND_W-1] &&
      (strobe_after >= SettleMin);
  assign tag_settles = beat_q && !tag_after[KSC_ROUND_W-1] && (tag_after >= SettleMin);
  assign settled = cfg.switch_valid && ((settled_q && !cfg.commit) || strobe_settles || tag_settles);
  assign model_new = cfg.switch_valid && (!tag_after[KSC_ROUND_W-1] || settled);
  assign version = model_new ? cfg.patch_new[user_q.patch] : cfg.patch_old[user_q.patch];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      begun_q <= '0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= settled;
      if (beat_q) begin
        known_q <= 1'b1;
        begun_q <= user_q.round;
      end else if (strobe_q && known_q) begin
        begun_q <= strobe_round;
      end
    end
  end

  // What the decision stage must hold for the beat
  logic dec_beat_q;
  logic dec_new_q;
  ksc_tx_patch_cfg_t dec_version_q;
  ksc_pair_mode_e dec_pair_mode;
  logic version_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_beat_q <= 1'b0;
      dec_new_q <= 1'b0;
      dec_version_q <= '0;
    end else begin
      dec_beat_q <= beat_q;
      if (beat_q) begin
        dec_new_q <= model_new;
        dec_version_q <= version;
      end
    end
  end

  // The unused pair mode value reads as OFF
  assign dec_pair_mode = (dec_version_q.pair_mode == PAIR_AUTO || dec_version_q.pair_mode == PAIR_ALWAYS) ?
      dec_version_q.pair_mode : PAIR_OFF;
  assign version_ok = !dec_beat_q || (u_ingest.dec_beat_q && (u_ingest.dec_use_new_q == dec_new_q) &&
      (u_ingest.dec_patch_enable_q ==
       (dec_version_q.enable && ksc_distance_valid(dec_version_q.distance))) &&
      (u_ingest.dec_distance_q == dec_version_q.distance) &&
      (u_ingest.dec_comp_mode_q == dec_version_q.comp_mode) &&
      (u_ingest.dec_pair_mode_q == dec_pair_mode));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  DepthMatches :
  assert property (@(posedge clk_i) depth_ok);
  QueueNoOverflow :
  assert property (@(posedge clk_i) !rst_ni || queue_fits);
  EventHeld :
  assert property (@(posedge clk_i) !rst_ni || !held_q || (evt_valid && (evt == held_word_q)));
  WordOpensRound :
  assert property (@(posedge clk_i) !rst_ni || opens_ok);
  WordInOpenRound :
  assert property (@(posedge clk_i) !rst_ni || in_round_ok);
  VersionExact :
  assert property (@(posedge clk_i) !rst_ni || version_ok);
  QueuePointers :
  assert property (@(posedge clk_i) !rst_ni || pointers_ok);
  WordChain :
  assert property (@(posedge clk_i) !rst_ni || chain_ok);
`else
  `KSC_ASSERT(QueuePointers, pointers_ok)
  `KSC_ASSERT(WordChain, chain_ok)
  `KSC_ASSERT(DepthMatches, depth_ok)
  `KSC_ASSERT(QueueNoOverflow, queue_fits)
  `KSC_ASSERT(EventHeld, evt_valid && !evt_ready_i |=> evt_valid && $stable(evt))
  `KSC_ASSERT(WordOpensRound, pop && !mon_open_q |-> evt.first && evt.has_events)
  `KSC_ASSERT(WordInOpenRound, pop && mon_open_q |-> !evt.first && evt.patch == mon_patch_q &&
                               evt.round == mon_round_q)
  `KSC_ASSERT(VersionExact, beat_q |=> u_ingest.dec_beat_q &&
                            u_ingest.dec_use_new_q == $past(model_new) &&
                            u_ingest.dec_patch_enable_q ==
                            ($past(version.enable) && ksc_distance_valid($past(version.distance))) &&
                            u_ingest.dec_distance_q == $past(version.distance) &&
                            u_ingest.dec_comp_mode_q == $past(version.comp_mode) &&
                            u_ingest.dec_pair_mode_q == dec_pair_mode)
`endif

endmodule
