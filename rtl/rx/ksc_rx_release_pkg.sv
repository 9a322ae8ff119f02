// Release unit types: status table entries and the items queued for a port

package ksc_rx_release_pkg;

  import ksc_pkg::*;

  // One list per (round slot, patch slot), list index {round slot, patch slot}
  localparam int unsigned KSC_RELEASE_LISTS = KSC_OPEN_ROUNDS * KSC_SLOTS;
  localparam int unsigned KSC_RELEASE_LIST_W = KSC_ROUND_SLOT_W + KSC_SLOT_W;
  localparam int unsigned KSC_RELEASE_CREDIT_W = $clog2(KSC_RELEASE_DEPTH + 1);
  localparam int unsigned KSC_RELEASE_BUDGET_W = KSC_PERIOD_W + 1;
  // Patch-round beats: one patch beat and up to ceil(624 / 2) defect beats
  localparam int unsigned KSC_RELEASE_BEATS_W = KSC_COUNT_W;
  // Cells of one patch round: up to ceil(624 / 4) defect cells
  localparam int unsigned KSC_RELEASE_CELLS_W = 8;
  // Cycles before a stalled round's window ends at which its unsent lists go
  localparam int unsigned KSC_STALL_CUT_LEAD = 40;
  // Release words that can wait behind a held beat
  localparam int unsigned KSC_RELEASE_WORD_DEPTH = 4;

  // Status of one patch round as its cells arrive
  typedef struct packed {
    ksc_release_rec_e       status;
    logic                   final_seen;
    logic                   started;
    logic                   bitmap;
    logic [KSC_COUNT_W-1:0] count;
    logic [KSC_DIST_W-1:0]  distance;
    logic                   reset;
    logic [KSC_LINK_W-1:0]  link;
    logic [KSC_PATCH_W-1:0] patch;
    logic                   late_sent;
    ksc_release_rec_e       late_status;
  } ksc_release_entry_t;

  typedef enum logic [1:0] {
    ITEM_PATCH  = 2'd0,
    ITEM_DEFECT = 2'd1,
    ITEM_BITMAP = 2'd2
  } ksc_release_item_e;

  // One queued item: a composed patch beat, or a stored cell that becomes
  // one or two defect beats or one bitmap beat. The round number goes out in
  // the beats, and the round index places the item against the live round.
  typedef struct packed {
    ksc_release_item_e      kind;
    logic                   last;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_ROUND_W-1:0] index;
    logic [KSC_WORD_W-1:0]  data;
  } ksc_release_item_t;

  // A round is stale when it lies one to three rounds behind the live round,
  // or is the live round after its window, by round index modulo 2^16. Every
  // other distance is a round still to come.
  function automatic logic ksc_release_stale(input logic [KSC_ROUND_W-1:0] lag, input logic live);
    return (lag != '0 && lag < KSC_ROUND_W'(KSC_OPEN_ROUNDS)) || (lag == '0 && !live);
  endfunction

  // Data status of a final record
  function automatic logic ksc_release_is_data(input ksc_release_rec_e status);
    return status == REC_DATA || status == REC_DATA_RESET;
  endfunction

endpackage
