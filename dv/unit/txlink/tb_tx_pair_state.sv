// Pair state alone: each key-needed cause, pair-ready after NAK_WAIT and the KEY_INTERVAL run
`timescale 1ns / 1ps

module tb_tx_pair_state;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Patches = KSC_MAX_PATCHES;

  logic clk;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  logic [KSC_TX_TIME_W-1:0] time_q;
  logic [KSC_KEY_INTERVAL_W-1:0] key_interval;
  logic [KSC_TX_TIME_W-1:0] nak_wait;
  logic round_done;
  logic [KSC_PATCH_W-1:0] round_patch;
  logic round_key;
  logic decision_valid;
  ksc_pair_decision_t decision;
  logic nak_valid;
  logic [KSC_PATCH_W-1:0] nak_patch;
  logic drop_valid;
  logic [KSC_PATCH_W-1:0] drop_patch;
  logic end_valid;
  logic [KSC_PATCH_W-1:0] end_patch;
  logic nak_full;
  logic lane_msg;
  logic locked;
  logic [Patches-1:0] allowed;
  logic [KSC_KEY_INTERVAL_W-1:0] key_interval_list[2] = '{4'd3, 4'd1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_q <= '0;
    else time_q <= time_q + 1'b1;
  end

  ksc_tx_pair_state u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_i           (time_q),
      .key_interval_i   (key_interval),
      .nak_wait_i       (nak_wait),
      .round_done_i     (round_done),
      .round_patch_i    (round_patch),
      .round_key_i      (round_key),
      .decision_valid_i (decision_valid),
      .decision_i       (decision),
      .nak_patch_valid_i(nak_valid),
      .nak_patch_i      (nak_patch),
      .drop_valid_i     (drop_valid),
      .drop_patch_i     (drop_patch),
      .data_end_valid_i (end_valid),
      .data_end_patch_i (end_patch),
      .nak_full_i       (nak_full),
      .lane_msg_i       (lane_msg),
      .ret_locked_i     (locked),
      .pair_allowed_o   (allowed)
  );

  // One-cycle pulses, driven between edges
  task automatic pulse_decision(input int unsigned patch, input bit paired);
    @(negedge clk);
    decision_valid = 1'b1;
    decision = '{patch: 4'(patch), paired: paired};
    @(negedge clk);
    decision_valid = 1'b0;
  endtask

  task automatic pulse_end(input int unsigned patch);
    @(negedge clk);
    end_valid = 1'b1;
    end_patch = 4'(patch);
    @(negedge clk);
    end_valid = 1'b0;
  endtask

  // A DATA round of the patch: decision, original on the lanes, NAK_WAIT.
  // The coder may pair it only if the pair state allows it.
  task automatic data_round(input int unsigned patch, input bit paired);
    if (paired) begin
      tb_check(allowed[patch], $sformatf("patch %0d paired while not allowed", patch));
    end
    pulse_decision(patch, paired);
    repeat (3) @(posedge clk);
    tb_check(!allowed[patch], $sformatf("patch %0d allowed while its segment is in flight", patch));
    pulse_end(patch);
    repeat (nak_wait + 2) @(posedge clk);
  endtask

  task automatic expect_allowed(input logic [Patches-1:0] expected, input string what);
    @(negedge clk);
    tb_check(allowed == expected, $sformatf("%s: allowed %h, expected %h", what, allowed, expected));
  endtask

  // Every patch starts with its flag set at reset and gets a key round
  task automatic key_rounds_all();
    for (int p = 0; p < Patches; p++) begin
      pulse_decision(p, 1'b0);
    end
    repeat (2) @(posedge clk);
    for (int p = 0; p < Patches; p++) begin
      pulse_end(p);
    end
    repeat (nak_wait + 2) @(posedge clk);
  endtask

  // A cause on patch 3 sets only its flag: the next round of patch 3 is a
  // key round, and pairing resumes after it
  task automatic patch_cause(input string name, input int unsigned kind);
    expect_allowed('1, {name, ": before"});
    @(negedge clk);
    unique case (kind)
      0: begin
        round_done  = 1'b1;
        round_patch = 4'd3;
        round_key   = 1'b1;
      end
      1: begin
        nak_valid = 1'b1;
        nak_patch = 4'd3;
      end
      default: begin
        drop_valid = 1'b1;
        drop_patch = 4'd3;
      end
    endcase
    @(negedge clk);
    round_done = 1'b0;
    round_key  = 1'b0;
    nak_valid  = 1'b0;
    drop_valid = 1'b0;
    expect_allowed(~(Patches'(1) << 3), {name, ": after"});
    repeat (nak_wait + 20) @(posedge clk);
    expect_allowed(~(Patches'(1) << 3), {name, ": flag stays set"});
    data_round(3, 1'b0);
    expect_allowed('1, {name, ": after the key round"});
    data_round(3, 1'b1);
    expect_allowed('1, {name, ": after a paired round"});
  endtask

  // A cause on every patch
  task automatic all_cause(input string name, input int unsigned kind);
    expect_allowed('1, {name, ": before"});
    @(negedge clk);
    unique case (kind)
      0: lane_msg = 1'b1;
      1: nak_full = 1'b1;
      default: locked = 1'b0;
    endcase
    @(negedge clk);
    lane_msg = 1'b0;
    nak_full = 1'b0;
    expect_allowed('0, {name, ": after"});
    if (kind == 2) begin
      // While the lane stays unlocked even a key round leaves the flag set
      data_round(0, 1'b0);
      expect_allowed('0, {name, ": key round while unlocked"});
      locked = 1'b1;
      expect_allowed('0, {name, ": relocked"});
    end
    key_rounds_all();
    expect_allowed('1, {name, ": after the key rounds"});
  endtask

  initial begin
    key_interval = 4'd8;
    nak_wait = 16'd40;
    round_done = 1'b0;
    round_patch = '0;
    round_key = 1'b0;
    decision_valid = 1'b0;
    decision = '0;
    nak_valid = 1'b0;
    nak_patch = '0;
    drop_valid = 1'b0;
    drop_patch = '0;
    end_valid = 1'b0;
    end_patch = '0;
    nak_full = 1'b0;
    lane_msg = 1'b0;
    locked = 1'b1;
    u_clock.release_reset(5);

    // Reset sets every flag
    repeat (100) @(posedge clk);
    expect_allowed('0, "after reset");
    key_rounds_all();
    expect_allowed('1, "after the first key rounds");

    // Pair-ready comes back NAK_WAIT cycles after the original ends
    begin
      int unsigned waited;
      pulse_decision(5, 1'b1);
      repeat (10) @(posedge clk);
      tb_check(!allowed[5], "patch 5 allowed before its original ended");
      pulse_end(5);
      // The end was sampled at the edge before this negedge
      waited = 0;
      while (!allowed[5] && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
      $display("pair-ready: allowed %0d cycles after the end, NAK_WAIT %0d", waited, nak_wait);
      tb_check(waited >= nak_wait && waited <= nak_wait + 1, $sformatf(
               "allowed %0d cycles after the end with NAK_WAIT %0d", waited, nak_wait));
    end

    // A second decision before the first original ends keeps the patch waiting
    // for the later one
    pulse_decision(6, 1'b1);
    repeat (3) @(posedge clk);
    pulse_decision(6, 1'b0);
    repeat (3) @(posedge clk);
    pulse_end(6);
    repeat (nak_wait + 20) @(posedge clk);
    expect_allowed(~(Patches'(1) << 6), "one of two originals ended");
    pulse_end(6);
    repeat (nak_wait - 5) @(posedge clk);
    expect_allowed(~(Patches'(1) << 6), "second original ended, NAK_WAIT not yet over");
    repeat (10) @(posedge clk);
    expect_allowed('1, "second original ended, NAK_WAIT over");

    // Each cause alone
    patch_cause("round ruled out at the ingest", 0);
    patch_cause("NAK of a segment of the patch", 1);
    patch_cause("DROP notice of the patch", 2);
    all_cause("LANE message", 0);
    all_cause("NAK queue full", 1);
    all_cause("return lane not locked", 2);

    // A round that the ingest rules out and that is not DATA (no decision)
    // leaves the flag set for the next DATA round
    @(negedge clk);
    round_done = 1'b1;
    round_patch = 4'd9;
    round_key = 1'b1;
    @(negedge clk);
    round_done = 1'b0;
    round_key = 1'b0;
    repeat (200) @(posedge clk);
    expect_allowed(~(Patches'(1) << 9), "erased round");
    data_round(9, 1'b0);
    expect_allowed('1, "after the key round that follows an erased round");

    // A round the ingest allows sets nothing
    @(negedge clk);
    round_done = 1'b1;
    round_patch = 4'd9;
    round_key = 1'b0;
    @(negedge clk);
    round_done = 1'b0;
    expect_allowed('1, "round that may pair");

    // A cause in the cycle of a key decision acts on the next round
    @(negedge clk);
    decision_valid = 1'b1;
    decision = '{patch: 4'd4, paired: 1'b0};
    nak_valid = 1'b1;
    nak_patch = 4'd4;
    @(negedge clk);
    decision_valid = 1'b0;
    nak_valid = 1'b0;
    pulse_end(4);
    repeat (nak_wait + 2) @(posedge clk);
    expect_allowed(~(Patches'(1) << 4), "NAK in the cycle of the key decision");
    data_round(4, 1'b0);
    expect_allowed('1, "after the next key round");

    // KEY_INTERVAL pair-coded rounds in a row, for 3 and for 1: after a key
    // round the patch pairs exactly KEY_INTERVAL rounds, then gets a key round
    foreach (key_interval_list[n]) begin
      key_interval = key_interval_list[n];
      data_round(7, 1'b0);
      for (int r = 0; r < 3 * (key_interval + 1); r++) begin
        bit expected;
        expected = (r % (key_interval + 1)) != key_interval;
        tb_check(allowed[7] == expected, $sformatf(
                 "KEY_INTERVAL %0d, round %0d after a key round: allowed %0d", key_interval, r + 1,
                 allowed[7]));
        data_round(7, allowed[7]);
      end
    end
    key_interval = 4'd8;

    // A key round chosen by the coder's own sizing ends the run too
    data_round(8, 1'b0);
    for (int r = 0; r < 7; r++) data_round(8, 1'b1);
    data_round(8, 1'b0);
    for (int r = 0; r < 7; r++) data_round(8, 1'b1);
    expect_allowed('1, "seven paired rounds after an unpaired one");
    data_round(8, 1'b1);
    expect_allowed(~(Patches'(1) << 8), "eight paired rounds");

    tb_finish();
  end

  initial begin
    #1ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
