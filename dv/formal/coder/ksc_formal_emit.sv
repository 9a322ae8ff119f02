// Proof harness of the coder's pass two (ksc_tx_coder_emit) with the slice
// queue of ksc_tx_coder, at d = 3 or 5 where a round is one event word. The
// harness offers sized rounds and plays the word store, the previous-round
// ring and the mask ring, and a tracked round's slices, as they leave the
// queue, must carry the specification's stream of its coding bit for bit at
// a free tracked position, with its descriptor, padding and total length.
//
// The proof cuts the round queue's output, the three ring read ports and the
// packer's ready (cutpoint in coder.sby), and the harness assumes them equal
// to its own values, so pass one, the rings and the packer are left out.
// With PAIR set a round may be sent as PAIR: the inner code, the repeat mask
// and N(r) in the inner coding.
`include "ksc_assert.svh"

module ksc_formal_emit
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter bit                    PAIR      = 1'b0
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 init_i,
    input logic                                 offer_i,
    input logic             [   KSC_WORD_W-1:0] events_i,
    input logic             [   KSC_WORD_W-1:0] prev_i,
    input logic             [              1:0] status_i,
    input logic             [              2:0] coding_i,
    input logic                                 pair_i,
    input logic             [              2:0] inner_i,
    input ksc_tx_seg_desc_t                     desc_i,
    input logic             [KSC_STORE_ADDR_W-1:0] start_i,
    input logic                                 track_i,
    input logic             [              7:0] position_i,
    input logic             [  KSC_STORE_W-1:0] other_word_i,
    input logic             [   KSC_WORD_W-1:0] other_prev_i,
    input logic             [   KSC_WORD_W-1:0] other_mask_i,
    input logic                                 pack_ready_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);
  localparam int unsigned StreamW = 128;
  localparam int unsigned BitsW = 12;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic unused_evt_ready;
  logic unused_decision_valid;
  ksc_pair_decision_t unused_decision;
  logic unused_seg_valid;
  ksc_tx_payload_t unused_seg;

  ksc_tx_coder u_coder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (1'b0),
      .evt_ready_o     (unused_evt_ready),
      .evt_i           ('0),
      .pair_allowed_i  ('0),
      .decision_valid_o(unused_decision_valid),
      .decision_o      (unused_decision),
      .seg_valid_o     (unused_seg_valid),
      .seg_ready_i     (1'b0),
      .seg_o           (unused_seg)
  );

  // ---------------------------------------------------------------------------
  // The specification's streams of the offered events
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0] events;
  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_WORD_W-1:0] new_events;
  logic [2:0] alone_coding;
  logic [KSC_WORD_W-1:0] alone_stream;
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] alone_bits;
  logic [2:0] inner;
  logic [KSC_WORD_W-1:0] new_stream;
  logic [KSC_NUM_CODINGS-1:0][BitsW-1:0] new_bits;

  assign events = events_i & EventMask;
  assign previous = prev_i & EventMask;
  assign new_events = events & ~previous;

  // A coding whose stream does not fit the RAW bytes is never chosen, so
  // such an offer goes out as RAW
  assign alone_coding = (coding_i < 3'(KSC_NUM_CODINGS) &&
                         alone_bits[coding_i] <= BitsW'(RawBits)) ? coding_i : 3'(CODING_RAW);
  assign inner = (new_events == '0) ? 3'(INNER_NONE) :
      ((inner_i == 3'(INNER_NONE) || inner_i > 3'(INNER_RICE6)) ? 3'(INNER_SPARSE) : inner_i);

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_alone (
      .events_i      (events),
      .mode_i        (COMP_AUTO),
      .force_i       (1'b1),
      .force_coding_i((coding_i < 3'(KSC_NUM_CODINGS)) ? coding_i : 3'(CODING_RAW)),
      .coding_o      (),
      .length_o      (),
      .payload_o     (),
      .stream_o      (alone_stream),
      .bits_o        (alone_bits),
      .bytes_o       ()
  );

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_new (
      .events_i      (new_events),
      .mode_i        (COMP_AUTO),
      .force_i       (1'b1),
      .force_coding_i((inner == 3'(INNER_NONE)) ? 3'(CODING_SPARSE) : inner),
      .coding_o      (),
      .length_o      (),
      .payload_o     (),
      .stream_o      (new_stream),
      .bits_o        (new_bits),
      .bytes_o       ()
  );

  // Repeat mask: bit j for the j-th smallest index of D(r - 1)
  logic [KSC_WORD_W-1:0] mask;
  logic [KSC_STAB_W-1:0] m;

  always_comb begin
    mask = '0;
    m = '0;
    for (int unsigned i = 0; i < Stabilizers; i++) begin
      if (previous[i]) begin
        for (int unsigned j = 0; j < Stabilizers; j++) begin
          if (KSC_STAB_W'(j) == m) begin
            mask[j] = events[i];
          end
        end
        m = m + 1'b1;
      end
    end
  end

  // PAIR stream: inner code, mask, N(r) in the inner coding
  logic [BitsW-1:0] pair_bits;
  logic [StreamW-1:0] pair_stream;
  logic [StreamW-1:0] new_part;
  logic send_pair;

  always_comb begin
    pair_bits = BitsW'(KSC_INNER_CODING_W) + BitsW'(m) +
        ((inner == 3'(INNER_NONE)) ? '0 : new_bits[inner]);
    new_part = '0;
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      new_part[b] = new_stream[b] && (inner != 3'(INNER_NONE)) && (BitsW'(b) < new_bits[inner]);
    end
    pair_stream = StreamW'(inner) | (StreamW'(mask) << KSC_INNER_CODING_W) |
        (new_part << (KSC_INNER_CODING_W + 32'(m)));
  end

  assign send_pair = PAIR && pair_i && (pair_bits <= BitsW'(RawBits));

  // ---------------------------------------------------------------------------
  // The round offered to pass two, held until taken
  // ---------------------------------------------------------------------------

  logic offer_valid_q;
  ksc_coder_round_t offer_q;
  logic [KSC_STORE_W-1:0] offer_word_q;
  logic [KSC_WORD_W-1:0] offer_prev_q;
  logic [KSC_WORD_W-1:0] offer_mask_q;
  ksc_coder_round_t form;
  logic [StreamW-1:0] form_stream;
  logic [BitsW-1:0] form_bits;
  logic form_pad;
  logic load;
  logic taken;

  assign taken = offer_valid_q && u_coder.round_ready;
  assign load = offer_i && (!offer_valid_q || taken);

  always_comb begin
    form = '0;
    form.desc = desc_i;
    form.desc.distance = DIST_CODE;
    form.start = start_i;
    form_stream = '0;
    form_bits = '0;
    form_pad = 1'b0;
    if (status_i == 2'd0) begin
      form.desc.kind = SEG_DATA;
      form.words = KSC_BEAT_W'(1);
      if (send_pair) begin
        form.desc.coding = CODING_PAIR;
        form.desc.length = KSC_LEN_W'((pair_bits + BitsW'(7)) >> 3);
        form.desc.reset = 1'b0;
        form.pair = 1'b1;
        form.inner = ksc_inner_coding_e'(inner);
        form.mask_bits = KSC_MASK_LEN_W'(m);
        form.mask_words = KSC_MAX_BEATS'(m != '0);
        form.read_mask = KSC_MAX_BEATS'(new_events != '0);
        form_stream = pair_stream;
        form_bits = pair_bits;
        form_pad = inner >= 3'(INNER_RICE2);
      end else begin
        form.desc.coding = alone_coding;
        if (alone_coding == 3'(CODING_RAW)) begin
          form.desc.length = KSC_LEN_W'(RawBytes);
          form.read_mask = KSC_MAX_BEATS'(1);
          form_stream = StreamW'(events);
          form_bits = BitsW'(KSC_WORD_W);
        end else begin
          form.desc.length = KSC_LEN_W'((alone_bits[alone_coding] + BitsW'(7)) >> 3);
          form.read_mask = KSC_MAX_BEATS'(events != '0);
          for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
            form_stream[b] = alone_stream[b] && (BitsW'(b) < alone_bits[alone_coding]);
          end
          form_bits = alone_bits[alone_coding];
        end
        form_pad = alone_coding >= 3'(CODING_RICE2);
      end
    end else begin
      // Erasure rounds carry their cause and no payload
      form.desc.kind = SEG_ERASURE;
      form.desc.coding = 3'(status_i - 2'd1);
      form.desc.length = '0;
      form.words = KSC_BEAT_W'(pair_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      offer_word_q <= '0;
      offer_prev_q <= '0;
      offer_mask_q <= '0;
    end else begin
      if (load) begin
        offer_valid_q <= 1'b1;
        offer_q <= form;
        offer_word_q <= {KSC_POP_W'($countones(events)), events};
        offer_prev_q <= previous;
        offer_mask_q <= mask;
      end else if (taken) begin
        offer_valid_q <= 1'b0;
      end
    end
  end

  // The rings: the offered round's words at its start, anything elsewhere,
  // each read port holding its data until the next read
  logic [KSC_STORE_W-1:0] store_rdata_q;
  logic [KSC_WORD_W-1:0] prev_rdata_q;
  logic [KSC_WORD_W-1:0] mask_rdata_q;

  always_ff @(posedge clk_i) begin
    if (u_coder.store_re) begin
      store_rdata_q <= (u_coder.store_raddr == offer_q.start) ? offer_word_q : other_word_i;
      prev_rdata_q <= (u_coder.store_raddr == offer_q.start) ? offer_prev_q : other_prev_i;
    end
    if (u_coder.mask_re) begin
      mask_rdata_q <= (u_coder.mask_raddr == offer_q.start) ? offer_mask_q : other_mask_i;
    end
  end

  // ---------------------------------------------------------------------------
  // The tracked round at the queue's output
  // ---------------------------------------------------------------------------

  localparam int unsigned CountW = 5;

  logic pop;
  ksc_coder_slice_t slice;
  logic [CountW-1:0] in_flight_q;
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  ksc_tx_seg_desc_t track_desc_q;
  logic track_pad_q;
  logic [StreamW-1:0] track_stream_q;
  logic [BitsW-1:0] track_bits_q;
  logic [7:0] track_position_q;
  logic [BitsW-1:0] track_sent_q;
  logic start_tracking;
  logic ours;

  assign pop = u_coder.pack_valid && pack_ready_i;
  assign slice = u_coder.pack_slice;
  assign start_tracking = load && track_i && !tracking_q;
  assign ours = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      track_desc_q <= '0;
      track_pad_q <= 1'b0;
      track_stream_q <= '0;
      track_bits_q <= '0;
      track_position_q <= '0;
      track_sent_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CountW'(load) - CountW'(pop && slice.final_slice);
      if (start_tracking) begin
        tracking_q <= 1'b1;
        ahead_q <= in_flight_q - CountW'(pop && slice.final_slice);
        track_desc_q <= form.desc;
        track_pad_q <= form_pad;
        track_stream_q <= form_stream;
        track_bits_q <= form_bits;
        track_position_q <= position_i;
        track_sent_q <= '0;
      end else if (tracking_q && pop) begin
        if (ours) begin
          track_sent_q <= track_sent_q + BitsW'({slice.run_words, 6'b000000}) + BitsW'(slice.length);
          tracking_q <= !slice.final_slice;
        end else if (slice.final_slice) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // The slice of the tracked round that leaves now
  logic [BitsW-1:0] run_end;
  logic [BitsW-1:0] slice_end;
  logic [BitsW-1:0] position;
  logic above_clear;
  logic slice_exact;

  assign position = BitsW'(track_position_q);
  assign run_end = track_sent_q + BitsW'({slice.run_words, 6'b000000});
  assign slice_end = run_end + BitsW'(slice.length);

  always_comb begin
    above_clear = 1'b1;
    for (int unsigned b = 0; b < KSC_CHUNK_W; b++) begin
      if (b >= int'(slice.length) && slice.bits[b]) begin
        above_clear = 1'b0;
      end
    end
    slice_exact = (slice.desc == track_desc_q) && (slice.pad_ones == track_pad_q) && above_clear &&
        (slice.length <= KSC_CHUNK_LEN_W'(KSC_CHUNK_W)) && (slice_end <= track_bits_q) &&
        (!slice.final_slice || slice_end == track_bits_q);
    if (position >= track_sent_q && position < run_end) begin
      slice_exact = slice_exact && track_stream_q[position];
    end
    if (position >= run_end && position < slice_end) begin
      slice_exact = slice_exact && (slice.bits[position-run_end] == track_stream_q[position]);
    end
  end

  // A slice offered to the packer is held until taken
  logic waiting_q;
  ksc_coder_slice_t waiting_slice_q;
  logic slice_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_slice_q <= '0;
    end else begin
      waiting_q <= u_coder.pack_valid && !pack_ready_i;
      waiting_slice_q <= slice;
    end
  end

  assign slice_held = !waiting_q || (u_coder.pack_valid && slice == waiting_slice_q);

`ifdef FORMAL
  // The cut nets follow the harness
  always_comb begin
    assume (u_coder.round_valid == offer_valid_q);
    assume (u_coder.round == offer_q);
    assume (u_coder.store_rdata == store_rdata_q);
    assume (u_coder.prev_rdata == prev_rdata_q);
    assume (u_coder.mask_rdata == mask_rdata_q);
    assume (u_coder.pack_ready == pack_ready_i);
  end

  SliceStream :
  assert property (@(posedge clk_i) !rst_ni || !(ours && pop) || slice_exact);
  SliceHeld :
  assert property (@(posedge clk_i) !rst_ni || slice_held);
`else
  `KSC_ASSERT(SliceStream, ours && pop |-> slice_exact)
  `KSC_ASSERT(SliceHeld, u_coder.pack_valid && !pack_ready_i |=> u_coder.pack_valid &&
              $stable(u_coder.pack_slice))
`endif

endmodule
