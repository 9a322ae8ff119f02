// Receive timebase: counts round strobes and keeps the strobe cycle, the due
// cycle and the round number of the four open rounds. A round's slot is its
// index mod 4, where the index counts strobes and is never written, so a ROUND
// write changes the numbers but never makes two open rounds share a slot. A
// strobe loads the slot of its new index, and strobe_o follows one cycle
// later, when round_o, round_index_o, ts_o and due_o all show that round. round_set_taken_o
// marks the strobe_o of a round whose number came from a ROUND write. The due cycle and
// slot validity are refreshed every cycle from the version of the slot's index,
// so they follow a commit one cycle after it applies.
`include "ksc_assert.svh"

module ksc_rx_timebase
  import ksc_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   round_strobe_i,
    input  logic                                                   round_set_valid_i,
    input  logic            [    KSC_ROUND_W-1:0]                  round_set_i,
    input  ksc_rx_version_t                                        version_i,
    output logic            [    KSC_CYCLE_W-1:0]                  cycle_o,
    output logic            [    KSC_ROUND_W-1:0]                  round_o,
    output logic            [    KSC_ROUND_W-1:0]                  round_index_o,
    output logic                                                   round_valid_o,
    output logic                                                   round_set_pending_o,
    output logic                                                   strobe_o,
    output logic                                                   round_set_taken_o,
    output logic            [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] ts_o,
    output logic            [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due_o,
    output logic            [KSC_OPEN_ROUNDS-1:0]                  slot_valid_o,
    output logic            [KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round_o,
    output logic            [KSC_OPEN_ROUNDS-1:0]                  slot_filled_o
);

  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned RsW = KSC_ROUND_SLOT_W;

  logic [KSC_CYCLE_W-1:0] cycle_q;
  logic [KSC_ROUND_W-1:0] round_q;
  logic [KSC_ROUND_W-1:0] round_next;
  logic [KSC_ROUND_W-1:0] index_q;
  logic [KSC_ROUND_W-1:0] index_next;
  logic round_valid_q;
  logic strobe_q;
  logic set_taken_q;
  logic set_pending_q;
  logic [KSC_ROUND_W-1:0] set_round_q;

  // Cycle counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Round counter. A set written in the cycle of a strobe is kept for the
  // next strobe, and this strobe still follows the earlier rule.
  assign round_next = set_pending_q ? set_round_q : round_q + 1'b1;
  assign index_next = index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '1;
      index_q <= '1;
      round_valid_q <= 1'b0;
      strobe_q <= 1'b0;
      set_taken_q <= 1'b0;
      set_pending_q <= 1'b0;
      set_round_q <= '0;
    end else begin
      strobe_q <= round_strobe_i;
      set_taken_q <= round_strobe_i && set_pending_q;
      if (round_strobe_i) begin
        round_q <= round_next;
        index_q <= index_next;
        round_valid_q <= 1'b1;
      end
      if (round_set_valid_i) begin
        set_pending_q <= 1'b1;
        set_round_q   <= round_set_i;
      end else if (round_strobe_i) begin
        set_pending_q <= 1'b0;
      end
    end
  end

  // Round slots
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] ts_q;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] ts_d;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_round_q;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_round_d;
  logic [Rounds-1:0] filled_q;
  logic [Rounds-1:0] filled_d;
  logic [Rounds-1:0][KSC_CYCLE_W-1:0] due_q;
  logic [Rounds-1:0] slot_valid_q;

  // Due cycle and validity of a slot loaded by this cycle's strobe. They
  // depend on registers only, so the strobe input just picks them.
  logic load_use_new;
  logic [KSC_LATENCY_W-1:0] load_latency;
  logic [KSC_CYCLE_W-1:0] load_due;
  logic load_valid;

  assign load_use_new = ksc_rx_use_new(
      version_i.new_valid, version_i.switch_reached, version_i.switch_index, index_next
  );
  assign load_latency = load_use_new ? version_i.timing_new.latency : version_i.timing_old.latency;
  assign load_due = cycle_q + KSC_CYCLE_W'(load_latency);
  assign load_valid = load_use_new || version_i.old_valid;

  logic [Rounds-1:0][KSC_ROUND_W-1:0] slot_index;

  for (genvar s = 0; s < Rounds; s++) begin : gen_slots
    logic load;
    logic hold_use_new;
    logic [KSC_LATENCY_W-1:0] hold_latency;
    logic [KSC_CYCLE_W-1:0] hold_due;
    logic hold_valid;
    logic [RsW-1:0] slot_back;

    assign load = round_strobe_i && (index_next[RsW-1:0] == RsW'(s));
    assign ts_d[s] = load ? cycle_q : ts_q[s];
    assign slot_round_d[s] = load ? round_next : slot_round_q[s];
    assign filled_d[s] = load || filled_q[s];

    // Index of the slot's round, 0 to 3 strobes back
    assign slot_back = index_q[RsW-1:0] - RsW'(s);
    assign slot_index[s] = index_q - KSC_ROUND_W'(slot_back);

    // Version of the slot's round while it is not loaded
    assign hold_use_new = ksc_rx_use_new(
        version_i.new_valid, version_i.switch_reached, version_i.switch_index, slot_index[s]
    );
    assign hold_latency = hold_use_new ? version_i.timing_new.latency :
        version_i.timing_old.latency;
    assign hold_due = ts_q[s] + KSC_CYCLE_W'(hold_latency);
    assign hold_valid = filled_q[s] && (hold_use_new || version_i.old_valid);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ts_q[s] <= '0;
        slot_round_q[s] <= '0;
        filled_q[s] <= 1'b0;
        due_q[s] <= '0;
        slot_valid_q[s] <= 1'b0;
      end else begin
        ts_q[s] <= ts_d[s];
        slot_round_q[s] <= slot_round_d[s];
        filled_q[s] <= filled_d[s];
        due_q[s] <= load ? load_due : hold_due;
        slot_valid_q[s] <= load ? load_valid : hold_valid;
      end
    end
  end

  assign cycle_o = cycle_q;
  assign round_o = round_q;
  assign round_index_o = index_q;
  assign round_valid_o = round_valid_q;
  assign round_set_pending_o = set_pending_q;
  assign strobe_o = strobe_q;
  assign round_set_taken_o = set_taken_q;
  assign ts_o = ts_q;
  assign due_o = due_q;
  assign slot_valid_o = slot_valid_q;
  assign slot_round_o = slot_round_q;
  assign slot_filled_o = filled_q;

  // Versions are picked by index
  logic unused_version;

  assign unused_version = ^version_i.switch_round;

  // Assertions
  logic [RsW-1:0] current_slot;
  logic current_filled;
  logic [KSC_ROUND_W-1:0] current_slot_round;
  logic [KSC_CYCLE_W-1:0] current_ts;

  assign current_slot = index_q[RsW-1:0];
  assign current_filled = filled_q[current_slot];
  assign current_slot_round = slot_round_q[current_slot];
  assign current_ts = ts_q[current_slot];

  `KSC_ASSERT_KNOWN(StrobeKnown, round_strobe_i)
  `KSC_ASSERT_KNOWN(SetValidKnown, round_set_valid_i)
  `KSC_ASSERT(SetKnown, round_set_valid_i |-> !$isunknown(round_set_i))
  `KSC_ASSERT(StrobeSlotLoaded, strobe_q |-> current_filled && current_slot_round == round_q)
  `KSC_ASSERT(CurrentSlotIndex, slot_index[current_slot] == index_q)
  `KSC_ASSERT(StrobeCycle, strobe_q |-> current_ts == cycle_q - 1'b1)
  `KSC_ASSERT(RoundValidAfterStrobe, strobe_q |-> round_valid_q)
  `KSC_ASSERT(IndexSteps, strobe_q |-> index_q == $past(index_q) + 1'b1)
  `KSC_ASSERT(IndexHeld, !strobe_q |-> $stable(index_q))
  `KSC_ASSERT(FirstStrobeIndexZero, strobe_q && !$past(round_valid_q) |-> index_q == '0)
  `KSC_COVER(SetWithStrobe, round_set_valid_i && round_strobe_i)
  `KSC_COVER(StrobeTakesSet, round_strobe_i && set_pending_q)
  `KSC_ASSERT(SetTakenWithStrobe, round_set_taken_o |-> strobe_o)

endmodule
