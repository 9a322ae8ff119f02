// Our own round bookkeeping for the release proofs: the cycle count, the
// round numbers and, per round slot, the round that a strobe opened and its
// due cycle T(r). It also holds the specification's rules for strobes and the
// round set, and the two rules of due cycles (DueApart, SlotFree) that the
// timebase proof shows and the proof with free due cycles assumes.
`include "ksc_assert.svh"

module ksc_formal_rounds
  import ksc_pkg::*;
#(
    // Whether P and L are free, and so held within the specification's limits
    parameter  bit          PERIOD_FREE  = 1'b1,
    parameter  bit          LATENCY_FREE = 1'b1,
    localparam int unsigned Rounds       = KSC_OPEN_ROUNDS,
    // Ages, P and L of a waiting slot stay below 2^15, so sums fit in 16 bits
    localparam int unsigned WideW        = 16
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 round_strobe_i,
    input  logic                                                 round_set_valid_i,
    input  logic            [  KSC_ROUND_W-1:0]                  round_set_i,
    input  logic            [ KSC_PERIOD_W-1:0]                  period_i,
    input  logic            [KSC_LATENCY_W-1:0]                  latency_i,
    // Cycles from a strobe to its round's due cycle, and whether that round owes a word
    input  logic            [KSC_LATENCY_W-1:0]                  lead_i,
    input  logic                                                 owe_i,
    input  logic            [       Rounds-1:0][      WideW-1:0] age_wide_i,
    // The timebase setting of this P and L
    output ksc_rx_version_t                                      version_o,
    output logic            [  KSC_CYCLE_W-1:0]                  cycle_q_o,
    output logic            [  KSC_ROUND_W-1:0]                  round_q_o,
    output logic                                                 set_pending_q_o,
    output logic            [  KSC_ROUND_W-1:0]                  set_round_q_o,
    output logic            [   KSC_PERIOD_W:0]                  since_strobe_q_o,
    output logic                                                 strobed_q_o,
    output logic                                                 strobe_q_o,
    output logic                                                 set_allowed_o,
    output logic            [       Rounds-1:0]                  open_here_o,
    output logic            [       Rounds-1:0]                  filled_q_o,
    output logic            [       Rounds-1:0]                  waiting_q_o,
    output logic            [       Rounds-1:0]                  owed_q_o,
    output logic            [       Rounds-1:0][KSC_CYCLE_W-1:0] release_q_o,
    output logic            [       Rounds-1:0][KSC_ROUND_W-1:0] slot_round_q_o,
    output logic            [       Rounds-1:0]                  due_apart_o,
    output logic            [       Rounds-1:0]                  slot_free_o,
    output logic            [       Rounds-1:0]                  slot_behind_o
);

  localparam int unsigned RsW = KSC_ROUND_SLOT_W;

  always_comb begin
    version_o = '0;
    version_o.old_valid = 1'b1;
    version_o.timing_old.period = period_i;
    version_o.timing_old.latency = latency_i;
    version_o.timing_new = version_o.timing_old;
  end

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

  // A set in the cycle of the first strobe is kept for the second round, so
  // it counts as a set after the first round opened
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

  // Per round slot
  logic [Rounds-1:0] open_here;
  logic [Rounds-1:0] filled_q;
  logic [Rounds-1:0] waiting_q;
  logic [Rounds-1:0] owed_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] release_q;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_round_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] new_gap;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] behind;
  logic [Rounds-1:0][WideW-1:0] behind_periods;
  logic [WideW-1:0] period_wide;

  assign period_wide = WideW'(period_i);

  for (genvar s = 0; s < Rounds; s++) begin : gen_slot
    assign open_here[s] = round_strobe_i && (round_next[RsW-1:0] == RsW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[s] <= 1'b0;
        waiting_q[s] <= 1'b0;
        filled_q[s] <= 1'b0;
        release_q[s] <= '0;
        slot_round_q[s] <= '0;
      end else if (open_here[s]) begin
        owed_q[s] <= owe_i;
        waiting_q[s] <= 1'b1;
        filled_q[s] <= 1'b1;
        release_q[s] <= cycle_q + KSC_CYCLE_W'(lead_i);
        slot_round_q[s] <= round_next;
      end else if (release_q[s] == cycle_q) begin
        owed_q[s] <= 1'b0;
        waiting_q[s] <= 1'b0;
      end
    end

    // A new round's due cycle lies at least a cut-off after that of every
    // round still waiting for it, and the round slot it takes has passed its
    // old due cycle
    assign new_gap[s] = cycle_q + KSC_CYCLE_W'(lead_i) - release_q[s];
    assign due_apart_o[s] = !(round_strobe_i && waiting_q[s]) ||
        ((new_gap[s] >= KSC_CYCLE_W'(KSC_CUTOFF_CYCLES)) &&
        (new_gap[s] < KSC_CYCLE_W'(1 << (WideW - 1))));
    assign slot_free_o[s] = !open_here[s] || !waiting_q[s];

    // A slot k rounds behind is at least k periods older than the last
    // strobe. At most three rounds back, so a product is a sum.
    assign behind[s] = round_q - slot_round_q[s];

    always_comb begin
      behind_periods[s] = '0;
      for (int unsigned k = 1; k < Rounds; k++) begin
        if (behind[s] >= KSC_ROUND_W'(k)) begin
          behind_periods[s] = behind_periods[s] + period_wide;
        end
      end
    end

    assign slot_behind_o[s] = (behind[s] < KSC_ROUND_W'(Rounds)) &&
        (age_wide_i[s] >= WideW'(since_strobe_q) + behind_periods[s]) && ((behind[s] != '0) ||
        (age_wide_i[s] == WideW'(since_strobe_q)));
  end

  assign cycle_q_o = cycle_q;
  assign round_q_o = round_q;
  assign set_pending_q_o = set_pending_q;
  assign set_round_q_o = set_round_q;
  assign since_strobe_q_o = since_strobe_q;
  assign strobed_q_o = strobed_q;
  assign strobe_q_o = strobe_q;
  assign set_allowed_o = set_allowed;
  assign open_here_o = open_here;
  assign filled_q_o = filled_q;
  assign waiting_q_o = waiting_q;
  assign owed_q_o = owed_q;
  assign release_q_o = release_q;
  assign slot_round_q_o = slot_round_q;

  // Timing rules of the specification: P from 360 to 4,096, L from L_min to
  // 3P, strobes at least P apart, and a round set only before the first round
`ifdef FORMAL
  always_comb begin
    assume (!round_set_valid_i || set_allowed);
    if (PERIOD_FREE) begin
      assume (period_i >= KSC_PERIOD_W'(KSC_PERIOD_MIN));
      assume (period_i <= KSC_PERIOD_W'(KSC_PERIOD_MAX));
    end
    if (LATENCY_FREE) begin
      assume (latency_i >= KSC_LATENCY_W'(KSC_LATENCY_MIN));
      assume ({1'b0, latency_i} <= 3 * {2'b0, period_i});
    end
    if (round_strobe_i) begin
      assume (since_strobe_q >= (KSC_PERIOD_W + 1)'(period_i));
    end
  end
`else
  if (PERIOD_FREE) begin : gen_period_check
    `KSC_ASSUME(
        PeriodInRange,
        (period_i >= KSC_PERIOD_W'(KSC_PERIOD_MIN)) && (period_i <= KSC_PERIOD_W'(KSC_PERIOD_MAX)))
  end
  if (LATENCY_FREE) begin : gen_latency_check
    `KSC_ASSUME(LatencyInRange,
                (latency_i >= KSC_LATENCY_W'(KSC_LATENCY_MIN)) &&
                ({1'b0, latency_i} <= 3 * {2'b0, period_i}))
  end
  `KSC_ASSUME(SetBeforeFirstRound, round_set_valid_i |-> set_allowed)
  `KSC_ASSUME(StrobesApart, round_strobe_i |-> (since_strobe_q >= (KSC_PERIOD_W + 1)'(period_i)))
`endif

endmodule
