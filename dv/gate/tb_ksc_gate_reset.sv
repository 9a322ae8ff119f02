// Reset test of a synthesized build started from X: every control output must be known once
// reset is released. Compile with KSC_GATE_RX for the receive build at two links and two ports.
module tb_ksc_gate_reset;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;
  localparam int unsigned Links = 2;
  localparam int unsigned Ports = 2;
  localparam int unsigned Lanes = 2;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned IngestUserWidth = 21;
  localparam int unsigned PortUserWidth = 19;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

`ifndef KSC_GATE_RX
  // Transmit build with idle inputs
  logic                  s_tready;
  logic [Lanes-1:0][7:0] tx_lane;
  logic [Lanes*8:0]      control;

  ksc_tx_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (1'b0),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tlast_i (1'b0),
      .s_axis_tuser_i (IngestUserWidth'(0)),
      .phy_tx_data_o  (tx_lane),
      .ret_rx_data_i  (8'hff),
      .ret_rx_valid_i (1'b0)
  );

  assign control = {s_tready, tx_lane};
`else
  // Receive build with idle inputs
  logic [Links-1:0][7:0] ret_lane;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [Ports-1:0] m_tvalid;
  logic [Ports-1:0][WordWidth-1:0] m_tdata;
  logic [Ports-1:0][PortUserWidth-1:0] m_tuser;
  logic [Ports-1:0] m_tlast;
  logic irq;
  logic [Links*8+2*Ports+2:0] control;

  ksc_rx_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (1'b0),
      .phy_rx_data_i  ('0),
      .phy_rx_valid_i ('0),
      .ret_tx_data_o  (ret_lane),
      .paddr_i        (12'h000),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .pwdata_i       (32'h0),
      .pstrb_i        (4'h0),
      .pprot_i        (3'h0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i('1),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tlast_o (m_tlast),
      .irq_o          (irq)
  );

  assign control = {ret_lane, m_tvalid, m_tlast, pready, pslverr, irq};
`endif

  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // The reset synchronizer lets the build out two clocks after the release
    repeat (2) @(negedge clk);
    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      checks++;
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) begin
          $error("cycle %0d after reset: control outputs %b", cycle, control);
        end
      end
    end

    $display("%0d cycles checked, %0d with unknown control outputs", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
