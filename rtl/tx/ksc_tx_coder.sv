// Defect coder. Pass one sizes all seven codings of a round and PAIR while its
// event words go into a 32-word store, with the previous round's words and the
// repeat mask in two rings addressed like it, and pass two reads the words
// back and emits the chosen coding as payload words. Rounds move between the
// passes through a queue of descriptors, so pass two of one round overlaps
// pass one of the next ones. Payload words wait in a gate until their
// segment's last word is in, so every segment leaves on consecutive cycles
// while the framer is ready.
`include "ksc_assert.svh"

module ksc_tx_coder
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     evt_valid_i,
    output logic                                     evt_ready_o,
    input  ksc_event_beat_t                          evt_i,
    input  logic               [KSC_MAX_PATCHES-1:0] pair_allowed_i,
    output logic                                     decision_valid_o,
    output ksc_pair_decision_t                       decision_o,
    output logic                                     seg_valid_o,
    input  logic                                     seg_ready_i,
    output ksc_tx_payload_t                          seg_o
);

  localparam int unsigned RoundPtrW = $clog2(KSC_ROUND_QUEUE);
  localparam int unsigned SliceQueueDepth = 4;
  localparam int unsigned SlicePtrW = $clog2(SliceQueueDepth);
  localparam int unsigned SliceCountW = $clog2(SliceQueueDepth + 1);
  // Room for the longest segment, so a full gate always holds a whole one
  localparam int unsigned GateDepth = (KSC_MAX_PAYLOAD + KSC_BYTES_PER_WORD - 1) /
      KSC_BYTES_PER_WORD;
  localparam int unsigned GatePtrW = $clog2(GateDepth);
  localparam int unsigned GateCountW = $clog2(GateDepth + 1);
  localparam logic [GatePtrW-1:0] GateLast = GatePtrW'(GateDepth - 1);

  logic                                                              store_we;
  logic             [KSC_STORE_ADDR_W-1:0]                           store_waddr;
  logic             [     KSC_STORE_W-1:0]                           store_wdata;
  logic                                                              store_re;
  logic             [      KSC_WORD_W-1:0]                           prev_wdata;
  logic             [      KSC_WORD_W-1:0]                           prev_rdata;
  logic             [  KSC_MASK_BANKS-1:0]                           mask_we;
  logic             [  KSC_MASK_BANKS-1:0][KSC_MASK_BANK_ADDR_W-1:0] mask_waddr;
  logic             [  KSC_MASK_BANKS-1:0][          KSC_WORD_W-1:0] mask_wdata;
  logic             [  KSC_MASK_BANKS-1:0][          KSC_WORD_W-1:0] mask_bank_rdata;
  logic                                                              mask_re;
  logic             [KSC_STORE_ADDR_W-1:0]                           mask_raddr;
  logic             [      KSC_WORD_W-1:0]                           mask_rdata;
  logic                                                              mask_bank_q;
  logic             [KSC_STORE_ADDR_W-1:0]                           store_raddr;
  logic             [     KSC_STORE_W-1:0]                           store_rdata;
  logic                                                              sized_valid;
  ksc_coder_round_t                                                  sized_round;
  logic                                                              sized_ready;
  logic                                                              round_valid;
  logic                                                              round_ready;
  ksc_coder_round_t                                                  round;
  logic                                                              free_valid;
  logic             [      KSC_BEAT_W-1:0]                           free_words;
  logic                                                              slice_valid;
  logic                                                              slice_ready;
  ksc_coder_slice_t                                                  slice;
  logic                                                              pack_valid;
  logic                                                              pack_ready;
  ksc_coder_slice_t                                                  pack_slice;
  logic                                                              word_valid;
  logic                                                              word_ready;
  ksc_tx_payload_t                                                   word;

  // Pass one
  ksc_tx_coder_size u_size (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (evt_valid_i),
      .evt_ready_o     (evt_ready_o),
      .evt_i           (evt_i),
      .store_we_o      (store_we),
      .store_waddr_o   (store_waddr),
      .store_wdata_o   (store_wdata),
      .round_valid_o   (sized_valid),
      .round_o         (sized_round),
      .free_valid_i    (free_valid),
      .free_words_i    (free_words),
      .prev_wdata_o    (prev_wdata),
      .mask_we_o       (mask_we),
      .mask_waddr_o    (mask_waddr),
      .mask_wdata_o    (mask_wdata),
      .pair_allowed_i  (pair_allowed_i),
      .decision_valid_o(decision_valid_o),
      .decision_o      (decision_o)
  );

  // Word store
  ksc_ram_1r1w #(
      .DEPTH(KSC_STORE_WORDS),
      .WIDTH(KSC_STORE_W)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  // Previous round's events, beside the store
  ksc_ram_1r1w #(
      .DEPTH(KSC_STORE_WORDS),
      .WIDTH(KSC_WORD_W)
  ) u_prev (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(prev_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(prev_rdata)
  );

  // Repeat mask ring, even and odd ring addresses
  for (genvar bank = 0; bank < KSC_MASK_BANKS; bank++) begin : gen_mask_bank
    ksc_ram_1r1w #(
        .DEPTH(KSC_MASK_BANK_WORDS),
        .WIDTH(KSC_WORD_W)
    ) u_mask (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (mask_we[bank]),
        .waddr_i(mask_waddr[bank]),
        .wdata_i(mask_wdata[bank]),
        .re_i   (mask_re && mask_raddr[0] == 1'(bank)),
        .raddr_i(mask_raddr[KSC_STORE_ADDR_W-1:1]),
        .rdata_o(mask_bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_bank_q <= 1'b0;
    end else if (mask_re) begin
      mask_bank_q <= mask_raddr[0];
    end
  end

  assign mask_rdata = mask_bank_rdata[mask_bank_q];

  // Sized rounds; the credit in pass one keeps this queue from filling. An
  // empty queue passes a round on in the cycle it is sized.
  ksc_coder_round_t                         rounds_q       [KSC_ROUND_QUEUE];
  logic             [        RoundPtrW-1:0] rounds_wptr_q;
  logic             [        RoundPtrW-1:0] rounds_rptr_q;
  logic             [KSC_ROUND_COUNT_W-1:0] rounds_count_q;
  logic                                     rounds_empty;
  logic                                     rounds_pop;

  assign rounds_empty = rounds_count_q == '0;
  assign sized_ready = rounds_count_q < KSC_ROUND_COUNT_W'(KSC_ROUND_QUEUE);
  assign round_valid = !rounds_empty || sized_valid;
  assign round = rounds_empty ? sized_round : rounds_q[rounds_rptr_q];
  assign rounds_pop = round_valid && round_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_wptr_q  <= '0;
      rounds_rptr_q  <= '0;
      rounds_count_q <= '0;
    end else begin
      rounds_wptr_q <= rounds_wptr_q + RoundPtrW'(sized_valid);
      rounds_rptr_q <= rounds_rptr_q + RoundPtrW'(rounds_pop);
      rounds_count_q <= rounds_count_q + KSC_ROUND_COUNT_W'(sized_valid) -
                        KSC_ROUND_COUNT_W'(rounds_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sized_valid) begin
      rounds_q[rounds_wptr_q] <= sized_round;
    end
  end

  // Pass two
  ksc_tx_coder_emit u_emit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .round_valid_i(round_valid),
      .round_ready_o(round_ready),
      .round_i      (round),
      .store_re_o   (store_re),
      .store_raddr_o(store_raddr),
      .store_rdata_i(store_rdata),
      .prev_rdata_i (prev_rdata),
      .mask_re_o    (mask_re),
      .mask_raddr_o (mask_raddr),
      .mask_rdata_i (mask_rdata),
      .slice_valid_o(slice_valid),
      .slice_ready_i(slice_ready),
      .slice_o      (slice),
      .free_valid_o (free_valid),
      .free_words_o (free_words)
  );

  // Slice queue with fall-through. Its ready is registered, so the packer's
  // append logic stays out of pass two's stall path.
  ksc_coder_slice_t                   slices_q       [SliceQueueDepth];
  logic             [  SlicePtrW-1:0] slices_wptr_q;
  logic             [  SlicePtrW-1:0] slices_rptr_q;
  logic             [SliceCountW-1:0] slices_count_q;
  logic             [SliceCountW-1:0] slices_count_d;
  logic                               slices_full_q;
  logic                               slices_empty;
  logic                               slices_push;
  logic                               slices_pop;

  assign slices_empty = slices_count_q == '0;
  assign slice_ready = !slices_full_q;
  assign slices_push = slice_valid && slice_ready;
  assign pack_valid = !slices_empty || slices_push;
  assign pack_slice = slices_empty ? slice : slices_q[slices_rptr_q];
  assign slices_pop = pack_valid && pack_ready;
  assign slices_count_d = slices_count_q + SliceCountW'(slices_push) - SliceCountW'(slices_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slices_wptr_q  <= '0;
      slices_rptr_q  <= '0;
      slices_count_q <= '0;
      slices_full_q  <= 1'b0;
    end else begin
      slices_wptr_q  <= slices_wptr_q + SlicePtrW'(slices_push);
      slices_rptr_q  <= slices_rptr_q + SlicePtrW'(slices_pop);
      slices_count_q <= slices_count_d;
      slices_full_q  <= slices_count_d == SliceCountW'(SliceQueueDepth);
    end
  end

  always_ff @(posedge clk_i) begin
    if (slices_push) begin
      slices_q[slices_wptr_q] <= slice;
    end
  end

  ksc_tx_coder_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_valid_i(pack_valid),
      .slice_ready_o(pack_ready),
      .slice_i      (pack_slice),
      .word_valid_o (word_valid),
      .word_ready_i (word_ready),
      .word_o       (word)
  );

  // ---------------------------------------------------------------------------
  // Segment gate
  // ---------------------------------------------------------------------------

  ksc_tx_payload_t                  gate_q       [GateDepth];
  logic            [  GatePtrW-1:0] gate_wptr_q;
  logic            [  GatePtrW-1:0] gate_rptr_q;
  logic            [GateCountW-1:0] gate_count_q;
  logic            [GateCountW-1:0] gate_count_d;
  logic            [GateCountW-1:0] gate_ends_q;
  logic                             gate_full_q;
  logic                             gate_empty;
  logic                             gate_push;
  logic                             gate_pop;
  logic                             gate_open;

  assign gate_empty = gate_count_q == '0;
  assign word_ready = !gate_full_q;
  assign gate_push = word_valid && word_ready;

  // The head segment is whole once any last word is stored or arriving. An
  // empty gate passes a one-word segment straight through.
  assign gate_open = gate_ends_q != '0 || (gate_push && word.last);
  assign seg_valid_o = gate_open && (!gate_empty || gate_push);
  assign seg_o = gate_empty ? word : gate_q[gate_rptr_q];
  assign gate_pop = seg_valid_o && seg_ready_i;
  assign gate_count_d = gate_count_q + GateCountW'(gate_push) - GateCountW'(gate_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_wptr_q  <= '0;
      gate_rptr_q  <= '0;
      gate_count_q <= '0;
      gate_ends_q  <= '0;
      gate_full_q  <= 1'b0;
    end else begin
      if (gate_push) begin
        gate_wptr_q <= (gate_wptr_q == GateLast) ? '0 : gate_wptr_q + 1'b1;
      end
      if (gate_pop) begin
        gate_rptr_q <= (gate_rptr_q == GateLast) ? '0 : gate_rptr_q + 1'b1;
      end
      gate_count_q <= gate_count_d;
      gate_ends_q  <= gate_ends_q + GateCountW'(gate_push && word.last) -
                      GateCountW'(gate_pop && seg_o.last);
      gate_full_q <= gate_count_d == GateCountW'(GateDepth);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gate_push) begin
      gate_q[gate_wptr_q] <= word;
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(HandshakesKnown, {evt_valid_i, evt_ready_o, seg_valid_o, seg_ready_i})
  `KSC_ASSERT(EventHeld, evt_valid_i && !evt_ready_o |=> evt_valid_i && $stable(evt_i))
  `KSC_ASSERT(SegmentHeld, seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(seg_o))
  `KSC_ASSERT(SegmentKnown, seg_valid_o |-> !$isunknown(seg_o))
  `KSC_ASSERT(SizedRoundTaken, sized_valid |-> sized_ready)
  logic word_bytes_ok;
  assign word_bytes_ok = seg_o.last ? (seg_o.bytes <= 4'(KSC_BYTES_PER_WORD)) :
                                      (seg_o.bytes == 4'(KSC_BYTES_PER_WORD));

  `KSC_ASSERT(WordBytes, seg_valid_o |-> word_bytes_ok)

  // Gate bounds, and a started segment never leaves a gap
  logic out_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
    end else if (gate_pop) begin
      out_open_q <= !seg_o.last;
    end
  end

  `KSC_ASSERT(RoundsBound, rounds_count_q <= KSC_ROUND_COUNT_W'(KSC_ROUND_QUEUE))
  `KSC_ASSERT(SlicesBound, slices_count_q <= SliceCountW'(SliceQueueDepth))
  `KSC_ASSERT(GateBound, gate_count_q <= GateCountW'(GateDepth))
  `KSC_ASSERT(GateEndsStored, gate_ends_q <= gate_count_q)
  `KSC_ASSERT(GateFullHasEnd, gate_full_q |-> gate_ends_q != '0)
  `KSC_ASSERT(SegmentContiguous, out_open_q |-> seg_valid_o)

  // Pass two reads a ring slot only after pass one wrote it for the round it
  // belongs to, and before that round frees it
`ifndef SYNTHESIS
  logic [KSC_STORE_WORDS-1:0] word_written_q;
  logic [KSC_STORE_WORDS-1:0] mask_written_q;
  logic [KSC_STORE_WORDS-1:0] freed;
  logic [KSC_STORE_WORDS-1:0] mask_set;

  always_comb begin
    freed = '0;
    if (round_valid && round_ready) begin
      for (int offset = 0; offset < KSC_MAX_BEATS; offset++) begin
        if (KSC_BEAT_W'(offset) < round.words) begin
          freed[round.start+KSC_STORE_ADDR_W'(offset)] = 1'b1;
        end
      end
    end
    mask_set = '0;
    for (int bank = 0; bank < KSC_MASK_BANKS; bank++) begin
      if (mask_we[bank]) begin
        mask_set[{mask_waddr[bank], 1'(bank)}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_written_q <= '0;
      mask_written_q <= '0;
    end else begin
      word_written_q <= (word_written_q & ~freed) |
          (store_we ? (KSC_STORE_WORDS'(1) << store_waddr) : '0);
      mask_written_q <= (mask_written_q & ~freed) | mask_set;
    end
  end

  `KSC_ASSERT(WordReadAfterWrite, store_re |-> word_written_q[store_raddr])
  `KSC_ASSERT(MaskReadAfterWrite, mask_re |-> mask_written_q[mask_raddr])
  `KSC_ASSERT(WordWriteFree, store_we |-> !word_written_q[store_waddr])
`endif
  `KSC_COVER(PairRound, round_valid && round_ready && round.pair)

endmodule
