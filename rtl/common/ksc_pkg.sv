// Kagu-SCL shared widths, link formats, cells and port beats

package ksc_pkg;

  // ---------------------------------------------------------------------------
  // Patches and rounds
  // ---------------------------------------------------------------------------

  localparam int unsigned KSC_MAX_PATCHES = 16;
  localparam int unsigned KSC_PATCH_W = 4;
  localparam int unsigned KSC_MIN_DISTANCE = 3;
  localparam int unsigned KSC_MAX_DISTANCE = 25;
  // Distance code (d - 1) / 2: 1 for d = 3 up to 12 for d = 25
  localparam int unsigned KSC_DIST_W = 4;
  localparam logic [KSC_DIST_W-1:0] KSC_DIST_CODE_MIN = 4'd1;
  localparam logic [KSC_DIST_W-1:0] KSC_DIST_CODE_MAX = 4'd12;
  localparam int unsigned KSC_MAX_STABILIZERS = 624;
  localparam int unsigned KSC_STAB_W = 10;
  localparam int unsigned KSC_COUNT_W = 10;
  localparam int unsigned KSC_X_W = 4;
  localparam int unsigned KSC_Y_W = 5;

  localparam int unsigned KSC_WORD_W = 64;
  localparam int unsigned KSC_BYTES_PER_WORD = 8;
  localparam int unsigned KSC_WORD_BITS_W = $clog2(KSC_WORD_W + 1);
  localparam int unsigned KSC_MAX_BEATS = 10;
  localparam int unsigned KSC_BEAT_W = 4;
  localparam int unsigned KSC_HISTORY_DEPTH = KSC_MAX_PATCHES * KSC_MAX_BEATS;

  localparam int unsigned KSC_ROUND_W = 16;
  localparam int unsigned KSC_ROUND_TAG_W = 4;
  localparam int unsigned KSC_OPEN_ROUNDS = 4;
  localparam int unsigned KSC_ROUND_SLOT_W = 2;

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------

  localparam int unsigned KSC_TX_TIME_W = 16;
  localparam int unsigned KSC_CYCLE_W = 24;
  localparam int unsigned KSC_PERIOD_W = 13;
  localparam int unsigned KSC_LATENCY_W = 14;
  localparam int unsigned KSC_PERIOD_MIN = 360;
  localparam int unsigned KSC_PERIOD_MAX = 4096;
  // Release cut-off C: cycles between the last useful cell arrival and T(r)
  localparam int unsigned KSC_CUTOFF_CYCLES = 32;
  localparam int unsigned KSC_LATENCY_MIN = 2 * KSC_CUTOFF_CYCLES;

  // ---------------------------------------------------------------------------
  // Link byte stream and lanes
  // ---------------------------------------------------------------------------

  localparam int unsigned KSC_NUM_LANES = 2;
  localparam int unsigned KSC_LANE_W = 1;
  localparam int unsigned KSC_BLOCK_WORDS = 256;
  localparam int unsigned KSC_BLOCK_W = 8;
  localparam int unsigned KSC_MARKER_BYTES = 4;
  localparam int unsigned KSC_BLOCK_PAYLOAD_BYTES = KSC_BLOCK_WORDS - KSC_MARKER_BYTES;
  localparam int unsigned KSC_MAX_DESKEW_WORDS = 16;

  localparam logic [7:0] KSC_IDLE_BYTE = 8'hFF;
  localparam logic [7:0] KSC_MARKER_SYNC = 8'hF6;
  localparam int unsigned KSC_POINTER_W = 10;
  localparam logic [KSC_POINTER_W-1:0] KSC_POINTER_NONE = '1;

  localparam int unsigned KSC_RESTART_BLOCKS = 8;
  localparam int unsigned KSC_STATUS_INTERVAL = 4096;
  localparam int unsigned KSC_STATUS_IDLE_CYCLES = 16;
  // Header search after a header-check failure accepts numbers up to this far ahead of E
  localparam int unsigned KSC_SEARCH_AHEAD = 16;
  localparam int unsigned KSC_LANE_BAD_MARKERS_DEFAULT = 3;
  localparam int unsigned KSC_LANE_GOOD_MARKERS_DEFAULT = 2;
  localparam int unsigned KSC_LANE_INVALID_CYCLES_DEFAULT = 64;

  typedef logic [KSC_NUM_LANES-1:0] ksc_lane_mask_t;

  // Marker, sent on every lane in words 0 to 3 of a block, byte 0 first
  typedef struct packed {
    logic [7:0]               sync;
    logic                     restart;
    ksc_lane_mask_t           lane_mask;
    logic [KSC_LANE_W-1:0]    lane;
    logic [1:0]               reserved;
    logic [KSC_POINTER_W-1:0] pointer;
    logic [7:0]               check;
  } ksc_marker_t;

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  localparam int unsigned KSC_SEQ_W = 7;
  localparam int unsigned KSC_SEQ_SPACE = 128;
  localparam int unsigned KSC_SEQ_WINDOW = 64;
  localparam int unsigned KSC_LEN_W = 7;
  localparam int unsigned KSC_MAX_PAYLOAD = 78;
  localparam int unsigned KSC_HEADER_BYTES = 5;
  localparam int unsigned KSC_CRC_BYTES = 4;
  localparam int unsigned KSC_MAX_SEGMENT_BYTES = KSC_HEADER_BYTES + KSC_MAX_PAYLOAD + KSC_CRC_BYTES;
  localparam int unsigned KSC_HEADER_CHECK_W = 7;
  localparam int unsigned KSC_HEADER_FIELD_BITS = 33;

  typedef enum logic [1:0] {
    SEG_DATA    = 2'd0,
    SEG_ERASURE = 2'd1,
    SEG_DROP    = 2'd2,
    SEG_CONTROL = 2'd3
  } ksc_seg_kind_e;

  // Coding of a DATA segment; the Rice parameter k equals the code
  typedef enum logic [2:0] {
    CODING_RAW    = 3'd0,
    CODING_SPARSE = 3'd1,
    CODING_RICE2  = 3'd2,
    CODING_RICE3  = 3'd3,
    CODING_RICE4  = 3'd4,
    CODING_RICE5  = 3'd5,
    CODING_RICE6  = 3'd6,
    CODING_PAIR   = 3'd7
  } ksc_coding_e;

  localparam int unsigned KSC_RICE_K_MIN = 2;
  localparam int unsigned KSC_RICE_K_MAX = 6;
  // Independent codings; PAIR is sized beside them as an eighth candidate
  localparam int unsigned KSC_NUM_CODINGS = 7;

  // Inner coding of the new events in a PAIR payload, its first three bits
  typedef enum logic [2:0] {
    INNER_NONE   = 3'd0,
    INNER_SPARSE = 3'd1,
    INNER_RICE2  = 3'd2,
    INNER_RICE3  = 3'd3,
    INNER_RICE4  = 3'd4,
    INNER_RICE5  = 3'd5,
    INNER_RICE6  = 3'd6
  } ksc_inner_coding_e;

  localparam int unsigned KSC_INNER_CODING_W = 3;

  // Coding field of an ERASURE segment
  typedef enum logic [2:0] {
    ERASE_CAUSE_READOUT    = 3'd0,
    ERASE_CAUSE_INCOMPLETE = 3'd1,
    ERASE_CAUSE_HISTORY    = 3'd2
  } ksc_erase_cause_e;

  // Coding field of a CONTROL segment
  typedef enum logic [2:0] {
    CONTROL_STATUS    = 3'd0,
    CONTROL_WRITE_ACK = 3'd1
  } ksc_control_type_e;

  localparam int unsigned KSC_STATUS_PAYLOAD = 8;
  localparam int unsigned KSC_WRITE_ACK_PAYLOAD = 4;

  // Segment header, 40 bits, sent most significant byte first
  typedef struct packed {
    ksc_seg_kind_e                 kind;
    logic [2:0]                    coding;
    logic                          replay;
    logic                          reset;
    logic [KSC_PATCH_W-1:0]        patch;
    logic [KSC_DIST_W-1:0]         distance;
    logic [KSC_ROUND_TAG_W-1:0]    round;
    logic [KSC_SEQ_W-1:0]          seq;
    logic [KSC_LEN_W-1:0]          length;
    logic [KSC_HEADER_CHECK_W-1:0] check;
  } ksc_seg_header_t;

  // Per-patch compression mode
  typedef enum logic [1:0] {
    COMP_AUTO   = 2'd0,
    COMP_RAW    = 2'd1,
    COMP_SPARSE = 2'd2,
    COMP_RICE   = 2'd3
  } ksc_comp_mode_e;

  // Per-patch pair mode: never, as a candidate, or whenever the patch may pair
  typedef enum logic [1:0] {
    PAIR_OFF    = 2'd0,
    PAIR_AUTO   = 2'd1,
    PAIR_ALWAYS = 2'd2
  } ksc_pair_mode_e;

  // ---------------------------------------------------------------------------
  // Return lane messages
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    MSG_NAK   = 8'h01,
    MSG_WRITE = 8'h02,
    MSG_LANE  = 8'h03,
    // Report-only NAK: a loss the receiver will not have retried
    MSG_NAK_REPORT = 8'h04
  } ksc_msg_type_e;

  localparam int unsigned KSC_NAK_BYTES = 3;
  localparam int unsigned KSC_WRITE_BYTES = 8;
  localparam int unsigned KSC_LANE_MSG_BYTES = 3;
  localparam int unsigned KSC_TX_ADDR_W = 8;
  localparam int unsigned KSC_TAG_W = 8;

  // ---------------------------------------------------------------------------
  // Transmit registers (reached through WRITE messages)
  // ---------------------------------------------------------------------------

  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_CTRL = 8'h00;
  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_SEND_DEADLINE = 8'h01;
  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_RETRY_HORIZON = 8'h02;
  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_COMMIT = 8'h04;
  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_KEY_INTERVAL = 8'h05;
  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_NAK_WAIT = 8'h06;
  localparam logic [KSC_TX_ADDR_W-1:0] KSC_TX_REG_PATCH_BASE = 8'h10;

  // WRITE_ACK status byte
  localparam logic [7:0] KSC_WRITE_DONE = 8'd0;
  localparam logic [7:0] KSC_WRITE_UNKNOWN = 8'd1;
  localparam logic [7:0] KSC_WRITE_COMMIT_REFUSED = 8'd2;
  localparam logic [7:0] KSC_WRITE_VALUE_REFUSED = 8'd3;

  localparam int unsigned KSC_KEY_INTERVAL_W = 4;
  localparam int unsigned KSC_KEY_INTERVAL_DEFAULT = 8;
  localparam int unsigned KSC_NAK_WAIT_DEFAULT = 1024;

  typedef struct packed {
    ksc_pair_mode_e        pair_mode;
    logic                  history_reset;
    ksc_comp_mode_e        comp_mode;
    logic [KSC_DIST_W-1:0] distance;
    logic                  enable;
  } ksc_tx_patch_cfg_t;

  typedef struct packed {
    logic                                    enable;
    logic [KSC_TX_TIME_W-1:0]                send_deadline;
    logic [KSC_TX_TIME_W-1:0]                retry_horizon;
    logic [KSC_KEY_INTERVAL_W-1:0]           key_interval;
    logic [KSC_TX_TIME_W-1:0]                nak_wait;
    ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] patch_old;
    ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] patch_new;
    logic [KSC_ROUND_W-1:0]                  switch_round;
    logic                                    switch_valid;
    // The versions changed at the last edge
    logic                                    commit;
  } ksc_tx_cfg_t;

  // ---------------------------------------------------------------------------
  // Transmit internal streams
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   erasure;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
  } ksc_ingest_user_t;

  typedef enum logic [1:0] {
    ROUND_OK         = 2'd0,
    ROUND_READOUT    = 2'd1,
    ROUND_INCOMPLETE = 2'd2,
    ROUND_HISTORY    = 2'd3
  } ksc_round_status_e;

  // Ingest to coder, one event word per cycle
  typedef struct packed {
    logic [KSC_WORD_W-1:0]    events;
    logic [KSC_PATCH_W-1:0]   patch;
    logic [KSC_ROUND_W-1:0]   round;
    logic [KSC_DIST_W-1:0]    distance;
    ksc_comp_mode_e           comp_mode;
    logic [KSC_BEAT_W-1:0]    beat;
    logic                     first;
    logic                     last;
    logic                     has_events;
    ksc_round_status_e        status;
    logic                     reset;
    logic [KSC_TX_TIME_W-1:0] strobe_time;
    // Pair coding: D(r - 1) at this beat, whether the event history holds
    // round r - 1 of this patch as a DATA round with the previous tag, and
    // the patch's pair mode
    logic [KSC_WORD_W-1:0]    prev_events;
    logic                     prev_data;
    ksc_pair_mode_e           pair_mode;
  } ksc_event_beat_t;

  // Coder to pair state: the coding decision of one DATA round
  typedef struct packed {
    logic [KSC_PATCH_W-1:0] patch;
    logic                   paired;
  } ksc_pair_decision_t;

  // Coder to framer: descriptor on the first word, payload bytes little-endian
  typedef struct packed {
    ksc_seg_kind_e            kind;
    logic [2:0]               coding;
    logic                     reset;
    logic [KSC_PATCH_W-1:0]   patch;
    logic [KSC_DIST_W-1:0]    distance;
    logic [KSC_ROUND_W-1:0]   round;
    logic [KSC_LEN_W-1:0]     length;
    logic [KSC_TX_TIME_W-1:0] strobe_time;
  } ksc_tx_seg_desc_t;

  typedef struct packed {
    ksc_tx_seg_desc_t      desc;
    logic                  first;
    logic                  last;
    logic [3:0]            bytes;
    logic [KSC_WORD_W-1:0] data;
  } ksc_tx_payload_t;

  // ---------------------------------------------------------------------------
  // Receive build sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned KSC_NUM_LINKS = 8;
  localparam int unsigned KSC_NUM_PORTS = 8;
  localparam int unsigned KSC_LINK_W = 3;
  localparam int unsigned KSC_PORT_W = 3;
  localparam int unsigned KSC_SLOTS = 16;
  localparam int unsigned KSC_SLOT_W = 4;
  localparam int unsigned KSC_VOQ_DEPTH = 256;
  localparam int unsigned KSC_RELEASE_DEPTH = 512;
  localparam int unsigned KSC_SEGBUF_BYTES = 512;
  localparam int unsigned KSC_SEGBUF_WORDS = KSC_SEGBUF_BYTES / KSC_BYTES_PER_WORD;
  localparam int unsigned KSC_SEGBUF_INDEX_W = $clog2(KSC_SEGBUF_WORDS);
  localparam int unsigned KSC_SEGBUF_REGION_WORDS =
      (KSC_MAX_PAYLOAD + KSC_BYTES_PER_WORD - 1) / KSC_BYTES_PER_WORD;
  localparam int unsigned KSC_TXBUF_WORDS = 256;
  localparam int unsigned KSC_REPLAY_ENTRIES = 128;
  // Reference store of pair coding: round slots by patches by event words
  localparam int unsigned KSC_REF_SLOTS = KSC_OPEN_ROUNDS;
  localparam int unsigned KSC_REF_WORDS = KSC_REF_SLOTS * KSC_MAX_PATCHES * KSC_MAX_BEATS;

  // ---------------------------------------------------------------------------
  // Release records, one 4-bit record per patch slot
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    REC_UNUSED     = 4'd0,
    REC_DATA       = 4'd1,
    REC_DATA_RESET = 4'd2,
    REC_MISSING    = 4'd3,
    REC_CORRUPTED  = 4'd4,
    REC_DROPPED    = 4'd5,
    REC_READOUT    = 4'd6,
    REC_INCOMPLETE = 4'd7,
    REC_OVERFLOW   = 4'd8,
    REC_LATE       = 4'd9,
    REC_HISTORY    = 4'd10,
    REC_REFERENCE  = 4'd11
  } ksc_release_rec_e;

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CELL_DEFECT = 2'd0,
    CELL_BITMAP = 2'd1,
    CELL_FINAL  = 2'd2
  } ksc_cell_kind_e;

  typedef struct packed {
    ksc_cell_kind_e              kind;
    logic                        last;
    logic [KSC_LINK_W-1:0]       link;
    logic [KSC_PATCH_W-1:0]      patch;
    logic [KSC_SLOT_W-1:0]       slot;
    logic [KSC_ROUND_SLOT_W-1:0] round_slot;
  } ksc_cell_tag_t;

  typedef struct packed {
    ksc_cell_tag_t         tag;
    logic [KSC_WORD_W-1:0] data;
  } ksc_cell_t;

  localparam int unsigned KSC_CELL_W = $bits(ksc_cell_t);

  // Compact defect record inside a cell
  typedef struct packed {
    logic               stype;
    logic [KSC_Y_W-1:0] y;
    logic [KSC_X_W-1:0] x;
  } ksc_cell_record_t;

  localparam int unsigned KSC_RECORDS_PER_CELL = 4;

  // Patch round summary, carried by a FINAL cell or a last DEFECT cell
  typedef struct packed {
    ksc_release_rec_e       status;
    logic [KSC_COUNT_W-1:0] count;
    logic [KSC_DIST_W-1:0]  distance;
    logic                   reset;
    logic [1:0]             reserved;
  } ksc_final_info_t;

  typedef struct packed {
    ksc_final_info_t                                  final_info;
    logic [2:0]                                       records;
    ksc_cell_record_t [KSC_RECORDS_PER_CELL-1:0]      record;
  } ksc_defect_cell_t;

  typedef struct packed {
    ksc_final_info_t final_info;
    logic [42:0]     reserved;
  } ksc_final_cell_t;

  // ---------------------------------------------------------------------------
  // Decoder port beats
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    BEAT_RELEASE = 3'd0,
    BEAT_PATCH   = 3'd1,
    BEAT_DEFECT  = 3'd2,
    BEAT_BITMAP  = 3'd3,
    BEAT_LATE    = 3'd4
  } ksc_beat_kind_e;

  typedef struct packed {
    ksc_beat_kind_e         kind;
    logic [KSC_ROUND_W-1:0] round;
  } ksc_port_user_t;

  typedef ksc_release_rec_e [KSC_SLOTS-1:0] ksc_release_word_t;

  typedef struct packed {
    logic [KSC_LINK_W-1:0]  link;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_DIST_W-1:0]  distance;
    logic [KSC_SLOT_W-1:0]  slot;
    logic                   reset;
    logic                   bitmap;
    logic [KSC_COUNT_W-1:0] count;
    logic [20:0]            reserved;
  } ksc_patch_beat_t;

  typedef struct packed {
    logic                   valid;
    logic                   stype;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
    logic [4:0]             y;
    logic [4:0]             x;
  } ksc_defect_record_t;

  typedef ksc_defect_record_t [1:0] ksc_defect_beat_t;

  typedef struct packed {
    logic [KSC_LINK_W-1:0]  link;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_SLOT_W-1:0]  slot;
    ksc_release_rec_e       status;
    logic [32:0]            reserved;
  } ksc_late_beat_t;

  // ---------------------------------------------------------------------------
  // Receive internal streams
  // ---------------------------------------------------------------------------

  // Lane receiver to segment checker: up to two logical bytes per cycle
  typedef struct packed {
    logic [1:0]               valid;
    logic [1:0][7:0]          data;
    logic                     block_start;
    logic                     restart;
    ksc_lane_mask_t           lane_mask;
    logic [KSC_POINTER_W-1:0] pointer;
    // Logical bytes were dropped, so the receiver has lost its place
    logic                     lost;
  } ksc_rx_bytes_t;

  // Segment checker to reconstruction: descriptor on the first word
  typedef struct packed {
    ksc_seg_kind_e          kind;
    logic [2:0]             coding;
    logic                   reset;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_DIST_W-1:0]  distance;
    logic [KSC_ROUND_W-1:0] round;
    logic [KSC_ROUND_W-1:0] round_index;
    logic [KSC_LEN_W-1:0]   length;
    logic [KSC_COUNT_W-1:0] raw_count;
    ksc_release_rec_e       status;
    logic [KSC_SEQ_W-1:0]   seq;
  } ksc_rx_seg_desc_t;

  typedef struct packed {
    ksc_rx_seg_desc_t      desc;
    logic                  first;
    logic                  last;
    logic [3:0]            bytes;
    logic [KSC_WORD_W-1:0] data;
  } ksc_rx_payload_t;

  // ---------------------------------------------------------------------------
  // Receive configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  enable;
    logic                  bitmap;
    logic [KSC_SLOT_W-1:0] slot;
    logic [KSC_PORT_W-1:0] port;
  } ksc_map_entry_t;

  typedef ksc_map_entry_t [KSC_MAX_PATCHES-1:0] ksc_link_map_t;

  typedef struct packed {
    logic [KSC_PERIOD_W-1:0]  period;
    logic [KSC_LATENCY_W-1:0] latency;
  } ksc_rx_timing_t;

  // Two committed versions. The new one applies from the round whose strobe
  // index is switch_index; switch_round is the number software wrote.
  typedef struct packed {
    logic                   old_valid;
    logic                   new_valid;
    logic [KSC_ROUND_W-1:0] switch_round;
    logic [KSC_ROUND_W-1:0] switch_index;
    logic                   switch_reached;
    ksc_rx_timing_t         timing_old;
    ksc_rx_timing_t         timing_new;
  } ksc_rx_version_t;

  typedef struct packed {
    logic                     enable;
    logic [KSC_PERIOD_W-1:0]  period;
    logic [KSC_LATENCY_W-1:0] latency;
    logic [15:0]              retry_budget;
    logic [3:0]               bad_markers;
    logic [3:0]               good_markers;
    logic [7:0]               invalid_cycles;
    logic [8:0]               voq_cap;
  } ksc_rx_cfg_t;

  // ---------------------------------------------------------------------------
  // Receive registers (APB byte addresses)
  // ---------------------------------------------------------------------------

  localparam int unsigned KSC_APB_ADDR_W = 12;
  localparam logic [31:0] KSC_RX_ID = 32'h4B53_4331;

  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_ID = 12'h000;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_CTRL = 12'h004;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_PERIOD = 12'h008;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_LATENCY = 12'h00C;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_ROUND = 12'h010;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_RETRY_BUDGET = 12'h014;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_LANE_CFG = 12'h018;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_LANE_ALLOW = 12'h01C;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_VOQ_CAP = 12'h020;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_IRQ_STATUS = 12'h024;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_IRQ_ENABLE = 12'h028;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_COMMIT = 12'h02C;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_LANE_STATUS = 12'h030;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_CYCLE = 12'h034;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_FWD_CFG = 12'h038;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_MAP_BASE = 12'h100;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_FWD_BASE = 12'h400;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_LINK_CNT_BASE = 12'h800;
  localparam logic [KSC_APB_ADDR_W-1:0] KSC_REG_PORT_CNT_BASE = 12'hC00;

  localparam int unsigned KSC_FWD_STRIDE = 16;
  localparam int unsigned KSC_FWD_TIMEOUT_DEFAULT = 4096;
  localparam int unsigned KSC_FWD_RETRIES_DEFAULT = 3;
  localparam int unsigned KSC_PERIOD_DEFAULT = 360;
  localparam int unsigned KSC_LATENCY_DEFAULT = 1024;
  localparam int unsigned KSC_RETRY_BUDGET_DEFAULT = 512;
  // A replay is given up once 1,930 bytes have been written behind its first
  // byte, which two lanes need at least 965 cycles to send. A larger send
  // deadline could keep an entry live after the store has dropped it.
  localparam int unsigned KSC_SEND_DEADLINE_MAX = 965;
  localparam int unsigned KSC_SEND_DEADLINE_DEFAULT = KSC_SEND_DEADLINE_MAX;
  localparam int unsigned KSC_LINK_CNT_STRIDE = 64;
  localparam int unsigned KSC_PORT_CNT_STRIDE = 32;

  // Interrupt causes (IRQ_STATUS bits)
  localparam int unsigned KSC_IRQ_RESTART = 0;
  localparam int unsigned KSC_IRQ_LANE_DOWN = 1;
  localparam int unsigned KSC_IRQ_LANE_UP = 2;
  localparam int unsigned KSC_IRQ_DECODER_FAULT = 3;
  localparam int unsigned KSC_IRQ_FWD_FAIL = 4;
  localparam int unsigned KSC_IRQ_CONFIG_ERROR = 5;
  localparam int unsigned KSC_IRQ_NUMBERING = 6;
  localparam int unsigned KSC_IRQ_WORD_DROP = 7;
  localparam int unsigned KSC_IRQ_REFERENCE = 8;
  localparam int unsigned KSC_IRQ_W = 9;

  // Per-link counters, in register order
  typedef enum logic [3:0] {
    LCNT_SEGMENTS   = 4'd0,
    LCNT_HEADER_BAD = 4'd1,
    LCNT_CRC_BAD    = 4'd2,
    LCNT_MISSING    = 4'd3,
    LCNT_DUPLICATE  = 4'd4,
    LCNT_NAK_SENT   = 4'd5,
    LCNT_REPLAY_OK  = 4'd6,
    LCNT_NUMBERING  = 4'd7,
    LCNT_WINDOW     = 4'd8,
    LCNT_OVERFLOW   = 4'd9,
    LCNT_LANE_DOWN  = 4'd10,
    LCNT_RESTART    = 4'd11,
    LCNT_BUFFER     = 4'd12,
    LCNT_DISABLED   = 4'd13,
    LCNT_PAIR       = 4'd14,
    LCNT_REFERENCE  = 4'd15
  } ksc_link_counter_e;

  localparam int unsigned KSC_LINK_COUNTERS = 16;

  // Per-port counters, in register order
  typedef enum logic [2:0] {
    PCNT_FAULT_CYCLES = 3'd0,
    PCNT_STALL_DROPS  = 3'd1,
    PCNT_LATE         = 3'd2,
    PCNT_ERASURES     = 3'd3,
    PCNT_DELIVERED    = 3'd4,
    PCNT_BUDGET       = 3'd5,
    PCNT_WORD_DROP    = 3'd6
  } ksc_port_counter_e;

  localparam int unsigned KSC_PORT_COUNTERS = 7;

  // ---------------------------------------------------------------------------
  // Helpers for constant use
  // ---------------------------------------------------------------------------

  // Stabilizer count n = d * d - 1 from the distance code c = (d - 1) / 2
  function automatic logic [KSC_STAB_W-1:0] ksc_stabilizers(input logic [KSC_DIST_W-1:0] code);
    unique case (code)
      4'd1: return 10'd8;
      4'd2: return 10'd24;
      4'd3: return 10'd48;
      4'd4: return 10'd80;
      4'd5: return 10'd120;
      4'd6: return 10'd168;
      4'd7: return 10'd224;
      4'd8: return 10'd288;
      4'd9: return 10'd360;
      4'd10: return 10'd440;
      4'd11: return 10'd528;
      4'd12: return 10'd624;
      default: return 10'd0;
    endcase
  endfunction

  // Row width W = (d + 1) / 2 of one stabilizer type
  function automatic logic [KSC_X_W-1:0] ksc_row_width(input logic [KSC_DIST_W-1:0] code);
    return KSC_X_W'(code) + 4'd1;
  endfunction

  // Event beats per patch round, ceil(n / 64), as a constant table
  function automatic logic [KSC_BEAT_W-1:0] ksc_beats(input logic [KSC_DIST_W-1:0] code);
    unique case (code)
      4'd1, 4'd2, 4'd3: return 4'd1;
      4'd4, 4'd5: return 4'd2;
      4'd6: return 4'd3;
      4'd7: return 4'd4;
      4'd8: return 4'd5;
      4'd9: return 4'd6;
      4'd10: return 4'd7;
      4'd11: return 4'd9;
      4'd12: return 4'd10;
      default: return 4'd0;
    endcase
  endfunction

  // SPARSE index width ceil(log2 n)
  function automatic logic [3:0] ksc_index_width(input logic [KSC_DIST_W-1:0] code);
    unique case (code)
      4'd1: return 4'd3;
      4'd2: return 4'd5;
      4'd3: return 4'd6;
      4'd4, 4'd5: return 4'd7;
      4'd6, 4'd7: return 4'd8;
      4'd8, 4'd9, 4'd10: return 4'd9;
      4'd11, 4'd12: return 4'd10;
      default: return 4'd0;
    endcase
  endfunction

  // RAW payload bytes ceil(n / 8)
  function automatic logic [KSC_LEN_W-1:0] ksc_raw_bytes(input logic [KSC_DIST_W-1:0] code);
    unique case (code)
      4'd1: return 7'd1;
      4'd2: return 7'd3;
      4'd3: return 7'd6;
      4'd4: return 7'd10;
      4'd5: return 7'd15;
      4'd6: return 7'd21;
      4'd7: return 7'd28;
      4'd8: return 7'd36;
      4'd9: return 7'd45;
      4'd10: return 7'd55;
      4'd11: return 7'd66;
      4'd12: return 7'd78;
      default: return 7'd0;
    endcase
  endfunction

  // True when round r falls at or after the switch round, modulo 2^16
  function automatic logic ksc_round_at_or_after(input logic [KSC_ROUND_W-1:0] round,
                                                 input logic [KSC_ROUND_W-1:0] switch_round);
    logic [KSC_ROUND_W-1:0] diff;
    diff = round - switch_round;
    return !diff[KSC_ROUND_W-1];
  endfunction

  // Version of the round with strobe index index. Until the switch strobe has
  // been seen only that strobe's own round can match. After it every open
  // round lies within four strobes of the switch until the map settles and
  // copies the new version to the old, so the sign of the distance is exact
  // for as long as the choice matters.
  function automatic logic ksc_rx_use_new(input logic new_valid,
                                          input logic switch_reached,
                                          input logic [KSC_ROUND_W-1:0] switch_index,
                                          input logic [KSC_ROUND_W-1:0] index);
    logic [KSC_ROUND_W-1:0] diff;
    diff = index - switch_index;
    return new_valid && (switch_reached ? !diff[KSC_ROUND_W-1] : (diff == '0));
  endfunction

  function automatic logic ksc_distance_valid(input logic [KSC_DIST_W-1:0] code);
    return code >= KSC_DIST_CODE_MIN && code <= KSC_DIST_CODE_MAX;
  endfunction

endpackage
