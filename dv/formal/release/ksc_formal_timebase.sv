// Proof harness of the receive timebase alone: its outputs follow our own
// round bookkeeping, and the due cycles it hands the release unit keep the
// order and spacing that the release proof with free due cycles assumes.
// P and L are free within the specification's limits and fixed in the first
// cycle, strobes come at least P apart, and the round counter is set only
// before the first round opens. At every strobe the new due cycle must lie at
// least a cut-off after the due cycle of every round still waiting for it,
// and the round slot it takes must have passed its old due cycle. Our
// bookkeeping keeps slots by round number, and the timebase by round index.
// With the counter set only before the first round the two differ by a fixed
// offset, so timebase slot s holds our slot s + offset.
`include "ksc_assert.svh"

module ksc_formal_timebase
  import ksc_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_i,
    input logic [ KSC_PERIOD_W-1:0] period_i,
    input logic [KSC_LATENCY_W-1:0] latency_i,
    input logic                     round_strobe_i,
    input logic                     round_set_valid_i,
    input logic [  KSC_ROUND_W-1:0] round_set_i
);

  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned RsW = KSC_ROUND_SLOT_W;
  localparam int unsigned WideW = 16;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // Configuration, fixed after the first cycle
  logic [ KSC_PERIOD_W-1:0] period;
  logic [KSC_LATENCY_W-1:0] latency;

  ksc_formal_choice #(
      .WIDTH(KSC_PERIOD_W + KSC_LATENCY_W)
  ) u_config (
      .clk_i  (clk_i),
      .take_i (init_i),
      .value_i({period_i, latency_i}),
      .value_o({period, latency})
  );

  ksc_rx_version_t version;

  logic [KSC_CYCLE_W-1:0] cycle;
  logic [KSC_ROUND_W-1:0] round;
  logic [KSC_ROUND_W-1:0] round_index;
  logic round_valid;
  logic set_pending;
  logic strobe;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] ts;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] due;
  logic [Rounds-1:0] slot_valid;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_round;
  logic [Rounds-1:0] slot_filled;

  ksc_rx_timebase u_timebase (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .round_strobe_i     (round_strobe_i),
      .round_set_valid_i  (round_set_valid_i),
      .round_set_i        (round_set_i),
      .version_i          (version),
      .cycle_o            (cycle),
      .round_o            (round),
      .round_index_o      (round_index),
      .round_valid_o      (round_valid),
      .round_set_pending_o(set_pending),
      .strobe_o           (strobe),
      .ts_o               (ts),
      .due_o              (due),
      .slot_valid_o       (slot_valid),
      .slot_round_o       (slot_round),
      .slot_filled_o      (slot_filled)
  );

  // ---------------------------------------------------------------------------
  // Round bookkeeping
  // ---------------------------------------------------------------------------

  logic [KSC_CYCLE_W-1:0] cycle_q;
  logic [KSC_ROUND_W-1:0] round_q;
  logic set_pending_q;
  logic [KSC_ROUND_W-1:0] set_round_q;
  logic [KSC_PERIOD_W:0] since_strobe_q;
  logic strobed_q;
  logic strobe_q;
  logic [Rounds-1:0] filled_q;
  logic [Rounds-1:0] waiting_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] release_q;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_round_q;
  logic [Rounds-1:0] due_apart;
  logic [Rounds-1:0] slot_free;
  logic [Rounds-1:0][WideW-1:0] age_wide;
  logic [Rounds-1:0] behind_ok;

  ksc_formal_rounds u_rounds (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .round_strobe_i   (round_strobe_i),
      .round_set_valid_i(round_set_valid_i),
      .round_set_i      (round_set_i),
      .period_i         (period),
      .latency_i        (latency),
      .lead_i           (latency),
      .owe_i            (1'b0),
      .age_wide_i       (age_wide),
      .version_o        (version),
      .cycle_q_o        (cycle_q),
      .round_q_o        (round_q),
      .set_pending_q_o  (set_pending_q),
      .set_round_q_o    (set_round_q),
      .since_strobe_q_o (since_strobe_q),
      .strobed_q_o      (strobed_q),
      .strobe_q_o       (strobe_q),
      .set_allowed_o    (),
      .open_here_o      (),
      .filled_q_o       (filled_q),
      .waiting_q_o      (waiting_q),
      .owed_q_o         (),
      .release_q_o      (release_q),
      .slot_round_q_o   (slot_round_q),
      .due_apart_o      (due_apart),
      .slot_free_o      (slot_free),
      .slot_behind_o    (behind_ok)
  );

  // Round index: strobes counted from reset, the first one giving 0
  logic [KSC_ROUND_W-1:0] index_q;
  logic [RsW-1:0] offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '1;
    end else if (round_strobe_i) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign offset = RsW'(round_q - index_q);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [Rounds-1:0] outputs_match;
  logic counters_match;

  assign counters_match = (cycle == cycle_q) && (round == round_q) && (round_index == index_q) &&
      (round_valid == strobed_q) && (strobe == strobe_q) && (set_pending == set_pending_q);

  for (genvar s = 0; s < Rounds; s++) begin : gen_check
    logic [RsW-1:0] ours;

    assign ours = RsW'(s) + offset;
    assign outputs_match[s] = (slot_valid[s] == filled_q[ours]) &&
        (slot_filled[s] == filled_q[ours]) &&
        (!filled_q[ours] || ((due[s] == release_q[ours]) && (slot_round[s] == slot_round_q[ours])));
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------

  // A waiting slot is at most L old, and one that is k rounds behind is at
  // least k periods older than the last strobe
  logic [Rounds-1:0] slot_matches;
  logic [Rounds-1:0] slot_behind;
  logic [WideW-1:0] latency_wide;
  logic state_matches;

  assign latency_wide = WideW'(latency);

  assign state_matches = (u_timebase.cycle_q == cycle_q) && (u_timebase.round_q == round_q) &&
      (u_timebase.set_pending_q == set_pending_q) && (u_timebase.set_round_q == set_round_q) &&
      (u_timebase.round_valid_q == strobed_q) && (u_timebase.strobe_q == strobe_q) &&
      (!strobed_q || !set_pending_q) && (strobe_q == (since_strobe_q == (KSC_PERIOD_W + 1)'(1))) &&
      (since_strobe_q != '0) && (strobed_q || ((since_strobe_q == '1) && (filled_q == '0))) &&
      (u_timebase.index_q == index_q) && (strobed_q || (index_q == '1));

  // Per slot of ours, with the timebase slot that holds it
  for (genvar s = 0; s < Rounds; s++) begin : gen_invariant
    logic [RsW-1:0] theirs;
    logic [KSC_CYCLE_W-1:0] age;

    assign theirs = RsW'(s) - offset;
    assign age = cycle_q - u_timebase.ts_q[theirs];
    assign age_wide[s] = (age > KSC_CYCLE_W'({WideW{1'b1}})) ? '1 : WideW'(age);

    assign slot_matches[s] = (!waiting_q[s] || filled_q[s]) &&
        (u_timebase.filled_q[theirs] == filled_q[s]) &&
        (u_timebase.slot_valid_q[theirs] == filled_q[s]) && (!filled_q[s] || (strobed_q &&
        (u_timebase.slot_round_q[theirs] == slot_round_q[s]) &&
        (slot_round_q[s][RsW-1:0] == RsW'(s)) &&
        (RsW'(slot_round_q[s] - offset) == theirs) && (u_timebase.due_q[theirs] == release_q[s]) &&
        (release_q[s] == u_timebase.ts_q[theirs] + KSC_CYCLE_W'(latency)) &&
        (!waiting_q[s] || ((age_wide[s] >= 1) && (age_wide[s] <= latency_wide)))));

    assign slot_behind[s] = !waiting_q[s] || behind_ok[s];
  end

`ifdef FORMAL
  CountersMatch :
  assert property (@(posedge clk_i) !rst_ni || counters_match);
  DueMatches :
  assert property (@(posedge clk_i) !rst_ni || (&outputs_match));
  DueApart :
  assert property (@(posedge clk_i) !rst_ni || (&due_apart));
  SlotFree :
  assert property (@(posedge clk_i) !rst_ni || (&slot_free));

  // Invariants
  StateMatches :
  assert property (@(posedge clk_i) !rst_ni || state_matches);
  SlotMatches :
  assert property (@(posedge clk_i) !rst_ni || (&slot_matches));
  SlotBehind :
  assert property (@(posedge clk_i) !rst_ni || (&slot_behind));
`else
  `KSC_ASSERT(CountersMatch, counters_match)
  `KSC_ASSERT(DueMatches, &outputs_match)
  `KSC_ASSERT(DueApart, &due_apart)
  `KSC_ASSERT(SlotFree, &slot_free)
  `KSC_ASSERT(StateMatches, state_matches)
  `KSC_ASSERT(SlotMatches, &slot_matches)
  `KSC_ASSERT(SlotBehind, &slot_behind)
`endif

endmodule
