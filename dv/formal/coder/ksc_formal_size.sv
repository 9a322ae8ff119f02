// Proof harness of the coder's pass one up to the round totals, PAIR's included
`include "ksc_assert.svh"

module ksc_formal_size
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    // Totals checked: 0 all, 1 those of the independent codings, 2 PAIR's
    parameter int unsigned TOTALS = 0
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_i,
    input logic                            evt_valid_i,
    input logic           [KSC_WORD_W-1:0] events_i,
    input logic           [KSC_WORD_W-1:0] prev_events_i,
    input ksc_comp_mode_e                  comp_mode_i,
    input logic                            free_valid_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // ---------------------------------------------------------------------------
  // Pass one under the ingest's rules
  // ---------------------------------------------------------------------------

  ksc_event_beat_t evt;
  logic evt_ready;
  logic free_valid;
  logic round_valid;
  ksc_coder_round_t round;
  logic unused_we;
  logic [KSC_STORE_ADDR_W-1:0] unused_waddr;
  logic [KSC_STORE_W-1:0] unused_wdata;

  always_comb begin
    evt = '0;
    evt.events = events_i & EventMask;
    evt.prev_events = prev_events_i & EventMask;
    evt.distance = DIST_CODE;
    evt.comp_mode = comp_mode_i;
    evt.first = 1'b1;
    evt.last = 1'b1;
    evt.has_events = 1'b1;
    evt.status = ROUND_OK;
  end

  // Pass two frees one word and one round place per sized round
  assign free_valid = free_valid_i && (u_size.rounds_q != '0) && (u_size.used_q != '0);

  logic [KSC_WORD_W-1:0] unused_prev;
  logic [KSC_MASK_BANKS-1:0] unused_mask_we;
  logic [KSC_MASK_BANKS-1:0][KSC_MASK_BANK_ADDR_W-1:0] unused_mask_waddr;
  logic [KSC_MASK_BANKS-1:0][KSC_WORD_W-1:0] unused_mask_wdata;
  logic unused_decision_valid;
  ksc_pair_decision_t unused_decision;

  // The totals do not depend on whether the round may pair, so pair-allowed
  // is held low
  ksc_tx_coder_size u_size (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (evt_valid_i),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .store_we_o      (unused_we),
      .store_waddr_o   (unused_waddr),
      .store_wdata_o   (unused_wdata),
      .round_valid_o   (round_valid),
      .round_o         (round),
      .free_valid_i    (free_valid),
      .free_words_i    (KSC_BEAT_W'(1)),
      .prev_wdata_o    (unused_prev),
      .mask_we_o       (unused_mask_we),
      .mask_waddr_o    (unused_mask_waddr),
      .mask_wdata_o    (unused_mask_wdata),
      .pair_allowed_i  ('0),
      .decision_valid_o(unused_decision_valid),
      .decision_o      (unused_decision)
  );

  // ---------------------------------------------------------------------------
  // Our queue of accepted rounds, and the specification's sizes of its head
  // ---------------------------------------------------------------------------

  logic [Depth-1:0][KSC_WORD_W-1:0] queue_q;
  logic [Depth-1:0][KSC_WORD_W-1:0] queue_prev_q;
  logic [PtrW-1:0] wptr_q;
  logic [PtrW-1:0] rptr_q;
  logic [CountW-1:0] count_q;
  logic accept;
  logic total_valid;

  assign accept = evt_valid_i && evt_ready;
  assign total_valid = u_size.total_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      wptr_q  <= wptr_q + PtrW'(accept);
      rptr_q  <= rptr_q + PtrW'(total_valid);
      count_q <= count_q + CountW'(accept) - CountW'(total_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      queue_q[wptr_q]      <= evt.events;
      queue_prev_q[wptr_q] <= evt.prev_events;
    end
  end

  function automatic logic [KSC_POP_W-1:0] ones(input logic [KSC_WORD_W-1:0] word);
    logic [KSC_POP_W-1:0] total;
    total = '0;
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      total = total + KSC_POP_W'(word[b]);
    end
    return total;
  endfunction

  logic [KSC_WORD_W-1:0] head_events;
  logic [KSC_WORD_W-1:0] head_prev;
  logic [KSC_NUM_CODINGS-1:0][11:0] spec_bits;
  logic [KSC_NUM_CODINGS-1:0][11:0] spec_new_bits;
  logic [KSC_NUM_CODINGS-1:0][11:0] unused_bytes;
  logic [KSC_NUM_CODINGS-1:0][11:0] unused_new_bytes;
  logic [2:0] unused_coding;
  logic [2:0] unused_new_coding;
  logic [KSC_LEN_W-1:0] unused_length;
  logic [KSC_LEN_W-1:0] unused_new_length;
  logic [KSC_WORD_W-1:0] unused_payload;
  logic [KSC_WORD_W-1:0] unused_new_payload;

  assign head_events = queue_q[rptr_q];
  assign head_prev = queue_prev_q[rptr_q];

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_spec (
      .force_i       (1'b0),
      .force_coding_i('0),
      .stream_o      (),
      .events_i      (head_events),
      .mode_i        (COMP_AUTO),
      .coding_o      (unused_coding),
      .length_o      (unused_length),
      .payload_o     (unused_payload),
      .bits_o        (spec_bits),
      .bytes_o       (unused_bytes)
  );

  // N(r), the events that are not in D(r - 1)
  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_spec_new (
      .force_i       (1'b0),
      .force_coding_i('0),
      .stream_o      (),
      .events_i      (head_events & ~head_prev),
      .mode_i        (COMP_AUTO),
      .coding_o      (unused_new_coding),
      .length_o      (unused_new_length),
      .payload_o     (unused_new_payload),
      .bits_o        (spec_new_bits),
      .bytes_o       (unused_new_bytes)
  );

  logic sizes_exact;

  logic alone_exact;
  logic pair_exact;

  always_comb begin
    alone_exact = (u_size.total_sparse_q == KSC_SIZE_BITS_W'(spec_bits[CODING_SPARSE]));
    pair_exact = (u_size.total_new_sparse_q == KSC_SIZE_BITS_W'(spec_new_bits[CODING_SPARSE])) &&
        (u_size.total_mask_q == KSC_MASK_LEN_W'(ones(head_prev)));
    for (int unsigned k = 0; k < KSC_RICE_CODINGS; k++) begin
      if (u_size.total_rice_q[k] != KSC_SIZE_BITS_W'(spec_bits[CODING_RICE2+k])) begin
        alone_exact = 1'b0;
      end
      if (u_size.total_new_rice_q[k] != KSC_SIZE_BITS_W'(spec_new_bits[CODING_RICE2+k])) begin
        pair_exact = 1'b0;
      end
    end
    sizes_exact = (count_q != '0) && (alone_exact || TOTALS == 2) && (pair_exact || TOTALS == 1);
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  logic slices_in_order;
  logic rounds_in_flight;
  logic [CountW-1:0] in_flight;
  logic final_in;
  logic [1:0] final_q;

  // The input stage's slice s of a word with p defects has p - 8 s left,
  // it is the last one when at most 8 are left, and only slice 0 of a
  // round's word is its first slice and carries the restart
  assign slices_in_order = !u_size.in_valid_q || ((ones(
      u_size.in_events_q
  ) == u_size.in_left_q + KSC_POP_W'({u_size.in_slice_q, 3'b000})) &&
      (u_size.in_last_slice_q == (u_size.in_left_q <= KSC_POP_W'(KSC_SLICE_DEFECTS))) &&
      (u_size.in_first_q == (u_size.in_slice_q == '0)) && u_size.in_last_q &&
      (u_size.in_beat_q == '0) && (u_size.ctx_q.distance == DIST_CODE) &&
      ((u_size.in_events_q & ~EventMask) == '0) && ((u_size.in_prev_q & ~EventMask) == '0));

  // Final slices in the extraction's rank and select stages. We count them
  // ourselves rather than read the stages' side bits, whose layout is the
  // sizing stage's own.
  assign final_in = u_size.in_valid_q && u_size.in_last_q && u_size.in_last_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else begin
      final_q <= {final_q[0], final_in};
    end
  end

  // Rounds between the input stage and the totals: the one in the input
  // stage, one per final slice in the extraction, and one at the totals
  always_comb begin
    in_flight = CountW'(u_size.in_valid_q) + CountW'(total_valid) + CountW'(final_q[0]) +
        CountW'(final_q[1]);
    if (u_size.ext_valid && u_size.ext_side.final_slice) begin
      in_flight = in_flight + 1'b1;
    end
  end

  // Our queue's pointers agree with its count
  assign rounds_in_flight = (count_q == in_flight) && (count_q <= CountW'(Depth)) &&
      (PtrW'(wptr_q - rptr_q) == PtrW'(count_q)) &&
      (!final_q[0] || u_size.u_extract.rank_valid_q) &&
      (!final_q[1] || u_size.u_extract.pick_valid_q);

`ifdef FORMAL
  SizesExact :
  assert property (@(posedge clk_i) !rst_ni || !total_valid || sizes_exact);
  SlicesInOrder :
  assert property (@(posedge clk_i) !rst_ni || slices_in_order);
  RoundsInFlight :
  assert property (@(posedge clk_i) !rst_ni || rounds_in_flight);
`else
  `KSC_ASSERT(SizesExact, total_valid |-> sizes_exact)
  `KSC_ASSERT(SlicesInOrder, slices_in_order)
  `KSC_ASSERT(RoundsInFlight, rounds_in_flight)
`endif

endmodule
