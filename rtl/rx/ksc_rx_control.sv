// Receive control: the APB4 completer, global registers, interrupts and the
// forwarding, map and counter blocks behind it. A transfer is decoded in its
// setup phase, where its read data and error are registered (a counter's RAM
// word follows in the access phase), and a write takes effect at the end of
// its access phase. No transfer waits, except one whose setup phase fell in
// the last cycle of reset.
`include "ksc_assert.svh"

module ksc_rx_control
  import ksc_pkg::*;
  import ksc_rx_control_pkg::*;
#(
    parameter int unsigned NUM_LINKS = KSC_NUM_LINKS,
    parameter int unsigned NUM_PORTS = KSC_NUM_PORTS,
    localparam int unsigned LinkW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1,
    localparam int unsigned PortW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                                                        clk_i,
    // The synchronized reset also drives PREADY low while the build is in reset
    // verilator lint_off SYNCASYNCNET
    input  logic                                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    // APB4 completer
    input  logic            [KSC_APB_ADDR_W-1:0]                        paddr_i,
    input  logic                                                        psel_i,
    input  logic                                                        penable_i,
    input  logic                                                        pwrite_i,
    input  logic            [              31:0]                        pwdata_i,
    input  logic            [               3:0]                        pstrb_i,
    input  logic            [               2:0]                        pprot_i,
    output logic            [              31:0]                        prdata_o,
    output logic                                                        pready_o,
    output logic                                                        pslverr_o,
    output logic                                                        irq_o,
    // Timebase
    input  logic            [   KSC_CYCLE_W-1:0]                        cycle_i,
    input  logic            [   KSC_ROUND_W-1:0]                        round_i,
    input  logic            [   KSC_ROUND_W-1:0]                        round_index_i,
    input  logic                                                        round_set_pending_i,
    output logic                                                        round_set_valid_o,
    output logic            [   KSC_ROUND_W-1:0]                        round_set_o,
    // Configuration and versions
    output ksc_rx_cfg_t                                                 cfg_o,
    output ksc_rx_version_t                                             version_o,
    output ksc_link_map_t   [     NUM_LINKS-1:0]                        map_old_o,
    output ksc_link_map_t   [     NUM_LINKS-1:0]                        map_new_o,
    output logic            [     NUM_PORTS-1:0][        KSC_SLOTS-1:0] slots_old_o,
    output logic            [     NUM_PORTS-1:0][        KSC_SLOTS-1:0] slots_new_o,
    output logic            [     NUM_LINKS-1:0][    KSC_NUM_LANES-1:0] lane_allow_o,
    // Forwarding
    output logic            [     NUM_LINKS-1:0]                        fwd_valid_o,
    input  logic            [     NUM_LINKS-1:0]                        fwd_ready_i,
    output logic            [     NUM_LINKS-1:0][        KSC_TAG_W-1:0] fwd_tag_o,
    output logic            [     NUM_LINKS-1:0][    KSC_TX_ADDR_W-1:0] fwd_addr_o,
    output logic            [     NUM_LINKS-1:0][                 31:0] fwd_data_o,
    input  logic            [     NUM_LINKS-1:0]                        ack_valid_i,
    input  logic            [     NUM_LINKS-1:0][        KSC_TAG_W-1:0] ack_tag_i,
    input  logic            [     NUM_LINKS-1:0][                  7:0] ack_status_i,
    input  logic            [     NUM_LINKS-1:0]                        txstat_valid_i,
    input  logic            [     NUM_LINKS-1:0][       KSC_WORD_W-1:0] txstat_i,
    // Counter and interrupt events
    input  logic            [     NUM_LINKS-1:0][KSC_LINK_COUNTERS-1:0] link_count_i,
    input  logic            [     NUM_PORTS-1:0][KSC_PORT_COUNTERS-1:0] port_count_i,
    input  logic            [     NUM_LINKS-1:0][    KSC_NUM_LANES-1:0] lane_up_i,
    input  logic            [     NUM_LINKS-1:0]                        restart_i,
    input  logic            [     NUM_LINKS-1:0]                        numbering_i,
    input  logic            [     NUM_PORTS-1:0]                        decoder_fault_i
);

  localparam int unsigned NumLinkCounters = NUM_LINKS * KSC_LINK_COUNTERS;
  localparam int unsigned NumCounters = NumLinkCounters + NUM_PORTS * KSC_PORT_COUNTERS;
  localparam int unsigned CounterW = $clog2(NumCounters);
  localparam int unsigned LaneBits = NUM_LINKS * KSC_NUM_LANES;

  // Address ranges
  localparam int unsigned MapBase = int'(KSC_REG_MAP_BASE);
  localparam int unsigned MapEnd = MapBase + 4 * KSC_MAX_PATCHES * NUM_LINKS;
  localparam int unsigned FwdBase = int'(KSC_REG_FWD_BASE);
  localparam int unsigned FwdEnd = FwdBase + KSC_FWD_STRIDE * NUM_LINKS;
  localparam int unsigned LinkCntBase = int'(KSC_REG_LINK_CNT_BASE);
  localparam int unsigned LinkCntEnd = LinkCntBase + KSC_LINK_CNT_STRIDE * NUM_LINKS;
  localparam int unsigned PortCntBase = int'(KSC_REG_PORT_CNT_BASE);
  localparam int unsigned PortCntEnd = PortCntBase + KSC_PORT_CNT_STRIDE * NUM_PORTS;
  localparam int unsigned OffsetW = KSC_APB_ADDR_W;
  // Counter indexes in use within one block. The link block is full at 16,
  // where a compare of the index would always pass.
  localparam logic [15:0] LinkCounterUsed = 16'((17'd1 << KSC_LINK_COUNTERS) - 1'b1);
  localparam logic [7:0] PortCounterUsed = 8'((9'd1 << KSC_PORT_COUNTERS) - 1'b1);

  // Reset values
  localparam logic [KSC_PERIOD_W-1:0] PeriodReset = KSC_PERIOD_W'(KSC_PERIOD_DEFAULT);
  localparam logic [KSC_LATENCY_W-1:0] LatencyReset = KSC_LATENCY_W'(KSC_LATENCY_DEFAULT);
  localparam logic [KSC_RETRY_BUDGET_W-1:0] RetryBudgetReset =
      KSC_RETRY_BUDGET_W'(KSC_RETRY_BUDGET_DEFAULT);
  localparam logic [KSC_LANE_MARKERS_W-1:0] BadMarkersReset =
      KSC_LANE_MARKERS_W'(KSC_LANE_BAD_MARKERS_DEFAULT);
  localparam logic [KSC_LANE_MARKERS_W-1:0] GoodMarkersReset =
      KSC_LANE_MARKERS_W'(KSC_LANE_GOOD_MARKERS_DEFAULT);
  localparam logic [KSC_LANE_INVALID_W-1:0] InvalidCyclesReset =
      KSC_LANE_INVALID_W'(KSC_LANE_INVALID_CYCLES_DEFAULT);
  localparam logic [KSC_VOQ_CAP_W-1:0] VoqCapReset = KSC_VOQ_CAP_W'(KSC_VOQ_DEPTH);
  localparam logic [KSC_FWD_TIMEOUT_W-1:0] FwdTimeoutReset =
      KSC_FWD_TIMEOUT_W'(KSC_FWD_TIMEOUT_DEFAULT);
  localparam logic [KSC_FWD_RETRY_W-1:0] FwdRetryReset = KSC_FWD_RETRY_W'(KSC_FWD_RETRIES_DEFAULT);

  // Global registers
  logic enable_q;
  logic [KSC_PERIOD_W-1:0] period_q;
  logic [KSC_LATENCY_W-1:0] latency_q;
  logic [KSC_RETRY_BUDGET_W-1:0] retry_budget_q;
  logic [KSC_LANE_MARKERS_W-1:0] bad_markers_q;
  logic [KSC_LANE_MARKERS_W-1:0] good_markers_q;
  logic [KSC_LANE_INVALID_W-1:0] invalid_cycles_q;
  logic [LaneBits-1:0] lane_allow_q;
  logic [KSC_VOQ_CAP_W-1:0] voq_cap_q;
  logic [KSC_IRQ_W-1:0] irq_status_q;
  logic [KSC_IRQ_W-1:0] irq_enable_q;
  logic [KSC_FWD_TIMEOUT_W-1:0] fwd_timeout_q;
  logic [KSC_FWD_RETRY_W-1:0] fwd_retry_q;

  // Block views
  logic [NUM_LINKS-1:0] fwd_busy;
  logic [NUM_LINKS-1:0][31:0] fwd_data_view;
  logic [NUM_LINKS-1:0][KSC_TX_ADDR_W-1:0] fwd_addr_view;
  logic [NUM_LINKS-1:0][31:0] fwd_status_view;
  logic [NUM_LINKS-1:0][31:0] tx_status_view;
  logic [NUM_LINKS-1:0] fwd_fail;
  ksc_map_entry_t map_read;
  logic commit_pending;
  logic commit_refused;
  logic commit_active;
  logic [KSC_ROUND_W-1:0] commit_round;
  logic commit_refuse;
  logic [31:0] counter_read;

  // ---------------------------------------------------------------------------
  // Setup phase decode
  // ---------------------------------------------------------------------------

  logic setup;
  logic access;
  ksc_rx_target_e target;
  logic [LinkW-1:0] sel_link;
  logic [KSC_PATCH_W-1:0] sel_patch;
  logic [CounterW-1:0] sel_counter;
  logic writable;
  logic error;
  logic [31:0] rdata;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  function automatic logic [CounterW-1:0] link_counter(input logic [LinkW-1:0] link,
                                                       input logic [3:0] index);
    return CounterW'(link) * CounterW'(KSC_LINK_COUNTERS) + CounterW'(index);
  endfunction

  function automatic logic [CounterW-1:0] port_counter(input logic [PortW-1:0] port,
                                                       input logic [2:0] index);
    return CounterW'(NumLinkCounters) + CounterW'(port) * CounterW'(KSC_PORT_COUNTERS) +
        CounterW'(index);
  endfunction

  logic [OffsetW-1:0] map_offset;
  logic [OffsetW-1:0] fwd_offset;
  logic [OffsetW-1:0] link_cnt_offset;
  logic [OffsetW-1:0] port_cnt_offset;
  int unsigned address;

  assign address = int'(paddr_i);
  assign map_offset = paddr_i - KSC_REG_MAP_BASE;
  assign fwd_offset = paddr_i - KSC_REG_FWD_BASE;
  assign link_cnt_offset = paddr_i - KSC_REG_LINK_CNT_BASE;
  assign port_cnt_offset = paddr_i - KSC_REG_PORT_CNT_BASE;

  always_comb begin
    target = TARGET_NONE;
    sel_link = '0;
    sel_patch = '0;
    sel_counter = '0;

    if (paddr_i[1:0] == 2'b00) begin
      if (address < MapBase) begin
        unique case (paddr_i)
          KSC_REG_ID: target = TARGET_ID;
          KSC_REG_CTRL: target = TARGET_CTRL;
          KSC_REG_PERIOD: target = TARGET_PERIOD;
          KSC_REG_LATENCY: target = TARGET_LATENCY;
          KSC_REG_ROUND: target = TARGET_ROUND;
          KSC_REG_RETRY_BUDGET: target = TARGET_RETRY_BUDGET;
          KSC_REG_LANE_CFG: target = TARGET_LANE_CFG;
          KSC_REG_LANE_ALLOW: target = TARGET_LANE_ALLOW;
          KSC_REG_VOQ_CAP: target = TARGET_VOQ_CAP;
          KSC_REG_IRQ_STATUS: target = TARGET_IRQ_STATUS;
          KSC_REG_IRQ_ENABLE: target = TARGET_IRQ_ENABLE;
          KSC_REG_COMMIT: target = TARGET_COMMIT;
          KSC_REG_LANE_STATUS: target = TARGET_LANE_STATUS;
          KSC_REG_CYCLE: target = TARGET_CYCLE;
          KSC_REG_FWD_CFG: target = TARGET_FWD_CFG;
          default: target = TARGET_NONE;
        endcase
      end else if (address < MapEnd) begin
        // Patch map
        target = TARGET_MAP;
        sel_link = map_offset[LinkW+5:6];
        sel_patch = map_offset[5:2];
      end else if (address >= FwdBase && address < FwdEnd) begin
        // Forwarding queues
        sel_link = fwd_offset[LinkW+3:4];
        unique case (fwd_offset[3:0])
          KSC_FWD_DATA_OFFSET: target = TARGET_FWD_DATA;
          KSC_FWD_ADDR_OFFSET: target = TARGET_FWD_ADDR;
          KSC_FWD_STATUS_OFFSET: target = TARGET_FWD_STATUS;
          KSC_TX_STATUS_OFFSET: target = TARGET_TX_STATUS;
          default: target = TARGET_NONE;
        endcase
      end else if (address >= LinkCntBase && address < LinkCntEnd) begin
        // Link counters
        if (LinkCounterUsed[link_cnt_offset[5:2]]) begin
          target = TARGET_COUNTER;
          sel_counter = link_counter(link_cnt_offset[LinkW+5:6], link_cnt_offset[5:2]);
        end
      end else if (address >= PortCntBase && address < PortCntEnd) begin
        // Port counters
        if (PortCounterUsed[port_cnt_offset[4:2]]) begin
          target = TARGET_COUNTER;
          sel_counter = port_counter(port_cnt_offset[PortW+4:5], port_cnt_offset[4:2]);
        end
      end
    end
  end

  // The ranges above bound the offsets, so their high bits are not needed
  logic unused_offsets;

  assign unused_offsets = ^{map_offset, fwd_offset, link_cnt_offset, port_cnt_offset};

  // Access rules
  always_comb begin
    unique case (target)
      TARGET_NONE, TARGET_ID, TARGET_LANE_STATUS, TARGET_CYCLE, TARGET_FWD_STATUS, TARGET_TX_STATUS:
      writable = 1'b0;
      TARGET_COMMIT: writable = !commit_pending;
      TARGET_FWD_DATA, TARGET_FWD_ADDR: writable = !fwd_busy[sel_link];
      default: writable = 1'b1;
    endcase
  end

  assign error = (target == TARGET_NONE) || (pwrite_i && (!writable || pstrb_i != 4'hF));

  // Read data
  always_comb begin
    rdata = '0;
    unique case (target)
      TARGET_ID: rdata = KSC_RX_ID;
      TARGET_CTRL: rdata[KSC_CTRL_ENABLE_BIT] = enable_q;
      TARGET_PERIOD: rdata = 32'(period_q);
      TARGET_LATENCY: rdata = 32'(latency_q);
      TARGET_ROUND: begin
        rdata[KSC_ROUND_VALUE_LSB+:KSC_ROUND_W] = round_i;
        rdata[KSC_ROUND_PENDING_BIT] = round_set_pending_i;
      end
      TARGET_RETRY_BUDGET: rdata = 32'(retry_budget_q);
      TARGET_LANE_CFG: begin
        rdata[KSC_LANE_CFG_BAD_LSB+:KSC_LANE_MARKERS_W] = bad_markers_q;
        rdata[KSC_LANE_CFG_GOOD_LSB+:KSC_LANE_MARKERS_W] = good_markers_q;
        rdata[KSC_LANE_CFG_INVALID_LSB+:KSC_LANE_INVALID_W] = invalid_cycles_q;
      end
      TARGET_LANE_ALLOW: rdata = 32'(lane_allow_q);
      TARGET_VOQ_CAP: rdata = 32'(voq_cap_q);
      TARGET_IRQ_STATUS: rdata = 32'(irq_status_q);
      TARGET_IRQ_ENABLE: rdata = 32'(irq_enable_q);
      TARGET_COMMIT: begin
        rdata[KSC_COMMIT_ROUND_LSB+:KSC_ROUND_W] = commit_round;
        rdata[KSC_COMMIT_PENDING_BIT] = commit_pending;
        rdata[KSC_COMMIT_REFUSED_BIT] = commit_refused;
        rdata[KSC_COMMIT_ACTIVE_BIT] = commit_active;
      end
      TARGET_LANE_STATUS: rdata = 32'(lane_up_i);
      TARGET_CYCLE: rdata = 32'(cycle_i);
      TARGET_FWD_CFG: begin
        rdata[KSC_FWD_CFG_TIMEOUT_LSB+:KSC_FWD_TIMEOUT_W] = fwd_timeout_q;
        rdata[KSC_FWD_CFG_RETRY_LSB+:KSC_FWD_RETRY_W] = fwd_retry_q;
      end
      TARGET_MAP: rdata = 32'(ksc_map_entry_to_reg(map_read));
      TARGET_FWD_DATA: rdata = fwd_data_view[sel_link];
      TARGET_FWD_ADDR: rdata = 32'(fwd_addr_view[sel_link]);
      TARGET_FWD_STATUS: rdata = fwd_status_view[sel_link];
      TARGET_TX_STATUS: rdata = tx_status_view[sel_link];
      default: rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------

  ksc_rx_target_e target_q;
  logic [LinkW-1:0] link_q;
  logic [KSC_PATCH_W-1:0] patch_q;
  logic [CounterW-1:0] counter_q;
  logic error_q;
  logic [31:0] rdata_q;
  logic counter_read_q;
  logic captured_q;
  logic late;
  logic capture;

  // A setup phase that fell in the last cycle of reset was not captured. Its
  // access phase then waits one cycle while it is decoded, so it is not
  // completed with stale data.
  assign late = access && !captured_q;
  assign capture = setup || late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= TARGET_NONE;
      link_q <= '0;
      patch_q <= '0;
      counter_q <= '0;
      error_q <= 1'b0;
      rdata_q <= '0;
      counter_read_q <= 1'b0;
      captured_q <= 1'b0;
    end else begin
      if (capture) begin
        target_q <= target;
        link_q <= sel_link;
        patch_q <= sel_patch;
        counter_q <= sel_counter;
        error_q <= error;
        rdata_q <= pwrite_i ? '0 : rdata;
        counter_read_q <= !pwrite_i && (target == TARGET_COUNTER);
      end
      captured_q <= capture;
    end
  end

  logic write;

  assign write = access && captured_q && pwrite_i && !error_q;

  assign pready_o = rst_ni && !late;
  assign pslverr_o = access && captured_q && error_q;
  assign prdata_o = counter_read_q ? counter_read : rdata_q;

  // Global register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      period_q <= PeriodReset;
      latency_q <= LatencyReset;
      retry_budget_q <= RetryBudgetReset;
      bad_markers_q <= BadMarkersReset;
      good_markers_q <= GoodMarkersReset;
      invalid_cycles_q <= InvalidCyclesReset;
      lane_allow_q <= '1;
      voq_cap_q <= VoqCapReset;
      irq_enable_q <= '0;
      fwd_timeout_q <= FwdTimeoutReset;
      fwd_retry_q <= FwdRetryReset;
    end else if (write) begin
      unique case (target_q)
        TARGET_CTRL: enable_q <= pwdata_i[KSC_CTRL_ENABLE_BIT];
        TARGET_PERIOD: period_q <= pwdata_i[KSC_PERIOD_W-1:0];
        TARGET_LATENCY: latency_q <= pwdata_i[KSC_LATENCY_W-1:0];
        TARGET_RETRY_BUDGET: retry_budget_q <= pwdata_i[KSC_RETRY_BUDGET_W-1:0];
        TARGET_LANE_CFG: begin
          bad_markers_q <= pwdata_i[KSC_LANE_CFG_BAD_LSB+:KSC_LANE_MARKERS_W];
          good_markers_q <= pwdata_i[KSC_LANE_CFG_GOOD_LSB+:KSC_LANE_MARKERS_W];
          invalid_cycles_q <= pwdata_i[KSC_LANE_CFG_INVALID_LSB+:KSC_LANE_INVALID_W];
        end
        TARGET_LANE_ALLOW: lane_allow_q <= pwdata_i[LaneBits-1:0];
        TARGET_VOQ_CAP: voq_cap_q <= pwdata_i[KSC_VOQ_CAP_W-1:0];
        TARGET_IRQ_ENABLE: irq_enable_q <= pwdata_i[KSC_IRQ_W-1:0];
        TARGET_FWD_CFG: begin
          fwd_timeout_q <= pwdata_i[KSC_FWD_CFG_TIMEOUT_LSB+:KSC_FWD_TIMEOUT_W];
          fwd_retry_q   <= pwdata_i[KSC_FWD_CFG_RETRY_LSB+:KSC_FWD_RETRY_W];
        end
        default: ;
      endcase
    end
  end

  assign round_set_valid_o = write && (target_q == TARGET_ROUND);
  assign round_set_o = pwdata_i[KSC_ROUND_VALUE_LSB+:KSC_ROUND_W];

  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q;
    cfg_o.period = period_q;
    cfg_o.latency = latency_q;
    cfg_o.retry_budget = retry_budget_q;
    cfg_o.bad_markers = bad_markers_q;
    cfg_o.good_markers = good_markers_q;
    cfg_o.invalid_cycles = invalid_cycles_q;
    cfg_o.voq_cap = voq_cap_q;
  end

  assign lane_allow_o = lane_allow_q;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  logic [ LaneBits-1:0] lane_up_q;
  logic [KSC_IRQ_W-1:0] irq_event;
  logic [KSC_IRQ_W-1:0] irq_clear;
  logic [NUM_PORTS-1:0] word_drop;
  logic [NUM_LINKS-1:0] reference_erasure;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_word_drop
    assign word_drop[p] = port_count_i[p][PCNT_WORD_DROP];
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : gen_reference
    assign reference_erasure[l] = link_count_i[l][LCNT_REFERENCE];
  end

  always_comb begin
    irq_event = '0;
    irq_event[KSC_IRQ_RESTART] = |restart_i;
    irq_event[KSC_IRQ_LANE_DOWN] = |(lane_up_q & ~lane_up_i);
    irq_event[KSC_IRQ_LANE_UP] = |(~lane_up_q & lane_up_i);
    irq_event[KSC_IRQ_DECODER_FAULT] = |decoder_fault_i;
    irq_event[KSC_IRQ_FWD_FAIL] = |fwd_fail;
    irq_event[KSC_IRQ_CONFIG_ERROR] = commit_refuse;
    irq_event[KSC_IRQ_NUMBERING] = |numbering_i;
    irq_event[KSC_IRQ_WORD_DROP] = |word_drop;
    irq_event[KSC_IRQ_REFERENCE] = |reference_erasure;
  end

  assign irq_clear = (write && target_q == TARGET_IRQ_STATUS) ? pwdata_i[KSC_IRQ_W-1:0] : '0;

  // A new event wins over a clear of the same bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_up_q <= '0;
      irq_status_q <= '0;
    end else begin
      lane_up_q <= lane_up_i;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < NUM_LINKS; l++) begin : gen_forward
    logic selected;

    assign selected = write && (link_q == LinkW'(l));

    ksc_rx_forward u_forward (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .data_we_i     (selected && target_q == TARGET_FWD_DATA),
        .addr_we_i     (selected && target_q == TARGET_FWD_ADDR),
        .wdata_i       (pwdata_i),
        .timeout_i     (fwd_timeout_q),
        .retry_limit_i (fwd_retry_q),
        .fwd_valid_o   (fwd_valid_o[l]),
        .fwd_ready_i   (fwd_ready_i[l]),
        .fwd_tag_o     (fwd_tag_o[l]),
        .fwd_addr_o    (fwd_addr_o[l]),
        .fwd_data_o    (fwd_data_o[l]),
        .ack_valid_i   (ack_valid_i[l]),
        .ack_tag_i     (ack_tag_i[l]),
        .ack_status_i  (ack_status_i[l]),
        .txstat_valid_i(txstat_valid_i[l]),
        .txstat_i      (txstat_i[l]),
        .busy_o        (fwd_busy[l]),
        .data_o        (fwd_data_view[l]),
        .addr_o        (fwd_addr_view[l]),
        .status_o      (fwd_status_view[l]),
        .tx_status_o   (tx_status_view[l]),
        .fail_o        (fwd_fail[l])
    );
  end

  ksc_rx_map #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_we_i     (write && target_q == TARGET_MAP),
      .stage_link_i   (link_q),
      .stage_patch_i  (patch_q),
      .stage_data_i   (ksc_map_entry_from_reg(pwdata_i[KSC_MAP_REG_W-1:0])),
      .read_link_i    (sel_link),
      .read_patch_i   (sel_patch),
      .read_data_o    (map_read),
      .commit_we_i    (write && target_q == TARGET_COMMIT),
      .commit_round_i (pwdata_i[KSC_COMMIT_ROUND_LSB+:KSC_ROUND_W]),
      .commit_timing_i({period_q, latency_q}),
      .round_i        (round_i),
      .round_index_i  (round_index_i),
      .pending_o      (commit_pending),
      .refused_o      (commit_refused),
      .active_o       (commit_active),
      .commit_round_o (commit_round),
      .refuse_o       (commit_refuse),
      .version_o      (version_o),
      .map_old_o      (map_old_o),
      .map_new_o      (map_new_o),
      .slots_old_o    (slots_old_o),
      .slots_new_o    (slots_new_o)
  );

  // Counters, link counters first
  logic [NumCounters-1:0] counter_inc;

  assign counter_inc = {port_count_i, link_count_i};

  ksc_rx_counters #(
      .NUM_COUNTERS(NumCounters)
  ) u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inc_i        (counter_inc),
      .clear_valid_i(write && target_q == TARGET_COUNTER),
      .clear_index_i(counter_q),
      .read_valid_i (capture && !pwrite_i && target == TARGET_COUNTER),
      .read_index_i (sel_counter),
      .read_data_o  (counter_read)
  );

  logic unused_apb;

  assign unused_apb = ^{pprot_i, pwdata_i};

  // Assertions
  `KSC_ASSERT_KNOWN(SelectKnown, psel_i)
  `KSC_ASSERT(RequestKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i}))
  `KSC_ASSERT(WriteDataKnown, psel_i && pwrite_i |-> !$isunknown({pwdata_i, pstrb_i}))
  `KSC_ASSERT(SetupThenAccess, setup |=> access)
  `KSC_ASSERT(AccessStable, access |-> $stable({paddr_i, pwrite_i}))
  `KSC_ASSERT_KNOWN(IrqKnown, irq_o)
  `KSC_COVER(LateSetup, late)
  `KSC_COVER(WriteRefused, access && pwrite_i && error_q)
  `KSC_COVER(IrqSetAndClear, |(irq_event & irq_clear))

endmodule
