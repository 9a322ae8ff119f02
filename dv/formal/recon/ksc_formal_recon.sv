// Proof harness of the defect coder followed by reconstruction: the defect
// records of one round are exactly its detection events.
// The event word, the compression mode and a tracked stabilizer index are
// free and fixed in the first cycle. One round of distance code DIST_CODE
// goes into the coder, and its payload goes straight into reconstruction
// with the descriptor that the segment checker would forward, RAW defect
// count included. With SPEC_SOURCE set, the segment comes from the
// specification's codings instead, first offered in a free cycle from
// FIRST_CYCLE to LAST_CYCLE and held until taken. We count the records that
// name the tracked stabilizer and all records, and when the round's last
// cell is out both counts must match the events, and the last cell must come
// by MAX_CYCLES.
`include "ksc_assert.svh"

module ksc_formal_recon
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    parameter int unsigned MAX_CYCLES = 40,
    // Compression mode of the proof, or -1 to leave it free
    parameter int MODE = -1,
    parameter bit SPEC_SOURCE = 1'b0,
    parameter int unsigned FIRST_CYCLE = 1,
    parameter int unsigned LAST_CYCLE = 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_i,
    input logic           [KSC_WORD_W-1:0] events_i,
    input ksc_comp_mode_e                  comp_mode_i,
    input logic           [KSC_STAB_W-1:0] track_index_i,
    input logic                            offer_i,
    input logic           [KSC_WORD_W-1:0] fill_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned Half = Stabilizers / 2;
  localparam int unsigned RowWidth = (Distance + 1) / 2;
  localparam int unsigned CountW = KSC_COUNT_W;
  localparam int unsigned TimeW = $clog2(MAX_CYCLES + 2);
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);

  function automatic logic [KSC_COUNT_W-1:0] ones(input logic [KSC_WORD_W-1:0] bits);
    logic [KSC_COUNT_W-1:0] total;
    total = '0;
    for (int unsigned b = 0; b < KSC_WORD_W; b++) begin
      total = total + KSC_COUNT_W'(bits[b]);
    end
    return total;
  endfunction

  // The proof takes its choices in the cycle that its first-cycle flag
  // marks, which is init_i
  logic capture;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o(capture)
  );

  // Choices fixed in the first cycle; one beat holds the whole round at the
  // distances proved here
  logic [KSC_WORD_W-1:0] events_held;
  logic [KSC_WORD_W-1:0] fill_q;
  ksc_comp_mode_e comp_mode;
  logic [KSC_STAB_W-1:0] track_index;
  logic [KSC_WORD_W-1:0] events;

  ksc_formal_choice #(
      .WIDTH(KSC_WORD_W + $bits(ksc_comp_mode_e) + KSC_STAB_W)
  ) u_choice (
      .clk_i  (clk_i),
      .take_i (capture),
      .value_i({events_i, comp_mode_i, track_index_i}),
      .value_o({events_held, comp_mode, track_index})
  );

  always_ff @(posedge clk_i) begin
    if (capture) begin
      fill_q <= fill_i;
    end
  end

  assign events = events_held & EventMask;

  // ---------------------------------------------------------------------------
  // Segment source
  // ---------------------------------------------------------------------------

  logic [TimeW-1:0] cycles_q;
  logic seg_valid;
  logic seg_ready;
  ksc_tx_payload_t seg;
  logic started_q;

  if (!SPEC_SOURCE) begin : gen_coder

    ksc_formal_coder_round #(
        .DIST_CODE(DIST_CODE)
    ) u_round (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .events_i   (events),
        .comp_mode_i(comp_mode),
        .seg_valid_o(seg_valid),
        .seg_ready_i(seg_ready),
        .seg_o      (seg)
    );

    assign started_q = 1'b0;

  end else begin : gen_spec

    // The coder's segment as the coder harness proves it: the payload of the
    // specification's coding, with any bits above its length
    logic [2:0] coding;
    logic [KSC_LEN_W-1:0] length;
    logic [KSC_WORD_W-1:0] payload;
    logic [KSC_WORD_W-1:0] length_mask;
    logic taken_q;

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

    always_comb begin
      seg = '0;
      seg.desc.kind = SEG_DATA;
      seg.desc.coding = coding;
      seg.desc.distance = DIST_CODE;
      seg.desc.length = length;
      seg.first = 1'b1;
      seg.last = 1'b1;
      seg.bytes = 4'(length);
      seg.data = payload | (fill_q & ~length_mask);
    end

    assign seg_valid = !taken_q && (started_q || offer_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q <= 1'b0;
        taken_q   <= 1'b0;
      end else begin
        started_q <= started_q || offer_i;
        if (seg_valid && seg_ready) begin
          taken_q <= 1'b1;
        end
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Checked segment as the segment checker forwards it
  // ---------------------------------------------------------------------------

  ksc_rx_payload_t checked;
  logic [KSC_WORD_W-1:0] raw_bits;

  // A RAW payload fits in the first word at these distances
  assign raw_bits = seg.data & ((seg.desc.length >= KSC_LEN_W'(KSC_BYTES_PER_WORD)) ? '1 :
      ((KSC_WORD_W'(1) << {seg.desc.length, 3'b000}) - 1'b1));

  always_comb begin
    checked = '0;
    checked.desc.kind = seg.desc.kind;
    checked.desc.coding = seg.desc.coding;
    checked.desc.reset = seg.desc.reset;
    checked.desc.patch = seg.desc.patch;
    checked.desc.distance = seg.desc.distance;
    checked.desc.round = seg.desc.round;
    checked.desc.round_index = seg.desc.round;
    checked.desc.length = seg.desc.length;
    checked.desc.raw_count = ones(raw_bits);
    checked.desc.status = seg.desc.reset ? REC_DATA_RESET : REC_DATA;
    checked.first = seg.first;
    checked.last = seg.last;
    checked.bytes = seg.bytes;
    checked.data = seg.data;
  end

  // ---------------------------------------------------------------------------
  // Reconstruction, with patch 0 mapped to port 0 and room in the VOQ
  // ---------------------------------------------------------------------------

  ksc_link_map_t map;
  ksc_rx_version_t version;
  logic reserve_valid;
  logic [KSC_PORT_W-1:0] reserve_port;
  logic [8:0] reserve_cells;
  logic release_valid;
  logic [KSC_PORT_W-1:0] release_port;
  logic [8:0] release_cells;
  logic enq_valid;
  logic [KSC_PORT_W-1:0] enq_port;
  ksc_cell_t enq_cell;
  logic overflow;
  logic disabled;
  logic aged;

  always_comb begin
    map = '0;
    map[0].enable = 1'b1;
    version = '0;
    version.old_valid = 1'b1;
  end

  // The round follows the segments here, with no strobes, so the reference
  // store is held clear
  ksc_rx_recon #(
      .LINK(0)
  ) u_recon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seg_valid_i      (seg_valid),
      .seg_ready_o      (seg_ready),
      .seg_i            (checked),
      .map_old_i        (map),
      .map_new_i        (map),
      .version_i        (version),
      .round_i          (checked.desc.round),
      .round_index_i    (checked.desc.round_index),
      .strobe_i         (1'b0),
      .reference_clear_i(1'b1),
      .reserve_valid_o  (reserve_valid),
      .reserve_port_o   (reserve_port),
      .reserve_cells_o  (reserve_cells),
      .reserve_ok_i     (reserve_valid),
      .release_valid_o  (release_valid),
      .release_port_o   (release_port),
      .release_cells_o  (release_cells),
      .enq_valid_o      (enq_valid),
      .enq_port_o       (enq_port),
      .enq_cell_o       (enq_cell),
      .overflow_o       (overflow),
      .disabled_o       (disabled),
      .aged_o           (aged),
      .report_valid_o   (),
      .report_seq_o     (),
      .count_pair_o     (),
      .count_reference_o()
  );

  // ---------------------------------------------------------------------------
  // Records against events
  // ---------------------------------------------------------------------------

  // Position of the tracked stabilizer
  logic track_z;
  logic [KSC_Y_W-1:0] track_y;
  logic [KSC_X_W-1:0] track_x;

  always_comb begin
    int unsigned position;
    track_z  = (int'(track_index) >= Half);
    position = track_z ? int'(track_index) - Half : int'(track_index);
    track_y  = '0;
    track_x  = '0;
    for (int unsigned j = 0; j < Half; j++) begin
      if (position == j) begin
        track_y = KSC_Y_W'(j / RowWidth);
        track_x = KSC_X_W'(j % RowWidth);
      end
    end
  end

  ksc_defect_cell_t cell_body;
  ksc_final_info_t final_info;
  logic [2:0] cell_records;
  logic [2:0] cell_hits;
  logic cell_done;
  logic [CountW-1:0] records_q;
  logic [CountW-1:0] hits_q;
  logic done_q;

  assign cell_body = ksc_defect_cell_t'(enq_cell.data);
  assign final_info = cell_body.final_info;
  assign cell_records = (enq_cell.tag.kind == CELL_DEFECT) ? cell_body.records : 3'd0;
  assign cell_done = enq_valid && enq_cell.tag.last;

  always_comb begin
    cell_hits = '0;
    for (int unsigned r = 0; r < KSC_RECORDS_PER_CELL; r++) begin
      if ((3'(r) < cell_records) && (cell_body.record[r].stype == track_z) &&
          (cell_body.record[r].y == track_y) && (cell_body.record[r].x == track_x)) begin
        cell_hits = cell_hits + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
      hits_q <= '0;
      done_q <= 1'b0;
      cycles_q <= '0;
    end else begin
      if (enq_valid && !done_q) begin
        records_q <= records_q + CountW'(cell_records);
        hits_q <= hits_q + CountW'(cell_hits);
      end
      if (cell_done) begin
        done_q <= 1'b1;
      end
      if (cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // Totals once the last cell is out
  logic [CountW-1:0] records_total;
  logic [CountW-1:0] hits_total;
  logic [CountW-1:0] expected_total;
  logic expected_hit;

  assign records_total = records_q + CountW'(cell_records);
  assign hits_total = hits_q + CountW'(cell_hits);
  assign expected_total = ones(events);
  assign expected_hit = events[track_index[5:0]];

  logic tracked_once;
  logic count_exact;
  logic final_exact;
  logic one_round;
  logic in_time;

  assign tracked_once = !cell_done || done_q || (hits_total == CountW'(expected_hit));
  assign count_exact = !cell_done || done_q || (records_total == expected_total);
  assign final_exact = !cell_done || done_q ||
      ((final_info.status == REC_DATA) && (final_info.count == expected_total) &&
       (final_info.distance == DIST_CODE) && (enq_port == '0));
  assign one_round = !(enq_valid && done_q) && !overflow && !disabled && !aged;
  assign in_time = done_q || (cycles_q < TimeW'(MAX_CYCLES));

`ifdef FORMAL
  // A stabilizer of the patch
  always_comb begin
    assume (int'(track_index) < Stabilizers);
    if (MODE >= 0) begin
      assume (comp_mode == ksc_comp_mode_e'(MODE));
    end
    // The coder harness proves the segment's first cycle in this window
    if (SPEC_SOURCE && !started_q) begin
      if (offer_i) begin
        assume (cycles_q >= TimeW'(FIRST_CYCLE));
      end else begin
        assume (cycles_q < TimeW'(LAST_CYCLE));
      end
    end
  end

  TrackedOnce :
  assert property (@(posedge clk_i) !rst_ni || tracked_once);
  CountExact :
  assert property (@(posedge clk_i) !rst_ni || count_exact);
  FinalExact :
  assert property (@(posedge clk_i) !rst_ni || final_exact);
  OneRoundOut :
  assert property (@(posedge clk_i) !rst_ni || one_round);
  RoundInTime :
  assert property (@(posedge clk_i) !rst_ni || in_time);
`else
  `KSC_ASSERT(TrackedOnce, (cell_done && !done_q) |-> (hits_total == CountW'(expected_hit)))
  `KSC_ASSERT(CountExact, (cell_done && !done_q) |-> (records_total == expected_total))
  `KSC_ASSERT(
      FinalExact,
      (cell_done && !done_q) |-> (final_info.status == REC_DATA) && (final_info.count == expected_total) && (final_info.distance == DIST_CODE))
  `KSC_ASSERT(OneRoundOut, one_round)
  `KSC_ASSERT(RoundInTime, in_time)
`endif

endmodule
