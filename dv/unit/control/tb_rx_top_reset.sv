// Receive build ports in and out of reset
`timescale 1ns / 1ps

module tb_rx_top_reset;

  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  parameter int unsigned NUM_LINKS = 8;
  parameter int unsigned NUM_PORTS = 8;

  logic clk;
  logic rst_n;
  int errors;

  logic round_strobe;
  logic [NUM_LINKS-1:0][KSC_NUM_LANES-1:0][7:0] phy_rx_data;
  logic [NUM_LINKS-1:0][KSC_NUM_LANES-1:0] phy_rx_valid;
  logic [NUM_LINKS-1:0][7:0] ret_tx_data;
  tb_apb_request_t apb_request;
  tb_apb_response_t apb_response;
  logic [NUM_PORTS-1:0] tvalid;
  logic [NUM_PORTS-1:0][KSC_WORD_W-1:0] tdata;
  ksc_port_user_t [NUM_PORTS-1:0] tuser;
  logic [NUM_PORTS-1:0] tlast;
  logic irq;

  ksc_rx_top #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (round_strobe),
      .phy_rx_data_i  (phy_rx_data),
      .phy_rx_valid_i (phy_rx_valid),
      .ret_tx_data_o  (ret_tx_data),
      .paddr_i        (apb_request.addr),
      .psel_i         (apb_request.sel),
      .penable_i      (apb_request.enable),
      .pwrite_i       (apb_request.write),
      .pwdata_i       (apb_request.wdata),
      .pstrb_i        (apb_request.strb),
      .pprot_i        (apb_request.prot),
      .prdata_o       (apb_response.rdata),
      .pready_o       (apb_response.ready),
      .pslverr_o      (apb_response.slverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i('1),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.389 clk = !clk;
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // Ports that must be quiet while the build is in reset
  task automatic check_quiet(input string when);
    check(apb_response.ready === 1'b0, {"pready high ", when});
    check(tvalid === '0, {"tvalid high ", when});
    for (int l = 0; l < NUM_LINKS; l++) begin
      check(ret_tx_data[l] === KSC_IDLE_BYTE, $sformatf(
            "return lane %0d carries 0x%02h %s", l, ret_tx_data[l], when));
    end
  endtask

  task automatic reset_build();
    @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    check_quiet("at reset assertion");
    repeat (4) begin
      @(negedge clk);
      check_quiet("in reset");
    end
  endtask

  // Reads ID with the setup phase in the given cycle after the reset release
  // (1 and 2 are the synchronizer's cycles) and returns the wait states seen
  task automatic release_and_read(input int unsigned setup_cycle, output int unsigned waits);
    rst_n = 1'b1;
    for (int unsigned c = 1; c < setup_cycle; c++) begin
      if (c <= 2) check_quiet($sformatf("in synchronizer cycle %0d", c));
      @(negedge clk);
    end
    if (setup_cycle <= 2) check_quiet($sformatf("in synchronizer cycle %0d", setup_cycle));
    apb_request = apb_setup(1'b0, KSC_REG_ID, '0, '0);
    @(negedge clk);
    apb_request = apb_access(apb_request);
    #0.1;
    waits = 0;
    while (apb_response.ready !== 1'b1 && waits < 10) begin
      waits++;
      @(negedge clk);
      #0.1;
    end
    check(apb_response.rdata === KSC_RX_ID && apb_response.slverr === 1'b0, $sformatf(
          "ID read 0x%08h", apb_response.rdata));
    @(negedge clk);
    apb_request = apb_idle();
  endtask

  initial begin
    int unsigned waits;
    errors = 0;
    rst_n = 1'b0;
    round_strobe = 1'b0;
    phy_rx_data = '1;
    phy_rx_valid = '0;
    apb_request = apb_idle();

    // A transfer offered in the first cycle after the synchronized release
    // is taken at once
    reset_build();
    release_and_read(3, waits);
    check(waits == 0, $sformatf("%0d wait states in the first cycle after release", waits));

    // A setup phase in the synchronizer's cycles is taken when it ends
    reset_build();
    release_and_read(2, waits);
    check(waits == 1, $sformatf("%0d wait states for a setup in the synchronizer", waits));

    // Strobes and idle lanes leave the decoder ports quiet before a commit
    repeat (3) begin
      @(negedge clk);
      round_strobe = 1'b1;
      @(negedge clk);
      round_strobe = 1'b0;
      repeat (400) begin
        @(negedge clk);
        check(tvalid === '0, "tvalid before the first commit");
      end
    end
    check(irq === 1'b0, "irq after reset");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
