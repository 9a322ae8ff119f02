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
  // marks, which is init_i
  logic capture;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o(capture)
  );

  // Choices fixed in the first cycle, with the expected segment
  logic [KSC_WORD_W-1:0] events_held;
  ksc_comp_mode_e comp_mode;
  logic [KSC_WORD_W-1:0] events;
  logic [2:0] coding;
  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] payload;
  logic [KSC_WORD_W-1:0] length_mask;

  ksc_formal_choice #(
      .WIDTH(KSC_WORD_W + $bits(ksc_comp_mode_e))
  ) u_choice (
      .clk_i  (clk_i),
      .take_i (capture),
      .value_i({events_i, comp_mode_i}),
      .value_o({events_held, comp_mode})
  );

  assign events = events_held & EventMask;

  ksc_formal_expect #(
      .DIST_CODE(DIST_CODE)
  ) u_expect (
      .clk_i        (clk_i),
      .capture_i    (capture),
      .events_i     (events_i & EventMask),
      .mode_i       (comp_mode_i),
      .coding_o     (coding),
      .length_o     (length),
      .payload_o    (payload),
      .length_mask_o(length_mask)
  );

  // One round into the coder
  logic seg_valid;
  ksc_tx_payload_t seg;

  ksc_formal_coder_round #(
      .DIST_CODE(DIST_CODE)
  ) u_round (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .events_i   (events),
      .comp_mode_i(comp_mode),
      .seg_valid_o(seg_valid),
      .seg_ready_i(seg_ready_i),
      .seg_o      (seg)
  );

  // Segment against the expected one
  logic desc_exact;
  logic payload_exact;
  logic taken_q;
  logic waiting_q;
  ksc_tx_payload_t seg_q;
  logic [TimeW-1:0] cycles_q;

  assign desc_exact = (seg.desc.kind == SEG_DATA) && (seg.desc.coding == coding) &&
      (seg.desc.length == length) && (seg.desc.distance == DIST_CODE) &&
      (seg.desc.patch == '0) && !seg.desc.reset && (seg.desc.round == '0) && seg.first &&
      seg.last && (seg.bytes == 4'(length));
  assign payload_exact = (seg.data & length_mask) == payload;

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
  always_comb begin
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
