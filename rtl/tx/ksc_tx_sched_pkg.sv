// Segment scheduler types shared by its parts

package ksc_tx_sched_pkg;

  // Readers of the replay index, in the order they are served
  typedef enum logic [1:0] {
    SOURCE_NAK,
    SOURCE_NEW,
    SOURCE_COPY,
    SOURCE_SWEEP
  } ksc_tx_source_e;

  localparam int unsigned KSC_TX_SOURCES = 3;

endpackage
