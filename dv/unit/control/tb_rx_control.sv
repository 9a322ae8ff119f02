// Receive registers and timebase over APB against a register model
`timescale 1ns / 1ps

module tb_rx_control;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  parameter int unsigned NUM_LINKS = 8;
  parameter int unsigned NUM_PORTS = 8;
  parameter int unsigned COUNTER_CYCLES = 4000;

  localparam int unsigned LinkW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int unsigned Entries = NUM_LINKS * KSC_MAX_PATCHES;
  localparam int unsigned ScanCycles = Entries + 4;

  logic clk;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // APB
  tb_ksc_apb_if apb (.clk_i(clk));
  logic irq;

  // Timebase
  logic round_strobe;
  logic round_set_valid;
  logic [KSC_ROUND_W-1:0] round_set;
  logic [KSC_CYCLE_W-1:0] cycle;
  logic [KSC_ROUND_W-1:0] round;
  logic round_valid;
  logic [KSC_ROUND_W-1:0] round_index;
  logic round_set_pending;
  logic strobe;
  logic round_set_taken;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] ts;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due;
  logic [KSC_OPEN_ROUNDS-1:0] slot_valid;

  // Control
  ksc_rx_cfg_t cfg;
  ksc_rx_version_t version;
  ksc_link_map_t [NUM_LINKS-1:0] map_old;
  ksc_link_map_t [NUM_LINKS-1:0] map_new;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_old;
  logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] slots_new;
  logic [NUM_LINKS-1:0][1:0] lane_allow;
  logic [NUM_LINKS-1:0] fwd_valid;
  logic [NUM_LINKS-1:0] fwd_ready;
  logic [NUM_LINKS-1:0][7:0] fwd_tag;
  logic [NUM_LINKS-1:0][7:0] fwd_addr;
  logic [NUM_LINKS-1:0][31:0] fwd_data;
  logic [NUM_LINKS-1:0] ack_valid;
  logic [NUM_LINKS-1:0][7:0] ack_tag;
  logic [NUM_LINKS-1:0][7:0] ack_status;
  logic [NUM_LINKS-1:0] txstat_valid;
  logic [NUM_LINKS-1:0][63:0] txstat;
  logic [NUM_LINKS-1:0][KSC_LINK_COUNTERS-1:0] link_count;
  logic [NUM_PORTS-1:0][KSC_PORT_COUNTERS-1:0] port_count;
  logic [NUM_LINKS-1:0][1:0] lane_up;
  logic [NUM_LINKS-1:0] restart;
  logic [NUM_LINKS-1:0] numbering;
  logic [NUM_PORTS-1:0] decoder_fault;

  ksc_rx_timebase u_timebase (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .round_strobe_i     (round_strobe),
      .round_set_valid_i  (round_set_valid),
      .round_set_i        (round_set),
      .version_i          (version),
      .cycle_o            (cycle),
      .round_o            (round),
      .round_index_o      (round_index),
      .round_valid_o      (round_valid),
      .round_set_pending_o(round_set_pending),
      .strobe_o           (strobe),
      .round_set_taken_o  (round_set_taken),
      .ts_o               (ts),
      .due_o              (due),
      .slot_valid_o       (slot_valid),
      .slot_round_o       (),
      .slot_filled_o      ()
  );

  ksc_rx_control #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_control (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .paddr_i            (apb.request.addr),
      .psel_i             (apb.request.sel),
      .penable_i          (apb.request.enable),
      .pwrite_i           (apb.request.write),
      .pwdata_i           (apb.request.wdata),
      .pstrb_i            (apb.request.strb),
      .pprot_i            (apb.request.prot),
      .prdata_o           (apb.response.rdata),
      .pready_o           (apb.response.ready),
      .pslverr_o          (apb.response.slverr),
      .irq_o              (irq),
      .cycle_i            (cycle),
      .round_i            (round),
      .round_index_i      (round_index),
      .round_set_pending_i(round_set_pending),
      .round_set_valid_o  (round_set_valid),
      .round_set_o        (round_set),
      .cfg_o              (cfg),
      .version_o          (version),
      .map_old_o          (map_old),
      .map_new_o          (map_new),
      .slots_old_o        (slots_old),
      .slots_new_o        (slots_new),
      .lane_allow_o       (lane_allow),
      .fwd_valid_o        (fwd_valid),
      .fwd_ready_i        (fwd_ready),
      .fwd_tag_o          (fwd_tag),
      .fwd_addr_o         (fwd_addr),
      .fwd_data_o         (fwd_data),
      .ack_valid_i        (ack_valid),
      .ack_tag_i          (ack_tag),
      .ack_status_i       (ack_status),
      .txstat_valid_i     (txstat_valid),
      .txstat_i           (txstat),
      .link_count_i       (link_count),
      .port_count_i       (port_count),
      .lane_up_i          (lane_up),
      .restart_i          (restart),
      .numbering_i        (numbering),
      .decoder_fault_i    (decoder_fault)
  );

  // ---------------------------------------------------------------------------
  // Checks and APB transfers
  // ---------------------------------------------------------------------------

  // Every transfer must complete without a wait state
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    tb_apb_response_t answer;
    int unsigned waits;
    apb.setup(write, addr, data, strb);
    snapshot_counters();
    apb.access(0, answer, waits);
    tb_check(answer.ready === 1'b1, "pready low in the access phase");
    rdata = answer.rdata;
    err   = answer.slverr;
    @(posedge clk);
    #0.1;
    apb.request = apb_idle();
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err);
    tb_check(err === expect_err, $sformatf(
             "write 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value, input bit expect_err);
    logic err;
    apb_transfer(1'b0, addr, '0, 4'h0, value, err);
    tb_check(err === expect_err, $sformatf(
             "read 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] value;
    read_reg(addr, value, 1'b0);
    tb_check((value & mask) === (expected & mask), $sformatf(
             "read 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, value, expected, mask));
  endtask

  logic [KSC_CYCLE_W-1:0] last_strobe_cycle;

  // Rounds whose number came from a ROUND write, seen where the number takes effect
  logic [KSC_ROUND_W-1:0] set_taken_round[$];

  always @(posedge clk) begin
    if (rst_n && round_set_taken) begin
      set_taken_round.push_back(round);
      tb_check(strobe === 1'b1, "round set taken without its strobe");
    end
  end

  // One strobe cycle from this falling edge
  task automatic pulse_strobe();
    round_strobe = 1'b1;
    last_strobe_cycle = cycle;
    @(negedge clk);
    round_strobe = 1'b0;
  endtask

  task automatic strobe_round();
    @(negedge clk);
    pulse_strobe();
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------

  localparam int unsigned NumCounters =
      NUM_LINKS * KSC_LINK_COUNTERS + NUM_PORTS * KSC_PORT_COUNTERS;

  longint unsigned model_count[NumCounters];
  longint unsigned snapshot[NumCounters];
  bit counters_random;
  int unsigned counter_density;

  function automatic int counter_of_address(input logic [11:0] addr);
    int unsigned a;
    a = addr;
    if (a[1:0] != 0) return -1;
    if (a >= 'h800 && a < 'h800 + 64 * NUM_LINKS &&
        ((a - 'h800) % 64) / 4 < KSC_LINK_COUNTERS) begin
      return ((a - 'h800) / 64) * KSC_LINK_COUNTERS + ((a - 'h800) % 64) / 4;
    end
    if (a >= 'hC00 && a < 'hC00 + 32 * NUM_PORTS &&
        ((a - 'hC00) % 32) / 4 < KSC_PORT_COUNTERS) begin
      return NUM_LINKS * KSC_LINK_COUNTERS + ((a - 'hC00) / 32) * KSC_PORT_COUNTERS +
          ((a - 'hC00) % 32) / 4;
    end
    return -1;
  endfunction

  function automatic logic [11:0] counter_address(input int unsigned k);
    if (k < NUM_LINKS * KSC_LINK_COUNTERS) begin
      return 12'('h800 + 64 * (k / KSC_LINK_COUNTERS) + 4 * (k % KSC_LINK_COUNTERS));
    end
    k -= NUM_LINKS * KSC_LINK_COUNTERS;
    return 12'('hC00 + 32 * (k / KSC_PORT_COUNTERS) + 4 * (k % KSC_PORT_COUNTERS));
  endfunction

  function automatic void snapshot_counters();
    for (int k = 0; k < NumCounters; k++) snapshot[k] = model_count[k];
  endfunction

  always @(posedge clk) begin
    int clear;
    logic [NumCounters-1:0] inc;
    inc   = {port_count, link_count};
    clear = -1;
    if (apb.request.sel && apb.request.enable && apb.request.write && apb.request.strb == 4'hF)
      clear = counter_of_address(apb.request.addr);
    // Idle cycles change no count, which keeps the long round runs quick
    if (inc != '0 || clear >= 0) for (int k = 0; k < NumCounters; k++) begin
      if (k == clear) begin
        model_count[k] = 0;
      end else if (inc[k] && model_count[k] < 64'hFFFF_FFFF) begin
        model_count[k] = model_count[k] + 1;
      end
    end
  end

  initial begin
    tb_seed_process(1);
    forever @(negedge clk) begin
      if (counters_random) begin
        for (int l = 0; l < NUM_LINKS; l++) begin
          for (int i = 0; i < KSC_LINK_COUNTERS; i++)
          link_count[l][i] = ($urandom % 100) < counter_density;
        end
        for (int o = 0; o < NUM_PORTS; o++) begin
          for (int i = 0; i < KSC_PORT_COUNTERS; i++)
          port_count[o][i] = ($urandom % 100) < counter_density;
        end
      end else begin
        link_count = '0;
        port_count = '0;
      end
    end
  end

  task automatic check_counter(input int unsigned k);
    logic [31:0] value;
    read_reg(counter_address(k), value, 1'b0);
    tb_check(value === 32'(snapshot[k]), $sformatf(
             "counter %0d at 0x%03h: %0d, expected %0d", k, counter_address(k), value, snapshot[k]
             ));
  endtask

  // ---------------------------------------------------------------------------
  // Map model
  // ---------------------------------------------------------------------------

  logic [8:0] staged[Entries];

  function automatic logic [11:0] map_address(input int unsigned link, input int unsigned patch);
    return 12'('h100 + 4 * (16 * link + patch));
  endfunction

  function automatic ksc_map_entry_t entry_of(input logic [8:0] value);
    ksc_map_entry_t entry;
    entry.enable = value[0];
    entry.bitmap = value[1];
    entry.slot   = value[5:2];
    entry.port   = value[8:6];
    return entry;
  endfunction

  // Used slots of a map, or a clash
  function automatic bit slots_of(output logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] used);
    bit clash;
    used  = '0;
    clash = 0;
    for (int e = 0; e < Entries; e++) begin
      ksc_map_entry_t entry;
      entry = entry_of(staged[e]);
      if (entry.enable) begin
        if (entry.port >= NUM_PORTS || used[entry.port][entry.slot]) clash = 1;
        else used[entry.port][entry.slot] = 1'b1;
      end
    end
    return clash;
  endfunction

  // A random map without clashes: enabled patches take the free slots of a
  // random port in order
  task automatic program_clean_map(input int unsigned enabled_percent);
    int unsigned next_slot[NUM_PORTS];
    for (int o = 0; o < NUM_PORTS; o++) next_slot[o] = 0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
        int unsigned port;
        logic [8:0] value;
        port  = $urandom % NUM_PORTS;
        value = '0;
        if (($urandom % 100) < enabled_percent && next_slot[port] < KSC_SLOTS) begin
          value = {3'(port), 4'(next_slot[port]), 1'($urandom), 1'b1};
          next_slot[port]++;
        end else begin
          value = {3'(port), 4'($urandom), 1'($urandom), 1'b0};
        end
        staged[16*l+p] = value;
        write_reg(map_address(l, p), 32'(value), 1'b0);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Forwarding return-lane side
  // ---------------------------------------------------------------------------

  bit fwd_ready_random;
  bit fwd_hold;

  initial begin
    tb_seed_process(2);
    forever @(negedge clk) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        fwd_ready[l] = fwd_hold ? 1'b0 : fwd_ready_random ? 1'($urandom) : 1'b1;
      end
    end
  end

  task automatic send_ack(input int unsigned link, input logic [7:0] tag, input logic [7:0] status);
    @(negedge clk);
    ack_valid[link] = 1'b1;
    ack_tag[link] = tag;
    ack_status[link] = status;
    @(negedge clk);
    ack_valid[link] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    logic [31:0] lane_allow_reset;
    lane_allow_reset = 32'((64'd1 << (2 * NUM_LINKS)) - 1);
    expect_reg(KSC_REG_ID, 32'h4B53_4331, '1);
    expect_reg(KSC_REG_CTRL, 32'd0, '1);
    expect_reg(KSC_REG_PERIOD, 32'd360, '1);
    expect_reg(KSC_REG_LATENCY, 32'd1024, '1);
    expect_reg(KSC_REG_ROUND, 32'h0000_FFFF, '1);
    expect_reg(KSC_REG_RETRY_BUDGET, 32'd512, '1);
    expect_reg(KSC_REG_LANE_CFG, 32'h0000_4023, '1);
    expect_reg(KSC_REG_LANE_ALLOW, lane_allow_reset, '1);
    expect_reg(KSC_REG_VOQ_CAP, 32'd256, '1);
    expect_reg(KSC_REG_IRQ_STATUS, 32'd0, '1);
    expect_reg(KSC_REG_IRQ_ENABLE, 32'd0, '1);
    expect_reg(KSC_REG_COMMIT, 32'd0, '1);
    expect_reg(KSC_REG_LANE_STATUS, 32'd0, '1);
    expect_reg(KSC_REG_FWD_CFG, 32'h0003_1000, '1);
    for (int l = 0; l < NUM_LINKS; l++) begin
      expect_reg(12'('h400 + 16 * l), 32'd0, '1);
      expect_reg(12'('h404 + 16 * l), 32'd0, '1);
      expect_reg(12'('h408 + 16 * l), 32'd0, '1);
      expect_reg(12'('h40C + 16 * l), 32'd0, '1);
    end
    for (int k = 0; k < NumCounters; k++) check_counter(k);
    tb_check(cfg.enable == 1'b0 && cfg.period == 13'd360 && cfg.latency == 14'd1024,
             "cfg after reset");
    tb_check(version == '0 && slot_valid == '0, "no version after reset");
    tb_check(irq == 1'b0, "irq after reset");
  endtask

  task automatic test_access_rules();
    logic [31:0] value;
    logic err;
    // Unmapped and misaligned reads
    read_reg(12'h03C, value, 1'b1);
    tb_check(value == 0, "unmapped read returns 0");
    read_reg(12'h0FC, value, 1'b1);
    read_reg(12'h006, value, 1'b1);
    read_reg(12'(32'h100 + 64 * NUM_LINKS), value, 1'b1);
    read_reg(12'(32'h400 + 16 * NUM_LINKS), value, 1'b1);
    // The link block is full: indexes 14 and 15 are the PAIR and REFERENCE counters
    read_reg(12'h838, value, 1'b0);
    read_reg(12'h83C, value, 1'b0);
    read_reg(12'(32'hC00 + 4 * KSC_PORT_COUNTERS), value, 1'b1);
    read_reg(12'(32'h800 + 64 * NUM_LINKS), value, 1'b1);
    read_reg(12'(32'hC00 + 32 * NUM_PORTS), value, 1'b1);
    read_reg(12'hFFC, value, 1'b1);
    // Read-only registers
    write_reg(KSC_REG_ID, 32'h1234, 1'b1);
    write_reg(KSC_REG_LANE_STATUS, 32'h1, 1'b1);
    write_reg(KSC_REG_CYCLE, 32'h1, 1'b1);
    write_reg(12'h408, 32'h1, 1'b1);
    write_reg(12'h40C, 32'h1, 1'b1);
    write_reg(12'h03C, 32'h1, 1'b1);
    expect_reg(KSC_REG_ID, 32'h4B53_4331, '1);
    // Partial strobes are refused and change nothing
    apb_transfer(1'b1, KSC_REG_PERIOD, 32'd500, 4'h3, value, err);
    tb_check(err === 1'b1, "partial strobe write answered without pslverr");
    expect_reg(KSC_REG_PERIOD, 32'd360, '1);
    apb_transfer(1'b1, KSC_REG_CTRL, 32'd1, 4'h0, value, err);
    tb_check(err === 1'b1, "zero strobe write answered without pslverr");
    expect_reg(KSC_REG_CTRL, 32'd0, '1);
    // Read and write back of every RW field
    write_reg(KSC_REG_CTRL, 32'hFFFF_FFFF, 1'b0);
    expect_reg(KSC_REG_CTRL, 32'd1, '1);
    tb_check(cfg.enable, "cfg enable");
    write_reg(KSC_REG_PERIOD, 32'hFFFF_F123, 1'b0);
    expect_reg(KSC_REG_PERIOD, 32'h1123, '1);
    write_reg(KSC_REG_LATENCY, 32'hFFFF_F123, 1'b0);
    expect_reg(KSC_REG_LATENCY, 32'h3123, '1);
    write_reg(KSC_REG_RETRY_BUDGET, 32'hABCD_1234, 1'b0);
    expect_reg(KSC_REG_RETRY_BUDGET, 32'h1234, '1);
    tb_check(cfg.retry_budget == 16'h1234, "cfg retry budget");
    write_reg(KSC_REG_LANE_CFG, 32'hFFFF_A5C7, 1'b0);
    expect_reg(KSC_REG_LANE_CFG, 32'hA5C7, '1);
    tb_check(cfg.bad_markers == 4'h7 && cfg.good_markers == 4'hC && cfg.invalid_cycles == 8'hA5,
             "cfg lane");
    write_reg(KSC_REG_LANE_ALLOW, 32'h5555_5555, 1'b0);
    expect_reg(KSC_REG_LANE_ALLOW, 32'((64'h5555_5555) & ((64'd1 << (2 * NUM_LINKS)) - 1)), '1);
    tb_check(lane_allow[0] == 2'b01, "lane allow out");
    write_reg(KSC_REG_VOQ_CAP, 32'hFFFF_FE10, 1'b0);
    expect_reg(KSC_REG_VOQ_CAP, 32'h010, '1);
    tb_check(cfg.voq_cap == 9'h010, "cfg voq cap");
    write_reg(KSC_REG_FWD_CFG, 32'hFFF2_0040, 1'b0);
    expect_reg(KSC_REG_FWD_CFG, 32'h0002_0040, '1);
    // Back to the values the later tests use
    write_reg(KSC_REG_PERIOD, 32'd360, 1'b0);
    write_reg(KSC_REG_LATENCY, 32'd1024, 1'b0);
    write_reg(KSC_REG_LANE_ALLOW, '1, 1'b0);
  endtask

  task automatic test_cycle_and_round();
    logic [31:0] first;
    logic [31:0] second;
    read_reg(KSC_REG_CYCLE, first, 1'b0);
    idle(10);
    read_reg(KSC_REG_CYCLE, second, 1'b0);
    // A read takes two cycles, and ten idle cycles lie between the reads
    tb_check(second - first == 12, $sformatf("cycle counter moved %0d", second - first));
    tb_check(round_valid == 1'b0, "round valid before a strobe");
    // The first strobe starts round 0
    strobe_round();
    tb_check(round == 16'd0 && round_valid, "first strobe gives round 0");
    expect_reg(KSC_REG_ROUND, 32'd0, '1);
    strobe_round();
    expect_reg(KSC_REG_ROUND, 32'd1, '1);
    // A set goes to the next strobe
    write_reg(KSC_REG_ROUND, 32'hFFFF_0100, 1'b0);
    expect_reg(KSC_REG_ROUND, 32'h0001_0001, '1);
    strobe_round();
    expect_reg(KSC_REG_ROUND, 32'h0000_0100, '1);
    strobe_round();
    expect_reg(KSC_REG_ROUND, 32'h0000_0101, '1);
    // A set and a strobe in one cycle: the strobe counts on, the set waits
    apb.setup(1'b1, KSC_REG_ROUND, 32'h0000_0200, 4'hF);
    @(negedge clk);
    apb.request  = apb_access(apb.request);
    round_strobe = 1'b1;
    apb.finish();
    round_strobe = 1'b0;
    expect_reg(KSC_REG_ROUND, 32'h0001_0102, '1);
    strobe_round();
    expect_reg(KSC_REG_ROUND, 32'h0000_0200, '1);
    tb_check(
        set_taken_round.size() == 2 && set_taken_round[0] == 16'h0100 &&
                 set_taken_round[1] == 16'h0200,
        $sformatf("round sets taken in rounds %p, expected 0x100 and 0x200", set_taken_round));
    // Strobe cycle of the current round, in the slot of its index
    tb_check(ts[round_index[1:0]] == last_strobe_cycle, "strobe cycle recorded");
    tb_check(slot_valid == '0, "no slot valid before the first commit");
  endtask

  task automatic wait_commit_decided(input int unsigned limit);
    logic [31:0] value;
    int unsigned waited;
    waited = 0;
    do begin
      read_reg(KSC_REG_COMMIT, value, 1'b0);
      waited++;
    end while (value[16] && waited < limit);
    tb_check(!value[16], "commit still pending");
  endtask

  // A commit for the given switch round, read back once it is decided
  task automatic commit_decided(input logic [31:0] switch_round, input logic [31:0] status);
    write_reg(KSC_REG_COMMIT, switch_round, 1'b0);
    wait_commit_decided(ScanCycles);
    expect_reg(KSC_REG_COMMIT, status | switch_round, '1);
  endtask

  task automatic test_commits();
    logic [NUM_PORTS-1:0][KSC_SLOTS-1:0] used;
    logic [31:0] value;
    bit clash;
    int unsigned first_round;
    ksc_link_map_t [NUM_LINKS-1:0] first_map;

    // Staged map read-back
    program_clean_map(60);
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int p = 0; p < KSC_MAX_PATCHES; p++)
      expect_reg(map_address(l, p), 32'(staged[16*l+p]), '1);
    end
    clash = slots_of(used);
    tb_check(!clash, "clean map has no clash");

    // First commit: no wait, applies after the scan
    first_round = round + 3;
    write_reg(KSC_REG_COMMIT, 32'(first_round), 1'b0);
    expect_reg(KSC_REG_COMMIT, 32'h0001_0000 | first_round, '1);
    // A second commit while pending is refused
    write_reg(KSC_REG_COMMIT, 32'(first_round + 1), 1'b1);
    wait_commit_decided(ScanCycles);
    expect_reg(KSC_REG_COMMIT, 32'h0004_0000 | first_round, '1);
    tb_check(version.new_valid && !version.old_valid, "first version active");
    tb_check(version.switch_round == 16'(first_round), "switch round");
    tb_check(version.timing_new.period == 13'd360 && version.timing_new.latency == 14'd1024,
             "new timing");
    tb_check(slots_new == used, "used slots of the new version");
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
        tb_check(map_new[l][p] == entry_of(staged[16*l+p]), $sformatf(
                 "map_new link %0d patch %0d", l, p));
      end
    end
    first_map = map_new;
    tb_check(irq == 0 && !u_control.irq_status_q[KSC_IRQ_CONFIG_ERROR], "no configuration error");

    // Rounds before the switch round are invalid, rounds from it on valid
    while (round != 16'(first_round)) strobe_round();
    idle(2);
    tb_check(slot_valid[round_index[1:0]] == 1'b1, "switch round slot valid");
    tb_check(due[round_index[1:0]] == ts[round_index[1:0]] + 24'd1024,
             "due cycle of the switch round");
    tb_check(slot_valid[2'(round_index[1:0] + 2'd3)] == 1'b0,
             "round before the switch is not valid");

    // Second commit, new timing and a changed map, is held four rounds
    staged[0] = {3'd0, 4'd15, 1'b0, 1'b1};
    write_reg(map_address(0, 0), 32'(staged[0]), 1'b0);
    for (int e = 1; e < Entries; e++) begin
      if (entry_of(
              staged[e]
          ).enable && entry_of(
              staged[e]
          ).port == 0 && entry_of(
              staged[e]
          ).slot == 15) begin
        staged[e] = '0;
        write_reg(map_address(e / 16, e % 16), 32'(staged[e]), 1'b0);
      end
    end
    clash = slots_of(used);
    tb_check(!clash, "changed map has no clash");
    write_reg(KSC_REG_LATENCY, 32'd1000, 1'b0);
    write_reg(KSC_REG_PERIOD, 32'd400, 1'b0);
    write_reg(KSC_REG_COMMIT, 32'(first_round + 6), 1'b0);
    idle(ScanCycles + 10);
    expect_reg(KSC_REG_COMMIT, 32'h0005_0000 | (first_round + 6), '1);
    strobe_round();
    strobe_round();
    strobe_round();
    idle(4);
    expect_reg(KSC_REG_COMMIT, 32'h0005_0000 | (first_round + 6), '1);
    tb_check(map_new == first_map, "held commit left the new map alone");
    strobe_round();
    idle(4);
    expect_reg(KSC_REG_COMMIT, 32'h0004_0000 | (first_round + 6), '1);
    tb_check(version.old_valid && version.new_valid, "two versions active");
    tb_check(version.timing_old.latency == 14'd1024 && version.timing_new.latency == 14'd1000,
             "timing versions");
    tb_check(map_old == first_map, "old map is the first map");
    tb_check(map_new[0][0] == entry_of(staged[0]), "new map entry");
    tb_check(slots_new == used && slots_new[0][15], "new used slots");
    tb_check(slot_valid[round_index[1:0]] &&
             due[round_index[1:0]] == ts[round_index[1:0]] + 24'd1024,
             "open round keeps its latency");

    // Refusals, each once the previous switch round has settled
    repeat (6) strobe_round();
    // Slot clash
    staged[1] = staged[0];
    write_reg(map_address(0, 1), 32'(staged[1]), 1'b0);
    commit_decided(round + 5, 32'h0006_0000);
    tb_check(u_control.irq_status_q[KSC_IRQ_CONFIG_ERROR], "clash raises the configuration error");
    tb_check(version.switch_round == 16'(first_round + 6), "refused commit left the version");
    staged[1] = '0;
    write_reg(map_address(0, 1), 32'(staged[1]), 1'b0);
    // L > 3P
    write_reg(KSC_REG_PERIOD, 32'd360, 1'b0);
    write_reg(KSC_REG_LATENCY, 32'd1081, 1'b0);
    commit_decided(round + 5, 32'h0006_0000);
    // L = 3P is legal
    write_reg(KSC_REG_LATENCY, 32'd1080, 1'b0);
    commit_decided(round + 5, 32'h0004_0000);
    tb_check(version.timing_new.latency == 14'd1080, "L = 3P applied");
    repeat (10) strobe_round();
    // L below 64
    write_reg(KSC_REG_LATENCY, 32'd63, 1'b0);
    commit_decided(round + 5, 32'h0006_0000);
    // P outside 360 to 4096
    write_reg(KSC_REG_LATENCY, 32'd1000, 1'b0);
    write_reg(KSC_REG_PERIOD, 32'd359, 1'b0);
    commit_decided(round + 5, 32'h0006_0000);
    write_reg(KSC_REG_PERIOD, 32'd4097, 1'b0);
    commit_decided(round + 5, 32'h0006_0000);
    // R not after the current round
    write_reg(KSC_REG_PERIOD, 32'd4096, 1'b0);
    commit_decided(round, 32'h0006_0000);
    write_reg(KSC_REG_PERIOD, 32'd400, 1'b0);
  endtask

  task automatic test_forwarding();
    logic [31:0] value;
    logic [7:0] tag;
    int unsigned sends;
    int unsigned link;
    link = NUM_LINKS - 1;
    write_reg(KSC_REG_FWD_CFG, 32'h0002_0020, 1'b0);
    write_reg(12'('h400 + 16 * link), 32'hDEAD_BEEF, 1'b0);
    write_reg(12'('h404 + 16 * link), 32'h0000_0104, 1'b0);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tag = value[15:8];
    tb_check(value[0] && value[19:16] == 1 && tag == 8'd1, $sformatf(
             "status after the first send 0x%08h", value));
    tb_check(fwd_addr[link] == 8'h04 && fwd_data[link] == 32'hDEAD_BEEF && fwd_tag[link] == tag,
             "write fields");
    expect_reg(12'('h404 + 16 * link), 32'h04, '1);
    expect_reg(12'('h400 + 16 * link), 32'hDEAD_BEEF, '1);
    // Busy queue refuses both registers
    write_reg(12'('h400 + 16 * link), 32'h1, 1'b1);
    write_reg(12'('h404 + 16 * link), 32'h1, 1'b1);
    expect_reg(12'('h400 + 16 * link), 32'hDEAD_BEEF, '1);
    // Another link proceeds
    if (NUM_LINKS > 1) begin
      write_reg(12'h404, 32'h0000_0001, 1'b0);
      read_reg(12'h408, value, 1'b0);
      send_ack(0, value[15:8], 8'd0);
      idle(2);
      expect_reg(12'h408, 32'h0001_0102, '1);
    end
    // No acknowledgement: one send and two retries, then failure
    sends = 0;
    fork
      begin
        repeat (400) begin
          @(posedge clk);
          if (fwd_valid[link] && fwd_ready[link]) sends++;
        end
      end
    join
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tb_check(sends == 2, $sformatf("%0d resends seen, expected 2", sends));
    tb_check(value == {12'd0, 4'd3, tag, 4'd0, 4'b0100}, $sformatf("failed status 0x%08h", value));
    tb_check(u_control.irq_status_q[KSC_IRQ_FWD_FAIL], "failure raises its interrupt");
    // Acknowledgement with a refusal, under a stalling return lane
    fwd_ready_random = 1;
    write_reg(12'('h404 + 16 * link), 32'h0000_0004, 1'b0);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tag = value[15:8];
    tb_check(tag == 8'd2, "tags count up");
    send_ack(link, tag + 8'd1, 8'd0);
    idle(2);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tb_check(value[0], "ack with another tag ignored");
    send_ack(link, tag, 8'd2);
    idle(20);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tb_check(value[3:0] == 4'b1010 && value[15:8] == tag, $sformatf("refused status 0x%08h", value
             ));
    fwd_ready_random = 0;
    // STATUS capture
    @(negedge clk);
    txstat_valid[link] = 1'b1;
    txstat[link] = 64'h8877_6655_4433_2211;
    @(negedge clk);
    txstat_valid[link] = 1'b0;
    expect_reg(12'('h40C + 16 * link), 32'h4433_0011, '1);
  endtask

  // A WRITE_ACK of the first send that arrives while the resend is offered
  // and held by the return lane completes the write: the held offer is still
  // taken once, and nothing is sent after it
  task automatic test_ack_during_resend();
    logic [31:0] value;
    logic [7:0] tag;
    int unsigned sends;
    int unsigned link;
    int unsigned guard;
    link = 0;
    write_reg(KSC_REG_IRQ_STATUS, '1, 1'b0);
    write_reg(KSC_REG_FWD_CFG, 32'h0002_0020, 1'b0);
    write_reg(12'('h400 + 16 * link), 32'h0000_5A5A, 1'b0);
    write_reg(12'('h404 + 16 * link), 32'h0000_0002, 1'b0);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tag = value[15:8];
    tb_check(value[0] && value[19:16] == 1, $sformatf("status after the first send 0x%08h", value));

    // The first send is taken; the resend after the time-out is held
    guard = 0;
    while (fwd_valid[link] && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    tb_check(!fwd_valid[link], "the first send was not taken");
    fwd_hold = 1;
    guard = 0;
    while (!fwd_valid[link] && guard < 200) begin
      @(negedge clk);
      guard++;
    end
    tb_check(fwd_valid[link] && fwd_tag[link] == tag, "no resend offered after the time-out");
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tb_check(value[0] && value[2:1] == 2'b00 && value[19:16] == 2, $sformatf(
             "status while the resend is offered 0x%08h", value));

    // The acknowledgement of the first send arrives
    send_ack(link, tag, 8'd0);
    idle(2);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tb_check(value[1] && !value[2] && !value[3] && value[15:8] == tag, $sformatf(
             "status after the acknowledgement 0x%08h", value));

    // The return lane takes the held offer; the queue is then free
    sends = 0;
    @(negedge clk);
    fwd_hold = 0;
    repeat (300) begin
      @(posedge clk);
      if (fwd_valid[link] && fwd_ready[link]) sends++;
    end
    tb_check(sends == 1, $sformatf("%0d sends after the acknowledgement, expected 1", sends));
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tb_check(value == {12'd0, 4'd2, tag, 4'd0, 4'b0010}, $sformatf(
             "status after the held resend 0x%08h", value));
    tb_check(!u_control.irq_status_q[KSC_IRQ_FWD_FAIL], "an acknowledged write raised a failure");
    write_reg(12'('h400 + 16 * link), 32'h0000_0001, 1'b0);
    write_reg(12'('h404 + 16 * link), 32'h0000_0000, 1'b0);
    read_reg(12'('h408 + 16 * link), value, 1'b0);
    tag = value[15:8];
    send_ack(link, tag, 8'd0);
    idle(2);
    expect_reg(12'('h408 + 16 * link), {12'd0, 4'd1, tag, 4'd0, 4'b0010}, '1);
  endtask

  task automatic test_interrupts();
    logic [31:0] value;
    write_reg(KSC_REG_IRQ_STATUS, '1, 1'b0);
    expect_reg(KSC_REG_IRQ_STATUS, 32'd0, '1);
    // Each source
    @(negedge clk);
    restart[0] = 1'b1;
    numbering[NUM_LINKS-1] = 1'b1;
    decoder_fault[NUM_PORTS-1] = 1'b1;
    lane_up[0] = 2'b01;
    @(negedge clk);
    restart = '0;
    numbering = '0;
    decoder_fault = '0;
    expect_reg(KSC_REG_IRQ_STATUS, 32'h4D, '1);
    expect_reg(KSC_REG_LANE_STATUS, 32'h1, '1);
    tb_check(irq == 1'b0, "irq masked");
    write_reg(KSC_REG_IRQ_ENABLE, 32'h08, 1'b0);
    tb_check(irq == 1'b1, "irq enabled");
    lane_up[0] = 2'b00;
    idle(2);
    expect_reg(KSC_REG_IRQ_STATUS, 32'h4F, '1);
    // W1C clears only the written bits
    write_reg(KSC_REG_IRQ_STATUS, 32'h08, 1'b0);
    expect_reg(KSC_REG_IRQ_STATUS, 32'h47, '1);
    tb_check(irq == 1'b0, "irq follows the cleared bit");
    // A clear and a new event on one bit in one cycle: the bit stays set
    apb.setup(1'b1, KSC_REG_IRQ_STATUS, 32'h7F, 4'hF);
    @(negedge clk);
    apb.request = apb_access(apb.request);
    decoder_fault[0] = 1'b1;
    apb.finish();
    decoder_fault = '0;
    expect_reg(KSC_REG_IRQ_STATUS, 32'h08, '1);
    tb_check(irq == 1'b1, "irq after set-wins");
    write_reg(KSC_REG_IRQ_STATUS, '1, 1'b0);
    // A lost release word on the last port, one cycle long. The counter
    // driver zeroes port_count on every falling edge, so the pulse is set
    // just after one.
    write_reg(KSC_REG_IRQ_ENABLE, 32'(1) << KSC_IRQ_WORD_DROP, 1'b0);
    tb_check(irq == 1'b0, "no irq before a lost word");
    @(negedge clk);
    #0.1 port_count[NUM_PORTS-1][PCNT_WORD_DROP] = 1'b1;
    @(negedge clk);
    idle(2);
    expect_reg(KSC_REG_IRQ_STATUS, 32'(1) << KSC_IRQ_WORD_DROP, '1);
    tb_check(irq == 1'b1, "irq after a lost word");
    write_reg(KSC_REG_IRQ_STATUS, 32'(1) << KSC_IRQ_WORD_DROP, 1'b0);
    expect_reg(KSC_REG_IRQ_STATUS, 32'd0, '1);
    tb_check(irq == 1'b0, "irq cleared");
    write_reg(KSC_REG_IRQ_ENABLE, 32'h0, 1'b0);
  endtask

  // Pair coding: the two link counters fed by reconstruction, and the
  // interrupt raised by a REFERENCE erasure alone
  task automatic test_pair_counters();
    int unsigned link;
    link = NUM_LINKS - 1;
    write_reg(KSC_REG_IRQ_STATUS, '1, 1'b0);
    write_reg(KSC_REG_IRQ_ENABLE, 32'(1) << KSC_IRQ_REFERENCE, 1'b0);

    // A decoded PAIR segment counts and raises nothing
    @(negedge clk);
    #0.1 link_count[link][LCNT_PAIR] = 1'b1;
    @(negedge clk);
    idle(2);
    expect_reg(KSC_REG_IRQ_STATUS, 32'd0, '1);
    tb_check(irq == 1'b0, "a PAIR segment raised an interrupt");
    expect_reg(12'('h800 + 64 * link + 4 * 14), 32'd1, '1);
    expect_reg(12'('h800 + 64 * link + 4 * 15), 32'd0, '1);

    // Two REFERENCE erasures on two links in one cycle
    @(negedge clk);
    #0.1 link_count[link][LCNT_REFERENCE] = 1'b1;
    link_count[0][LCNT_REFERENCE] = 1'b1;
    @(negedge clk);
    idle(2);
    expect_reg(KSC_REG_IRQ_STATUS, 32'h100, '1);
    tb_check(irq == 1'b1, "no interrupt after a REFERENCE erasure");
    expect_reg(12'('h800 + 64 * link + 4 * 15), 32'd1, '1);
    expect_reg(12'h800 + 12'(4 * 15), 32'd1, '1);
    expect_reg(12'('h800 + 64 * link + 4 * 14), 32'd1, '1);

    // Write one to clear, and a clear of the counter
    write_reg(KSC_REG_IRQ_STATUS, 32'h0FF, 1'b0);
    expect_reg(KSC_REG_IRQ_STATUS, 32'h100, '1);
    write_reg(KSC_REG_IRQ_STATUS, 32'h100, 1'b0);
    expect_reg(KSC_REG_IRQ_STATUS, 32'd0, '1);
    tb_check(irq == 1'b0, "interrupt after its clear");
    write_reg(12'('h800 + 64 * link + 4 * 15), 32'd0, 1'b0);
    expect_reg(12'('h800 + 64 * link + 4 * 15), 32'd0, '1);
    write_reg(KSC_REG_IRQ_ENABLE, 32'h0, 1'b0);
    for (int k = 0; k < NumCounters; k++) snapshot[k] = model_count[k];
  endtask

  // The pair-coding transmit registers are forwarded like any other address,
  // and a WRITE_ACK that refuses the value sets the refused bit
  task automatic test_pair_forwarding();
    logic [31:0] value;
    logic [7:0] tag;
    int unsigned link;
    link = 0;
    for (int step = 0; step < 3; step++) begin
      logic [ 7:0] address;
      logic [31:0] data;
      logic [ 7:0] status;
      address = (step == 1) ? KSC_TX_REG_NAK_WAIT : KSC_TX_REG_KEY_INTERVAL;
      data = (step == 0) ? 32'd5 : (step == 1) ? 32'd328 : 32'd0;
      status = (step == 2) ? KSC_WRITE_VALUE_REFUSED : KSC_WRITE_DONE;
      write_reg(12'('h400 + 16 * link), data, 1'b0);
      write_reg(12'('h404 + 16 * link), 32'(address), 1'b0);
      read_reg(12'('h408 + 16 * link), value, 1'b0);
      tag = value[15:8];
      tb_check(value[0] && value[19:16] == 1, $sformatf(
               "status after sending 0x%02h: 0x%08h", address, value));
      tb_check(fwd_addr[link] == address && fwd_data[link] == data && fwd_tag[link] == tag,
               $sformatf("WRITE to 0x%02h", address));
      idle(2);
      send_ack(link, tag, status);
      idle(2);
      read_reg(12'('h408 + 16 * link), value, 1'b0);
      tb_check(value == {12'd0, 4'd1, tag, 4'd0, (status != 0) ? 4'b1010 : 4'b0010}, $sformatf(
               "status 0x%08h after the acknowledgement of 0x%02h with status %0d",
               value,
               address,
               status
               ));
      expect_reg(12'('h404 + 16 * link), 32'(address), '1);
    end
  endtask

  task automatic test_counters();
    // Every counter every cycle, with reads back to back
    counters_random = 1;
    counter_density = 100;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < NumCounters; k++) check_counter(k);
    end
    // Random events, random clears and reads
    counter_density = 30;
    for (int t = 0; t < COUNTER_CYCLES / 4; t++) begin
      int unsigned k;
      k = $urandom % NumCounters;
      if (($urandom % 4) == 0) write_reg(counter_address(k), $urandom, 1'b0);
      else check_counter(k);
    end
    // Clears of every counter under full load, then a quiet read of all
    counter_density = 100;
    for (int k = 0; k < NumCounters; k++) write_reg(counter_address(k), 32'd0, 1'b0);
    counters_random = 0;
    idle(4 * NumCounters);
    for (int k = 0; k < NumCounters; k++) check_counter(k);
  endtask

  // ---------------------------------------------------------------------------
  // Commit hold and switch by strobe count
  // ---------------------------------------------------------------------------

  // Our own count of cycles, strobes and round numbers. The index counts
  // strobes from reset, the first one giving 0, and a ROUND write changes
  // only the numbers.
  longint unsigned tb_cycle;
  longint unsigned tb_last_strobe;
  int unsigned tb_index;
  logic [15:0] tb_number;
  bit tb_set_pending;
  logic [15:0] tb_set_number;
  longint unsigned commit_access_cycle;
  longint unsigned version_change_cycle;
  ksc_rx_version_t version_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_cycle = 0;
      tb_index = 32'hFFFF_FFFF;
      tb_number = 16'hFFFF;
      tb_set_pending = 0;
      version_seen = '0;
    end else begin
      if (round_strobe) begin
        tb_index++;
        tb_number = tb_set_pending ? tb_set_number : tb_number + 16'd1;
        tb_set_pending = 0;
      end
      if (apb.request.sel && apb.request.enable && apb.request.write &&
          apb.request.strb == 4'hF) begin
        if (apb.request.addr == KSC_REG_ROUND) begin
          tb_set_pending = 1;
          tb_set_number  = apb.request.wdata[15:0];
        end
        if (apb.request.addr == KSC_REG_COMMIT) commit_access_cycle = tb_cycle;
      end
      // First change of the version outputs. They are registers, so a
      // change seen at this edge was decided in the cycle before it.
      if (version !== version_seen && version_change_cycle == 0) version_change_cycle = tb_cycle;
      version_seen = version;
      tb_cycle++;
    end
  end

  // Strobe in the given cycle of our count, from a falling edge before it
  task automatic strobe_in(input longint unsigned target);
    tb_check(tb_cycle < target, $sformatf("strobe for cycle %0d asked in cycle %0d", target,
                                          tb_cycle));
    while (tb_cycle < target) @(negedge clk);
    tb_last_strobe = tb_cycle;
    pulse_strobe();
  endtask

  task automatic next_round(input int unsigned gap);
    strobe_in(tb_last_strobe + gap);
  endtask

  // Strobes in consecutive cycles
  task automatic strobe_burst(input int unsigned count);
    @(negedge clk);
    round_strobe = 1'b1;
    repeat (count) begin
      tb_last_strobe = tb_cycle;
      @(negedge clk);
    end
    round_strobe = 1'b0;
  endtask

  // A commit written now must be decided 16 x NUM_LINKS + 1 cycles after
  // its access phase and applied: the version outputs change in the cycle
  // after that.
  task automatic commit_applied_at_once(input logic [15:0] switch_round, input string what);
    logic [31:0] value;
    version_change_cycle = 0;
    write_reg(KSC_REG_COMMIT, 32'(switch_round), 1'b0);
    idle(16 * NUM_LINKS + 8);
    if (version_change_cycle == 0) begin
      tb_error($sformatf("%s: commit for round %0d not applied %0d cycles after its access phase",
                         what, switch_round, 16 * NUM_LINKS + 8));
    end else begin
      tb_check(version_change_cycle == commit_access_cycle + 16 * NUM_LINKS + 2, $sformatf(
               "%s: commit for round %0d decided %0d cycles after its access phase, expected %0d",
               what, switch_round, version_change_cycle - commit_access_cycle - 1,
               16 * NUM_LINKS + 1));
    end
    read_reg(KSC_REG_COMMIT, value, 1'b0);
    tb_check(value == (32'h0004_0000 | 32'(switch_round)), $sformatf(
             "%s: COMMIT reads 0x%08h, expected 0x%08h", what, value,
             32'h0004_0000 | 32'(switch_round)));
  endtask

  // Patch 0 of every link in slot 0 of its own port
  task automatic program_own_ports();
    for (int l = 0; l < NUM_LINKS; l++) begin
      staged[16*l] = {3'(l % NUM_PORTS), 4'd0, 1'b0, 1'b1};
      write_reg(map_address(l, 0), 32'(staged[16*l]), 1'b0);
    end
  endtask

  // Latency of the round just opened, by the rule of the specification: the
  // new version from the strobe that the apply counted to R on
  task automatic check_open_round(input int unsigned switch_index, input int unsigned old_latency,
                                  input bit old_valid, input int unsigned new_latency,
                                  input string what);
    bit use_new;
    logic [1:0] slot;
    idle(3);
    slot = 2'(tb_index);
    use_new = (tb_index >= switch_index);
    tb_check(round_index == 16'(tb_index) && round == tb_number, $sformatf(
             "%s: round %0d index %0d, expected %0d index %0d", what, round, round_index,
             tb_number, 16'(tb_index)));
    tb_check(slot_valid[slot] == (use_new || old_valid), $sformatf(
             "%s: round %0d (index %0d) valid %b, expected %b", what, tb_number, tb_index,
             slot_valid[slot], use_new || old_valid));
    if (use_new || old_valid) begin
      tb_check(due[slot] == ts[slot] + 24'(use_new ? new_latency : old_latency), $sformatf(
               "%s: round %0d (index %0d) due %0d cycles after its strobe, expected %0d", what,
               tb_number, tb_index, due[slot] - ts[slot], use_new ? new_latency : old_latency));
    end
  endtask

  // Input A of the hold: P = 400, L = 600, first commit for round 1, rounds
  // 0 to 7, ROUND written with 32,776 in round 7, rounds 32,776 to 32,779,
  // then L = 700 and a commit for round 32,781 in round 32,779
  task automatic test_hold_after_round_write();
    int unsigned switch_index;
    write_reg(KSC_REG_PERIOD, 32'd400, 1'b0);
    write_reg(KSC_REG_LATENCY, 32'd600, 1'b0);
    program_own_ports();
    commit_applied_at_once(16'd1, "first commit");
    switch_index = 1;
    tb_last_strobe = tb_cycle;
    for (int r = 0; r <= 7; r++) begin
      next_round(400);
      check_open_round(switch_index, 600, 1'b0, 600, "rounds 0 to 7");
    end
    write_reg(KSC_REG_ROUND, 32'd32776, 1'b0);
    for (int r = 32776; r <= 32779; r++) begin
      next_round(400);
      check_open_round(switch_index, 600, 1'b0, 600, "rounds 32,776 to 32,779");
    end
    tb_check(tb_number == 16'd32779, "round 32,779 open");
    write_reg(KSC_REG_LATENCY, 32'd700, 1'b0);
    commit_applied_at_once(16'd32781, "commit after the ROUND write");
    tb_check(version.timing_new.latency == 14'd700, "new latency applied");
    switch_index = tb_index + 2;
    for (int r = 32780; r <= 32786; r++) begin
      next_round(400);
      check_open_round(switch_index, 600, 1'b1, 700, "rounds after the second commit");
    end
  endtask

  // Input B: a commit for round 6 that uses no slot, then strobes up to
  // round 33,079 with no ROUND write, and a commit for round 33,081 written
  // in round 33,079. The strobes of rounds 8 to 33,078 come gap cycles
  // apart, one cycle apart unless +strobe_gap= says otherwise.
  task automatic test_hold_long_run();
    int unsigned gap;
    int unsigned switch_index;
    if (!$value$plusargs("strobe_gap=%d", gap)) gap = 1;
    write_reg(KSC_REG_PERIOD, 32'd360, 1'b0);
    write_reg(KSC_REG_LATENCY, 32'd1000, 1'b0);
    commit_applied_at_once(16'd6, "commit with no slot used");
    tb_check(slots_new == '0, "first commit uses no slot");
    tb_last_strobe = tb_cycle;
    for (int r = 0; r <= 7; r++) begin
      next_round(360);
      check_open_round(6, 1000, 1'b0, 1000, "rounds 0 to 7");
    end
    if (gap == 1) begin
      strobe_burst(33078 - 7);
    end else begin
      for (int r = 8; r <= 33078; r++) next_round(gap);
    end
    tb_check(tb_number == 16'd33078 && round == 16'd33078, $sformatf(
             "round %0d after the run, expected 33,078", round));
    next_round(360);
    check_open_round(6, 1000, 1'b0, 1000, "round 33,079");
    program_own_ports();
    write_reg(KSC_REG_LATENCY, 32'd700, 1'b0);
    commit_applied_at_once(16'd33081, "commit after 2^15 rounds");
    tb_check(slots_new != '0 && version.timing_new.latency == 14'd700, "second version applied");
    switch_index = tb_index + 2;
    for (int r = 33080; r <= 33086; r++) begin
      next_round(360);
      check_open_round(switch_index, 1000, 1'b1, 700, "rounds after the second commit");
    end
  endtask

  // A ROUND write between the apply and the switch strobe, back or forward
  // by distance, moves the numbers but not the switch: the new version
  // applies from the strobe the apply counted to R, and the next commit,
  // pending from the switch strobe on, is decided four strobes after it
  task automatic test_switch_after_round_write(input int signed distance);
    int unsigned switch_index;
    logic [15:0] switch_number;
    logic [31:0] value;
    write_reg(KSC_REG_PERIOD, 32'd400, 1'b0);
    write_reg(KSC_REG_LATENCY, 32'd600, 1'b0);
    program_own_ports();
    commit_applied_at_once(16'd1, "first commit");
    tb_last_strobe = tb_cycle;
    repeat (21) next_round(400);
    tb_check(tb_number == 16'd20, "round 20 open");

    // Commit for round 23, then the ROUND write
    write_reg(KSC_REG_LATENCY, 32'd700, 1'b0);
    commit_applied_at_once(16'd23, "commit for round 23");
    switch_index = tb_index + 3;
    tb_check(version.switch_index == 16'(switch_index), $sformatf(
             "switch index %0d, expected %0d", version.switch_index, 16'(switch_index)));
    write_reg(KSC_REG_ROUND, 32'(16'(21 + distance)), 1'b0);
    for (int k = 1; k <= 3; k++) begin
      next_round(400);
      check_open_round(switch_index, 600, 1'b1, 700, "strobes up to the switch");
    end
    switch_number = tb_number;
    tb_check(switch_number == 16'(23 + distance), $sformatf(
             "switch strobe carries round %0d, expected %0d", switch_number, 16'(23 + distance)));

    // Next commit, written in the switch round, for two rounds past the
    // strobe that ends its hold
    write_reg(KSC_REG_LATENCY, 32'd800, 1'b0);
    write_reg(KSC_REG_COMMIT, 32'(switch_number + 16'd6), 1'b0);
    for (int k = 1; k <= 3; k++) begin
      next_round(400);
      check_open_round(switch_index, 600, 1'b1, 700, "strobes after the switch");
      idle(200);
      read_reg(KSC_REG_COMMIT, value, 1'b0);
      tb_check(value == (32'h0005_0000 | 32'(switch_number + 16'd6)), $sformatf(
               "COMMIT reads 0x%08h %0d strobes after the switch, expected it held", value, k));
    end
    version_change_cycle = 0;
    next_round(400);
    idle(8);
    if (version_change_cycle == 0) begin
      tb_error("held commit not applied after the strobe that ends its hold");
    end else begin
      tb_check(version_change_cycle == tb_last_strobe + 3, $sformatf(
               "held commit decided %0d cycles after the strobe that ends its hold, expected 2",
               version_change_cycle - tb_last_strobe - 1));
    end
    read_reg(KSC_REG_COMMIT, value, 1'b0);
    tb_check(value == (32'h0004_0000 | 32'(switch_number + 16'd6)), $sformatf(
             "COMMIT reads 0x%08h four strobes after the switch, expected it applied", value));
    tb_check(version.timing_new.latency == 14'd800 && version.timing_old.latency == 14'd700,
             "versions after the next commit");
  endtask

  initial begin
    string scenario;
    tb_seed_process(0);
    round_strobe = 0;
    ack_valid = '0;
    ack_tag = '0;
    ack_status = '0;
    txstat_valid = '0;
    txstat = '0;
    link_count = '0;
    port_count = '0;
    lane_up = '0;
    restart = '0;
    numbering = '0;
    decoder_fault = '0;
    counters_random = 0;
    counter_density = 0;
    fwd_ready_random = 0;
    fwd_hold = 0;
    for (int k = 0; k < NumCounters; k++) model_count[k] = 0;

    repeat (3) @(posedge clk);
    tb_check(apb.response.ready === 1'b0, "pready high in reset");
    u_clock.release_reset(1);

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    case (scenario)
      "": begin
        test_reset_values();
        test_access_rules();
        test_cycle_and_round();
        test_commits();
        test_forwarding();
        if ($test$plusargs("ack_during_resend")) test_ack_during_resend();
        test_pair_forwarding();
        test_interrupts();
        test_pair_counters();
        test_counters();
      end
      "hold_round_write": test_hold_after_round_write();
      "hold_long_run": test_hold_long_run();
      "switch_round_back": test_switch_after_round_write(-100);
      "switch_round_forward": test_switch_after_round_write(40000);
      default: tb_error($sformatf("unknown scenario %s", scenario));
    endcase

    tb_finish();
  end

  // The long run at 360 cycles a round takes about 33 ms
  initial begin
    #60ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
