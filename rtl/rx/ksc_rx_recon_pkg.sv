// Reconstruction types shared by the segment front end and the cell packer

package ksc_rx_recon_pkg;

  import ksc_pkg::*;

  localparam int unsigned KSC_RECON_CELLS_W = 9;
  localparam int unsigned KSC_RECON_RECIP_W = 11;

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

endpackage
