// Receive build ports in and out of reset
`timescale 1ns / 1ps

module tb_rx_top_reset;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  parameter int unsigned NUM_LINKS = 8;
  parameter int unsigned NUM_PORTS = 8;

  `include "tb_rx_top_build.svh"

  // Ports that must be quiet while the build is in reset
  task automatic check_quiet(input string when);
    tb_check(apb.response.ready === 1'b0, {"pready high ", when});
    tb_check(tvalid === '0, {"tvalid high ", when});
    for (int l = 0; l < NUM_LINKS; l++) begin
      tb_check(ret_tx_data[l] === KSC_IDLE_BYTE, $sformatf(
               "return lane %0d carries 0x%02h %s", l, ret_tx_data[l], when));
    end
  endtask

  task automatic reset_build();
    @(negedge clk);
    u_clock.hold_reset();
    #0.1;
    check_quiet("at reset assertion");
    repeat (4) begin
      @(negedge clk);
      check_quiet("in reset");
    end
  endtask

  // One APB transfer with its setup phase in the given cycle after the reset
  // release (1 and 2 are the synchronizer's cycles). Returns the wait states
  // seen and the answer.
  task automatic release_and_access(input int unsigned setup_cycle, input bit write,
                                    input logic [11:0] address, input logic [31:0] data,
                                    output int unsigned waits, output tb_apb_response_t answer);
    u_clock.release_reset(0);
    for (int unsigned c = 1; c < setup_cycle; c++) begin
      if (c <= 2) check_quiet($sformatf("in synchronizer cycle %0d", c));
      @(negedge clk);
    end
    if (setup_cycle <= 2) check_quiet($sformatf("in synchronizer cycle %0d", setup_cycle));
    apb.request = apb_setup(write, address, data, 4'hF);
    apb.access(10, answer, waits);
    apb.finish();
  endtask

  task automatic release_and_read(input int unsigned setup_cycle, output int unsigned waits);
    tb_apb_response_t answer;
    release_and_access(setup_cycle, 1'b0, KSC_REG_ID, '0, waits, answer);
    tb_check(answer.rdata === KSC_RX_ID && answer.slverr === 1'b0, $sformatf(
             "ID read 0x%08h", answer.rdata));
  endtask

  // A transfer while the build runs
  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] data,
                         output tb_apb_response_t answer);
    int unsigned waits;
    apb.setup(write, address, data, 4'hF);
    apb.access(TB_APB_NO_LIMIT, answer, waits);
    apb.finish();
  endtask

  task automatic expect_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                               input logic [31:0] expected, input string what);
    tb_apb_response_t answer;
    access (write, address, data, answer);
    tb_check(answer.slverr === 1'b0 && (write || answer.rdata === expected), $sformatf(
             "%s: 0x%08h with pslverr %b", what, answer.rdata, answer.slverr));
  endtask

  // Traffic of the control block: a commit, strobes, a forwarded write that
  // waits for its acknowledgement, and a write whose access phase the reset
  // cuts short
  task automatic traffic_then_reset();
    expect_access(1'b1, KSC_REG_CTRL, 32'd1, '0, "CTRL write");
    expect_access(1'b1, KSC_REG_COMMIT, 32'd3, '0, "COMMIT write");
    repeat (3) begin
      @(negedge clk);
      round_strobe = 1'b1;
      @(negedge clk);
      round_strobe = 1'b0;
    end
    expect_access(1'b1, 12'h400, 32'h0000_00A5, '0, "FWD_DATA write");
    expect_access(1'b1, 12'h404, 32'h0000_0001, '0, "FWD_ADDR write");
    expect_access(1'b0, 12'h408, '0, 32'h0001_0101, "FWD_STATUS of a write in flight");
    apb.setup(1'b1, KSC_REG_PERIOD, 32'd999, 4'hF);
    @(negedge clk);
    apb.request = apb_access(apb.request);
    u_clock.hold_reset();
    #0.1;
    check_quiet("at a reset in an access phase");
    apb.finish();
    repeat (4) begin
      @(negedge clk);
      check_quiet("in reset");
    end
  endtask

  initial begin
    int unsigned waits;
    round_strobe = 1'b0;
    phy_rx_data  = '1;
    phy_rx_valid = '0;
    tready = '1;

    // A transfer offered in the first cycle after the synchronized release
    // is taken at once
    reset_build();
    release_and_read(3, waits);
    tb_check(waits == 0, $sformatf("%0d wait states in the first cycle after release", waits));

    // A setup phase in the synchronizer's cycles is taken when it ends
    reset_build();
    release_and_read(2, waits);
    tb_check(waits == 1, $sformatf("%0d wait states for a setup in the synchronizer", waits));

    // Reset in mid-traffic, then a write in the first cycle after the
    // release: taken at once, and the registers behind it are reset
    begin
      tb_apb_response_t answer;

      traffic_then_reset();
      release_and_access(3, 1'b1, KSC_REG_PERIOD, 32'd400, waits, answer);
      tb_check(waits == 0 && answer.slverr === 1'b0, $sformatf(
               "first-cycle write: %0d wait states, pslverr %b", waits, answer.slverr));
      expect_access(1'b0, KSC_REG_PERIOD, '0, 32'd400, "PERIOD after a first-cycle write");
      expect_access(1'b0, KSC_REG_CTRL, '0, 32'd0, "CTRL after the reset");
      expect_access(1'b0, KSC_REG_COMMIT, '0, 32'd0, "COMMIT after the reset");
      expect_access(1'b0, 12'h408, '0, 32'd0, "FWD_STATUS after the reset");

      // A forwarding write in the first cycle finds the queue idle
      traffic_then_reset();
      release_and_access(3, 1'b1, 12'h400, 32'h0000_005A, waits, answer);
      tb_check(waits == 0 && answer.slverr === 1'b0, $sformatf(
               "first-cycle FWD_DATA write: %0d wait states, pslverr %b", waits, answer.slverr));
      expect_access(1'b0, 12'h400, '0, 32'h0000_005A, "FWD_DATA after a first-cycle write");
      expect_access(1'b0, KSC_REG_PERIOD, '0, 32'd360, "PERIOD after the reset");

      // A counter read in the first cycle, through the counter RAM
      traffic_then_reset();
      release_and_access(3, 1'b0, KSC_REG_LINK_CNT_BASE, '0, waits, answer);
      tb_check(waits == 0 && answer.slverr === 1'b0 && answer.rdata === 32'd0, $sformatf(
               "first-cycle counter read: 0x%08h, %0d wait states, pslverr %b",
               answer.rdata,
               waits,
               answer.slverr
               ));
    end

    // Strobes and idle lanes leave the decoder ports quiet before a commit
    repeat (3) begin
      @(negedge clk);
      round_strobe = 1'b1;
      @(negedge clk);
      round_strobe = 1'b0;
      repeat (400) begin
        @(negedge clk);
        tb_check(tvalid === '0, "tvalid before the first commit");
      end
    end
    tb_check(irq === 1'b0, "irq after reset");

    tb_finish();
  end

endmodule
