// Pair state of the transmitter. Per patch it keeps the key-needed flag, the
// run of pair-coded rounds and the pair-ready state, and the coder may pair a
// round only while the flag is clear and the patch is ready. Causes set the
// flag in the cycle they are seen, a decision that did not pair clears it, and
// pair-ready returns NAK_WAIT cycles after the last of the patch's DATA
// originals has ended on the lanes, timed by a stamp against the shared time.
`include "ksc_assert.svh"

module ksc_tx_pair_state
  import ksc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic               [     KSC_TX_TIME_W-1:0] time_i,
    input  logic               [KSC_KEY_INTERVAL_W-1:0] key_interval_i,
    input  logic               [     KSC_TX_TIME_W-1:0] nak_wait_i,
    // Last word of a round taken by the coder, and whether the round itself
    // rules out pairing
    input  logic                                        round_done_i,
    input  logic               [       KSC_PATCH_W-1:0] round_patch_i,
    input  logic                                        round_key_i,
    // Coding decision of a DATA round
    input  logic                                        decision_valid_i,
    input  ksc_pair_decision_t                          decision_i,
    // Framer and return-lane events
    input  logic                                        nak_patch_valid_i,
    input  logic               [       KSC_PATCH_W-1:0] nak_patch_i,
    input  logic                                        drop_valid_i,
    input  logic               [       KSC_PATCH_W-1:0] drop_patch_i,
    input  logic                                        data_end_valid_i,
    input  logic               [       KSC_PATCH_W-1:0] data_end_patch_i,
    input  logic                                        nak_full_i,
    input  logic                                        lane_msg_i,
    input  logic                                        ret_locked_i,
    output logic               [   KSC_MAX_PATCHES-1:0] pair_allowed_o
);

  localparam int unsigned Patches = KSC_MAX_PATCHES;
  localparam int unsigned RunW = KSC_KEY_INTERVAL_W;
  localparam logic [RunW-1:0] RunMax = '1;
  // DATA rounds of one patch between their decision and the end of their
  // original: the coder's rounds plus the framer's window stay far below this
  localparam int unsigned OutstandingW = KSC_SEQ_W + 1;
  localparam logic [OutstandingW-1:0] OutstandingMax = '1;

  logic [Patches-1:0] key_q;
  logic [Patches-1:0] key_d;
  logic [Patches-1:0] ready_q;
  logic [Patches-1:0] ready_d;
  logic [Patches-1:0] waiting_q;
  logic [Patches-1:0] waiting_d;
  logic [Patches-1:0][KSC_TX_TIME_W-1:0] stamp_q;
  logic [Patches-1:0][KSC_TX_TIME_W-1:0] stamp_d;
  logic [Patches-1:0][OutstandingW-1:0] outstanding_q;
  logic [Patches-1:0][OutstandingW-1:0] outstanding_d;
  logic [Patches-1:0][RunW-1:0] run_q;
  logic [Patches-1:0][RunW-1:0] run_d;
  logic [Patches-1:0] pair_allowed_q;

  // Causes common to every patch
  logic all_key;

  assign all_key = !ret_locked_i || lane_msg_i || nak_full_i;

  for (genvar p = 0; p < Patches; p++) begin : gen_patch
    logic decided;
    logic ended;
    logic [KSC_TX_TIME_W-1:0] elapsed;
    logic due;
    logic interval_reached;
    logic key_set;

    assign decided = decision_valid_i && decision_i.patch == KSC_PATCH_W'(p);
    assign ended = data_end_valid_i && data_end_patch_i == KSC_PATCH_W'(p);
    assign elapsed = time_i - stamp_q[p];
    assign due = waiting_q[p] && elapsed >= nak_wait_i;

    // Run of pair-coded rounds
    always_comb begin
      run_d[p] = run_q[p];
      if (decided) begin
        if (!decision_i.paired) begin
          run_d[p] = '0;
        end else if (run_q[p] != RunMax) begin
          run_d[p] = run_q[p] + 1'b1;
        end
      end
    end

    assign interval_reached = run_d[p] >= key_interval_i;

    // Key-needed flag
    assign key_set = all_key || interval_reached ||
        (round_done_i && round_key_i && round_patch_i == KSC_PATCH_W'(p)) ||
        (nak_patch_valid_i && nak_patch_i == KSC_PATCH_W'(p)) ||
        (drop_valid_i && drop_patch_i == KSC_PATCH_W'(p));

    always_comb begin
      key_d[p] = key_q[p];
      if (key_set) begin
        key_d[p] = 1'b1;
      end else if (decided && !decision_i.paired) begin
        key_d[p] = 1'b0;
      end
    end

    // Pair-ready
    always_comb begin
      outstanding_d[p] = outstanding_q[p] + OutstandingW'(decided) - OutstandingW'(ended);
      ready_d[p] = ready_q[p];
      waiting_d[p] = waiting_q[p];
      stamp_d[p] = stamp_q[p];
      if (decided) begin
        ready_d[p]   = 1'b0;
        waiting_d[p] = 1'b0;
      end else if (ended && outstanding_d[p] == '0) begin
        waiting_d[p] = 1'b1;
        stamp_d[p]   = time_i;
      end else if (due) begin
        ready_d[p]   = 1'b1;
        waiting_d[p] = 1'b0;
      end
    end

    `KSC_ASSERT(OutstandingNoOverflow, decided && !ended |-> outstanding_q[p] != OutstandingMax)
    `KSC_ASSERT(EndHasDecision, ended && !decided |-> outstanding_q[p] != '0)
    `KSC_ASSERT(ReadyMeansQuiet, ready_q[p] |-> outstanding_q[p] == '0 && !waiting_q[p])
    `KSC_ASSERT(WaitingMeansQuiet, waiting_q[p] |-> outstanding_q[p] == '0)
    `KSC_ASSERT(AllowedNeedsClearFlag, pair_allowed_o[p] |-> !key_q[p])
    `KSC_ASSERT(AllowedNeedsReady, pair_allowed_o[p] |-> ready_q[p])
    `KSC_ASSERT(UnlockedNeverAllowed, !ret_locked_i |=> !pair_allowed_o[p])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '1;
      ready_q <= '1;
      waiting_q <= '0;
      stamp_q <= '0;
      outstanding_q <= '0;
      run_q <= '0;
      pair_allowed_q <= '0;
    end else begin
      key_q <= key_d;
      ready_q <= ready_d;
      waiting_q <= waiting_d;
      stamp_q <= stamp_d;
      outstanding_q <= outstanding_d;
      run_q <= run_d;
      pair_allowed_q <= ~key_d & ready_d;
    end
  end

  assign pair_allowed_o = pair_allowed_q;

  // Assertions
  logic decision_allowed;
  logic decision_interval;

  assign decision_allowed  = pair_allowed_q[decision_i.patch];
  assign decision_interval = run_d[decision_i.patch] >= key_interval_i;

  `KSC_ASSERT_KNOWN(EventsKnown, {round_done_i, decision_valid_i, nak_patch_valid_i, drop_valid_i,
                                  data_end_valid_i, nak_full_i, lane_msg_i, ret_locked_i})
  `KSC_ASSERT(PairedOnlyAllowed, decision_valid_i && decision_i.paired |-> decision_allowed)
  `KSC_ASSERT(KeyIntervalValid, key_interval_i != '0)
  `KSC_COVER(KeyIntervalReached, decision_valid_i && decision_i.paired && decision_interval)
  `KSC_COVER(NakSetsKey, nak_patch_valid_i && !key_q[nak_patch_i])
  `KSC_COVER(DropSetsKey, drop_valid_i && !key_q[drop_patch_i])
  `KSC_COVER(ReadyAfterWait, |(waiting_q & ~waiting_d & ready_d))
  `KSC_COVER(KeyRoundWhileWaiting,
             decision_valid_i && !decision_i.paired && waiting_q[decision_i.patch])

endmodule
