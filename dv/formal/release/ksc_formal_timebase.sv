// Proof harness of the receive timebase alone: its outputs follow our own
// round bookkeeping, and the due cycles it hands the release unit keep the
// order and spacing that the release proof with free due cycles assumes.
// P and L are free within the specification's limits and fixed in the first
// cycle, strobes come at least P apart, and the round counter is set only
// before the first round opens. At every strobe the new due cycle must lie at
// least a cut-off after the due cycle of every round still waiting for it,
// and the round slot it takes must have passed its old due cycle.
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

  // Configuration, fixed after the first cycle
  logic [ KSC_PERIOD_W-1:0] period_q;
  logic [KSC_LATENCY_W-1:0] latency_q;
  logic [ KSC_PERIOD_W-1:0] period;
  logic [KSC_LATENCY_W-1:0] latency;

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      period_q  <= period_i;
      latency_q <= latency_i;
    end
  end

  assign period  = init_i ? period_i : period_q;
  assign latency = init_i ? latency_i : latency_q;

  ksc_rx_version_t version;

  always_comb begin
    version = '0;
    version.old_valid = 1'b1;
    version.timing_old.period = period;
    version.timing_old.latency = latency;
    version.timing_new = version.timing_old;
  end

  logic [KSC_CYCLE_W-1:0] cycle;
  logic [KSC_ROUND_W-1:0] round;
  logic round_valid;
  logic set_pending;
  logic strobe;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] ts;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] due;
  logic [Rounds-1:0] slot_valid;

  ksc_rx_timebase u_timebase (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .round_strobe_i     (round_strobe_i),
      .round_set_valid_i  (round_set_valid_i),
      .round_set_i        (round_set_i),
      .version_i          (version),
      .cycle_o            (cycle),
      .round_o            (round),
      .round_valid_o      (round_valid),
      .round_set_pending_o(set_pending),
      .strobe_o           (strobe),
      .ts_o               (ts),
      .due_o              (due),
      .slot_valid_o       (slot_valid)
  );

  // ---------------------------------------------------------------------------
  // Round bookkeeping
  // ---------------------------------------------------------------------------

  logic [KSC_CYCLE_W-1:0] cycle_q;
  logic [KSC_ROUND_W-1:0] round_q;
  logic [KSC_ROUND_W-1:0] round_next;
  logic set_pending_q;
  logic [KSC_ROUND_W-1:0] set_round_q;
  logic [KSC_PERIOD_W:0] since_strobe_q;
  logic strobed_q;
  logic strobe_q;
  logic set_allowed;

  assign round_next  = set_pending_q ? set_round_q : round_q + 1'b1;
  assign set_allowed = !strobed_q && !round_strobe_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      round_q <= '1;
      set_pending_q <= 1'b0;
      set_round_q <= '0;
      since_strobe_q <= '1;
      strobed_q <= 1'b0;
      strobe_q <= 1'b0;
    end else begin
      cycle_q  <= cycle_q + 1'b1;
      strobe_q <= round_strobe_i;
      if (round_strobe_i) begin
        round_q <= round_next;
        since_strobe_q <= (KSC_PERIOD_W + 1)'(1);
        strobed_q <= 1'b1;
      end else if (since_strobe_q != '1) begin
        since_strobe_q <= since_strobe_q + 1'b1;
      end
      if (round_set_valid_i) begin
        set_pending_q <= 1'b1;
        set_round_q   <= round_set_i;
      end else if (round_strobe_i) begin
        set_pending_q <= 1'b0;
      end
    end
  end

  // Per round slot: the round, its T(r), and whether T(r) is still ahead
  logic [Rounds-1:0] filled_q;
  logic [Rounds-1:0] waiting_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] release_q;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_round_q;
  logic [Rounds-1:0] open_here;

  for (genvar s = 0; s < Rounds; s++) begin : gen_slot
    assign open_here[s] = round_strobe_i && (round_next[RsW-1:0] == RsW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q[s] <= 1'b0;
        waiting_q[s] <= 1'b0;
        release_q[s] <= '0;
        slot_round_q[s] <= '0;
      end else if (open_here[s]) begin
        filled_q[s] <= 1'b1;
        waiting_q[s] <= 1'b1;
        release_q[s] <= cycle_q + KSC_CYCLE_W'(latency);
        slot_round_q[s] <= round_next;
      end else if (release_q[s] == cycle_q) begin
        waiting_q[s] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [Rounds-1:0][KSC_CYCLE_W-1:0] new_gap;
  logic [Rounds-1:0] outputs_match;
  logic [Rounds-1:0] due_apart;
  logic [Rounds-1:0] slot_free;
  logic counters_match;

  assign counters_match = (cycle == cycle_q) && (round == round_q) &&
      (round_valid == strobed_q) && (strobe == strobe_q) && (set_pending == set_pending_q);

  for (genvar s = 0; s < Rounds; s++) begin : gen_check
    assign new_gap[s] = cycle_q + KSC_CYCLE_W'(latency) - release_q[s];
    assign outputs_match[s] = (slot_valid[s] == filled_q[s]) &&
        (!filled_q[s] || (due[s] == release_q[s]));
    assign due_apart[s] = !(round_strobe_i && waiting_q[s]) ||
        ((new_gap[s] >= KSC_CYCLE_W'(KSC_CUTOFF_CYCLES)) &&
        (new_gap[s] < KSC_CYCLE_W'(1 << (WideW - 1))));
    assign slot_free[s] = !open_here[s] || !waiting_q[s];
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------

  // A waiting slot is at most L old, and one that is k rounds behind is at
  // least k periods older than the last strobe
  logic [Rounds-1:0][WideW-1:0] age_wide;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] behind;
  logic [Rounds-1:0][WideW-1:0] behind_periods;
  logic [Rounds-1:0] slot_matches;
  logic [Rounds-1:0] slot_behind;
  logic [WideW-1:0] latency_wide;
  logic [WideW-1:0] period_wide;
  logic state_matches;

  assign latency_wide = WideW'(latency);
  assign period_wide = WideW'(period);

  assign state_matches = (u_timebase.cycle_q == cycle_q) && (u_timebase.round_q == round_q) &&
      (u_timebase.set_pending_q == set_pending_q) && (u_timebase.set_round_q == set_round_q) &&
      (u_timebase.round_valid_q == strobed_q) && (u_timebase.strobe_q == strobe_q) &&
      (!strobed_q || !set_pending_q) && (strobe_q == (since_strobe_q == (KSC_PERIOD_W + 1)'(1))) &&
      (since_strobe_q != '0) && (strobed_q || ((since_strobe_q == '1) && (filled_q == '0))) &&
      (u_timebase.filled_q == filled_q) && (u_timebase.slot_valid_q == filled_q);

  for (genvar s = 0; s < Rounds; s++) begin : gen_invariant
    logic [KSC_CYCLE_W-1:0] age;

    assign age = cycle_q - u_timebase.ts_q[s];
    assign age_wide[s] = (age > KSC_CYCLE_W'({WideW{1'b1}})) ? '1 : WideW'(age);
    assign behind[s] = round_q - slot_round_q[s];

    assign slot_matches[s] = (!waiting_q[s] || filled_q[s]) && (!filled_q[s] || (strobed_q &&
        (u_timebase.slot_round_q[s] == slot_round_q[s]) &&
        (slot_round_q[s][RsW-1:0] == RsW'(s)) && (u_timebase.due_q[s] == release_q[s]) &&
        (release_q[s] == u_timebase.ts_q[s] + KSC_CYCLE_W'(latency)) &&
        (!waiting_q[s] || ((age_wide[s] >= 1) && (age_wide[s] <= latency_wide)))));

    always_comb begin
      behind_periods[s] = '0;
      for (int unsigned k = 1; k < Rounds; k++) begin
        if (behind[s] >= KSC_ROUND_W'(k)) begin
          behind_periods[s] = behind_periods[s] + period_wide;
        end
      end
    end

    assign slot_behind[s] = !waiting_q[s] || ((behind[s] < KSC_ROUND_W'(Rounds)) &&
        (age_wide[s] >= WideW'(since_strobe_q) + behind_periods[s]) && ((behind[s] != '0) ||
        (age_wide[s] == WideW'(since_strobe_q))));
  end

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Reset in the first cycle only, and the timing limits of the
  // specification: P from 360 to 4,096, L from L_min to 3P
  always_comb begin
    assume (init_i == first_q);
    if (init_i) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (!round_set_valid_i || set_allowed);
    assume (period >= KSC_PERIOD_W'(KSC_PERIOD_MIN));
    assume (period <= KSC_PERIOD_W'(KSC_PERIOD_MAX));
    assume (latency >= KSC_LATENCY_W'(KSC_LATENCY_MIN));
    assume ({1'b0, latency} <= 3 * {2'b0, period});
    if (round_strobe_i) begin
      assume (since_strobe_q >= (KSC_PERIOD_W + 1)'(period));
    end
  end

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
  `KSC_ASSUME(
      TimingInRange,
      (period >= KSC_PERIOD_W'(KSC_PERIOD_MIN)) && (period <= KSC_PERIOD_W'(KSC_PERIOD_MAX)) && (latency >= KSC_LATENCY_W'(KSC_LATENCY_MIN)) && ({1'b0, latency} <= 3 * {2'b0, period}))
  `KSC_ASSUME(SetBeforeFirstRound, round_set_valid_i |-> set_allowed)
  `KSC_ASSUME(StrobesApart, round_strobe_i |-> (since_strobe_q >= (KSC_PERIOD_W + 1)'(period)))
`endif

endmodule
