// The software register header against the RTL: its names against the packages, and its
// addresses, fields, reset values, error answers and interrupts against both builds back to back
`timescale 1ns / 1ps

module tb_regs_header;

  import ksc_pkg::*;
  import ksc_rx_control_pkg::*;
  import tb_ksc_common_pkg::*;

  parameter int unsigned NUM_LINKS = 8;
  parameter int unsigned NUM_PORTS = 8;

  import "DPI-C" function int ksc_header_count();
  import "DPI-C" function string ksc_header_name(int index);
  import "DPI-C" function longint ksc_header_value(int index);
  import "DPI-C" function int unsigned ksc_header_address(
    int kind,
    int first,
    int second
  );

  // Address kinds of ksc_header_address
  localparam int KindMap = 0;
  localparam int KindFwdData = 1;
  localparam int KindFwdAddr = 2;
  localparam int KindFwdStatus = 3;
  localparam int KindTxStatus = 4;
  localparam int KindLinkCnt = 5;
  localparam int KindPortCnt = 6;
  localparam int KindLaneShift = 7;
  localparam int KindTxPatch = 8;

  // ---------------------------------------------------------------------------
  // Header values by name
  // ---------------------------------------------------------------------------

  longint header[string];
  bit compared[string];

  function automatic longint field_mask(input int unsigned shift, input int unsigned width);
    return ((64'd1 << width) - 1) << shift;
  endfunction

  // Looks a name up in the header and compares it with the RTL's value
  task automatic expect_value(input string name, input longint value);
    if (!header.exists(name)) begin
      tb_check(1'b0, {name, " is missing from the header"});
      return;
    end
    compared[name] = 1'b1;
    tb_check(header[name] == value, $sformatf(
             "%s is 0x%0h in the header and 0x%0h in the RTL", name, header[name], value));
  endtask

  // A field as SHIFT, WIDTH and MASK
  task automatic expect_field(input string prefix, input int unsigned shift,
                              input int unsigned width);
    expect_value({prefix, "_SHIFT"}, shift);
    expect_value({prefix, "_WIDTH"}, width);
    expect_value({prefix, "_MASK"}, field_mask(shift, width));
  endtask

  // Field of a packed transmit patch configuration, found by setting it alone
  function automatic int unsigned patch_field_shift(input ksc_tx_patch_cfg_t ones);
    for (int unsigned b = 0; b < $bits(ksc_tx_patch_cfg_t); b++) begin
      if (ones[b]) return b;
    end
    return 0;
  endfunction

  function automatic int unsigned patch_field_width(input ksc_tx_patch_cfg_t ones);
    return $countones(ones);
  endfunction

  task automatic compare_names();
    ksc_tx_patch_cfg_t ones;
    int unsigned lane_cfg_reset;
    int unsigned fwd_cfg_reset;

    for (int i = 0; i < ksc_header_count(); i++) begin
      string name;
      name = ksc_header_name(i);
      tb_check(!header.exists(name), {"header name listed twice: ", name});
      header[name] = ksc_header_value(i);
    end

    // Global registers
    expect_value("KSC_RX_REG_ID", KSC_REG_ID);
    expect_value("KSC_RX_REG_CTRL", KSC_REG_CTRL);
    expect_value("KSC_RX_REG_PERIOD", KSC_REG_PERIOD);
    expect_value("KSC_RX_REG_LATENCY", KSC_REG_LATENCY);
    expect_value("KSC_RX_REG_ROUND", KSC_REG_ROUND);
    expect_value("KSC_RX_REG_RETRY_BUDGET", KSC_REG_RETRY_BUDGET);
    expect_value("KSC_RX_REG_LANE_CFG", KSC_REG_LANE_CFG);
    expect_value("KSC_RX_REG_LANE_ALLOW", KSC_REG_LANE_ALLOW);
    expect_value("KSC_RX_REG_VOQ_CAP", KSC_REG_VOQ_CAP);
    expect_value("KSC_RX_REG_IRQ_STATUS", KSC_REG_IRQ_STATUS);
    expect_value("KSC_RX_REG_IRQ_ENABLE", KSC_REG_IRQ_ENABLE);
    expect_value("KSC_RX_REG_COMMIT", KSC_REG_COMMIT);
    expect_value("KSC_RX_REG_LANE_STATUS", KSC_REG_LANE_STATUS);
    expect_value("KSC_RX_REG_CYCLE", KSC_REG_CYCLE);
    expect_value("KSC_RX_REG_FWD_CFG", KSC_REG_FWD_CFG);
    expect_value("KSC_RX_ID_VALUE", KSC_RX_ID);

    // Global register fields and reset values
    expect_field("KSC_RX_CTRL_ENABLE", KSC_CTRL_ENABLE_BIT, 1);
    expect_value("KSC_RX_CTRL_RESET", 0);
    expect_field("KSC_RX_PERIOD_VALUE", 0, KSC_PERIOD_W);
    expect_value("KSC_RX_PERIOD_RESET", KSC_PERIOD_DEFAULT);
    expect_field("KSC_RX_LATENCY_VALUE", 0, KSC_LATENCY_W);
    expect_value("KSC_RX_LATENCY_RESET", KSC_LATENCY_DEFAULT);
    expect_field("KSC_RX_ROUND_VALUE", KSC_ROUND_VALUE_LSB, KSC_ROUND_W);
    expect_field("KSC_RX_ROUND_PENDING", KSC_ROUND_PENDING_BIT, 1);
    expect_value("KSC_RX_ROUND_RESET", field_mask(KSC_ROUND_VALUE_LSB, KSC_ROUND_W));
    expect_field("KSC_RX_RETRY_BUDGET_VALUE", 0, KSC_RETRY_BUDGET_W);
    expect_value("KSC_RX_RETRY_BUDGET_RESET", KSC_RETRY_BUDGET_DEFAULT);
    expect_field("KSC_RX_LANE_CFG_BAD", KSC_LANE_CFG_BAD_LSB, KSC_LANE_MARKERS_W);
    expect_field("KSC_RX_LANE_CFG_GOOD", KSC_LANE_CFG_GOOD_LSB, KSC_LANE_MARKERS_W);
    expect_field("KSC_RX_LANE_CFG_INVALID", KSC_LANE_CFG_INVALID_LSB, KSC_LANE_INVALID_W);
    lane_cfg_reset = (KSC_LANE_BAD_MARKERS_DEFAULT << KSC_LANE_CFG_BAD_LSB) |
        (KSC_LANE_GOOD_MARKERS_DEFAULT << KSC_LANE_CFG_GOOD_LSB) |
        (KSC_LANE_INVALID_CYCLES_DEFAULT << KSC_LANE_CFG_INVALID_LSB);
    expect_value("KSC_RX_LANE_CFG_RESET", lane_cfg_reset);
    expect_value("KSC_RX_LANE_WIDTH", KSC_NUM_LANES);
    expect_value("KSC_RX_LANE_STATUS_RESET", 0);
    expect_value("KSC_RX_LANE_ALLOW_RESET(2)", field_mask(0, 2 * KSC_NUM_LANES));
    expect_value("KSC_RX_LANE_ALLOW_RESET(8)", field_mask(0, 8 * KSC_NUM_LANES));
    expect_field("KSC_RX_VOQ_CAP_VALUE", 0, KSC_VOQ_CAP_W);
    expect_value("KSC_RX_VOQ_CAP_RESET", KSC_VOQ_DEPTH);
    expect_value("KSC_RX_IRQ_RESTART_SHIFT", KSC_IRQ_RESTART);
    expect_value("KSC_RX_IRQ_LANE_DOWN_SHIFT", KSC_IRQ_LANE_DOWN);
    expect_value("KSC_RX_IRQ_LANE_UP_SHIFT", KSC_IRQ_LANE_UP);
    expect_value("KSC_RX_IRQ_DECODER_FAULT_SHIFT", KSC_IRQ_DECODER_FAULT);
    expect_value("KSC_RX_IRQ_FWD_FAIL_SHIFT", KSC_IRQ_FWD_FAIL);
    expect_value("KSC_RX_IRQ_CONFIG_ERROR_SHIFT", KSC_IRQ_CONFIG_ERROR);
    expect_value("KSC_RX_IRQ_NUMBERING_SHIFT", KSC_IRQ_NUMBERING);
    expect_value("KSC_RX_IRQ_WORD_DROP_SHIFT", KSC_IRQ_WORD_DROP);
    expect_value("KSC_RX_IRQ_REFERENCE_SHIFT", KSC_IRQ_REFERENCE);
    expect_value("KSC_RX_IRQ_WIDTH", KSC_IRQ_W);
    expect_value("KSC_RX_IRQ_MASK", field_mask(0, KSC_IRQ_W));
    expect_value("KSC_RX_IRQ_STATUS_RESET", 0);
    expect_value("KSC_RX_IRQ_ENABLE_RESET", 0);
    expect_field("KSC_RX_COMMIT_ROUND", KSC_COMMIT_ROUND_LSB, KSC_ROUND_W);
    expect_field("KSC_RX_COMMIT_PENDING", KSC_COMMIT_PENDING_BIT, 1);
    expect_field("KSC_RX_COMMIT_REFUSED", KSC_COMMIT_REFUSED_BIT, 1);
    expect_field("KSC_RX_COMMIT_ACTIVE", KSC_COMMIT_ACTIVE_BIT, 1);
    expect_value("KSC_RX_COMMIT_RESET", 0);
    expect_field("KSC_RX_CYCLE_VALUE", 0, KSC_CYCLE_W);
    expect_field("KSC_RX_FWD_CFG_TIMEOUT", KSC_FWD_CFG_TIMEOUT_LSB, KSC_FWD_TIMEOUT_W);
    expect_field("KSC_RX_FWD_CFG_RETRY", KSC_FWD_CFG_RETRY_LSB, KSC_FWD_RETRY_W);
    fwd_cfg_reset = (KSC_FWD_TIMEOUT_DEFAULT << KSC_FWD_CFG_TIMEOUT_LSB) |
        (KSC_FWD_RETRIES_DEFAULT << KSC_FWD_CFG_RETRY_LSB);
    expect_value("KSC_RX_FWD_CFG_RESET", fwd_cfg_reset);

    // Patch map
    expect_value("KSC_RX_MAP_BASE", KSC_REG_MAP_BASE);
    expect_field("KSC_RX_MAP_ENABLE", KSC_MAP_ENABLE_BIT, 1);
    expect_field("KSC_RX_MAP_BITMAP", KSC_MAP_BITMAP_BIT, 1);
    expect_field("KSC_RX_MAP_SLOT", KSC_MAP_SLOT_LSB, KSC_SLOT_W);
    expect_field("KSC_RX_MAP_PORT", KSC_MAP_PORT_LSB, KSC_PORT_W);
    expect_value("KSC_RX_MAP_RESET", 0);

    // Forwarding
    expect_value("KSC_RX_FWD_BASE", KSC_REG_FWD_BASE);
    expect_value("KSC_RX_FWD_STRIDE", KSC_FWD_STRIDE);
    expect_field("KSC_RX_FWD_ADDR_VALUE", 0, KSC_TX_ADDR_W);
    expect_field("KSC_RX_FWD_STATUS_BUSY", KSC_FWD_STATUS_BUSY_BIT, 1);
    expect_field("KSC_RX_FWD_STATUS_ACKED", KSC_FWD_STATUS_ACKED_BIT, 1);
    expect_field("KSC_RX_FWD_STATUS_FAILED", KSC_FWD_STATUS_FAILED_BIT, 1);
    expect_field("KSC_RX_FWD_STATUS_REFUSED", KSC_FWD_STATUS_REFUSED_BIT, 1);
    expect_field("KSC_RX_FWD_STATUS_TAG", KSC_FWD_STATUS_TAG_LSB, KSC_TAG_W);
    expect_field("KSC_RX_FWD_STATUS_ATTEMPTS", KSC_FWD_STATUS_ATTEMPTS_LSB,
                 KSC_FWD_STATUS_ATTEMPTS_W);
    expect_field("KSC_RX_TX_STATUS_DROPS", KSC_TX_STATUS_DROPS_LSB, KSC_TX_STATUS_DROPS_W);
    expect_value("KSC_RX_FWD_RESET", 0);

    // The bits of STATUS payload byte 0 are placed by the transmitter's
    // scheduler, which has no named constants for them, so only their place
    // inside the byte that TX_STATUS keeps is checked here
    foreach (header[name]) begin
      if (name.len() > 17 && name.substr(
              0, 16
          ) == "KSC_RX_TX_STATUS_" && !(name.substr(
              17, name.len() - 1
          ) inside {"DROPS_SHIFT", "DROPS_WIDTH", "DROPS_MASK"})) begin
        compared[name] = 1'b1;
        if (name.substr(name.len() - 5, name.len() - 1) == "_MASK") begin
          tb_check((header[name] & ~field_mask(KSC_TX_STATUS_FLAGS_LSB, KSC_TX_STATUS_FLAGS_W
                   )) == 0, {name, " lies outside STATUS payload byte 0"});
        end
      end
    end

    // Counters
    expect_value("KSC_RX_LINK_CNT_BASE", KSC_REG_LINK_CNT_BASE);
    expect_value("KSC_RX_LINK_CNT_STRIDE", KSC_LINK_CNT_STRIDE);
    expect_value("KSC_RX_PORT_CNT_BASE", KSC_REG_PORT_CNT_BASE);
    expect_value("KSC_RX_PORT_CNT_STRIDE", KSC_PORT_CNT_STRIDE);
    expect_value("KSC_RX_CNT_RESET", 0);
    expect_value("KSC_RX_LINK_COUNTERS", KSC_LINK_COUNTERS);
    expect_value("KSC_RX_PORT_COUNTERS", KSC_PORT_COUNTERS);
    begin
      ksc_link_counter_e link_counter;
      ksc_port_counter_e port_counter;
      link_counter = link_counter.first();
      forever begin
        expect_value({"KSC_RX_", link_counter.name()}, link_counter);
        if (link_counter == link_counter.last()) break;
        link_counter = link_counter.next();
      end
      port_counter = port_counter.first();
      forever begin
        expect_value({"KSC_RX_", port_counter.name()}, port_counter);
        if (port_counter == port_counter.last()) break;
        port_counter = port_counter.next();
      end
    end

    // Release records
    begin
      ksc_release_rec_e record;
      record = record.first();
      forever begin
        expect_value({"KSC_RX_", record.name()}, record);
        if (record == record.last()) break;
        record = record.next();
      end
    end

    // Indexed addresses as listed in the header
    for (int link = 0; link < 8; link++) begin
      if (!(link inside {0, 1, 7})) continue;
      expect_value($sformatf("KSC_RX_LANE_SHIFT(%0d)", link), KSC_NUM_LANES * link);
      expect_value($sformatf("KSC_RX_LANE_MASK(%0d)", link), field_mask(
                   KSC_NUM_LANES * link, KSC_NUM_LANES));
      for (int patch = 0; patch < 16; patch++) begin
        if (patch inside {0, 9, 15}) begin
          expect_value($sformatf("KSC_RX_MAP(%0d, %0d)", link, patch),
                       KSC_REG_MAP_BASE + 4 * (KSC_MAX_PATCHES * link + patch));
        end
      end
      expect_value($sformatf("KSC_RX_FWD_DATA(%0d)", link),
                   KSC_REG_FWD_BASE + KSC_FWD_STRIDE * link + KSC_FWD_DATA_OFFSET);
      expect_value($sformatf("KSC_RX_FWD_ADDR(%0d)", link),
                   KSC_REG_FWD_BASE + KSC_FWD_STRIDE * link + KSC_FWD_ADDR_OFFSET);
      expect_value($sformatf("KSC_RX_FWD_STATUS(%0d)", link),
                   KSC_REG_FWD_BASE + KSC_FWD_STRIDE * link + KSC_FWD_STATUS_OFFSET);
      expect_value($sformatf("KSC_RX_TX_STATUS(%0d)", link),
                   KSC_REG_FWD_BASE + KSC_FWD_STRIDE * link + KSC_TX_STATUS_OFFSET);
      expect_value($sformatf("KSC_RX_LINK_CNT(%0d, 0)", link),
                   KSC_REG_LINK_CNT_BASE + KSC_LINK_CNT_STRIDE * link);
      expect_value($sformatf("KSC_RX_LINK_CNT(%0d, 13)", link),
                   KSC_REG_LINK_CNT_BASE + KSC_LINK_CNT_STRIDE * link + 4 * 13);
      expect_value($sformatf("KSC_RX_PORT_CNT(%0d, 0)", link),
                   KSC_REG_PORT_CNT_BASE + KSC_PORT_CNT_STRIDE * link);
      expect_value($sformatf("KSC_RX_PORT_CNT(%0d, 5)", link),
                   KSC_REG_PORT_CNT_BASE + KSC_PORT_CNT_STRIDE * link + 4 * 5);
    end

    // Transmit registers
    expect_value("KSC_TX_REG_CTRL", KSC_TX_REG_CTRL);
    expect_value("KSC_TX_REG_SEND_DEADLINE", KSC_TX_REG_SEND_DEADLINE);
    expect_value("KSC_TX_REG_RETRY_HORIZON", KSC_TX_REG_RETRY_HORIZON);
    expect_value("KSC_TX_REG_COMMIT", KSC_TX_REG_COMMIT);
    expect_value("KSC_TX_REG_KEY_INTERVAL", KSC_TX_REG_KEY_INTERVAL);
    expect_value("KSC_TX_REG_NAK_WAIT", KSC_TX_REG_NAK_WAIT);
    expect_value("KSC_TX_REG_PATCH_BASE", KSC_TX_REG_PATCH_BASE);
    expect_value("KSC_TX_REG_PATCH_CFG(0)", KSC_TX_REG_PATCH_BASE);
    expect_value("KSC_TX_REG_PATCH_CFG(15)", KSC_TX_REG_PATCH_BASE + 15);
    expect_field("KSC_TX_CTRL_ENABLE", 0, 1);
    expect_value("KSC_TX_CTRL_RESET", 0);
    expect_field("KSC_TX_SEND_DEADLINE_VALUE", 0, KSC_TX_TIME_W);
    expect_value("KSC_TX_SEND_DEADLINE_RESET", KSC_SEND_DEADLINE_DEFAULT);
    expect_value("KSC_TX_SEND_DEADLINE_MAX", KSC_SEND_DEADLINE_MAX);
    expect_field("KSC_TX_RETRY_HORIZON_VALUE", 0, KSC_TX_TIME_W);
    expect_value("KSC_TX_RETRY_HORIZON_RESET", field_mask(0, KSC_TX_TIME_W));
    expect_field("KSC_TX_COMMIT_ROUND", 0, KSC_ROUND_W);
    expect_value("KSC_TX_COMMIT_RESET", 0);
    expect_field("KSC_TX_KEY_INTERVAL_VALUE", 0, KSC_KEY_INTERVAL_W);
    expect_value("KSC_TX_KEY_INTERVAL_RESET", KSC_KEY_INTERVAL_DEFAULT);
    expect_field("KSC_TX_NAK_WAIT_VALUE", 0, KSC_TX_TIME_W);
    expect_value("KSC_TX_NAK_WAIT_RESET", KSC_NAK_WAIT_DEFAULT);
    ones = '0;
    ones.enable = '1;
    expect_field("KSC_TX_PATCH_ENABLE", patch_field_shift(ones), patch_field_width(ones));
    ones = '0;
    ones.distance = '1;
    expect_field("KSC_TX_PATCH_DISTANCE", patch_field_shift(ones), patch_field_width(ones));
    ones = '0;
    ones.comp_mode = ksc_comp_mode_e'('1);
    expect_field("KSC_TX_PATCH_MODE", patch_field_shift(ones), patch_field_width(ones));
    ones = '0;
    ones.history_reset = '1;
    expect_field("KSC_TX_PATCH_HISTORY_RESET", patch_field_shift(ones), patch_field_width(ones));
    ones = '0;
    ones.pair_mode = ksc_pair_mode_e'('1);
    expect_field("KSC_TX_PATCH_PAIR", patch_field_shift(ones), patch_field_width(ones));
    expect_value("KSC_TX_PATCH_CFG_RESET", 0);
    expect_value("KSC_TX_MODE_AUTO", COMP_AUTO);
    expect_value("KSC_TX_MODE_RAW", COMP_RAW);
    expect_value("KSC_TX_MODE_SPARSE", COMP_SPARSE);
    expect_value("KSC_TX_MODE_RICE", COMP_RICE);
    expect_value("KSC_TX_PAIR_OFF", PAIR_OFF);
    expect_value("KSC_TX_PAIR_AUTO", PAIR_AUTO);
    expect_value("KSC_TX_PAIR_ALWAYS", PAIR_ALWAYS);
    expect_value("KSC_TX_ACK_VALUE_REFUSED", KSC_WRITE_VALUE_REFUSED);

    // The acknowledgement codes live only inside the transmit register file,
    // so they are compared with what it answers (check_tx_view)
    compared["KSC_TX_ACK_DONE"] = 1'b1;
    compared["KSC_TX_ACK_UNKNOWN"] = 1'b1;
    compared["KSC_TX_ACK_REFUSED"] = 1'b1;

    // Every name in the header has been compared
    foreach (header[name]) begin
      tb_check(compared.exists(name), {"header name not compared with the RTL: ", name});
    end
    $display("tb: %0d header names compared", header.num());
  endtask

  // ---------------------------------------------------------------------------
  // Both builds back to back
  // ---------------------------------------------------------------------------

  `include "tb_rx_top_build.svh"

  // The transmitter sits on the last link, so that the link's lane bits lie away from bit 0.
  // Link 0 has none, so a write forwarded there is never acknowledged.
  localparam int unsigned TxLink = NUM_LINKS - 1;
  localparam int unsigned WaitLimit = 20000;

  logic tx_run;
  logic tx_rst_n;
  logic tx_strobe;
  logic ingest_valid;
  logic ingest_ready;
  logic [KSC_WORD_W-1:0] ingest_data;
  logic ingest_last;
  ksc_ingest_user_t ingest_user;
  logic [KSC_NUM_LANES-1:0][7:0] tx_lanes;
  logic [KSC_NUM_LANES-1:0] lane_valid;
  logic return_valid;

  assign tx_rst_n = rst_n && tx_run;

  ksc_tx_top u_tx (
      .clk_i          (clk),
      .rst_ni         (tx_rst_n),
      .round_strobe_i (tx_strobe),
      .s_axis_tvalid_i(ingest_valid),
      .s_axis_tready_o(ingest_ready),
      .s_axis_tdata_i (ingest_data),
      .s_axis_tlast_i (ingest_last),
      .s_axis_tuser_i (ingest_user),
      .phy_tx_data_o  (tx_lanes),
      .ret_rx_data_i  (ret_tx_data[TxLink]),
      .ret_rx_valid_i (return_valid)
  );

  always_comb begin
    phy_rx_data = '1;
    phy_rx_valid = '0;
    phy_rx_data[TxLink] = tx_lanes;
    phy_rx_valid[TxLink] = lane_valid;
  end

  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Last acknowledgement that the transmitter sent
  logic [KSC_TAG_W-1:0] tx_ack_tag;
  logic [7:0] tx_ack_status;

  always @(posedge clk) begin
    if (u_tx.ack_valid && u_tx.ack_ready) begin
      tx_ack_tag <= u_tx.ack_tag;
      tx_ack_status <= u_tx.ack_status;
    end
  end

  // Round strobes at the reset period while rounds_on is set
  bit rounds_on;
  int unsigned strobe_gap;

  always @(negedge clk) begin
    if (rounds_on) begin
      round_strobe = (strobe_gap == 0);
      tx_strobe = (strobe_gap == 0);
      strobe_gap = (strobe_gap == 0) ? int'(h("KSC_RX_PERIOD_RESET")) - 1 : strobe_gap - 1;
    end
  end

  task automatic stop_rounds();
    rounds_on = 1'b0;
    @(negedge clk);
    round_strobe = 1'b0;
    tx_strobe = 1'b0;
  endtask

  task automatic run_rounds(input int unsigned count);
    strobe_gap = 0;
    rounds_on = 1'b1;
    repeat (count * h("KSC_RX_PERIOD_RESET")) @(negedge clk);
    stop_rounds();
  endtask

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  task automatic apb_transfer(input bit write, input int unsigned address, input logic [31:0] data,
                              input logic [3:0] strobes, output logic [31:0] rdata,
                              output logic error);
    tb_apb_response_t answer;
    int unsigned waits;
    apb.setup(write, KSC_APB_ADDR_W'(address), data, strobes);
    apb.access(TB_APB_NO_LIMIT, answer, waits);
    rdata = answer.rdata;
    error = answer.slverr;
    apb.finish();
  endtask

  task automatic apb_write(input int unsigned address, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb_transfer(1'b1, address, data, 4'hF, rdata, error);
    tb_check(error === 1'b0, $sformatf("write of 0x%08h to 0x%03h refused", data, address));
  endtask

  task automatic apb_read(input int unsigned address, output logic [31:0] rdata);
    logic error;
    apb_transfer(1'b0, address, '0, 4'hF, rdata, error);
    tb_check(error === 1'b0, $sformatf("read of 0x%03h refused", address));
  endtask

  // A write that the header's rules refuse: answered with PSLVERR
  task automatic expect_write_error(input int unsigned address, input logic [31:0] data,
                                    input logic [3:0] strobes, input string what);
    logic [31:0] rdata;
    logic error;
    apb_transfer(1'b1, address, data, strobes, rdata, error);
    tb_check(error === 1'b1, $sformatf("%s (0x%03h) taken without PSLVERR", what, address));
  endtask

  task automatic expect_read(input int unsigned address, input longint value, input string what);
    logic [31:0] rdata;
    apb_read(address, rdata);
    tb_check(rdata === 32'(value), $sformatf(
             "%s (0x%03h) reads 0x%08h, the header gives 0x%08h", what, address, rdata, 32'(value)
             ));
  endtask

  // Reads until the masked value matches, for at most limit cycles
  task automatic wait_read(input int unsigned address, input longint mask, input longint value,
                           input int unsigned limit, input string what, output logic [31:0] rdata);
    longint deadline;
    deadline = cycle + limit;
    do begin
      apb_read(address, rdata);
    end while ((rdata & 32'(mask)) !== 32'(value) && cycle < deadline);
    tb_check((rdata & 32'(mask)) === 32'(value), $sformatf(
             "%s: 0x%03h still reads 0x%08h after %0d cycles", what, address, rdata, limit));
  endtask

  function automatic longint h(input string name);
    if (!header.exists(name)) begin
      $fatal(1, "tb: %s is missing from the header", name);
    end
    return header[name];
  endfunction

  // Field value placed by the header's shift and mask
  function automatic longint put(input string field, input longint value);
    return (value << h({field, "_SHIFT"})) & h({field, "_MASK"});
  endfunction

  function automatic longint bit_of(input string field);
    return 64'd1 << h({field, "_SHIFT"});
  endfunction

  // Lane bits of a link in LANE_ALLOW and LANE_STATUS
  function automatic longint lanes_of(input int unsigned link, input longint lanes);
    return lanes << ksc_header_address(KindLaneShift, link, 0);
  endfunction

  function automatic longint both_lanes();
    return (64'd1 << h("KSC_RX_LANE_WIDTH")) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values and fields
  // ---------------------------------------------------------------------------

  string  lane_allow_reset;
  longint release_cycle;

  task automatic check_reset_values();
    logic [31:0] rdata;

    expect_read(h("KSC_RX_REG_ID"), h("KSC_RX_ID_VALUE"), "ID");
    expect_read(h("KSC_RX_REG_CTRL"), h("KSC_RX_CTRL_RESET"), "CTRL");
    expect_read(h("KSC_RX_REG_PERIOD"), h("KSC_RX_PERIOD_RESET"), "PERIOD");
    expect_read(h("KSC_RX_REG_LATENCY"), h("KSC_RX_LATENCY_RESET"), "LATENCY");
    expect_read(h("KSC_RX_REG_ROUND"), h("KSC_RX_ROUND_RESET"), "ROUND");
    expect_read(h("KSC_RX_REG_RETRY_BUDGET"), h("KSC_RX_RETRY_BUDGET_RESET"), "RETRY_BUDGET");
    expect_read(h("KSC_RX_REG_LANE_CFG"), h("KSC_RX_LANE_CFG_RESET"), "LANE_CFG");
    expect_read(h("KSC_RX_REG_LANE_ALLOW"), h(lane_allow_reset), "LANE_ALLOW");
    expect_read(h("KSC_RX_REG_VOQ_CAP"), h("KSC_RX_VOQ_CAP_RESET"), "VOQ_CAP");
    expect_read(h("KSC_RX_REG_IRQ_STATUS"), h("KSC_RX_IRQ_STATUS_RESET"), "IRQ_STATUS");
    expect_read(h("KSC_RX_REG_IRQ_ENABLE"), h("KSC_RX_IRQ_ENABLE_RESET"), "IRQ_ENABLE");
    expect_read(h("KSC_RX_REG_COMMIT"), h("KSC_RX_COMMIT_RESET"), "COMMIT");
    expect_read(h("KSC_RX_REG_LANE_STATUS"), h("KSC_RX_LANE_STATUS_RESET"), "LANE_STATUS");
    expect_read(h("KSC_RX_REG_FWD_CFG"), h("KSC_RX_FWD_CFG_RESET"), "FWD_CFG");

    // The cycle counter runs from 0 at the synchronized release, which comes
    // two or three edges after the reset input rises
    apb_read(h("KSC_RX_REG_CYCLE"), rdata);
    tb_check(rdata <= 32'(cycle - release_cycle) && rdata + 6 >= 32'(cycle - release_cycle),
             $sformatf("CYCLE reads %0d, %0d cycles after the release", rdata, cycle - release_cycle
             ));

    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int patch = 0; patch < KSC_MAX_PATCHES; patch++) begin
        expect_read(ksc_header_address(KindMap, link, patch), h("KSC_RX_MAP_RESET"), $sformatf(
                    "map entry %0d of link %0d", patch, link));
      end
      expect_read(ksc_header_address(KindFwdData, link, 0), h("KSC_RX_FWD_RESET"), $sformatf(
                  "FWD_DATA %0d", link));
      expect_read(ksc_header_address(KindFwdAddr, link, 0), h("KSC_RX_FWD_RESET"), $sformatf(
                  "FWD_ADDR %0d", link));
      expect_read(ksc_header_address(KindFwdStatus, link, 0), h("KSC_RX_FWD_RESET"), $sformatf(
                  "FWD_STATUS %0d", link));
      expect_read(ksc_header_address(KindTxStatus, link, 0), h("KSC_RX_FWD_RESET"), $sformatf(
                  "TX_STATUS %0d", link));
      for (int index = 0; index < h("KSC_RX_LINK_COUNTERS"); index++) begin
        expect_read(ksc_header_address(KindLinkCnt, link, index), h("KSC_RX_CNT_RESET"), $sformatf(
                    "counter %0d of link %0d", index, link));
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < h("KSC_RX_PORT_COUNTERS"); index++) begin
        expect_read(ksc_header_address(KindPortCnt, port, index), h("KSC_RX_CNT_RESET"), $sformatf(
                    "counter %0d of port %0d", index, port));
      end
    end

    // The indexed addresses also agree with the RTL at every index
    for (int link = 0; link < NUM_LINKS; link++) begin
      tb_check(ksc_header_address(KindMap, link, 5) == KSC_REG_MAP_BASE + 4 * (16 * link + 5),
               "map address");
      tb_check(ksc_header_address(KindLinkCnt, link, 3
               ) == KSC_REG_LINK_CNT_BASE + KSC_LINK_CNT_STRIDE * link + 12,
               "link counter address");
      tb_check(ksc_header_address(KindLaneShift, link, 0) == KSC_NUM_LANES * link, "lane shift");
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      tb_check(ksc_header_address(KindPortCnt, port, 2
               ) == KSC_REG_PORT_CNT_BASE + KSC_PORT_CNT_STRIDE * port + 8, "port counter address");
    end
    for (int patch = 0; patch < KSC_MAX_PATCHES; patch++) begin
      tb_check(ksc_header_address(KindTxPatch, patch, 0) == KSC_TX_REG_PATCH_BASE + patch,
               "transmit patch address");
    end
  endtask

  // A write of all ones reads back as the union of the header's fields
  task automatic check_read_back(input string register, input longint fields);
    apb_write(h({"KSC_RX_REG_", register}), '1);
    expect_read(h({"KSC_RX_REG_", register}), fields, {register, " after a write of all ones"});
  endtask

  task automatic check_fields();
    logic [31:0] rdata;
    longint value;
    ksc_map_entry_t entry;

    // Writable fields, whole registers
    check_read_back("PERIOD", h("KSC_RX_PERIOD_VALUE_MASK"));
    check_read_back("LATENCY", h("KSC_RX_LATENCY_VALUE_MASK"));
    check_read_back("RETRY_BUDGET", h("KSC_RX_RETRY_BUDGET_VALUE_MASK"));
    check_read_back("LANE_CFG", h("KSC_RX_LANE_CFG_BAD_MASK") | h("KSC_RX_LANE_CFG_GOOD_MASK") | h(
                    "KSC_RX_LANE_CFG_INVALID_MASK"));
    check_read_back("LANE_ALLOW", h(lane_allow_reset));
    check_read_back("VOQ_CAP", h("KSC_RX_VOQ_CAP_VALUE_MASK"));
    check_read_back("IRQ_ENABLE", h("KSC_RX_IRQ_MASK"));
    check_read_back("FWD_CFG", h("KSC_RX_FWD_CFG_TIMEOUT_MASK") | h("KSC_RX_FWD_CFG_RETRY_MASK"));
    check_read_back("CTRL", h("KSC_RX_CTRL_ENABLE_MASK"));
    apb_write(ksc_header_address(KindMap, NUM_LINKS - 1, 15), '1);
    expect_read(ksc_header_address(KindMap, NUM_LINKS - 1, 15), h("KSC_RX_MAP_ENABLE_MASK") | h(
                "KSC_RX_MAP_BITMAP_MASK") | h("KSC_RX_MAP_SLOT_MASK") | h("KSC_RX_MAP_PORT_MASK"),
                "map entry after a write of all ones");
    apb_write(ksc_header_address(KindFwdData, 0, 0), '1);
    expect_read(ksc_header_address(KindFwdData, 0, 0), 32'hFFFF_FFFF, "FWD_DATA");

    // Fields of one register, each with its own value, as the RTL takes them
    apb_write(h("KSC_RX_REG_LANE_CFG"), put("KSC_RX_LANE_CFG_BAD", 5) | put(
              "KSC_RX_LANE_CFG_GOOD", 10) | put("KSC_RX_LANE_CFG_INVALID", 8'h3C));
    @(negedge clk);
    tb_check(
        u_dut.u_control.cfg_o.bad_markers == 5 && u_dut.u_control.cfg_o.good_markers == 10 &&
              u_dut.u_control.cfg_o.invalid_cycles == 8'h3C,
        "LANE_CFG fields");
    apb_write(h("KSC_RX_REG_VOQ_CAP"), put("KSC_RX_VOQ_CAP_VALUE", 9'h15A));
    @(negedge clk);
    tb_check(u_dut.u_control.cfg_o.voq_cap == 9'h15A, "VOQ_CAP field");
    apb_write(ksc_header_address(KindMap, 1, 6), put("KSC_RX_MAP_ENABLE", 1) | put(
              "KSC_RX_MAP_BITMAP", 0) | put("KSC_RX_MAP_SLOT", 4'hB) | put("KSC_RX_MAP_PORT", 3'h5
              ));
    @(negedge clk);
    entry = u_dut.u_control.u_map.staged_q[1][6];
    tb_check(entry.enable && !entry.bitmap && entry.slot == 4'hB && entry.port == 3'h5,
             "map entry fields");
    apb_write(ksc_header_address(KindMap, 1, 6), put("KSC_RX_MAP_BITMAP", 1));
    @(negedge clk);
    entry = u_dut.u_control.u_map.staged_q[1][6];
    tb_check(!entry.enable && entry.bitmap && entry.slot == 0 && entry.port == 0,
             "map bitmap field");
    apb_write(ksc_header_address(KindMap, 1, 6), 0);
    apb_write(ksc_header_address(KindMap, NUM_LINKS - 1, 15), 0);

    // Back to the reset values
    apb_write(h("KSC_RX_REG_PERIOD"), h("KSC_RX_PERIOD_RESET"));
    apb_write(h("KSC_RX_REG_LATENCY"), h("KSC_RX_LATENCY_RESET"));
    apb_write(h("KSC_RX_REG_VOQ_CAP"), h("KSC_RX_VOQ_CAP_RESET"));
    apb_write(h("KSC_RX_REG_LANE_CFG"), h("KSC_RX_LANE_CFG_RESET"));
    apb_write(h("KSC_RX_REG_CTRL"), 0);

    // ROUND: a set waits for the next strobe
    apb_write(h("KSC_RX_REG_ROUND"), put("KSC_RX_ROUND_VALUE", 16'h0042));
    expect_read(h("KSC_RX_REG_ROUND"), h("KSC_RX_ROUND_RESET") | h("KSC_RX_ROUND_PENDING_MASK"),
                "ROUND with a set pending");
    @(negedge clk);
    round_strobe = 1'b1;
    @(negedge clk);
    round_strobe = 1'b0;
    expect_read(h("KSC_RX_REG_ROUND"), put("KSC_RX_ROUND_VALUE", 16'h0042), "ROUND after a strobe");

    // COMMIT: refused, applied, then held
    apb_write(h("KSC_RX_REG_IRQ_STATUS"), h("KSC_RX_IRQ_MASK"));
    apb_write(h("KSC_RX_REG_PERIOD"), put("KSC_RX_PERIOD_VALUE", 100));
    apb_write(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0050));
    repeat (NUM_LINKS * KSC_MAX_PATCHES + 4) @(negedge clk);
    expect_read(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0050) | h(
                "KSC_RX_COMMIT_REFUSED_MASK"), "COMMIT after a refusal");
    apb_write(h("KSC_RX_REG_IRQ_STATUS"), h("KSC_RX_IRQ_MASK"));
    apb_write(h("KSC_RX_REG_PERIOD"), h("KSC_RX_PERIOD_RESET"));
    apb_write(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0051));
    repeat (NUM_LINKS * KSC_MAX_PATCHES + 4) @(negedge clk);
    expect_read(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0051) | h(
                "KSC_RX_COMMIT_ACTIVE_MASK"), "COMMIT once applied");
    apb_write(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0060));
    repeat (NUM_LINKS * KSC_MAX_PATCHES + 4) @(negedge clk);
    expect_read(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0060) | h(
                "KSC_RX_COMMIT_ACTIVE_MASK") | h("KSC_RX_COMMIT_PENDING_MASK"),
                "COMMIT held until the switch round has passed");

    // FWD_STATUS: one write that is never acknowledged, sent twice, then failed
    apb_write(h("KSC_RX_REG_FWD_CFG"), put("KSC_RX_FWD_CFG_TIMEOUT", 40) | put(
              "KSC_RX_FWD_CFG_RETRY", 1));
    apb_write(ksc_header_address(KindFwdData, 0, 0), 32'h0000_0001);
    apb_write(ksc_header_address(KindFwdAddr, 0, 0), put(
              "KSC_RX_FWD_ADDR_VALUE", h("KSC_TX_REG_CTRL")));
    apb_read(ksc_header_address(KindFwdStatus, 0, 0), rdata);
    value = put("KSC_RX_FWD_STATUS_BUSY", 1) | put("KSC_RX_FWD_STATUS_TAG", 1) |
        put("KSC_RX_FWD_STATUS_ATTEMPTS", 1);
    tb_check(rdata === 32'(value), $sformatf("FWD_STATUS of a write in flight reads 0x%08h", rdata
             ));
    repeat (200) @(negedge clk);
    apb_read(ksc_header_address(KindFwdStatus, 0, 0), rdata);
    value = put("KSC_RX_FWD_STATUS_FAILED", 1) | put("KSC_RX_FWD_STATUS_TAG", 1) |
        put("KSC_RX_FWD_STATUS_ATTEMPTS", 2);
    tb_check(rdata === 32'(value), $sformatf("FWD_STATUS of a failed write reads 0x%08h", rdata));
    apb_write(h("KSC_RX_REG_IRQ_STATUS"), h("KSC_RX_IRQ_MASK"));
    apb_write(h("KSC_RX_REG_FWD_CFG"), h("KSC_RX_FWD_CFG_RESET"));
  endtask

  // ---------------------------------------------------------------------------
  // Error answers and the address map
  // ---------------------------------------------------------------------------

  // Every address that the header maps at this size
  bit mapped[int unsigned];

  function automatic void list_mapped();
    foreach (header[name]) begin
      if (name.len() > 11 && name.substr(0, 10) == "KSC_RX_REG_") mapped[int'(header[name])] = 1'b1;
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int patch = 0; patch < KSC_MAX_PATCHES; patch++) begin
        mapped[ksc_header_address(KindMap, link, patch)] = 1'b1;
      end
      mapped[ksc_header_address(KindFwdData, link, 0)] = 1'b1;
      mapped[ksc_header_address(KindFwdAddr, link, 0)] = 1'b1;
      mapped[ksc_header_address(KindFwdStatus, link, 0)] = 1'b1;
      mapped[ksc_header_address(KindTxStatus, link, 0)] = 1'b1;
      for (int index = 0; index < h("KSC_RX_LINK_COUNTERS"); index++) begin
        mapped[ksc_header_address(KindLinkCnt, link, index)] = 1'b1;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < h("KSC_RX_PORT_COUNTERS"); index++) begin
        mapped[ksc_header_address(KindPortCnt, port, index)] = 1'b1;
      end
    end
  endfunction

  // Registers that the interface specification lists as read-only
  function automatic void list_read_only(ref int unsigned addresses[$]);
    addresses = '{
        int'(h("KSC_RX_REG_ID")), int'(h("KSC_RX_REG_LANE_STATUS")), int'(h("KSC_RX_REG_CYCLE"))
    };
    for (int link = 0; link < NUM_LINKS; link++) begin
      addresses.push_back(ksc_header_address(KindFwdStatus, link, 0));
      addresses.push_back(ksc_header_address(KindTxStatus, link, 0));
    end
  endfunction

  task automatic check_errors();
    logic [31:0] kept[int unsigned];
    logic [31:0] rdata;
    logic error;
    int unsigned read_only[$];
    int unsigned unmapped;

    list_mapped();
    list_read_only(read_only);

    // Every word address: mapped ones answer, unmapped ones read 0 with PSLVERR and
    // ignore a write. At 2 x 2 this includes the links and ports at or above the build's size,
    // whose addresses must not alias onto the built ones.
    unmapped = 0;
    for (int unsigned address = 0; address < (1 << KSC_APB_ADDR_W); address += 4) begin
      apb_transfer(1'b0, address, '0, 4'hF, rdata, error);
      if (mapped.exists(address)) begin
        tb_check(error === 1'b0, $sformatf("read of mapped address 0x%03h refused", address));
        kept[address] = rdata;
      end else begin
        unmapped++;
        tb_check(error === 1'b1 && rdata === '0, $sformatf(
                 "read of unmapped address 0x%03h answers 0x%08h, PSLVERR %b", address, rdata, error
                 ));
      end
    end
    for (int unsigned address = 0; address < (1 << KSC_APB_ADDR_W); address += 4) begin
      if (!mapped.exists(address)) expect_write_error(address, '1, 4'hF, "write to unmapped address");
    end
    foreach (kept[address]) begin
      if (address == h("KSC_RX_REG_CYCLE")) continue;
      expect_read(address, kept[address], "mapped register after writes to unmapped addresses");
    end
    $display("tb: %0d mapped and %0d unmapped word addresses", mapped.num(), unmapped);

    // Read-only registers
    foreach (read_only[i]) begin
      apb_read(read_only[i], rdata);
      expect_write_error(read_only[i], ~rdata, 4'hF, "write to a read-only register");
      if (read_only[i] != h("KSC_RX_REG_CYCLE")) begin
        expect_read(read_only[i], rdata, "read-only register after a write");
      end
    end

    // Partial strobes
    for (int strobes = 0; strobes < 15; strobes++) begin
      expect_write_error(h("KSC_RX_REG_PERIOD"), 32'h0000_0FFF, 4'(strobes), $sformatf(
                         "write with strobes %04b", strobes));
    end
    expect_read(h("KSC_RX_REG_PERIOD"), h("KSC_RX_PERIOD_RESET"), "PERIOD after partial writes");

    // A busy forwarding queue refuses both of its writable registers
    apb_write(h("KSC_RX_REG_FWD_CFG"), put("KSC_RX_FWD_CFG_TIMEOUT", 400) | put(
              "KSC_RX_FWD_CFG_RETRY", 0));
    apb_write(ksc_header_address(KindFwdData, 0, 0), 32'h0000_0005);
    apb_write(ksc_header_address(KindFwdAddr, 0, 0), put(
              "KSC_RX_FWD_ADDR_VALUE", h("KSC_TX_REG_SEND_DEADLINE")));
    expect_write_error(ksc_header_address(KindFwdAddr, 0, 0), put(
                       "KSC_RX_FWD_ADDR_VALUE", h("KSC_TX_REG_CTRL")), 4'hF,
                       "FWD_ADDR write to a busy queue");
    expect_write_error(ksc_header_address(KindFwdData, 0, 0), 32'h0000_0009, 4'hF,
                       "FWD_DATA write to a busy queue");
    expect_read(ksc_header_address(KindFwdData, 0, 0), 32'h0000_0005, "FWD_DATA of a busy queue");
    expect_read(ksc_header_address(KindFwdAddr, 0, 0), put(
                "KSC_RX_FWD_ADDR_VALUE", h("KSC_TX_REG_SEND_DEADLINE")), "FWD_ADDR of a busy queue");
    wait_read(ksc_header_address(KindFwdStatus, 0, 0), h("KSC_RX_FWD_STATUS_BUSY_MASK"), 0,
              WaitLimit, "unanswered forwarded write", rdata);
    apb_write(h("KSC_RX_REG_IRQ_STATUS"), h("KSC_RX_IRQ_MASK"));
    apb_write(h("KSC_RX_REG_FWD_CFG"), h("KSC_RX_FWD_CFG_RESET"));

    // COMMIT while a commit is pending
    apb_read(h("KSC_RX_REG_COMMIT"), rdata);
    tb_check((rdata & h("KSC_RX_COMMIT_PENDING_MASK")) != 0, "no commit pending for the error check");
    expect_write_error(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'h0070), 4'hF,
                       "COMMIT while a commit is pending");
    expect_read(h("KSC_RX_REG_COMMIT"), rdata, "COMMIT after a refused write");
  endtask

  // ---------------------------------------------------------------------------
  // Transmit registers through forwarded writes
  // ---------------------------------------------------------------------------

  task automatic forward(input int unsigned link, input longint address, input longint data,
                         output logic [31:0] status);
    apb_write(ksc_header_address(KindFwdData, link, 0), 32'(data));
    apb_write(ksc_header_address(KindFwdAddr, link, 0), 32'(put("KSC_RX_FWD_ADDR_VALUE", address)));
    wait_read(ksc_header_address(KindFwdStatus, link, 0), h("KSC_RX_FWD_STATUS_BUSY_MASK"), 0,
              WaitLimit, $sformatf("write to transmit register 0x%02h", address), status);
  endtask

  // A write over the link, answered with the header's acknowledgement code
  task automatic tx_write(input longint address, input longint data, input string answer);
    logic [31:0] status;
    longint value;
    forward(TxLink, address, data, status);
    value = put("KSC_RX_FWD_STATUS_ACKED", 1) | put("KSC_RX_FWD_STATUS_TAG", tx_ack_tag) |
        put("KSC_RX_FWD_STATUS_ATTEMPTS", 1) |
        put("KSC_RX_FWD_STATUS_REFUSED", h(answer) != h("KSC_TX_ACK_DONE"));
    tb_check(status === 32'(value), $sformatf(
             "FWD_STATUS after a write to transmit register 0x%02h reads 0x%08h, expected 0x%08h",
             address,
             status,
             value
             ));
    tb_check(tx_ack_status == 8'(h(answer)), $sformatf(
             "write to transmit register 0x%02h answered %0d, the header gives %s",
             address,
             tx_ack_status,
             answer
             ));
  endtask

  // Distance code 1 (d = 3) and automatic coding
  function automatic longint patch_config(input bit enable);
    return put("KSC_TX_PATCH_ENABLE", enable) | put("KSC_TX_PATCH_DISTANCE", 1) |
        put("KSC_TX_PATCH_MODE", h("KSC_TX_MODE_AUTO"));
  endfunction

  task automatic configure_tx();
    tx_write(ksc_header_address(KindTxPatch, 0, 0), patch_config(1), "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_COMMIT"), put("KSC_TX_COMMIT_ROUND", 0), "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_CTRL"), put("KSC_TX_CTRL_ENABLE", 1), "KSC_TX_ACK_DONE");
  endtask

  task automatic check_tx_registers();
    longint patch_value;

    tb_check(u_tx.cfg.enable == h("KSC_TX_CTRL_RESET"), "transmit CTRL reset");
    tb_check(u_tx.cfg.send_deadline == h("KSC_TX_SEND_DEADLINE_RESET"), "SEND_DEADLINE reset");
    tb_check(u_tx.cfg.retry_horizon == h("KSC_TX_RETRY_HORIZON_RESET"), "RETRY_HORIZON reset");
    tb_check(u_tx.cfg.switch_round == h("KSC_TX_COMMIT_RESET"), "transmit COMMIT reset");
    tb_check(u_tx.cfg.patch_new == '0 && u_tx.cfg.patch_old == '0, "PATCH_CFG reset");

    tx_write(h("KSC_TX_REG_CTRL"), put("KSC_TX_CTRL_ENABLE", 1), "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_SEND_DEADLINE"), put("KSC_TX_SEND_DEADLINE_VALUE", 16'h02C3),
             "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_RETRY_HORIZON"), put("KSC_TX_RETRY_HORIZON_VALUE", 16'h3C5A),
             "KSC_TX_ACK_DONE");
    patch_value = put("KSC_TX_PATCH_ENABLE", 1) | put("KSC_TX_PATCH_DISTANCE", 5) |
        put("KSC_TX_PATCH_MODE", h("KSC_TX_MODE_SPARSE")) | put("KSC_TX_PATCH_HISTORY_RESET", 1);
    tx_write(ksc_header_address(KindTxPatch, 3, 0), patch_value, "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_COMMIT"), put("KSC_TX_COMMIT_ROUND", 16'h1234), "KSC_TX_ACK_DONE");
    tb_check(u_tx.cfg.enable && u_tx.cfg.send_deadline == 16'h02C3 &&
                 u_tx.cfg.retry_horizon == 16'h3C5A,
             "transmit CTRL, SEND_DEADLINE and RETRY_HORIZON fields");
    tb_check(
        u_tx.cfg.patch_new[3].enable && u_tx.cfg.patch_new[3].distance == 5 &&
              u_tx.cfg.patch_new[3].comp_mode == COMP_SPARSE && u_tx.cfg.patch_new[3].history_reset,
        "PATCH_CFG fields");
    tb_check(u_tx.cfg.switch_round == 16'h1234 && u_tx.cfg.switch_valid, "transmit COMMIT field");

    // Refusals: an unknown address, and a commit that enables a patch with distance code 0
    tx_write(8'h03, 0, "KSC_TX_ACK_UNKNOWN");
    tx_write(ksc_header_address(KindTxPatch, 4, 0), put("KSC_TX_PATCH_ENABLE", 1),
             "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_COMMIT"), 0, "KSC_TX_ACK_REFUSED");

    // Back to a working configuration: patch 0 at d = 3 from round 0
    tx_write(ksc_header_address(KindTxPatch, 3, 0), 0, "KSC_TX_ACK_DONE");
    tx_write(ksc_header_address(KindTxPatch, 4, 0), 0, "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_SEND_DEADLINE"), h("KSC_TX_SEND_DEADLINE_RESET"), "KSC_TX_ACK_DONE");
    tx_write(h("KSC_TX_REG_RETRY_HORIZON"), h("KSC_TX_RETRY_HORIZON_RESET"), "KSC_TX_ACK_DONE");
    configure_tx();
  endtask

  // ---------------------------------------------------------------------------
  // LANE_STATUS and TX_STATUS
  // ---------------------------------------------------------------------------

  // One patch round of patch 0 at d = 3, a single beat, after a strobe of the transmitter alone
  task automatic ingest_round(input logic [15:0] tag);
    @(negedge clk);
    tx_strobe = 1'b1;
    @(negedge clk);
    tx_strobe = 1'b0;
    repeat (4) @(negedge clk);
    ingest_valid = 1'b1;
    ingest_data = 64'h0000_0000_0000_0041;
    ingest_last = 1'b1;
    ingest_user = '{erasure: 1'b0, patch: '0, round: tag};
    @(posedge clk);
    while (ingest_ready !== 1'b1) @(posedge clk);
    @(negedge clk);
    ingest_valid = 1'b0;
  endtask

  function automatic longint tx_status(input bit restart, input bit locked, input longint lanes,
                                       input bit enabled, input longint drops);
    return put("KSC_RX_TX_STATUS_RESTART", restart) | put("KSC_RX_TX_STATUS_LOCKED", locked) |
        put("KSC_RX_TX_STATUS_LANES", lanes) | put("KSC_RX_TX_STATUS_ENABLED", enabled) |
        put("KSC_RX_TX_STATUS_DROPS", drops);
  endfunction

  task automatic wait_tx_status(input longint mask, input longint value, input string what);
    logic [31:0] rdata;
    wait_read(ksc_header_address(KindTxStatus, TxLink, 0), mask, value, WaitLimit, what, rdata);
  endtask

  task automatic wait_lanes(input longint lanes, input string what);
    logic [31:0] rdata;
    wait_read(h("KSC_RX_REG_LANE_STATUS"), '1, lanes_of(TxLink, lanes), WaitLimit, what, rdata);
  endtask

  task automatic start_tx();
    tx_run = 1'b1;
    lane_valid = '1;
    return_valid = 1'b1;
    wait_lanes(both_lanes(), "LANE_STATUS once the transmitter runs");

    // The first STATUS with the return lane locked, so that no forwarded write is sent twice
    wait_tx_status(h("KSC_RX_TX_STATUS_LOCKED_MASK"), h("KSC_RX_TX_STATUS_LOCKED_MASK"),
                   "TX_STATUS with the return lane locked");
  endtask

  task automatic check_tx_status();
    logic [31:0] rdata;
    longint all;

    all = '1;

    // Flags of a running transmitter, once its restart blocks are over
    wait_tx_status(all, tx_status(0, 1, both_lanes(), 1, 0), "TX_STATUS of a running transmitter");

    // Lane 1 of the link not allowed: the transmitter goes to lane 0 alone
    apb_write(h("KSC_RX_REG_LANE_ALLOW"), h(lane_allow_reset) & ~lanes_of(TxLink, 2));
    wait_tx_status(all, tx_status(0, 1, 1, 1, 0), "TX_STATUS on lane 0 alone");
    apb_write(h("KSC_RX_REG_LANE_ALLOW"), h(lane_allow_reset));
    wait_tx_status(all, tx_status(0, 1, both_lanes(), 1, 0), "TX_STATUS on both lanes again");

    // Return lane lost and found again
    return_valid = 1'b0;
    wait_tx_status(h("KSC_RX_TX_STATUS_LOCKED_MASK"), 0, "TX_STATUS with the return lane lost");
    return_valid = 1'b1;
    wait_tx_status(all, tx_status(0, 1, both_lanes(), 1, 0), "TX_STATUS with the return lane back");

    // A segment that can't meet a send deadline of 0 goes out as a DROP notice
    tx_write(h("KSC_TX_REG_SEND_DEADLINE"), put("KSC_TX_SEND_DEADLINE_VALUE", 0), "KSC_TX_ACK_DONE");
    apb_read(h("KSC_RX_REG_ROUND"), rdata);
    ingest_round(16'(rdata));
    wait_tx_status(all, tx_status(0, 1, both_lanes(), 1, 1), "TX_STATUS after one DROP notice");
    tx_write(h("KSC_TX_REG_SEND_DEADLINE"), h("KSC_TX_SEND_DEADLINE_RESET"), "KSC_TX_ACK_DONE");
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  // Applies the staged map, PERIOD and LATENCY from two rounds on, once the previous switch
  // round is four rounds old
  task automatic commit_map(output logic [31:0] status);
    logic [31:0] commit;
    logic [31:0] round;
    apb_read(h("KSC_RX_REG_COMMIT"), commit);
    apb_read(h("KSC_RX_REG_ROUND"), round);
    while ((commit & h("KSC_RX_COMMIT_PENDING_MASK")) != 0 ||
           16'(round - (commit & h("KSC_RX_COMMIT_ROUND_MASK"))) < 4 ||
           16'(round - (commit & h("KSC_RX_COMMIT_ROUND_MASK"))) >= 16'h8000) begin
      run_rounds(1);
      apb_read(h("KSC_RX_REG_COMMIT"), commit);
      apb_read(h("KSC_RX_REG_ROUND"), round);
    end
    apb_write(h("KSC_RX_REG_COMMIT"), put("KSC_RX_COMMIT_ROUND", 16'(round + 2)));
    repeat (NUM_LINKS * KSC_MAX_PATCHES + 4) @(negedge clk);
    apb_read(h("KSC_RX_REG_COMMIT"), status);
  endtask

  // Runs one cause and gives the interrupt bits that the specification has it raise
  task automatic raise(input string cause, ref string bits[$]);
    logic [31:0] rdata;
    bits = {};
    case (cause)
      "forwarded write not acknowledged": begin
        apb_write(h("KSC_RX_REG_FWD_CFG"), put("KSC_RX_FWD_CFG_TIMEOUT", 40) | put(
                  "KSC_RX_FWD_CFG_RETRY", 0));
        forward(0, h("KSC_TX_REG_CTRL"), 1, rdata);
        tb_check((rdata & h("KSC_RX_FWD_STATUS_FAILED_MASK")) != 0, "forwarded write not failed");
        apb_write(h("KSC_RX_REG_FWD_CFG"), h("KSC_RX_FWD_CFG_RESET"));
        bits = '{"FWD_FAIL"};
      end
      "refused commit": begin
        apb_write(h("KSC_RX_REG_PERIOD"), put("KSC_RX_PERIOD_VALUE", 100));
        commit_map(rdata);
        tb_check((rdata & h("KSC_RX_COMMIT_REFUSED_MASK")) != 0, "commit with P = 100 not refused");
        apb_write(h("KSC_RX_REG_PERIOD"), h("KSC_RX_PERIOD_RESET"));
        bits = '{"CONFIG_ERROR"};
      end
      "segment before its strobe": begin
        apb_read(h("KSC_RX_REG_ROUND"), rdata);
        ingest_round(16'(rdata + 1));
        repeat (200) @(negedge clk);
        bits = '{"NUMBERING"};
      end
      "lane lost": begin
        lane_valid[1] = 1'b0;
        wait_lanes(1, "LANE_STATUS with lane 1 lost");
        bits = '{"LANE_DOWN"};
      end
      "lane back": begin
        lane_valid[1] = 1'b1;
        wait_lanes(both_lanes(), "LANE_STATUS with lane 1 back");
        bits = '{"LANE_UP"};
      end
      "short decoder stall": begin
        tready[0] = 1'b0;
        @(negedge clk);
        while (tvalid[0] !== 1'b1) @(negedge clk);
        repeat (4) @(negedge clk);
        tready[0] = 1'b1;
        repeat (20) @(negedge clk);
        bits = '{"DECODER_FAULT"};
      end
      "decoder stall of six periods": begin
        tready[0] = 1'b0;
        repeat (6 * h("KSC_RX_PERIOD_RESET")) @(negedge clk);
        tready[0] = 1'b1;
        repeat (20) @(negedge clk);
        bits = '{"DECODER_FAULT", "WORD_DROP"};
      end
      "transmitter reset": begin
        tx_run = 1'b0;
        repeat (10) @(negedge clk);
        tx_run = 1'b1;
        wait_read(h("KSC_RX_REG_IRQ_STATUS"), bit_of("KSC_RX_IRQ_RESTART"), bit_of(
                  "KSC_RX_IRQ_RESTART"), WaitLimit, "restart interrupt", rdata);
        wait_lanes(both_lanes(), "LANE_STATUS after a transmitter reset");

        // The periodic STATUS comes after the restart blocks, so a segment is sent at once,
        // which the transmitter follows with a STATUS
        configure_tx();
        apb_read(h("KSC_RX_REG_ROUND"), rdata);
        ingest_round(16'(rdata));
        wait_tx_status('1, tx_status(1, 1, both_lanes(), 1, 0),
                       "TX_STATUS in the restart blocks after a transmitter reset");
        bits = '{"RESTART", "LANE_DOWN", "LANE_UP"};
      end
      default: $fatal(1, "tb: no cause %s", cause);
    endcase
  endtask

  // One cause: IRQ_STATUS holds its bits alone, irq_o follows IRQ_ENABLE, and a write of ones
  // clears them
  task automatic check_cause(input string cause, ref bit raised[string]);
    string bits[$];
    longint mask;
    longint want;

    mask = h("KSC_RX_IRQ_MASK");
    expect_read(h("KSC_RX_REG_IRQ_STATUS"), 0, {"IRQ_STATUS before the cause: ", cause});
    raise(cause, bits);
    want = 0;
    foreach (bits[b]) begin
      want |= bit_of({"KSC_RX_IRQ_", bits[b]});
      raised[bits[b]] = 1'b1;
    end
    expect_read(h("KSC_RX_REG_IRQ_STATUS"), want, {"IRQ_STATUS after the cause: ", cause});
    tb_check(irq === 1'b1, {"irq_o low after the cause: ", cause});
    apb_write(h("KSC_RX_REG_IRQ_ENABLE"), mask & ~want);
    tb_check(irq === 1'b0, {"irq_o high with its bits disabled after the cause: ", cause});
    apb_write(h("KSC_RX_REG_IRQ_ENABLE"), mask);
    apb_write(h("KSC_RX_REG_IRQ_STATUS"), want);
    expect_read(h("KSC_RX_REG_IRQ_STATUS"), 0, {"IRQ_STATUS cleared after the cause: ", cause});
    tb_check(irq === 1'b0, {"irq_o high once cleared after the cause: ", cause});
  endtask

  task automatic check_interrupts();
    string causes[$];
    bit raised[string];
    logic [31:0] status;

    apb_write(h("KSC_RX_REG_IRQ_STATUS"), h("KSC_RX_IRQ_MASK"));
    apb_write(h("KSC_RX_REG_IRQ_ENABLE"), h("KSC_RX_IRQ_MASK"));
    apb_write(h("KSC_RX_REG_CTRL"), put("KSC_RX_CTRL_ENABLE", 1));
    causes = '{"forwarded write not acknowledged", "refused commit", "segment before its strobe",
               "lane lost", "lane back"};
    foreach (causes[i]) check_cause(causes[i], raised);

    // Port 0 takes patch 0 of the transmitter's link in slot 0, so that release words go out
    apb_write(ksc_header_address(KindMap, TxLink, 0), put("KSC_RX_MAP_ENABLE", 1));
    commit_map(status);
    tb_check((status & (h("KSC_RX_COMMIT_ACTIVE_MASK") | h("KSC_RX_COMMIT_REFUSED_MASK") | h(
             "KSC_RX_COMMIT_PENDING_MASK"))) == h("KSC_RX_COMMIT_ACTIVE_MASK"), $sformatf(
             "COMMIT of the port 0 map reads 0x%08h", status));
    strobe_gap = 0;
    rounds_on = 1'b1;
    causes = '{"short decoder stall", "decoder stall of six periods"};
    foreach (causes[i]) check_cause(causes[i], raised);
    stop_rounds();
    check_cause("transmitter reset", raised);

    // A bit that this test has no cause for is named, so that it is seen
    foreach (header[name]) begin
      if (name.len() > 17 && name.substr(0, 10) == "KSC_RX_IRQ_" &&
          name.substr(name.len() - 6, name.len() - 1) == "_SHIFT") begin
        string bit_name;
        bit_name = name.substr(11, name.len() - 7);
        if (!raised.exists(bit_name)) $display("tb: NOTE no cause raises IRQ bit %s here", bit_name);
      end
    end
    $display("tb: %0d interrupt bits raised by their causes and cleared", raised.num());
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    cycle = 0;
    round_strobe = 1'b0;
    tx_strobe = 1'b0;
    rounds_on = 1'b0;
    strobe_gap = 0;
    tx_run = 1'b0;
    lane_valid = '0;
    return_valid = 1'b0;
    ingest_valid = 1'b0;
    ingest_data = '0;
    ingest_last = 1'b0;
    ingest_user = '0;
    tready = '1;
    tx_ack_tag = '0;
    tx_ack_status = '0;
    lane_allow_reset = $sformatf("KSC_RX_LANE_ALLOW_RESET(%0d)", NUM_LINKS);

    compare_names();

    // The transmitter stays in reset until the receive build's reset values are read
    u_clock.release_reset(4);
    release_cycle = cycle;
    check_reset_values();
    check_fields();
    check_errors();

    start_tx();
    check_tx_registers();
    check_tx_status();
    check_interrupts();

    tb_finish();
  end

endmodule
