// Transmit registers alone: writes that find the acknowledgement queue full
// get no WRITE_ACK, and the same write sent again once the queue has room is
// applied and acknowledged. With +pair, the pair-coding registers instead,
// and with +commit_repeat a COMMIT that arrives twice.
`timescale 1ns / 1ps

module tb_tx_regs;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned AckDepth = 4;
  localparam int unsigned Extra = 3;

  logic clk;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  logic wr_valid;
  logic [KSC_TAG_W-1:0] wr_tag;
  logic [KSC_TX_ADDR_W-1:0] wr_addr;
  logic [31:0] wr_data;
  ksc_tx_cfg_t cfg;
  logic ack_valid;
  logic ack_ready;
  logic [KSC_TAG_W-1:0] ack_tag;
  logic [KSC_TX_ADDR_W-1:0] ack_addr;
  logic [7:0] ack_status;

  ksc_tx_regs u_regs (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wr_valid_i  (wr_valid),
      .wr_tag_i    (wr_tag),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .cfg_o       (cfg),
      .ack_valid_o (ack_valid),
      .ack_ready_i (ack_ready),
      .ack_tag_o   (ack_tag),
      .ack_addr_o  (ack_addr),
      .ack_status_o(ack_status)
  );

  // WRITE_ACKs as the framer takes them: tag, address and status
  logic [23:0] acks[$];
  int unsigned commit_pulses;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && ack_valid && ack_ready) acks.push_back({ack_tag, ack_addr, ack_status});
  end

  // The ingest clears its settled version pick on this pulse
  always @(posedge clk) begin
    if (rst_n === 1'b1 && cfg.commit) commit_pulses++;
  end

  task automatic write(input logic [KSC_TAG_W-1:0] tag, input logic [KSC_TX_ADDR_W-1:0] address,
                       input logic [31:0] data);
    @(negedge clk);
    wr_valid = 1'b1;
    wr_tag   = tag;
    wr_addr  = address;
    wr_data  = data;
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic expect_ack(input logic [KSC_TAG_W-1:0] tag,
                            input logic [KSC_TX_ADDR_W-1:0] address, input logic [7:0] status);
    if (acks.size() == 0) begin
      tb_check(1'b0, $sformatf("no WRITE_ACK for tag %h", tag));
    end else begin
      logic [23:0] ack;
      ack = acks.pop_front();
      tb_check(ack == {tag, address, status}, $sformatf(
               "WRITE_ACK %h, expected tag %h address %h status %h", ack, tag, address, status));
    end
  endtask

  // Reset values, KEY_INTERVAL from 1 to 15 with 0 refused, NAK_WAIT, and
  // the pair mode staged and committed with the other patch fields
  task automatic pair_registers();
    tb_check(cfg.key_interval == 4'd8 && cfg.nak_wait == 16'd1024, $sformatf(
             "reset values: KEY_INTERVAL %0d NAK_WAIT %0d", cfg.key_interval, cfg.nak_wait));
    tb_check(cfg.send_deadline == 16'(KSC_SEND_DEADLINE_DEFAULT) && !cfg.enable,
             "other reset values changed");
    ack_ready = 1'b1;

    write(8'h50, KSC_TX_REG_KEY_INTERVAL, 32'd3);
    repeat (3) @(posedge clk);
    expect_ack(8'h50, KSC_TX_REG_KEY_INTERVAL, 8'd0);
    tb_check(cfg.key_interval == 4'd3, $sformatf("KEY_INTERVAL %0d after a write of 3",
                                                  cfg.key_interval));

    write(8'h51, KSC_TX_REG_KEY_INTERVAL, 32'd0);
    repeat (3) @(posedge clk);
    expect_ack(8'h51, KSC_TX_REG_KEY_INTERVAL, 8'd3);
    tb_check(cfg.key_interval == 4'd3, $sformatf("KEY_INTERVAL %0d after a refused write of 0",
                                                  cfg.key_interval));

    write(8'h52, KSC_TX_REG_KEY_INTERVAL, 32'd15);
    repeat (3) @(posedge clk);
    expect_ack(8'h52, KSC_TX_REG_KEY_INTERVAL, 8'd0);
    tb_check(cfg.key_interval == 4'd15, "KEY_INTERVAL 15 not taken");

    write(8'h53, KSC_TX_REG_KEY_INTERVAL, 32'd1);
    repeat (3) @(posedge clk);
    expect_ack(8'h53, KSC_TX_REG_KEY_INTERVAL, 8'd0);
    tb_check(cfg.key_interval == 4'd1, "KEY_INTERVAL 1 not taken");

    write(8'h54, KSC_TX_REG_NAK_WAIT, 32'h0000_ABCD);
    repeat (3) @(posedge clk);
    expect_ack(8'h54, KSC_TX_REG_NAK_WAIT, 8'd0);
    tb_check(cfg.nak_wait == 16'hABCD, $sformatf("NAK_WAIT %h", cfg.nak_wait));
    write(8'h55, KSC_TX_REG_NAK_WAIT, 32'd0);
    repeat (3) @(posedge clk);
    expect_ack(8'h55, KSC_TX_REG_NAK_WAIT, 8'd0);
    tb_check(cfg.nak_wait == 16'd0, "NAK_WAIT 0 not taken");

    // Pair mode in PATCH_CFG [9:8]: staged until COMMIT
    write(8'h56, KSC_TX_REG_PATCH_BASE + 8'd2, 32'h0000_0100 | 32'h0000_0007);
    write(8'h57, KSC_TX_REG_PATCH_BASE + 8'd5, 32'h0000_0200 | 32'h0000_0007);
    repeat (3) @(posedge clk);
    expect_ack(8'h56, KSC_TX_REG_PATCH_BASE + 8'd2, 8'd0);
    expect_ack(8'h57, KSC_TX_REG_PATCH_BASE + 8'd5, 8'd0);
    tb_check(cfg.patch_new[2].pair_mode == PAIR_OFF && cfg.patch_new[5].pair_mode == PAIR_OFF,
             "pair mode applied before COMMIT");
    write(8'h58, KSC_TX_REG_COMMIT, 32'd20);
    repeat (3) @(posedge clk);
    expect_ack(8'h58, KSC_TX_REG_COMMIT, 8'd0);
    tb_check(cfg.patch_new[2].pair_mode == PAIR_AUTO && cfg.patch_new[5].pair_mode == PAIR_ALWAYS &&
             cfg.patch_new[2].enable && cfg.patch_new[2].distance == 4'd3, $sformatf(
             "committed patches 2 and 5: %h %h", cfg.patch_new[2], cfg.patch_new[5]));
    tb_check(cfg.patch_old[2].pair_mode == PAIR_OFF, "old version holds a pair mode");
    write(8'h59, KSC_TX_REG_COMMIT, 32'd30);
    repeat (3) @(posedge clk);
    expect_ack(8'h59, KSC_TX_REG_COMMIT, 8'd0);
    tb_check(cfg.patch_old[5].pair_mode == PAIR_ALWAYS, "pair mode not kept in the old version");
    tb_check(acks.size() == 0, "WRITE_ACKs left over");
  endtask

  // A COMMIT sent again with its tag leaves both versions and the switch
  // round as one application does, and gives no commit pulse. A later COMMIT
  // moves them on.
  task automatic commit_repeat();
    ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] first_new;
    ack_ready = 1'b1;
    write(8'h60, KSC_TX_REG_PATCH_BASE + 8'd0, 32'h0000_0005);
    write(8'h61, KSC_TX_REG_COMMIT, 32'd0);
    write(8'h62, KSC_TX_REG_PATCH_BASE + 8'd0, 32'h0000_0007);
    write(8'h63, KSC_TX_REG_PATCH_BASE + 8'd1, 32'h0000_0089);
    write(8'h64, KSC_TX_REG_COMMIT, 32'd11);
    repeat (3) @(posedge clk);
    first_new = cfg.patch_new;
    tb_check(8'(cfg.patch_old[0]) == 8'h05 && 8'(cfg.patch_new[0]) == 8'h07 &&
             8'(cfg.patch_new[1]) == 8'h89 && cfg.switch_round == 16'd11, $sformatf(
             "after COMMIT 11: old %h new %h %h, switch round %0d", cfg.patch_old[0],
             cfg.patch_new[0], cfg.patch_new[1], cfg.switch_round));
    tb_check(commit_pulses == 2, $sformatf("%0d commit pulses for COMMIT 0 and 11", commit_pulses));

    write(8'h64, KSC_TX_REG_COMMIT, 32'd11);
    repeat (3) @(posedge clk);
    tb_check(8'(cfg.patch_old[0]) == 8'h05 && 8'(cfg.patch_old[1]) == 8'h00 &&
             cfg.patch_new == first_new && cfg.switch_round == 16'd11 && cfg.switch_valid,
             $sformatf("after COMMIT 11 again: old %h %h new %h %h, switch round %0d",
                       cfg.patch_old[0], cfg.patch_old[1], cfg.patch_new[0], cfg.patch_new[1],
                       cfg.switch_round));
    tb_check(commit_pulses == 2, $sformatf("%0d commit pulses after the repeat", commit_pulses));

    write(8'h65, KSC_TX_REG_COMMIT, 32'd20);
    repeat (3) @(posedge clk);
    tb_check(8'(cfg.patch_old[0]) == 8'h07 && 8'(cfg.patch_old[1]) == 8'h89 &&
             cfg.patch_new == first_new && cfg.switch_round == 16'd20, $sformatf(
             "after COMMIT 20: old %h %h, switch round %0d", cfg.patch_old[0], cfg.patch_old[1],
             cfg.switch_round));
    tb_check(commit_pulses == 3, $sformatf("%0d commit pulses after COMMIT 20", commit_pulses));

    expect_ack(8'h60, KSC_TX_REG_PATCH_BASE + 8'd0, 8'd0);
    expect_ack(8'h61, KSC_TX_REG_COMMIT, 8'd0);
    expect_ack(8'h62, KSC_TX_REG_PATCH_BASE + 8'd0, 8'd0);
    expect_ack(8'h63, KSC_TX_REG_PATCH_BASE + 8'd1, 8'd0);
    expect_ack(8'h64, KSC_TX_REG_COMMIT, 8'd0);
    expect_ack(8'h64, KSC_TX_REG_COMMIT, 8'd0);
    expect_ack(8'h65, KSC_TX_REG_COMMIT, 8'd0);
    tb_check(acks.size() == 0, "WRITE_ACKs left over");
  endtask

  initial begin
    wr_valid = 1'b0;
    wr_tag = '0;
    wr_addr = '0;
    wr_data = '0;
    ack_ready = 1'b0;
    commit_pulses = 0;
    u_clock.release_reset(5);
    repeat (2) @(posedge clk);

    if ($test$plusargs("pair")) begin
      pair_registers();
      tb_finish();
    end
    if ($test$plusargs("commit_repeat")) begin
      commit_repeat();
      tb_finish();
    end

    // The framer takes no acknowledgement: four writes fill the queue, and
    // the three after them find it full
    for (int i = 0; i < AckDepth; i++) begin
      write(KSC_TAG_W'(8'h20 + i), KSC_TX_REG_PATCH_BASE + KSC_TX_ADDR_W'(i), 32'(2 * i + 3));
    end
    write(8'h30, KSC_TX_REG_SEND_DEADLINE, 32'h0000_0321);
    write(8'h31, KSC_TX_REG_RETRY_HORIZON, 32'h0000_0654);
    write(8'h32, KSC_TX_REG_CTRL, 32'h0000_0001);
    repeat (4) @(posedge clk);
    tb_check(acks.size() == 0, "WRITE_ACK taken while the framer was not ready");

    // Only the four queued writes are acknowledged, in order
    @(negedge clk);
    ack_ready = 1'b1;
    repeat (20) @(posedge clk);
    tb_check(acks.size() == AckDepth, $sformatf(
             "%0d WRITE_ACKs for %0d queued writes", acks.size(), AckDepth));
    for (int i = 0; i < AckDepth; i++) begin
      expect_ack(KSC_TAG_W'(8'h20 + i), KSC_TX_REG_PATCH_BASE + KSC_TX_ADDR_W'(i), 8'd0);
    end
    tb_check(acks.size() == 0, "a dropped write was acknowledged");

    // Sent again with the same tags, as the receiver's retry does, the dropped
    // writes are applied and acknowledged
    write(8'h30, KSC_TX_REG_SEND_DEADLINE, 32'h0000_0321);
    write(8'h31, KSC_TX_REG_RETRY_HORIZON, 32'h0000_0654);
    write(8'h32, KSC_TX_REG_CTRL, 32'h0000_0001);
    repeat (4) @(posedge clk);
    expect_ack(8'h30, KSC_TX_REG_SEND_DEADLINE, 8'd0);
    expect_ack(8'h31, KSC_TX_REG_RETRY_HORIZON, 8'd0);
    expect_ack(8'h32, KSC_TX_REG_CTRL, 8'd0);
    tb_check(cfg.send_deadline == 16'h0321 && cfg.retry_horizon == 16'h0654 && cfg.enable,
             $sformatf("repeated writes not applied: %p", cfg));

    // The queued patch writes took effect: a COMMIT makes them the new version
    write(8'h33, KSC_TX_REG_COMMIT, 32'h0000_0007);
    repeat (4) @(posedge clk);
    expect_ack(8'h33, KSC_TX_REG_COMMIT, 8'd0);
    for (int i = 0; i < AckDepth; i++) begin
      tb_check(8'(cfg.patch_new[i]) == 8'(2 * i + 3), $sformatf(
               "patch %0d configuration %h", i, cfg.patch_new[i]));
    end
    tb_check(cfg.switch_round == 16'd7 && cfg.switch_valid, "switch round not applied");
    tb_check(acks.size() == 0, "WRITE_ACKs left over");

    tb_finish();
  end

  initial begin
    #1ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
