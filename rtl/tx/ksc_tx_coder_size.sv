// Coder pass one. Event words are written to the word store as they arrive
// and split into slices of up to eight defects, and the bit counts of RAW,
// SPARSE and RICE k = 2 to 6 are accumulated per slice. After the last slice
// of a round the shortest coding is chosen and the round is handed to pass two.
// Admission is by credit: a word needs a free store entry and a new round a
// free place in the round queue, so nothing after the input stage ever stalls.
`include "ksc_assert.svh"

module ksc_tx_coder_size
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    evt_valid_i,
    output logic                                    evt_ready_o,
    input  ksc_event_beat_t                         evt_i,
    output logic                                    store_we_o,
    output logic             [KSC_STORE_ADDR_W-1:0] store_waddr_o,
    output logic             [     KSC_STORE_W-1:0] store_wdata_o,
    output logic                                    round_valid_o,
    output ksc_coder_round_t                        round_o,
    input  logic                                    free_valid_i,
    input  logic             [      KSC_BEAT_W-1:0] free_words_i
);

  // Round context carried with every slice
  typedef struct packed {
    logic [KSC_PATCH_W-1:0]      patch;
    logic [KSC_ROUND_W-1:0]      round;
    logic [KSC_DIST_W-1:0]       distance;
    ksc_comp_mode_e              comp_mode;
    logic [KSC_TX_TIME_W-1:0]    strobe_time;
    ksc_round_status_e           status;
    logic                        reset;
    logic [KSC_STORE_ADDR_W-1:0] start;
    logic [KSC_BEAT_W-1:0]       words;
    logic [KSC_MAX_BEATS-1:0]    nonempty;
  } context_t;

  typedef struct packed {
    logic     first_slice;
    logic     final_slice;
    context_t round;
  } side_t;

  localparam int unsigned SideWidth = $bits(side_t);

  function automatic logic [KSC_POP_W-1:0] popcount64(input logic [KSC_WORD_W-1:0] word);
    logic [KSC_POP_W-1:0] total;
    total = '0;
    for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
      total += KSC_POP_W'(word[bit_index]);
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  logic                         accept;
  logic                         store_write;
  logic [KSC_STORE_COUNT_W-1:0] used_q;
  logic [KSC_ROUND_COUNT_W-1:0] rounds_q;
  logic                         credit_ok;
  logic                         input_free;

  assign credit_ok = (used_q < KSC_STORE_COUNT_W'(KSC_STORE_WORDS)) &&
                     (!evt_i.first || (rounds_q < KSC_ROUND_COUNT_W'(KSC_ROUND_QUEUE)));
  assign accept = evt_valid_i && evt_ready_o;
  assign store_write = accept && evt_i.has_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      rounds_q <= '0;
    end else begin
      used_q <= used_q + KSC_STORE_COUNT_W'(store_write) -
                (free_valid_i ? KSC_STORE_COUNT_W'(free_words_i) : '0);
      rounds_q <= rounds_q + KSC_ROUND_COUNT_W'(accept && evt_i.first) -
                  KSC_ROUND_COUNT_W'(free_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage: one slice per cycle
  // ---------------------------------------------------------------------------

  logic                            in_valid_q;
  logic     [      KSC_WORD_W-1:0] in_events_q;
  logic     [     KSC_SLICE_W-1:0] in_slice_q;
  logic     [       KSC_POP_W-1:0] in_left_q;
  logic                            in_last_slice_q;
  logic     [      KSC_BEAT_W-1:0] in_beat_q;
  logic                            in_first_q;
  logic                            in_last_q;
  context_t                        ctx_q;
  context_t                        ctx_d;
  logic     [KSC_STORE_ADDR_W-1:0] wptr_q;
  logic     [       KSC_POP_W-1:0] evt_pop;
  logic     [       KSC_POP_W-1:0] left_next;

  assign input_free = !in_valid_q || in_last_slice_q;
  assign evt_ready_o = credit_ok && input_free;
  assign evt_pop = popcount64(evt_i.events);
  assign left_next = in_left_q - KSC_POP_W'(KSC_SLICE_DEFECTS);

  always_comb begin
    ctx_d = ctx_q;
    if (evt_i.first) begin
      ctx_d.patch       = evt_i.patch;
      ctx_d.round       = evt_i.round;
      ctx_d.distance    = evt_i.distance;
      ctx_d.comp_mode   = evt_i.comp_mode;
      ctx_d.strobe_time = evt_i.strobe_time;
      ctx_d.start       = wptr_q;
      ctx_d.words       = '0;
      ctx_d.nonempty    = '0;
    end
    ctx_d.status = evt_i.status;
    ctx_d.reset  = evt_i.reset;
    if (evt_i.has_events) begin
      ctx_d.words = ctx_d.words + 1'b1;
      ctx_d.nonempty[evt_i.beat] = (evt_pop != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q      <= 1'b0;
      in_slice_q      <= '0;
      in_left_q       <= '0;
      in_last_slice_q <= 1'b0;
      in_beat_q       <= '0;
      in_first_q      <= 1'b0;
      in_last_q       <= 1'b0;
      ctx_q           <= '0;
      wptr_q          <= '0;
    end else begin
      if (accept) begin
        in_valid_q      <= 1'b1;
        in_slice_q      <= '0;
        in_left_q       <= evt_pop;
        in_last_slice_q <= evt_pop <= KSC_POP_W'(KSC_SLICE_DEFECTS);
        in_beat_q       <= evt_i.beat;
        in_first_q      <= evt_i.first;
        in_last_q       <= evt_i.last;
        ctx_q           <= ctx_d;
      end else if (in_valid_q && !in_last_slice_q) begin
        in_slice_q      <= in_slice_q + 1'b1;
        in_left_q       <= left_next;
        in_last_slice_q <= left_next <= KSC_POP_W'(KSC_SLICE_DEFECTS);
        in_first_q      <= 1'b0;
      end else begin
        in_valid_q <= 1'b0;
      end
      if (store_write) begin
        wptr_q <= wptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_events_q <= evt_i.events;
    end
  end

  assign store_we_o    = store_write;
  assign store_waddr_o = wptr_q;
  assign store_wdata_o = {evt_pop, evt_i.events};

  // ---------------------------------------------------------------------------
  // Extraction
  // ---------------------------------------------------------------------------

  side_t                                         in_side;
  logic                                          ext_valid;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] ext_gap;
  logic  [KSC_SLICE_DEFECTS-1:0]                 ext_found;
  logic  [KSC_SLICE_COUNT_W-1:0]                 ext_count;
  side_t                                         ext_side;
  logic  [       KSC_WORD_W-1:0]                 unused_events;
  logic  [KSC_SLICE_DEFECTS-1:0][KSC_STAB_W-1:0] unused_index;

  assign in_side.first_slice = in_first_q;
  assign in_side.final_slice = in_last_q && in_last_slice_q;
  assign in_side.round       = ctx_q;

  ksc_tx_coder_extract #(
      .SIDE_W(SideWidth)
  ) u_extract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (1'b1),
      .in_valid_i  (in_valid_q),
      .in_events_i (in_events_q),
      .in_slice_i  (in_slice_q),
      .in_beat_i   (in_beat_q),
      .in_restart_i(in_first_q),
      .in_side_i   (in_side),
      .out_valid_o (ext_valid),
      .out_events_o(unused_events),
      .out_index_o (unused_index),
      .out_gap_o   (ext_gap),
      .out_found_o (ext_found),
      .out_count_o (ext_count),
      .out_side_o  (ext_side)
  );

  // ---------------------------------------------------------------------------
  // Bit counts
  // ---------------------------------------------------------------------------

  logic [KSC_SIZE_BITS_W-1:0] sparse_add;
  logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] rice_add;
  logic [KSC_SIZE_BITS_W-1:0] sparse_bits_q;
  logic [KSC_SIZE_BITS_W-1:0] sparse_bits_d;
  logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] rice_bits_q;
  logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] rice_bits_d;
  logic [3:0] index_width;

  assign index_width = ksc_index_width(ext_side.round.distance);

  always_comb begin
    sparse_add = KSC_SIZE_BITS_W'(ext_count) * KSC_SIZE_BITS_W'(index_width);
    for (int rice = 0; rice < KSC_RICE_CODINGS; rice++) begin
      rice_add[rice] = KSC_SIZE_BITS_W'(ext_count) * KSC_SIZE_BITS_W'(KSC_RICE_K_MIN + rice + 1);
      for (int defect = 0; defect < KSC_SLICE_DEFECTS; defect++) begin
        if (ext_found[defect]) begin
          rice_add[rice] += KSC_SIZE_BITS_W'(ext_gap[defect] >> (KSC_RICE_K_MIN + rice));
        end
      end
    end

    sparse_bits_d = (ext_side.first_slice ? '0 : sparse_bits_q) + sparse_add;
    for (int rice = 0; rice < KSC_RICE_CODINGS; rice++) begin
      rice_bits_d[rice] = (ext_side.first_slice ? '0 : rice_bits_q[rice]) + rice_add[rice];
    end
  end

  logic                                                 total_valid_q;
  context_t                                             total_round_q;
  logic     [ KSC_SIZE_BITS_W-1:0]                      total_sparse_q;
  logic     [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] total_rice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sparse_bits_q  <= '0;
      rice_bits_q    <= '0;
      total_valid_q  <= 1'b0;
      total_round_q  <= '0;
      total_sparse_q <= '0;
      total_rice_q   <= '0;
    end else begin
      total_valid_q <= ext_valid && ext_side.final_slice;
      if (ext_valid) begin
        sparse_bits_q <= sparse_bits_d;
        rice_bits_q   <= rice_bits_d;
      end
      if (ext_valid && ext_side.final_slice) begin
        total_round_q  <= ext_side.round;
        total_sparse_q <= sparse_bits_d;
        total_rice_q   <= rice_bits_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bytes and the best Rice parameter
  // ---------------------------------------------------------------------------

  function automatic logic [KSC_SIZE_BYTES_W-1:0] bytes_of(input logic [KSC_SIZE_BITS_W-1:0] bits);
    return bits[KSC_SIZE_BITS_W-1:3] + KSC_SIZE_BYTES_W'(|bits[2:0]);
  endfunction

  logic [KSC_SIZE_BYTES_W-1:0] rice_best_bytes;
  logic [                 2:0] rice_best_coding;

  // Ties keep the smaller k
  always_comb begin
    rice_best_bytes  = bytes_of(total_rice_q[0]);
    rice_best_coding = 3'(KSC_RICE_K_MIN);
    for (int rice = 1; rice < KSC_RICE_CODINGS; rice++) begin
      if (bytes_of(total_rice_q[rice]) < rice_best_bytes) begin
        rice_best_bytes  = bytes_of(total_rice_q[rice]);
        rice_best_coding = 3'(KSC_RICE_K_MIN + rice);
      end
    end
  end

  logic                            pick_valid_q;
  context_t                        pick_round_q;
  logic     [KSC_SIZE_BYTES_W-1:0] pick_sparse_q;
  logic     [KSC_SIZE_BYTES_W-1:0] pick_rice_q;
  logic     [                 2:0] pick_rice_coding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q       <= 1'b0;
      pick_round_q       <= '0;
      pick_sparse_q      <= '0;
      pick_rice_q        <= '0;
      pick_rice_coding_q <= '0;
    end else begin
      pick_valid_q <= total_valid_q;
      if (total_valid_q) begin
        pick_round_q       <= total_round_q;
        pick_sparse_q      <= bytes_of(total_sparse_q);
        pick_rice_q        <= rice_best_bytes;
        pick_rice_coding_q <= rice_best_coding;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Choice and hand-over to pass two
  // ---------------------------------------------------------------------------

  logic [KSC_SIZE_BYTES_W-1:0] raw_bytes;
  logic                        raw_not_longer_sparse;
  logic                        raw_not_longer_rice;
  logic                        sparse_not_longer_rice;
  logic [                 2:0] coding;
  logic [KSC_SIZE_BYTES_W-1:0] length;
  logic [   KSC_MAX_BEATS-1:0] all_words;

  assign raw_bytes = KSC_SIZE_BYTES_W'(ksc_raw_bytes(pick_round_q.distance));
  assign raw_not_longer_sparse = raw_bytes <= pick_sparse_q;
  assign raw_not_longer_rice = raw_bytes <= pick_rice_q;
  assign sparse_not_longer_rice = pick_sparse_q <= pick_rice_q;
  assign all_words = KSC_MAX_BEATS'((1 << pick_round_q.words) - 1);

  always_comb begin
    coding = CODING_RAW;
    unique case (pick_round_q.comp_mode)
      COMP_AUTO: begin
        if (raw_not_longer_sparse && raw_not_longer_rice) begin
          coding = CODING_RAW;
        end else if (sparse_not_longer_rice) begin
          coding = CODING_SPARSE;
        end else begin
          coding = pick_rice_coding_q;
        end
      end
      COMP_RAW: coding = CODING_RAW;
      COMP_SPARSE: coding = (pick_sparse_q <= raw_bytes) ? CODING_SPARSE : CODING_RAW;
      COMP_RICE: coding = (pick_rice_q <= raw_bytes) ? pick_rice_coding_q : CODING_RAW;
      default: coding = CODING_RAW;
    endcase

    unique case (coding)
      CODING_RAW: length = raw_bytes;
      CODING_SPARSE: length = pick_sparse_q;
      default: length = pick_rice_q;
    endcase

    round_o = '0;
    round_o.desc.patch = pick_round_q.patch;
    round_o.desc.distance = pick_round_q.distance;
    round_o.desc.round = pick_round_q.round;
    round_o.desc.strobe_time = pick_round_q.strobe_time;
    round_o.start = pick_round_q.start;
    round_o.words = pick_round_q.words;
    unique case (pick_round_q.status)
      ROUND_OK: begin
        round_o.desc.kind   = SEG_DATA;
        round_o.desc.coding = coding;
        round_o.desc.reset  = pick_round_q.reset;
        round_o.desc.length = KSC_LEN_W'(length);
        if (coding == CODING_RAW) begin
          round_o.read_mask = all_words;
        end else begin
          round_o.read_mask = pick_round_q.nonempty & all_words;
        end
      end
      ROUND_READOUT: begin
        round_o.desc.kind   = SEG_ERASURE;
        round_o.desc.coding = ERASE_CAUSE_READOUT;
      end
      ROUND_INCOMPLETE: begin
        round_o.desc.kind   = SEG_ERASURE;
        round_o.desc.coding = ERASE_CAUSE_INCOMPLETE;
      end
      default: begin
        round_o.desc.kind   = SEG_ERASURE;
        round_o.desc.coding = ERASE_CAUSE_HISTORY;
      end
    endcase
  end

  assign round_valid_o = pick_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `KSC_ASSERT_KNOWN(ControlKnown, {evt_valid_i, free_valid_i})
  `KSC_ASSERT(EventKnown, evt_valid_i |-> !$isunknown(evt_i))
  `KSC_ASSERT(UsedInRange, used_q <= KSC_STORE_COUNT_W'(KSC_STORE_WORDS))
  `KSC_ASSERT(RoundsInRange, rounds_q <= KSC_ROUND_COUNT_W'(KSC_ROUND_QUEUE))
  `KSC_ASSERT(FreeCovered,
              free_valid_i |-> rounds_q != '0 && used_q >= KSC_STORE_COUNT_W'(free_words_i))
  `KSC_ASSERT(DataRoundWhole,
              round_valid_o && pick_round_q.status == ROUND_OK |-> pick_round_q.words == ksc_beats(
              pick_round_q.distance))
  `KSC_ASSERT(LengthInLimit, round_valid_o |-> length <= KSC_SIZE_BYTES_W'(KSC_MAX_PAYLOAD))
  `KSC_ASSERT(WordInRound, accept && evt_i.has_events |-> evt_i.beat < KSC_BEAT_W'(KSC_MAX_BEATS))

endmodule
