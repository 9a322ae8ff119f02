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
// The harness runs its own copy of the three pipeline stages on the inputs
// and computes each stage's expected contents from it. Invariants for the
// induction: the rank stage holds the inputs and the byte prefix counts of
// its word (RankMatches), the select stage holds the expected indices
// (PickMatches), and the carried base is the one after our own last defect
// (BaseMatches). SliceExact is the property at the outputs.
`include "ksc_assert.svh"

module ksc_formal_extract
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter int unsigned SIDE_W = 2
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

  // Defect j of the slice is the set bit of rank 8 slice + j
  function automatic logic [D-1:0] ref_found(input logic [KSC_WORD_W-1:0] events,
                                             input logic [KSC_SLICE_W-1:0] slice);
    logic [D-1:0] found;
    logic [6:0] count;
    found = '0;
    count = '0;
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      if (events[b]) begin
        for (int unsigned j = 0; j < D; j++) begin
          if (count == 7'(D * slice + j)) begin
            found[j] = 1'b1;
          end
        end
        count = count + 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic [D-1:0][KSC_STAB_W-1:0] ref_index(
      input logic [KSC_WORD_W-1:0] events, input logic [KSC_SLICE_W-1:0] slice,
      input logic [KSC_BEAT_W-1:0] beat);
    logic [D-1:0][KSC_STAB_W-1:0] index;
    logic [6:0] count;
    count = '0;
    for (int unsigned j = 0; j < D; j++) begin
      index[j] = KSC_STAB_W'(beat) * KSC_STAB_W'(KSC_WORD_W);
    end
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      if (events[b]) begin
        for (int unsigned j = 0; j < D; j++) begin
          if (count == 7'(D * slice + j)) begin
            index[j] = KSC_STAB_W'(beat) * KSC_STAB_W'(KSC_WORD_W) + KSC_STAB_W'(b);
          end
        end
        count = count + 1'b1;
      end
    end
    return index;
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

  logic [D-1:0] pick_found;
  logic [D-1:0][KSC_STAB_W-1:0] pick_index;
  logic [KSC_STAB_W-1:0] pick_base;
  logic [KSC_STAB_W-1:0] after_d;
  logic [D-1:0][KSC_STAB_W-1:0] pick_gap;

  assign pick_found = ref_found(pick_q.events, pick_q.slice);
  assign pick_index = ref_index(pick_q.events, pick_q.slice, pick_q.beat);
  assign pick_base  = pick_q.restart ? '0 : after_q;

  always_comb begin
    after_d = pick_base;
    for (int unsigned j = 0; j < D; j++) begin
      pick_gap[j] = pick_index[j] - ((j == 0) ? pick_base : pick_index[j-1] + 1'b1);
      if (pick_found[j]) begin
        after_d = pick_index[j] + 1'b1;
      end
    end
  end

  logic [D-1:0][KSC_STAB_W-1:0] gap_index_q;
  logic [D-1:0][KSC_STAB_W-1:0] gap_gap_q;
  logic [D-1:0] gap_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
      pick_q <= '0;
      gap_q <= '0;
      after_q <= '0;
      gap_index_q <= '0;
      gap_gap_q <= '0;
      gap_found_q <= '0;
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
        gap_index_q <= pick_index;
        gap_gap_q <= pick_gap;
        gap_found_q <= pick_found;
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
      slice_exact = slice_exact && (out_found == gap_found_q) &&
          (out_count == ones(gap_found_q)) && (out_events == gap_q.events) &&
          (out_side == gap_q.side);
      for (int unsigned j = 0; j < D; j++) begin
        if (gap_found_q[j] && ((out_index[j] != gap_index_q[j]) || (out_gap[j] != gap_gap_q[j])))
        begin
          slice_exact = 1'b0;
        end
      end
    end
  end

  always_comb begin
    logic [KSC_POS_W-1:0] below;
    rank_matches = (u_extract.rank_valid_q == rank_q.valid);
    if (rank_q.valid) begin
      rank_matches = rank_matches && (u_extract.rank_events_q == rank_q.events) &&
          (u_extract.rank_slice_q == rank_q.slice) && (u_extract.rank_beat_q == rank_q.beat) &&
          (u_extract.rank_restart_q == rank_q.restart) && (u_extract.rank_side_q == rank_q.side);
      below = '0;
      for (int unsigned b = 0; b < KSC_WORD_W / 8; b++) begin
        if (u_extract.rank_base_q[b] != below) begin
          rank_matches = 1'b0;
        end
        for (int unsigned i = 0; i < 8; i++) begin
          below = below + KSC_POS_W'(rank_q.events[8*b+i]);
        end
      end
    end
  end

  always_comb begin
    pick_matches = (u_extract.pick_valid_q == pick_q.valid);
    if (pick_q.valid) begin
      pick_matches = pick_matches && (u_extract.pick_found_q == pick_found) &&
          (u_extract.pick_count_q == ones(pick_found)) &&
          (u_extract.pick_events_q == pick_q.events) &&
          (u_extract.pick_restart_q == pick_q.restart) && (u_extract.pick_side_q == pick_q.side);
      for (int unsigned j = 0; j < D; j++) begin
        if (pick_found[j] && (u_extract.pick_index_q[j] != pick_index[j])) begin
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
