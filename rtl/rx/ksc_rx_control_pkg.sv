// Receive control types: register targets and forwarding queue states

package ksc_rx_control_pkg;

  import ksc_pkg::*;

  // Register a transfer is decoded to in its setup phase
  typedef enum logic [4:0] {
    TARGET_NONE         = 5'd0,
    TARGET_ID           = 5'd1,
    TARGET_CTRL         = 5'd2,
    TARGET_PERIOD       = 5'd3,
    TARGET_LATENCY      = 5'd4,
    TARGET_ROUND        = 5'd5,
    TARGET_RETRY_BUDGET = 5'd6,
    TARGET_LANE_CFG     = 5'd7,
    TARGET_LANE_ALLOW   = 5'd8,
    TARGET_VOQ_CAP      = 5'd9,
    TARGET_IRQ_STATUS   = 5'd10,
    TARGET_IRQ_ENABLE   = 5'd11,
    TARGET_COMMIT       = 5'd12,
    TARGET_LANE_STATUS  = 5'd13,
    TARGET_CYCLE        = 5'd14,
    TARGET_FWD_CFG      = 5'd15,
    TARGET_MAP          = 5'd16,
    TARGET_FWD_DATA     = 5'd17,
    TARGET_FWD_ADDR     = 5'd18,
    TARGET_FWD_STATUS   = 5'd19,
    TARGET_TX_STATUS    = 5'd20,
    TARGET_COUNTER      = 5'd21
  } ksc_rx_target_e;

  typedef enum logic [1:0] {
    FWD_IDLE = 2'd0,
    FWD_SEND = 2'd1,
    FWD_WAIT = 2'd2
  } ksc_fwd_state_e;

  // Register offsets inside one link's forwarding block
  localparam logic [3:0] KSC_FWD_DATA_OFFSET = 4'h0;
  localparam logic [3:0] KSC_FWD_ADDR_OFFSET = 4'h4;
  localparam logic [3:0] KSC_FWD_STATUS_OFFSET = 4'h8;
  localparam logic [3:0] KSC_TX_STATUS_OFFSET = 4'hC;

  localparam int unsigned KSC_FWD_TIMEOUT_W = 16;
  localparam int unsigned KSC_FWD_RETRY_W = 4;

  // Register fields. Each field is placed at its lowest bit, and a field
  // without a width here takes the named width from ksc_pkg.
  localparam int unsigned KSC_CTRL_ENABLE_BIT = 0;
  localparam int unsigned KSC_ROUND_VALUE_LSB = 0;
  localparam int unsigned KSC_ROUND_PENDING_BIT = 16;
  localparam int unsigned KSC_RETRY_BUDGET_W = 16;
  localparam int unsigned KSC_LANE_CFG_BAD_LSB = 0;
  localparam int unsigned KSC_LANE_CFG_GOOD_LSB = 4;
  localparam int unsigned KSC_LANE_CFG_INVALID_LSB = 8;
  localparam int unsigned KSC_LANE_MARKERS_W = 4;
  localparam int unsigned KSC_LANE_INVALID_W = 8;
  localparam int unsigned KSC_VOQ_CAP_W = 9;
  localparam int unsigned KSC_COMMIT_ROUND_LSB = 0;
  localparam int unsigned KSC_COMMIT_PENDING_BIT = 16;
  localparam int unsigned KSC_COMMIT_REFUSED_BIT = 17;
  localparam int unsigned KSC_COMMIT_ACTIVE_BIT = 18;
  localparam int unsigned KSC_FWD_CFG_TIMEOUT_LSB = 0;
  localparam int unsigned KSC_FWD_CFG_RETRY_LSB = 16;
  localparam int unsigned KSC_FWD_STATUS_BUSY_BIT = 0;
  localparam int unsigned KSC_FWD_STATUS_ACKED_BIT = 1;
  localparam int unsigned KSC_FWD_STATUS_FAILED_BIT = 2;
  localparam int unsigned KSC_FWD_STATUS_REFUSED_BIT = 3;
  localparam int unsigned KSC_FWD_STATUS_TAG_LSB = 8;
  localparam int unsigned KSC_FWD_STATUS_ATTEMPTS_LSB = 16;
  localparam int unsigned KSC_FWD_STATUS_ATTEMPTS_W = KSC_FWD_RETRY_W;

  // TX_STATUS holds STATUS payload byte 0 and bytes 2 and 3
  localparam int unsigned KSC_TX_STATUS_FLAGS_LSB = 0;
  localparam int unsigned KSC_TX_STATUS_FLAGS_W = 8;
  localparam int unsigned KSC_TX_STATUS_DROPS_LSB = 16;
  localparam int unsigned KSC_TX_STATUS_DROPS_W = 16;

  // Patch map entry
  localparam int unsigned KSC_MAP_ENABLE_BIT = 0;
  localparam int unsigned KSC_MAP_BITMAP_BIT = 1;
  localparam int unsigned KSC_MAP_SLOT_LSB = 2;
  localparam int unsigned KSC_MAP_PORT_LSB = 6;
  localparam int unsigned KSC_MAP_REG_W = KSC_MAP_PORT_LSB + KSC_PORT_W;

  function automatic ksc_map_entry_t ksc_map_entry_from_reg(input logic [KSC_MAP_REG_W-1:0] value);
    ksc_map_entry_t entry;
    entry.enable = value[KSC_MAP_ENABLE_BIT];
    entry.bitmap = value[KSC_MAP_BITMAP_BIT];
    entry.slot   = value[KSC_MAP_SLOT_LSB+:KSC_SLOT_W];
    entry.port   = value[KSC_MAP_PORT_LSB+:KSC_PORT_W];
    return entry;
  endfunction

  function automatic logic [KSC_MAP_REG_W-1:0] ksc_map_entry_to_reg(input ksc_map_entry_t entry);
    logic [KSC_MAP_REG_W-1:0] value;
    value = '0;
    value[KSC_MAP_ENABLE_BIT] = entry.enable;
    value[KSC_MAP_BITMAP_BIT] = entry.bitmap;
    value[KSC_MAP_SLOT_LSB+:KSC_SLOT_W] = entry.slot;
    value[KSC_MAP_PORT_LSB+:KSC_PORT_W] = entry.port;
    return value;
  endfunction

endpackage
