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

  // Patch map register layout: [0] enable, [1] bitmap, [5:2] slot, [8:6] port
  localparam int unsigned KSC_MAP_REG_W = 9;

  function automatic ksc_map_entry_t ksc_map_entry_from_reg(input logic [KSC_MAP_REG_W-1:0] value);
    ksc_map_entry_t entry;
    entry.enable = value[0];
    entry.bitmap = value[1];
    entry.slot   = value[5:2];
    entry.port   = value[8:6];
    return entry;
  endfunction

  function automatic logic [KSC_MAP_REG_W-1:0] ksc_map_entry_to_reg(input ksc_map_entry_t entry);
    return {entry.port, entry.slot, entry.bitmap, entry.enable};
  endfunction

endpackage
