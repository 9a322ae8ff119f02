// Random strobes, ROUND writes, staged map writes and commits through the
// commit harness
`timescale 1ns / 1ps

module tb_formal_commit;

  import ksc_pkg::*;

  parameter int unsigned CYCLES = 200000;
  parameter int unsigned NUM_LINKS = 2;
  parameter int unsigned NUM_PORTS = 2;

  localparam int unsigned LinkW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;

  logic clk;
  logic rst_n;
  logic init;
  logic strobe;
  logic set_valid;
  logic [KSC_ROUND_W-1:0] set_round;
  logic stage_we;
  logic [LinkW-1:0] stage_link;
  logic [KSC_PATCH_W-1:0] stage_patch;
  ksc_map_entry_t stage_data;
  logic [LinkW-1:0] read_link;
  logic [KSC_PATCH_W-1:0] read_patch;
  logic commit;
  logic [KSC_ROUND_W-1:0] commit_round;
  ksc_rx_timing_t commit_timing;

  ksc_formal_commit #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_i         (init),
      .strobe_i       (strobe),
      .set_valid_i    (set_valid),
      .set_round_i    (set_round),
      .stage_we_i     (stage_we),
      .stage_link_i   (stage_link),
      .stage_patch_i  (stage_patch),
      .stage_data_i   (stage_data),
      .read_link_i    (read_link),
      .read_patch_i   (read_patch),
      .commit_i       (commit),
      .commit_round_i (commit_round),
      .commit_timing_i(commit_timing)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Outcomes seen
  int unsigned applies;
  int unsigned refusals;
  int unsigned held;
  int unsigned next_round;
  int unsigned writes_before_switch;
  int unsigned differ_cycles;
  int unsigned differ_loads;

  always @(posedge clk) begin
    if (rst_n && u_harness.applied) applies <= applies + 1;
    if (rst_n && u_harness.decided_q && !u_harness.applied) refusals <= refusals + 1;
    if (rst_n && u_harness.decide && u_harness.have && u_harness.since == 3'd4) held <= held + 1;
    if (rst_n && u_harness.applied && u_harness.load_new) next_round <= next_round + 1;
    if (rst_n && set_valid && u_harness.have && !u_harness.passed) begin
      writes_before_switch <= writes_before_switch + 1;
    end
    if (rst_n && u_harness.differ) differ_cycles <= differ_cycles + 1;
    if (rst_n && u_harness.differ && u_harness.round_strobe) differ_loads <= differ_loads + 1;
  end

  // Switch rounds: mostly a few rounds ahead, some at or behind the current
  // round, some far ahead and some in the half behind. A switch 2^15 - 1
  // ahead would hold the next commit for most of a run, so that edge is left
  // to the proof.
  function automatic logic [KSC_ROUND_W-1:0] pick_switch(input logic [KSC_ROUND_W-1:0] round);
    unique case ($urandom_range(99))
      0, 1: return round + KSC_ROUND_W'($urandom_range(16'h8000, 16'hFFFF));
      2: return round + KSC_ROUND_W'($urandom_range(201, 600));
      4, 5, 6, 7, 8: return round + KSC_ROUND_W'($urandom_range(7, 200));
      9, 10, 11, 12, 13, 14, 15, 16, 17, 18: return round - KSC_ROUND_W'($urandom_range(3));
      default: return round + KSC_ROUND_W'($urandom_range(1, 12));
    endcase
  endfunction

  // Timing inside the specification's limits but for one in eight
  function automatic ksc_rx_timing_t pick_timing();
    ksc_rx_timing_t timing;
    if ($urandom_range(7) == 0) begin
      timing.period = KSC_PERIOD_W'($urandom_range(300, 4200));
      timing.latency = KSC_LATENCY_W'($urandom_range(40, 3 * int'(timing.period) + 40));
    end else begin
      timing.period = KSC_PERIOD_W'($urandom_range(360, 4096));
      timing.latency = KSC_LATENCY_W'($urandom_range(64, 3 * int'(timing.period)));
    end
    return timing;
  endfunction

  // Map entries: a slot of its own on the port of its link, but for one
  // write in 32 that may clash or name a missing port
  function automatic ksc_map_entry_t pick_entry(input logic [LinkW-1:0] link,
                                                input logic [KSC_PATCH_W-1:0] patch);
    ksc_map_entry_t entry;
    entry.enable = ($urandom_range(1) == 0);
    entry.bitmap = ($urandom_range(1) == 0);
    if ($urandom_range(31) == 0) begin
      entry.slot = KSC_SLOT_W'($urandom);
      entry.port = KSC_PORT_W'($urandom_range(NUM_PORTS));
    end else begin
      entry.slot = KSC_SLOT_W'(patch);
      entry.port = KSC_PORT_W'(int'(link) % NUM_PORTS);
    end
    return entry;
  endfunction

  // ROUND writes: near the current number, back, or anywhere. A jump between
  // a commit and its switch would put most switches far ahead, where they
  // hold the next commit for thousands of rounds, so jumps come only while
  // no commit or switch is under way.
  function automatic logic [KSC_ROUND_W-1:0] pick_round(input logic [KSC_ROUND_W-1:0] round,
                                                       input bit jump);
    unique case ($urandom_range(15))
      0: return jump ? KSC_ROUND_W'($urandom) : round;
      1, 2, 3: return round;
      4, 5, 6, 7, 8, 9: return round - KSC_ROUND_W'($urandom_range(8));
      default: return round + KSC_ROUND_W'($urandom_range(8));
    endcase
  endfunction

  initial begin
    int unsigned gap;
    int unsigned set_rate;
    logic [LinkW-1:0] link;
    logic [KSC_PATCH_W-1:0] patch;
    rst_n = 1'b0;
    init = 1'b1;
    applies = 0;
    refusals = 0;
    held = 0;
    next_round = 0;
    writes_before_switch = 0;
    differ_cycles = 0;
    differ_loads = 0;
    strobe = 1'b0;
    set_valid = 1'b0;
    set_round = '0;
    stage_we = 1'b0;
    stage_link = '0;
    stage_patch = '0;
    stage_data = '0;
    read_link = '0;
    read_patch = '0;
    commit = 1'b0;
    commit_round = '0;
    commit_timing = '0;
    gap = 0;
    set_rate = 300;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      // Stretches of strobes every few cycles, of strobes about a scan apart,
      // and of rare ROUND writes
      if (c % 5000 == 0) begin
        set_rate = ($urandom_range(2) == 0) ? 30 : 300;
      end
      if (gap == 0) begin
        strobe <= 1'b1;
        gap = ((c / 10000) % 2 == 0) ? $urandom_range(2, 12) : $urandom_range(2, 45);
      end else begin
        strobe <= ($urandom_range(63) == 0);
        gap--;
      end
      set_valid <= ($urandom_range(set_rate - 1) == 0);
      set_round <= pick_round(u_harness.round_q, !u_harness.pending && !commit &&
                              u_harness.hold_over);
      stage_we <= ($urandom_range(3) == 0);
      link = LinkW'($urandom_range(NUM_LINKS - 1));
      patch = KSC_PATCH_W'($urandom);
      stage_link <= link;
      stage_patch <= patch;
      stage_data <= pick_entry(link, patch);
      read_link <= LinkW'($urandom_range(NUM_LINKS - 1));
      read_patch <= KSC_PATCH_W'($urandom);
      commit <= ($urandom_range(15) == 0);
      commit_round <= pick_switch(u_harness.set_pending_q ? u_harness.set_round_q - 1'b1 :
                                  u_harness.round_q);
      commit_timing <= pick_timing();
      @(posedge clk);
    end
    $display("%0d applied, %0d refused, %0d held to the fourth strobe, %0d for the next strobe",
             applies, refusals, held, next_round);
    $display("%0d ROUND writes before a switch, %0d cycles and %0d strobes with two versions",
             writes_before_switch, differ_cycles, differ_loads);
    if (applies > 200 && refusals > 200 && held > 50 && next_round > 10 &&
        writes_before_switch > 50 && differ_loads > 200) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few applies, refusals, holds, writes or strobes)");
    end
    $finish;
  end

endmodule
