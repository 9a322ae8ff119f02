// Proof harness of the defect coder alone: the segment of one round is the
// one that the specification's codings give for its events.
// The event word and the compression mode are free and fixed in the first
// cycle, and the framer's ready is free in every cycle. Every cycle that
// shows the segment must show the expected descriptor and payload, the
// segment must hold while it waits, it must come between FIRST_CYCLE and
// LAST_CYCLE after reset, and no second segment may follow it.
`include "ksc_assert.svh"

module ksc_formal_coder
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter int unsigned FIRST_CYCLE = 1,
    parameter int unsigned LAST_CYCLE = 20,
    // Compression mode of the proof, or -1 to leave it free
    parameter int MODE = -1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_i,
    input logic           [KSC_WORD_W-1:0] events_i,
    input ksc_comp_mode_e                  comp_mode_i,
    input logic                            seg_ready_i
);

  localparam int unsigned Stabilizers = (2 * DIST_CODE + 1) * (2 * DIST_CODE + 1) - 1;
  localparam int unsigned TimeW = $clog2(LAST_CYCLE + 2);
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);

  // The proof takes its choices in the cycle that its first-cycle flag
  // marks, which is init_i, so that later cycles hold no copy of the
  // encoder
  logic capture;

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign capture = first_q;
`else
  assign capture = init_i;
`endif

  // Choices fixed in the first cycle, with the expected segment
  logic [KSC_WORD_W-1:0] events_q;
  ksc_comp_mode_e comp_mode_q;
  logic [2:0] coding_q;
  logic [KSC_LEN_W-1:0] length_q;
  logic [KSC_WORD_W-1:0] payload_q;
  logic [KSC_WORD_W-1:0] events;
  ksc_comp_mode_e comp_mode;
  logic [2:0] coding;
  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] payload;

  assign events = (capture ? events_i : events_q) & EventMask;
  assign comp_mode = capture ? comp_mode_i : comp_mode_q;

  ksc_formal_encode #(
      .DIST_CODE(DIST_CODE)
  ) u_encode (
      .events_i (events_i & EventMask),
      .mode_i   (comp_mode_i),
      .coding_o (coding),
      .length_o (length),
      .payload_o(payload)
  );

  always_ff @(posedge clk_i) begin
    if (capture) begin
      events_q <= events_i;
      comp_mode_q <= comp_mode_i;
      coding_q <= coding;
      length_q <= length;
      payload_q <= payload;
    end
  end

  // One round into the coder
  logic sent_q;
  logic evt_valid;
  logic evt_ready;
  ksc_event_beat_t evt;
  logic seg_valid;
  ksc_tx_payload_t seg;

  always_comb begin
    evt = '0;
    evt.events = events;
    evt.distance = DIST_CODE;
    evt.comp_mode = comp_mode;
    evt.first = 1'b1;
    evt.last = 1'b1;
    evt.has_events = 1'b1;
    evt.status = ROUND_OK;
  end

  assign evt_valid = !sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else if (evt_valid && evt_ready) begin
      sent_q <= 1'b1;
    end
  end

  ksc_tx_coder u_coder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .evt_valid_i(evt_valid),
      .evt_ready_o(evt_ready),
      .evt_i      (evt),
      .seg_valid_o(seg_valid),
      .seg_ready_i(seg_ready_i),
      .seg_o      (seg)
  );

  // Segment against the expected one
  logic [KSC_WORD_W-1:0] length_mask;
  logic desc_exact;
  logic payload_exact;
  logic taken_q;
  logic waiting_q;
  ksc_tx_payload_t seg_q;
  logic [TimeW-1:0] cycles_q;

  assign length_mask = (length_q >= KSC_LEN_W'(KSC_BYTES_PER_WORD)) ? '1 :
      ((KSC_WORD_W'(1) << {length_q, 3'b000}) - 1'b1);
  assign desc_exact = (seg.desc.kind == SEG_DATA) && (seg.desc.coding == coding_q) &&
      (seg.desc.length == length_q) && (seg.desc.distance == DIST_CODE) &&
      (seg.desc.patch == '0) && !seg.desc.reset && (seg.desc.round == '0) && seg.first &&
      seg.last && (seg.bytes == 4'(length_q));
  assign payload_exact = (seg.data & length_mask) == payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      waiting_q <= 1'b0;
      seg_q <= '0;
      cycles_q <= '0;
    end else begin
      if (seg_valid && seg_ready_i) begin
        taken_q <= 1'b1;
      end
      waiting_q <= seg_valid && !seg_ready_i;
      seg_q <= seg;
      if (cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  logic segment_exact;
  logic segment_held;
  logic one_segment;
  logic in_window;

  assign segment_exact = !seg_valid || (desc_exact && payload_exact);
  assign segment_held = !waiting_q || (seg_valid && (seg == seg_q));
  assign one_segment = !(seg_valid && taken_q);
  assign in_window = (seg_valid || taken_q) ? (cycles_q >= TimeW'(FIRST_CYCLE)) :
      (cycles_q < TimeW'(LAST_CYCLE));

`ifdef FORMAL
  // Reset in the first cycle only
  always_comb begin
    assume (init_i == first_q);
    if (init_i) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (MODE >= 0) begin
      assume (comp_mode == ksc_comp_mode_e'(MODE));
    end
  end

  SegmentExact :
  assert property (@(posedge clk_i) !rst_ni || segment_exact);
  SegmentHeld :
  assert property (@(posedge clk_i) !rst_ni || segment_held);
  OneSegment :
  assert property (@(posedge clk_i) !rst_ni || one_segment);
  SegmentInWindow :
  assert property (@(posedge clk_i) !rst_ni || in_window);
`else
  `KSC_ASSERT(SegmentExact, seg_valid |-> desc_exact && payload_exact)
  `KSC_ASSERT(SegmentHeld, seg_valid && !seg_ready_i |=> seg_valid && $stable(seg))
  `KSC_ASSERT(OneSegment, taken_q |-> !seg_valid)
  `KSC_ASSERT(SegmentInWindow, in_window)
`endif

endmodule
