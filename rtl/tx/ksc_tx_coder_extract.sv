// Defect extraction, eight per cycle. Every event bit gets its rank (the
// number of set bits below it) from byte counts, and slice s of a word picks
// the bits of rank 8s to 8s + 7. The last stage turns positions into
// stabilizer indices and gaps, carrying the previous defect across slices.
`include "ksc_assert.svh"

module ksc_tx_coder_extract
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         enable_i,
    input  logic                                         in_valid_i,
    input  logic [       KSC_WORD_W-1:0]                 in_events_i,
    input  logic [      KSC_SLICE_W-1:0]                 in_slice_i,
    input  logic [       KSC_BEAT_W-1:0]                 in_beat_i,
    input  logic                                         in_restart_i,
    input  logic [           SIDE_W-1:0]                 in_side_i,
    output logic                                         out_valid_o,
    output logic [       KSC_WORD_W-1:0]                 out_events_o,
    output logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] out_index_o,
    output logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] out_gap_o,
    output logic [KSC_SLICE_DEFECTS-1:0]                 out_found_o,
    output logic [KSC_SLICE_COUNT_W-1:0]                 out_count_o,
    output logic [           SIDE_W-1:0]                 out_side_o
);

  localparam int unsigned Bytes = KSC_WORD_W / 8;

  // ---------------------------------------------------------------------------
  // Rank stage: set bits below each byte
  // ---------------------------------------------------------------------------

  logic [Bytes-1:0][3:0] byte_count;
  logic [Bytes-1:0][KSC_POS_W-1:0] byte_base;
  logic [KSC_POS_W-1:0] pair_01;
  logic [KSC_POS_W-1:0] pair_45;
  logic [KSC_POS_W-1:0] quad_0123;

  always_comb begin
    for (int byte_index = 0; byte_index < Bytes; byte_index++) begin
      byte_count[byte_index] = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        byte_count[byte_index] += 4'(in_events_i[8*byte_index+bit_index]);
      end
    end

    // Exclusive prefix over bytes as a tree
    pair_01 = KSC_POS_W'(byte_count[0]) + KSC_POS_W'(byte_count[1]);
    pair_45 = KSC_POS_W'(byte_count[4]) + KSC_POS_W'(byte_count[5]);
    quad_0123 = pair_01 + KSC_POS_W'(byte_count[2]) + KSC_POS_W'(byte_count[3]);
    byte_base[0] = '0;
    byte_base[1] = KSC_POS_W'(byte_count[0]);
    byte_base[2] = pair_01;
    byte_base[3] = pair_01 + KSC_POS_W'(byte_count[2]);
    byte_base[4] = quad_0123;
    byte_base[5] = quad_0123 + KSC_POS_W'(byte_count[4]);
    byte_base[6] = quad_0123 + pair_45;
    byte_base[7] = quad_0123 + pair_45 + KSC_POS_W'(byte_count[6]);
  end

  logic                                  rank_valid_q;
  logic [ KSC_WORD_W-1:0]                rank_events_q;
  logic [      Bytes-1:0][KSC_POS_W-1:0] rank_base_q;
  logic [KSC_SLICE_W-1:0]                rank_slice_q;
  logic [ KSC_BEAT_W-1:0]                rank_beat_q;
  logic                                  rank_restart_q;
  logic [     SIDE_W-1:0]                rank_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q   <= 1'b0;
      rank_slice_q   <= '0;
      rank_beat_q    <= '0;
      rank_restart_q <= 1'b0;
      rank_side_q    <= '0;
    end else if (enable_i) begin
      rank_valid_q <= in_valid_i;
      if (in_valid_i) begin
        rank_slice_q   <= in_slice_i;
        rank_beat_q    <= in_beat_i;
        rank_restart_q <= in_restart_i;
        rank_side_q    <= in_side_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i && in_valid_i) begin
      rank_events_q <= in_events_i;
      rank_base_q   <= byte_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Select stage: positions of ranks 8s to 8s + 7
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0][KSC_POS_W-1:0] rank;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_WORD_W-1:0] select;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_POS_W-1:0] position;
  logic [KSC_SLICE_DEFECTS-1:0] found;
  logic [KSC_SLICE_COUNT_W-1:0] found_count;

  always_comb begin
    for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
      rank[bit_index] = rank_base_q[bit_index/8];
      for (int below = 8 * (bit_index / 8); below < bit_index; below++) begin
        rank[bit_index] += KSC_POS_W'(rank_events_q[below]);
      end
    end

    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      position[defect] = '0;
      for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
        select[defect][bit_index] = rank_events_q[bit_index] &&
            (rank[bit_index] == {rank_slice_q, KSC_SLICE_W'(defect)});
        position[defect] |= select[defect][bit_index] ? KSC_POS_W'(bit_index) : '0;
      end
      found[defect] = |select[defect];
    end

    found_count = '0;
    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      found_count += KSC_SLICE_COUNT_W'(found[defect]);
    end
  end

  logic                                         pick_valid_q;
  logic [       KSC_WORD_W-1:0]                 pick_events_q;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] pick_index_q;
  logic [KSC_SLICE_DEFECTS-1:0]                 pick_found_q;
  logic [KSC_SLICE_COUNT_W-1:0]                 pick_count_q;
  logic                                         pick_restart_q;
  logic [           SIDE_W-1:0]                 pick_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_found_q   <= '0;
      pick_count_q   <= '0;
      pick_restart_q <= 1'b0;
      pick_side_q    <= '0;
    end else if (enable_i) begin
      pick_valid_q <= rank_valid_q;
      if (rank_valid_q) begin
        pick_found_q   <= found;
        pick_count_q   <= found_count;
        pick_restart_q <= rank_restart_q;
        pick_side_q    <= rank_side_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i && rank_valid_q) begin
      pick_events_q <= rank_events_q;
      for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
        pick_index_q[defect] <= {rank_beat_q, position[defect]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gap stage
  // ---------------------------------------------------------------------------

  logic [KSC_STAB_W-1:0] next_base_q;
  logic [KSC_STAB_W-1:0] next_base_d;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] base;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] gap;

  always_comb begin
    base[0] = pick_restart_q ? '0 : next_base_q;
    for (int defect = 1; defect < KSC_SLICE_DEFECTS; defect++) begin
      base[defect] = pick_index_q[defect-1] + 1'b1;
    end
    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      gap[defect] = pick_index_q[defect] - base[defect];
    end

    next_base_d = base[0];
    for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
      if (pick_found_q[defect]) begin
        next_base_d = pick_index_q[defect] + 1'b1;
      end
    end
  end

  logic                                         gap_valid_q;
  logic [       KSC_WORD_W-1:0]                 gap_events_q;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] gap_index_q;
  logic [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] gap_gap_q;
  logic [KSC_SLICE_DEFECTS-1:0]                 gap_found_q;
  logic [KSC_SLICE_COUNT_W-1:0]                 gap_count_q;
  logic [           SIDE_W-1:0]                 gap_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_base_q <= '0;
      gap_valid_q <= 1'b0;
      gap_found_q <= '0;
      gap_count_q <= '0;
      gap_side_q  <= '0;
    end else if (enable_i) begin
      gap_valid_q <= pick_valid_q;
      if (pick_valid_q) begin
        next_base_q <= next_base_d;
        gap_found_q <= pick_found_q;
        gap_count_q <= pick_count_q;
        gap_side_q  <= pick_side_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i && pick_valid_q) begin
      gap_events_q <= pick_events_q;
      gap_index_q  <= pick_index_q;
      gap_gap_q    <= gap;
    end
  end

  assign out_valid_o  = gap_valid_q;
  assign out_events_o = gap_events_q;
  assign out_index_o  = gap_index_q;
  assign out_gap_o    = gap_gap_q;
  assign out_found_o  = gap_found_q;
  assign out_count_o  = gap_count_q;
  assign out_side_o   = gap_side_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [KSC_SLICE_DEFECTS-1:0] found_low;
  assign found_low = KSC_SLICE_DEFECTS'((1 << pick_count_q) - 1);

  `KSC_ASSERT_KNOWN(ControlKnown, {enable_i, in_valid_i})
  `KSC_ASSERT(FoundInOrder, pick_valid_q |-> pick_found_q == found_low)
  `KSC_ASSERT(IndicesRise,
              pick_valid_q |-> pick_found_q[1] == 1'b0 || pick_index_q[1] > pick_index_q[0])
  `KSC_ASSERT(GapsBounded, gap_valid_q && gap_found_q[0] |-> gap_index_q[0] >= gap_gap_q[0])

endmodule
