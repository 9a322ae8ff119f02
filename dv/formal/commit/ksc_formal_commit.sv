// Proof harness of the commit map and the timebase together: when a commit
// is decided, where its switch lies by strobe count, and which version every
// open round and every strobe's load picks.
`include "ksc_assert.svh"

module ksc_formal_commit
  import ksc_pkg::*;
#(
    parameter  int unsigned NUM_LINKS = 2,
    parameter  int unsigned NUM_PORTS = 2,
    localparam int unsigned LinkW     = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   init_i,
    input logic                   strobe_i,
    input logic                   set_valid_i,
    input logic [KSC_ROUND_W-1:0] set_round_i,
    input logic                   stage_we_i,
    input logic [      LinkW-1:0] stage_link_i,
    input logic [KSC_PATCH_W-1:0] stage_patch_i,
    input ksc_map_entry_t         stage_data_i,
    input logic [      LinkW-1:0] read_link_i,
    input logic [KSC_PATCH_W-1:0] read_patch_i,
    input logic                   commit_i,
    input logic [KSC_ROUND_W-1:0] commit_round_i,
    input ksc_rx_timing_t         commit_timing_i
);

  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned ScanCycles = 16 * NUM_LINKS + 1;
  localparam int unsigned ScanW = $clog2(ScanCycles + 1);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // Strobes at least two cycles apart
  logic strobe_q;
  logic round_strobe;

  assign round_strobe = strobe_i && !strobe_q;

  // Design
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
      .round_strobe_i     (round_strobe),
      .round_set_valid_i  (set_valid_i),
      .round_set_i        (set_round_i),
      .version_i          (version),
      .cycle_o            (cycle),
      .round_o            (round),
      .round_index_o      (round_index),
      .round_valid_o      (round_valid),
      .round_set_pending_o(set_pending),
      .strobe_o           (strobe),
      .round_set_taken_o  (),
      .ts_o               (ts),
      .due_o              (due),
      .slot_valid_o       (slot_valid),
      .slot_round_o       (slot_round),
      .slot_filled_o      (slot_filled)
  );

  logic commit_we;
  logic pending;
  logic refused;
  logic active;
  logic [KSC_ROUND_W-1:0] commit_round;
  logic refuse;
  ksc_map_entry_t read_data;
  ksc_link_map_t [NUM_LINKS-1:0] map_old;
  ksc_link_map_t [NUM_LINKS-1:0] map_new;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_old;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_new;

  // The register file refuses a COMMIT write while one is pending
  assign commit_we = commit_i && !pending;

  ksc_rx_map #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_we_i     (stage_we_i),
      .stage_link_i   (stage_link_i),
      .stage_patch_i  (stage_patch_i),
      .stage_data_i   (stage_data_i),
      .read_link_i    (read_link_i),
      .read_patch_i   (read_patch_i),
      .read_data_o    (read_data),
      .commit_we_i    (commit_we),
      .commit_round_i (commit_round_i),
      .commit_timing_i(commit_timing_i),
      .round_i        (round),
      .round_index_i  (round_index),
      .pending_o      (pending),
      .refused_o      (refused),
      .active_o       (active),
      .commit_round_o (commit_round),
      .refuse_o       (refuse),
      .version_o      (version),
      .map_old_o      (map_old),
      .map_new_o      (map_new),
      .slots_old_o    (slots_old),
      .slots_new_o    (slots_new)
  );

  // ---------------------------------------------------------------------------
  // Round numbers and strobe count
  // ---------------------------------------------------------------------------

  logic [KSC_ROUND_W-1:0] index_q;
  logic [KSC_ROUND_W-1:0] round_q;
  logic set_pending_q;
  logic [KSC_ROUND_W-1:0] set_round_q;
  logic [2:0] opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      index_q <= '1;
      round_q <= '1;
      set_pending_q <= 1'b0;
      set_round_q <= '0;
      opened_q <= '0;
    end else begin
      strobe_q <= round_strobe;
      if (round_strobe) begin
        index_q  <= index_q + 1'b1;
        round_q  <= set_pending_q ? set_round_q : round_q + 1'b1;
        opened_q <= (opened_q == 3'(Rounds)) ? opened_q : opened_q + 1'b1;
      end
      if (set_valid_i) begin
        set_pending_q <= 1'b1;
        set_round_q   <= set_round_i;
      end else if (round_strobe) begin
        set_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commits
  // ---------------------------------------------------------------------------

  // Our own record of the versions: whether one was applied, its switch index,
  // whether the switch strobe has come and how many strobes followed it (held
  // at 5), and the timing of both versions
  logic have_q;
  logic passed_q;
  logic [2:0] since_q;
  logic [KSC_ROUND_W-1:0] switch_round_q;
  logic [KSC_ROUND_W-1:0] switch_index_q;
  ksc_rx_timing_t timing_new_q;
  logic have_old_q;
  ksc_rx_timing_t timing_old_q;

  // The commit in the map, and the decision of the previous cycle
  logic pend_q;
  logic [ScanW-1:0] scan_q;
  logic [KSC_ROUND_W-1:0] pend_round_q;
  ksc_rx_timing_t pend_timing_q;
  logic decided_q;
  logic rules_q;
  logic [KSC_ROUND_W-1:0] decided_index_q;

  // The map shows its outcome in the cycle after the decision, so the record
  // of this cycle takes an apply from there
  logic applied;
  logic have;
  logic passed;
  logic [2:0] since;
  logic [KSC_ROUND_W-1:0] switch_round;
  logic [KSC_ROUND_W-1:0] switch_index;
  ksc_rx_timing_t timing_new;
  logic have_old;
  ksc_rx_timing_t timing_old;

  assign applied = decided_q && !refused;
  assign have = applied || have_q;
  assign passed = applied ? (index_q == decided_index_q) : passed_q;
  assign since = applied ? '0 : since_q;
  assign switch_round = applied ? pend_round_q : switch_round_q;
  assign switch_index = applied ? decided_index_q : switch_index_q;
  assign timing_new = applied ? pend_timing_q : timing_new_q;
  assign have_old = applied ? have_q : have_old_q;
  assign timing_old = applied ? timing_new_q : timing_old_q;

  // The switch strobe has come and at least n strobes followed it
  logic [5:0] after;

  for (genvar n = 0; n < 6; n++) begin : gen_after
    assign after[n] = have && passed && (since >= 3'(n));
  end

  // Decision: the scan is done, and the previous switch strobe is four
  // strobes back or there is no version. The fourth strobe shows in the
  // cycle after its pulse, and the commit is decided in the cycle after that.
  logic scan_done;
  logic waited_q;
  logic four_after_q;
  logic hold_over;
  logic decide;
  logic [KSC_ROUND_W-1:0] distance;
  logic rules_ok;

  assign scan_done = (scan_q >= ScanW'(ScanCycles));
  assign hold_over = !have || four_after_q;
  assign decide = pend_q && scan_done && hold_over;
  assign distance = pend_round_q - round_q;
  assign rules_ok = (distance != '0) && !distance[KSC_ROUND_W-1] &&
      (pend_timing_q.period >= KSC_PERIOD_W'(360)) &&
      (pend_timing_q.period <= KSC_PERIOD_W'(4096)) &&
      (pend_timing_q.latency >= KSC_LATENCY_W'(64)) &&
      ((KSC_LATENCY_W + 2)'(pend_timing_q.latency) <= (KSC_LATENCY_W + 2)'(3 * pend_timing_q.period));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_q <= 1'b0;
      passed_q <= 1'b0;
      since_q <= '0;
      switch_round_q <= '0;
      switch_index_q <= '0;
      timing_new_q <= '0;
      have_old_q <= 1'b0;
      timing_old_q <= '0;
      pend_q <= 1'b0;
      scan_q <= '0;
      pend_round_q <= '0;
      pend_timing_q <= '0;
      waited_q <= 1'b0;
      four_after_q <= 1'b0;
      decided_q <= 1'b0;
      rules_q <= 1'b0;
      decided_index_q <= '0;
    end else begin
      have_q <= have;
      passed_q <= passed || (round_strobe && (index_q + 1'b1 == switch_index));
      since_q <= (passed && round_strobe && (since != 3'd5)) ? since + 1'b1 : since;
      switch_round_q <= switch_round;
      switch_index_q <= switch_index;
      timing_new_q <= timing_new;
      have_old_q <= have_old;
      timing_old_q <= timing_old;

      waited_q <= pending && scan_done;
      four_after_q <= after[4];
      decided_q <= decide;
      rules_q <= rules_ok;
      decided_index_q <= index_q + distance;
      if (commit_we) begin
        pend_q <= 1'b1;
        scan_q <= ScanW'(1);
        pend_round_q <= commit_round_i;
        pend_timing_q <= commit_timing_i;
      end else if (decide) begin
        pend_q <= 1'b0;
      end
      if (!commit_we && !scan_done) begin
        scan_q <= scan_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Picks
  // ---------------------------------------------------------------------------

  logic differ;

  assign differ = (version.old_valid != version.new_valid) ||
      (version.timing_old != version.timing_new) || (map_old != map_new) ||
      (slots_old != slots_new);

  // Open rounds, k strobes back from the current one
  logic [Rounds-1:0] pick_ok;

  for (genvar k = 0; k < Rounds; k++) begin : gen_pick
    assign pick_ok[k] = !differ || (opened_q <= 3'(k)) ||
        (ksc_rx_use_new(version.new_valid, version.switch_reached, version.switch_index,
                        index_q - KSC_ROUND_W'(k)) == after[k]);
  end

  // The round that a strobe in this cycle opens
  logic load_new;
  logic load_ok;

  assign load_new = have && (passed || (index_q + 1'b1 == switch_index));
  assign load_ok = !differ || (ksc_rx_use_new(version.new_valid, version.switch_reached,
                                              version.switch_index, index_q + 1'b1) == load_new);

  // Due cycles of the open rounds, by the version of each round. The timebase
  // takes a new version into the due cycles one cycle after the map shows it,
  // so they are checked against our record of the cycle before.
  logic [Rounds-1:0] due_ok;

  for (genvar k = 0; k < Rounds; k++) begin : gen_due
    logic [KSC_ROUND_SLOT_W-1:0] slot;
    logic use_new;
    ksc_rx_timing_t timing;

    assign slot = KSC_ROUND_SLOT_W'(index_q - KSC_ROUND_W'(k));
    assign use_new = have_q && passed_q && (since_q >= 3'(k));
    assign timing = use_new ? timing_new_q : timing_old_q;
    assign due_ok[k] = (opened_q <= 3'(k)) || !(use_new || have_old_q) ||
        (due[slot] == ts[slot] + KSC_CYCLE_W'(timing.latency));
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  logic round_ok;
  logic decision_ok;
  logic version_ok;
  logic settled_ok;
  logic reached_ok;

  assign round_ok = (round == round_q) && (round_index == index_q) && (commit_round == pend_round_q);
  assign decision_ok = !applied || (rules_q && version.new_valid &&
      (version.switch_round == pend_round_q) && (version.switch_index == decided_index_q) &&
      (version.timing_new == pend_timing_q));
  assign version_ok = (version.new_valid == have) && (!have || (
      (version.switch_round == switch_round) && (version.switch_index == switch_index) &&
      (version.timing_new == timing_new))) && (!have || after[4] ||
      ((version.old_valid == have_old) && (!have_old || (version.timing_old == timing_old))));
  assign settled_ok = !after[5] || !differ;
  assign reached_ok = !have || (passed ? ((since == '0) || (since == 3'd5) || version.switch_reached) :
      !version.switch_reached);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  RoundMatches :
  assert property (@(posedge clk_i) !rst_ni || round_ok);
  PendingMatches :
  assert property (@(posedge clk_i) !rst_ni || (pending == pend_q));
  NoLongHold :
  assert property (@(posedge clk_i) !rst_ni || !(pending && waited_q && after[5]));
  DecisionMatches :
  assert property (@(posedge clk_i) !rst_ni || decision_ok);
  PickExact :
  assert property (@(posedge clk_i) !rst_ni || (&pick_ok));
  LoadExact :
  assert property (@(posedge clk_i) !rst_ni || !round_strobe || load_ok);
  DueExact :
  assert property (@(posedge clk_i) !rst_ni || (&due_ok));
  VersionMatches :
  assert property (@(posedge clk_i) !rst_ni || version_ok);
  Settled :
  assert property (@(posedge clk_i) !rst_ni || settled_ok);
  Reached :
  assert property (@(posedge clk_i) !rst_ni || reached_ok);
`else
  `KSC_ASSERT(RoundMatches, round_ok)
  `KSC_ASSERT(PendingMatches, pending == pend_q)
  `KSC_ASSERT(PendingRises, commit_we |=> pending)
  `KSC_ASSERT(PendingHeld, pending && !decide |=> pending)
  `KSC_ASSERT(HoldBound, decide |-> pending ##1 !pending)
  `KSC_ASSERT(NoLongHold, pending && scan_done ##1 pending |-> !after[5])
  `KSC_ASSERT(DecisionMatches, $past(decide) && !refused |-> decision_ok)
  `KSC_ASSERT(PickExact, differ |-> &pick_ok)
  `KSC_ASSERT(LoadExact, round_strobe && differ |-> load_ok)
  `KSC_ASSERT(DueExact, &due_ok)
  `KSC_ASSERT(VersionMatches, version_ok)
  `KSC_ASSERT(Settled, after[5] |-> !differ)
  `KSC_ASSERT(Reached, reached_ok)
`endif

endmodule
