// Reconstruction types and tables shared by its modules

package ksc_rx_recon_pkg;

  import ksc_pkg::*;

  localparam int unsigned KSC_RECON_CELLS_W = 9;
  localparam int unsigned KSC_RECON_RECIP_W = 11;

  // Row reciprocals ceil(2^11 / W) with W = code + 1, by distance code
  localparam logic [15:0][KSC_RECON_RECIP_W-1:0] KSC_RECON_ROW_RECIPROCAL = {
    11'd0,
    11'd0,
    11'd0,
    11'd158,
    11'd171,
    11'd187,
    11'd205,
    11'd228,
    11'd256,
    11'd293,
    11'd342,
    11'd410,
    11'd512,
    11'd683,
    11'd1024,
    11'd0
  };

  // Defect bound reciprocals ceil(2^13 / q), by field width q
  localparam logic [15:0][11:0] KSC_RECON_BOUND_RECIPROCAL = {
    12'd0,
    12'd0,
    12'd0,
    12'd0,
    12'd0,
    12'd820,
    12'd911,
    12'd1024,
    12'd1171,
    12'd1366,
    12'd1639,
    12'd2048,
    12'd2731,
    12'd0,
    12'd0,
    12'd0
  };

  // Most defects that bits of SPARSE or RICE k codes can hold: SPARSE fields
  // are index-width bits and a RICE k code at least k + 1 bits
  function automatic logic [KSC_COUNT_W-1:0] ksc_recon_code_bound(
      input logic [2:0] coding, input logic [KSC_DIST_W-1:0] distance,
      input logic [KSC_LEN_W+2:0] bits);
    logic [3:0] shortest;
    logic [KSC_LEN_W+14:0] product;
    shortest = (coding == 3'(CODING_SPARSE)) ? ksc_index_width(distance) : (4'(coding) + 4'd1);
    product = (KSC_LEN_W + 15)'(bits) * (KSC_LEN_W + 15)'(KSC_RECON_BOUND_RECIPROCAL[shortest]);
    return KSC_COUNT_W'(product >> 13);
  endfunction

  // What the packer needs to close one segment
  typedef struct packed {
    logic                         status_only;
    ksc_release_rec_e             status;
    logic                         reset;
    logic [KSC_DIST_W-1:0]        distance;
    logic [KSC_PATCH_W-1:0]       patch;
    logic [KSC_ROUND_SLOT_W-1:0]  round_slot;
    logic [KSC_SLOT_W-1:0]        slot;
    logic [KSC_PORT_W-1:0]        port;
    logic [KSC_RECON_CELLS_W-1:0] cells;
  } ksc_recon_context_t;

  // Record mapper settings of one distance
  typedef struct packed {
    logic [KSC_STAB_W-1:0]        half;
    logic [KSC_X_W-1:0]           width;
    logic [KSC_RECON_RECIP_W-1:0] reciprocal;
  } ksc_recon_layout_t;

  // Cell with its port, as queued for the VOQ store
  typedef struct packed {
    logic [KSC_PORT_W-1:0] port;
    ksc_cell_t             queued;
  } ksc_recon_out_t;

  // Reference store RAM: one row of event words per round slot and patch
  localparam int unsigned KSC_RECON_REF_ADDR_W = $clog2(KSC_REF_WORDS);

  function automatic logic [KSC_RECON_REF_ADDR_W-1:0] ksc_recon_ref_address(
      input logic [KSC_ROUND_SLOT_W-1:0] slot, input logic [KSC_PATCH_W-1:0] patch,
      input logic [KSC_BEAT_W-1:0] word);
    logic [KSC_RECON_REF_ADDR_W-1:0] row;
    row = KSC_RECON_REF_ADDR_W'({slot, patch});
    return (row << 3) + (row << 1) + KSC_RECON_REF_ADDR_W'(word);
  endfunction

  // Reference tag of one patch round: round slot by patch
  typedef struct packed {
    logic                     valid;
    logic [KSC_ROUND_W-1:0]   round;
    logic [KSC_DIST_W-1:0]    distance;
    logic [KSC_COUNT_W-1:0]   count;
    logic [KSC_MAX_BEATS-1:0] mask;
  } ksc_recon_ref_tag_t;

endpackage
