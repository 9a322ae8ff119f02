// Release status table: takes the port's cells, keeps one status entry per
// (round slot, patch slot) and the round number and index of each round slot.
// Cells that arrive before their round's cut-off go to the cell store and
// update the entry. Cells after the cut-off are freed at once, and the first
// one that carries a patch round's final information raises one late beat. A
// strobe opens the round slot of its index mod 4, whatever number the round
// has, and the slot belongs to that round from the strobe's cycle on.
`include "ksc_assert.svh"

module ksc_rx_release_table
  import ksc_pkg::*;
  import ksc_rx_release_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         strobe_i,
    input  logic               [       KSC_ROUND_W-1:0]                  round_i,
    input  logic               [       KSC_ROUND_W-1:0]                  round_index_i,
    input  logic                                                         cell_valid_i,
    input  ksc_cell_t                                                    cell_i,
    input  logic               [   KSC_OPEN_ROUNDS-1:0]                  closed_i,
    output logic               [   KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] round_o,
    output logic               [   KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] index_o,
    output ksc_release_entry_t [ KSC_RELEASE_LISTS-1:0]                  entry_o,
    output logic                                                         enq_valid_o,
    output logic               [KSC_RELEASE_LIST_W-1:0]                  enq_list_o,
    output logic               [        KSC_WORD_W-1:0]                  enq_data_o,
    output logic                                                         cell_freed_o,
    output logic                                                         late_valid_o,
    output ksc_late_beat_t                                               late_beat_o,
    output logic               [       KSC_ROUND_W-1:0]                  late_round_o,
    input  logic                                                         late_taken_i
);

  localparam int unsigned Rounds = KSC_OPEN_ROUNDS;
  localparam int unsigned Lists = KSC_RELEASE_LISTS;
  localparam int unsigned ListW = KSC_RELEASE_LIST_W;

  // Arrival stage. In the cycle of a strobe, closed_i still shows the cut-off
  // of the round that is leaving the slot, so a cell for the opening slot is
  // taken as on time for the new round.
  logic [KSC_ROUND_SLOT_W-1:0] open_slot;
  logic [Rounds-1:0] opening_slot;
  logic [Rounds-1:0] cut_passed;
  logic cell_valid_q;
  ksc_cell_t cell_q;
  logic late_q;

  assign open_slot = round_index_i[KSC_ROUND_SLOT_W-1:0];

  for (genvar s = 0; s < Rounds; s++) begin : gen_cut_passed
    assign opening_slot[s] = strobe_i && (open_slot == KSC_ROUND_SLOT_W'(s));
    assign cut_passed[s]   = closed_i[s] && !opening_slot[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= 1'b0;
      cell_q <= '0;
      late_q <= 1'b0;
    end else begin
      cell_valid_q <= cell_valid_i;
      if (cell_valid_i) begin
        cell_q <= cell_i;
        late_q <= cut_passed[cell_i.tag.round_slot];
      end
    end
  end

  logic [ListW-1:0] list;
  ksc_final_info_t info;
  logic is_final_cell;
  logic on_time;
  logic late;

  assign list = {cell_q.tag.round_slot, cell_q.tag.slot};
  assign info = cell_q.data[KSC_WORD_W-1-:$bits(ksc_final_info_t)];
  assign is_final_cell = (cell_q.tag.kind == CELL_FINAL);
  assign on_time = cell_valid_q && !late_q;
  assign late = cell_valid_q && late_q;

  // Cell store and credits
  assign enq_valid_o = on_time && !is_final_cell;
  assign enq_list_o = list;
  assign enq_data_o = cell_q.data;
  assign cell_freed_o = late || (on_time && is_final_cell);

  // Round number and index of each round slot
  logic [Rounds-1:0][KSC_ROUND_W-1:0] round_q;
  logic [Rounds-1:0][KSC_ROUND_W-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
      index_q <= '0;
    end else if (strobe_i) begin
      round_q[open_slot] <= round_i;
      index_q[open_slot] <= round_index_i;
    end
  end

  assign round_o = round_q;
  assign index_o = index_q;

  // Status entries
  ksc_release_entry_t [Lists-1:0] entry_q;
  logic [Lists-1:0] late_pending_q;
  logic [Lists-1:0] late_taken_mask;
  logic late_scan_valid_q;
  logic [ListW-1:0] late_scan_list_q;

  assign late_taken_mask = (late_taken_i && late_scan_valid_q) ?
      (Lists'(1) << late_scan_list_q) : '0;

  for (genvar l = 0; l < Lists; l++) begin : gen_entry
    localparam int unsigned RoundSlot = l / KSC_SLOTS;

    logic opening;
    logic hit;
    ksc_release_entry_t entry_d;
    logic late_pending_d;

    assign opening = opening_slot[RoundSlot];
    assign hit = cell_valid_q && (list == ListW'(l));

    always_comb begin
      entry_d = entry_q[l];
      late_pending_d = late_pending_q[l] && !late_taken_mask[l];
      if (opening) begin
        entry_d = '0;
        late_pending_d = 1'b0;
      end else if (hit && !late_q) begin
        entry_d.link  = cell_q.tag.link;
        entry_d.patch = cell_q.tag.patch;
        if (!is_final_cell) begin
          entry_d.started = 1'b1;
        end
        if (cell_q.tag.kind == CELL_BITMAP) begin
          entry_d.bitmap = 1'b1;
        end
        // Data beats every erasure, and the latest erasure wins
        if (cell_q.tag.last && !(entry_q[l].final_seen && ksc_release_is_data(
                entry_q[l].status
            ))) begin
          entry_d.final_seen = 1'b1;
          entry_d.status = info.status;
          entry_d.count = info.count;
          entry_d.distance = info.distance;
          entry_d.reset = info.reset;
        end
      end else if (hit && cell_q.tag.last && !entry_q[l].late_sent) begin
        entry_d.link = cell_q.tag.link;
        entry_d.patch = cell_q.tag.patch;
        entry_d.late_sent = 1'b1;
        entry_d.late_status = info.status;
        late_pending_d = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[l] <= '0;
        late_pending_q[l] <= 1'b0;
      end else begin
        entry_q[l] <= entry_d;
        late_pending_q[l] <= late_pending_d;
      end
    end
  end

  assign entry_o = entry_q;

  // Late beat scan. The next pick is found both with and without the list on
  // offer, from registers only, and the port's take only chooses between the
  // two, which keeps the port out of the scan.
  function automatic logic [ListW:0] first_pending(input logic [Lists-1:0] pending);
    logic [ListW:0] result;
    result = '0;
    for (int l = Lists - 1; l >= 0; l--) begin
      if (pending[l]) begin
        result = {1'b1, ListW'(l)};
      end
    end
    return result;
  endfunction

  logic [Lists-1:0] offered_mask;
  logic [ListW:0] first_kept;
  logic [ListW:0] first_taken;
  logic late_found;
  logic [ListW-1:0] late_first;

  assign offered_mask = late_scan_valid_q ? (Lists'(1) << late_scan_list_q) : '0;
  assign first_kept = first_pending(late_pending_q);
  assign first_taken = first_pending(late_pending_q & ~offered_mask);
  assign {late_found, late_first} = late_taken_i ? first_taken : first_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_scan_valid_q <= 1'b0;
      late_scan_list_q  <= '0;
    end else begin
      late_scan_valid_q <= late_found && !strobe_i;
      late_scan_list_q  <= late_first;
    end
  end

  ksc_release_entry_t late_entry;
  logic [KSC_ROUND_SLOT_W-1:0] late_round_slot;

  assign late_entry = entry_q[late_scan_list_q];
  assign late_round_slot = late_scan_list_q[ListW-1-:KSC_ROUND_SLOT_W];

  always_comb begin
    late_beat_o = '0;
    late_beat_o.link = late_entry.link;
    late_beat_o.patch = late_entry.patch;
    late_beat_o.round = round_q[late_round_slot];
    late_beat_o.slot = late_scan_list_q[KSC_SLOT_W-1:0];
    late_beat_o.status = late_entry.late_status;
  end

  assign late_valid_o = late_scan_valid_q && late_pending_q[late_scan_list_q];
  assign late_round_o = round_q[late_round_slot];

  logic unused;

  assign unused = ^{info.reserved, late_entry};

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {strobe_i, cell_valid_i, late_taken_i})
  `KSC_ASSERT(LastNotBitmap, cell_valid_q |-> !(cell_q.tag.last && cell_q.tag.kind == CELL_BITMAP))
  `KSC_ASSERT(FinalCellIsLast, (cell_valid_q && is_final_cell) |-> cell_q.tag.last)
  `KSC_ASSERT(NoCellIntoOpeningSlot,
              (strobe_i && cell_valid_q) |-> (cell_q.tag.round_slot != open_slot))
  `KSC_ASSERT(OneDataFinal, (on_time && cell_q.tag.last && ksc_release_is_data(info.status
                            )) |-> !(entry_q[list].final_seen && ksc_release_is_data(
                            entry_q[list].status)))
  `KSC_ASSERT(LateTakenWhileOffered, late_taken_i |-> late_valid_o)
  `KSC_ASSERT(NoCellAfterLateBeat, on_time |-> !entry_q[list].late_sent)

  // Cells of one round see its cut-off pass once: never late before it, never
  // on time after it, until the slot opens for the next round
  for (genvar s = 0; s < Rounds; s++) begin : gen_cut_checks
    `KSC_ASSERT(CutPassesOnlyAtOpening, $fell(cut_passed[s]) |-> opening_slot[s])
    `KSC_ASSERT(OpenedRoundBeforeCut, opening_slot[s] |=> !closed_i[s])
  end

endmodule
