// Proof harness of the coder's defect extraction (ksc_tx_coder_extract)
// against its slice of the specification's encoder: slice s of an event word
// of beat b hands on the defects of rank 8s to 8s + 7 in the word (the set
// bits in ascending order), each as stabilizer index 64 b + its bit, and
// each with its gap, the quiet stabilizers since the defect before it in the
// round (since index 0 for the round's first defect, which the restart flag
// marks). The previous defect is carried across slices and words.
//
// Every input is free in every cycle, the pipeline's enable included, so the
// property holds for any order of slices and words. That the feeding stages
// present each word's slices 0 to ceil(p / 8) - 1 once and in order, with
// the restart on the first slice of a round, is what makes the lists whole
// (no defect lost or repeated at a slice or word boundary); those rules are
// proved as assertions on the stages that feed the extraction (coder-size
// and coder-emit).
//
// The harness runs its own copy of the three pipeline stages on the inputs.
// A lane's defect is checked by what the specification says of it, counted
// by bytes: lane j of slice s holds the defect of rank t = 8 s + j, which
// exists when some byte holds rank t (byte y holds ranks base[y] up to
// base[y + 1] - 1, base[y] being the set bits of the bytes below it), and
// then it is the set bit of that byte with t - base[y] set bits below it. Invariants for the
// induction: the rank stage holds the inputs and the byte prefix counts of
// its word (RankMatches), the select stage holds the expected indices
// (PickMatches), and the carried base is the one after our own last defect
// (BaseMatches). SliceExact is the property at the outputs.
`include "ksc_assert.svh"

module ksc_formal_extract
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter int unsigned SIDE_W = 2,
    // The lane whose defect is checked against the specification, or -1 for
    // all eight, so that a check may be split by lane
    parameter int LANE = -1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         init_i,
    input logic                         enable_i,
    input logic                         in_valid_i,
    input logic [       KSC_WORD_W-1:0] in_events_i,
    input logic [      KSC_SLICE_W-1:0] in_slice_i,
    input logic [       KSC_BEAT_W-1:0] in_beat_i,
    input logic                         in_restart_i,
    input logic [           SIDE_W-1:0] in_side_i
);

  localparam int unsigned D = KSC_SLICE_DEFECTS;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic out_valid;
  logic [KSC_WORD_W-1:0] out_events;
  logic [D-1:0][KSC_STAB_W-1:0] out_index;
  logic [D-1:0][KSC_STAB_W-1:0] out_gap;
  logic [D-1:0] out_found;
  logic [KSC_SLICE_COUNT_W-1:0] out_count;
  logic [SIDE_W-1:0] out_side;

  ksc_tx_coder_extract #(
      .SIDE_W(SIDE_W)
  ) u_extract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_i),
      .in_valid_i  (in_valid_i),
      .in_events_i (in_events_i),
      .in_slice_i  (in_slice_i),
      .in_beat_i   (in_beat_i),
      .in_restart_i(in_restart_i),
      .in_side_i   (in_side_i),
      .out_valid_o (out_valid),
      .out_events_o(out_events),
      .out_index_o (out_index),
      .out_gap_o   (out_gap),
      .out_found_o (out_found),
      .out_count_o (out_count),
      .out_side_o  (out_side)
  );

  // ---------------------------------------------------------------------------
  // Reference: the defects of a slice, from the specification's ordering
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   valid;
    logic [KSC_WORD_W-1:0]  events;
    logic [KSC_SLICE_W-1:0] slice;
    logic [KSC_BEAT_W-1:0]  beat;
    logic                   restart;
    logic [SIDE_W-1:0]      side;
  } item_t;

  // The specification's order of the defects, counted by bytes: byte y of
  // a word holds the defects of rank base[y] to base[y] + count[y] - 1, where
  // base[y] counts the set bits of the bytes below it, and within the byte
  // they come in bit order
  typedef logic [KSC_WORD_W/8:0][6:0] bases_t;

  function automatic logic [3:0] byte_ones(input logic [7:0] bits);
    logic [3:0] total;
    total = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      total = total + 4'(bits[i]);
    end
    return total;
  endfunction

  function automatic bases_t bases_of(input logic [KSC_WORD_W-1:0] events);
    bases_t base;
    base[0] = '0;
    for (int unsigned y = 0; y < KSC_WORD_W / 8; y++) begin
      base[y+1] = base[y] + 7'(byte_ones(events[8*y+:8]));
    end
    return base;
  endfunction

  function automatic logic [6:0] ones64(input logic [KSC_WORD_W-1:0] events);
    bases_t base;
    base = bases_of(events);
    return base[KSC_WORD_W/8];
  endfunction

  // Defect j of slice s of a word of beat b has rank t = 8 s + j: it exists
  // when some byte y holds rank t, and then it is the set bit i of byte y
  // with t - base[y] set bits below it in the byte, index 64 b + 8 y + i
  function automatic logic lane_exact(input logic [KSC_WORD_W-1:0] events,
                                      input logic [KSC_SLICE_W-1:0] slice,
                                      input logic [KSC_BEAT_W-1:0] beat, input int unsigned j,
                                      input logic found, input logic [KSC_STAB_W-1:0] index);
    bases_t base;
    logic [6:0] target;
    logic held;
    logic [2:0] y;
    logic [2:0] i;
    logic [7:0] bits;
    target = 7'(D * slice + j);
    base = bases_of(events);
    held = 1'b0;
    for (int unsigned k = 0; k < KSC_WORD_W / 8; k++) begin
      if (base[k] <= target && target < base[k+1]) begin
        held = 1'b1;
      end
    end
    y = index[5:3];
    i = index[2:0];
    bits = events[8*y+:8];
    return (found == held) && (!found || ((index[KSC_STAB_W-1:6] == beat) && bits[i] &&
        (base[y] <= target) && (target < base[y+1]) &&
        (7'(byte_ones(bits & ((8'd1 << i) - 1'b1))) == target - base[y])));
  endfunction

  // Our copy of the pipeline, one item per stage
  item_t in_item;
  item_t rank_q;
  item_t pick_q;
  item_t gap_q;
  // Index after our own last defect of the round
  logic [KSC_STAB_W-1:0] after_q;

  assign in_item = '{
          valid: in_valid_i,
          events: in_events_i,
          slice: in_slice_i,
          beat: in_beat_i,
          restart: in_restart_i,
          side: in_side_i
      };

  // The base of the slice at the select stage: 0 at a restart, else the
  // index after the round's last defect so far. The select stage's indices
  // are the specification's by PickMatches, so the base after the slice is
  // taken from them.
  logic [KSC_STAB_W-1:0] pick_base;
  logic [KSC_STAB_W-1:0] after_d;
  logic [KSC_STAB_W-1:0] gap_base_q;

  assign pick_base = pick_q.restart ? '0 : after_q;

  always_comb begin
    after_d = pick_base;
    for (int unsigned j = 0; j < D; j++) begin
      if (u_extract.pick_found_q[j]) begin
        after_d = u_extract.pick_index_q[j] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
      pick_q <= '0;
      gap_q <= '0;
      after_q <= '0;
      gap_base_q <= '0;
    end else if (enable_i) begin
      rank_q.valid <= in_item.valid;
      if (in_item.valid) begin
        rank_q <= in_item;
      end
      pick_q.valid <= rank_q.valid;
      if (rank_q.valid) begin
        pick_q <= rank_q;
      end
      gap_q.valid <= pick_q.valid;
      if (pick_q.valid) begin
        gap_q <= pick_q;
        after_q <= after_d;
        gap_base_q <= pick_base;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs against the reference, and the stages' invariants
  // ---------------------------------------------------------------------------

  function automatic logic [KSC_SLICE_COUNT_W-1:0] ones(input logic [D-1:0] bits);
    logic [KSC_SLICE_COUNT_W-1:0] total;
    total = '0;
    for (int unsigned j = 0; j < D; j++) begin
      total = total + KSC_SLICE_COUNT_W'(bits[j]);
    end
    return total;
  endfunction

  logic slice_exact;
  logic rank_matches;
  logic pick_matches;
  logic base_matches;

  always_comb begin
    slice_exact = (out_valid == gap_q.valid);
    if (gap_q.valid) begin
      slice_exact = slice_exact && (out_count == ones(out_found)) &&
          (out_events == gap_q.events) && (out_side == gap_q.side);
      for (int unsigned j = 0; j < D; j++) begin
        if ((LANE < 0 || LANE == int'(j)) &&
            !lane_exact(gap_q.events, gap_q.slice, gap_q.beat, j, out_found[j], out_index[j])) begin
          slice_exact = 1'b0;
        end
        if (out_found[j] && (out_gap[j] != out_index[j] -
            ((j == 0) ? gap_base_q : out_index[j-1] + 1'b1))) begin
          slice_exact = 1'b0;
        end
      end
    end
  end

  always_comb begin
    bases_t base;
    rank_matches = (u_extract.rank_valid_q == rank_q.valid);
    if (rank_q.valid) begin
      rank_matches = rank_matches && (u_extract.rank_events_q == rank_q.events) &&
          (u_extract.rank_slice_q == rank_q.slice) && (u_extract.rank_beat_q == rank_q.beat) &&
          (u_extract.rank_restart_q == rank_q.restart) && (u_extract.rank_side_q == rank_q.side);
      base = bases_of(rank_q.events);
      for (int unsigned y = 0; y < KSC_WORD_W / 8; y++) begin
        if (7'(u_extract.rank_base_q[y]) != base[y]) begin
          rank_matches = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick_matches = (u_extract.pick_valid_q == pick_q.valid);
    if (pick_q.valid) begin
      pick_matches = pick_matches && (u_extract.pick_count_q == ones(u_extract.pick_found_q)) &&
          (u_extract.pick_events_q == pick_q.events) &&
          (u_extract.pick_restart_q == pick_q.restart) && (u_extract.pick_side_q == pick_q.side);
      for (int unsigned j = 0; j < D; j++) begin
        if ((LANE < 0 || LANE == int'(j)) &&
            !lane_exact(pick_q.events, pick_q.slice, pick_q.beat, j, u_extract.pick_found_q[j],
                        u_extract.pick_index_q[j])) begin
          pick_matches = 1'b0;
        end
      end
    end
  end

  assign base_matches = (u_extract.next_base_q == after_q) &&
      (u_extract.gap_valid_q == gap_q.valid);

`ifdef FORMAL
  SliceExact :
  assert property (@(posedge clk_i) !rst_ni || slice_exact);
  RankMatches :
  assert property (@(posedge clk_i) !rst_ni || rank_matches);
  PickMatches :
  assert property (@(posedge clk_i) !rst_ni || pick_matches);
  BaseMatches :
  assert property (@(posedge clk_i) !rst_ni || base_matches);
`else
  `KSC_ASSERT(SliceExact, out_valid |-> slice_exact)
  `KSC_ASSERT(OutValidMatches, out_valid == gap_q.valid)
  `KSC_ASSERT(RankMatches, rank_matches)
  `KSC_ASSERT(PickMatches, pick_matches)
  `KSC_ASSERT(BaseMatches, base_matches)
  `KSC_COVER(FullSlice, out_valid && (out_found == '1))
`endif

endmodule
