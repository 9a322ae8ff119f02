// Staged patch map, commits and the two active versions. A COMMIT write
// copies the staged map and timing into a pending version and scans its
// entries, one per cycle, into a port-by-slot occupancy bitmap that finds slot
// clashes and becomes the used-slot mask of the version. The pending version
// is decided once the scan is done and the previous switch is four strobes in
// the past: it is refused, or the new version moves to old and the pending one
// becomes new. We turn R into a strobe index when the commit applies, so a
// later ROUND write moves the numbers but not the switch.
`include "ksc_assert.svh"

module ksc_rx_map
  import ksc_pkg::*;
#(
    parameter int unsigned NUM_LINKS = KSC_NUM_LINKS,
    parameter int unsigned NUM_PORTS = KSC_NUM_PORTS,
    localparam int unsigned LinkW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1,
    localparam int unsigned PortW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Staged map
    input  logic                                             stage_we_i,
    input  logic            [      LinkW-1:0]                stage_link_i,
    input  logic            [KSC_PATCH_W-1:0]                stage_patch_i,
    input  ksc_map_entry_t                                   stage_data_i,
    input  logic            [      LinkW-1:0]                read_link_i,
    input  logic            [KSC_PATCH_W-1:0]                read_patch_i,
    output ksc_map_entry_t                                   read_data_o,
    // Commit
    input  logic                                             commit_we_i,
    input  logic            [KSC_ROUND_W-1:0]                commit_round_i,
    input  ksc_rx_timing_t                                   commit_timing_i,
    input  logic            [KSC_ROUND_W-1:0]                round_i,
    input  logic            [KSC_ROUND_W-1:0]                round_index_i,
    output logic                                             pending_o,
    output logic                                             refused_o,
    output logic                                             active_o,
    output logic            [KSC_ROUND_W-1:0]                commit_round_o,
    output logic                                             refuse_o,
    // Versions
    output ksc_rx_version_t                                  version_o,
    output ksc_link_map_t   [  NUM_LINKS-1:0]                map_old_o,
    output ksc_link_map_t   [  NUM_LINKS-1:0]                map_new_o,
    output logic            [  NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_old_o,
    output logic            [  NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_new_o
);

  localparam int unsigned PortLimit = 2 ** KSC_PORT_W;
  localparam logic [LinkW-1:0] LastLink = LinkW'(NUM_LINKS - 1);
  localparam logic [KSC_PATCH_W-1:0] LastPatch = KSC_PATCH_W'(KSC_MAX_PATCHES - 1);
  // A switch this many strobes in the past has no open round before it
  localparam logic [KSC_ROUND_W-1:0] SettleRounds = KSC_ROUND_W'(KSC_OPEN_ROUNDS);
  localparam int unsigned ThreeW = KSC_PERIOD_W + 2;

  function automatic logic timing_bad(input ksc_rx_timing_t timing);
    logic [ThreeW-1:0] three_periods;
    three_periods = {1'b0, timing.period, 1'b0} + ThreeW'(timing.period);
    return (timing.period < KSC_PERIOD_W'(KSC_PERIOD_MIN)) ||
        (timing.period > KSC_PERIOD_W'(KSC_PERIOD_MAX)) ||
        (timing.latency < KSC_LATENCY_W'(KSC_LATENCY_MIN)) ||
        (ThreeW'(timing.latency) > three_periods);
  endfunction

  // Staged map
  ksc_link_map_t [NUM_LINKS-1:0] staged_q;
  ksc_link_map_t [NUM_LINKS-1:0] staged_d;

  always_comb begin
    staged_d = staged_q;
    if (stage_we_i) begin
      staged_d[stage_link_i][stage_patch_i] = stage_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else begin
      staged_q <= staged_d;
    end
  end

  assign read_data_o = staged_q[read_link_i][read_patch_i];

  // Pending version. The staged map is copied with a write of the same cycle
  // already in it.
  ksc_link_map_t [NUM_LINKS-1:0] pend_map_q;
  ksc_rx_timing_t pend_timing_q;
  logic pend_timing_bad_q;
  logic [KSC_ROUND_W-1:0] pend_round_q;
  logic pending_q;
  logic refused_q;

  // Slot scan
  logic scan_busy_q;
  logic [LinkW-1:0] scan_link_q;
  logic [KSC_PATCH_W-1:0] scan_patch_q;
  logic scan_clash_q;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] occupied_q;
  ksc_map_entry_t scan_entry;
  logic [PortW-1:0] scan_port;
  logic scan_port_ok;
  logic scan_last;

  assign scan_entry = pend_map_q[scan_link_q][scan_patch_q];
  assign scan_port  = scan_entry.port[PortW-1:0];

  logic unused_scan;

  assign unused_scan = scan_entry.bitmap;
  assign scan_last   = (scan_link_q == LastLink) && (scan_patch_q == LastPatch);

  if (NUM_PORTS < PortLimit) begin : gen_port_range
    assign scan_port_ok = (scan_entry.port < KSC_PORT_W'(NUM_PORTS));
  end else begin : gen_port_full
    assign scan_port_ok = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_busy_q  <= 1'b0;
      scan_link_q  <= '0;
      scan_patch_q <= '0;
      scan_clash_q <= 1'b0;
      occupied_q   <= '0;
    end else if (commit_we_i) begin
      scan_busy_q  <= 1'b1;
      scan_link_q  <= '0;
      scan_patch_q <= '0;
      scan_clash_q <= 1'b0;
      occupied_q   <= '0;
    end else if (scan_busy_q) begin
      if (scan_entry.enable) begin
        if (!scan_port_ok) begin
          scan_clash_q <= 1'b1;
        end else begin
          if (occupied_q[scan_port][scan_entry.slot]) begin
            scan_clash_q <= 1'b1;
          end
          occupied_q[scan_port][scan_entry.slot] <= 1'b1;
        end
      end
      scan_patch_q <= scan_patch_q + 1'b1;
      if (scan_patch_q == LastPatch) begin
        scan_link_q <= scan_link_q + 1'b1;
      end
      if (scan_last) begin
        scan_busy_q <= 1'b0;
      end
    end
  end

  // Decision
  ksc_rx_version_t version_q;
  logic promoted_q;
  logic settled_q;
  logic [KSC_ROUND_W-1:0] until_switch;
  logic [KSC_ROUND_W-1:0] switch_index;
  logic switch_ahead;
  logic at_switch;
  logic at_settle;
  logic decide;
  logic refuse;
  logic apply;
  logic promote;

  // R must lie 1 to 2^15 - 1 rounds ahead by number when the commit applies
  assign until_switch = pend_round_q - round_i;
  assign switch_ahead = !until_switch[KSC_ROUND_W-1] && (until_switch != '0);
  assign switch_index = round_index_i + until_switch;

  assign at_switch = version_q.new_valid && (round_index_i == version_q.switch_index);
  assign at_settle = version_q.switch_reached &&
      (round_index_i == version_q.switch_index + SettleRounds);

  assign decide = pending_q && !scan_busy_q && (!version_q.new_valid || settled_q);
  assign refuse = decide && (pend_timing_bad_q || scan_clash_q || !switch_ahead);
  assign apply = decide && !refuse;

  // Once the switch has settled the old version is a copy of the new one, so
  // the pick may wrap after 2^15 strobes without harm
  assign promote = apply || (settled_q && !promoted_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_map_q <= '0;
      pend_timing_q <= '0;
      pend_timing_bad_q <= 1'b0;
      pend_round_q <= '0;
      pending_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      if (commit_we_i) begin
        pend_map_q <= staged_d;
        pend_timing_q <= commit_timing_i;
        pend_timing_bad_q <= timing_bad(commit_timing_i);
        pend_round_q <= commit_round_i;
        pending_q <= 1'b1;
        refused_q <= 1'b0;
      end else if (decide) begin
        pending_q <= 1'b0;
        refused_q <= refuse;
      end
    end
  end

  // Active versions
  ksc_link_map_t [NUM_LINKS-1:0] map_old_q;
  ksc_link_map_t [NUM_LINKS-1:0] map_new_q;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_old_q;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      version_q   <= '0;
      promoted_q  <= 1'b0;
      settled_q   <= 1'b0;
      map_old_q   <= '0;
      map_new_q   <= '0;
      slots_old_q <= '0;
      slots_new_q <= '0;
    end else begin
      if (promote) begin
        version_q.old_valid <= version_q.new_valid;
        version_q.timing_old <= version_q.timing_new;
        map_old_q <= map_new_q;
        slots_old_q <= slots_new_q;
        promoted_q <= 1'b1;
      end
      if (apply) begin
        version_q.new_valid <= 1'b1;
        version_q.switch_round <= pend_round_q;
        version_q.switch_index <= switch_index;
        version_q.switch_reached <= 1'b0;
        version_q.timing_new <= pend_timing_q;
        map_new_q <= pend_map_q;
        slots_new_q <= occupied_q;
        promoted_q <= 1'b0;
        settled_q <= 1'b0;
      end else begin
        if (at_switch) begin
          version_q.switch_reached <= 1'b1;
        end
        if (at_settle) begin
          settled_q <= 1'b1;
        end
      end
    end
  end

  assign pending_o = pending_q;
  assign refused_o = refused_q;
  assign active_o = version_q.new_valid;
  assign commit_round_o = pend_round_q;
  assign refuse_o = refuse;
  assign version_o = version_q;
  assign map_old_o = map_old_q;
  assign map_new_o = map_new_q;
  assign slots_old_o = slots_old_q;
  assign slots_new_o = slots_new_q;

  // Assertions
  logic [KSC_ROUND_W-1:0] since_switch;
  logic [KSC_ROUND_W-1:0] before_switch;
  logic old_is_new;

  assign since_switch = round_index_i - version_q.switch_index;
  assign before_switch = version_q.switch_index - round_index_i;
  assign old_is_new = version_q.old_valid && (version_q.timing_old == version_q.timing_new) &&
      (map_old_q == map_new_q) && (slots_old_q == slots_new_q);

  `KSC_ASSERT_KNOWN(ControlKnown, {stage_we_i, commit_we_i})
  `KSC_ASSERT(CommitNotPending, commit_we_i |-> !pending_q)
  `KSC_ASSERT(ScanOnlyWhilePending, scan_busy_q |-> pending_q)
  `KSC_ASSERT(NewTimingLegal, version_q.new_valid |-> !timing_bad(version_q.timing_new))
  `KSC_ASSERT(OldNeedsNew, version_q.old_valid |-> version_q.new_valid)
  `KSC_ASSERT(IndexKnown, version_q.new_valid |-> !$isunknown(round_index_i))
  `KSC_ASSERT(IndexSteps, $stable(round_index_i) || round_index_i == $past(round_index_i) + 1'b1)
  `KSC_ASSERT(SwitchAhead,
              version_q.new_valid && !version_q.switch_reached |-> !before_switch[KSC_ROUND_W-1])
  `KSC_ASSERT(SwitchAppliedAhead, apply |-> switch_index != round_index_i)
  `KSC_ASSERT(ReachedNeedsNew, version_q.switch_reached |-> version_q.new_valid)
  `KSC_ASSERT(ReachedAtOrAfter,
              version_q.switch_reached && !settled_q |-> since_switch <= SettleRounds)
  `KSC_ASSERT(SettledNeedsReached, settled_q |-> version_q.switch_reached)
  `KSC_ASSERT(SettledDecides, pending_q && !scan_busy_q && settled_q |-> decide)
  `KSC_ASSERT(DecidedLeavesNothing, decide && !commit_we_i |=> !pending_q)
  `KSC_ASSERT(SettledCopiesNew, settled_q && promoted_q |-> old_is_new)
  `KSC_COVER(CommitApplied, apply)
  `KSC_COVER(CommitRefusedClash, refuse && scan_clash_q)
  `KSC_COVER(CommitHeld, pending_q && !scan_busy_q && version_q.new_valid && !settled_q)
  `KSC_COVER(SettledLongAfter, settled_q && since_switch[KSC_ROUND_W-1])

endmodule
