// The design under test: NUM_LINKS transmit builds and the receive build, kept in one instance
// so that a random initial state can be given to all of them and to nothing of the testbench
module tb_ksc_builds #(
  parameter int unsigned NUM_LINKS = 8,
  parameter int unsigned NUM_PORTS = 8
) (
  input  logic                           clk_i,
  input  logic [NUM_LINKS-1:0]           tx_rst_ni,
  input  logic                           rx_rst_ni,
  input  logic                           round_strobe_i,
  input  logic [NUM_LINKS-1:0]           s_axis_tvalid_i,
  output logic [NUM_LINKS-1:0]           s_axis_tready_o,
  input  logic [NUM_LINKS-1:0][63:0]     s_axis_tdata_i,
  input  logic [NUM_LINKS-1:0]           s_axis_tlast_i,
  input  logic [NUM_LINKS-1:0][20:0]     s_axis_tuser_i,
  output logic [NUM_LINKS-1:0][1:0][7:0] phy_tx_data_o,
  input  logic [NUM_LINKS-1:0][7:0]      ret_rx_data_i,
  input  logic [NUM_LINKS-1:0]           ret_rx_valid_i,
  input  logic [NUM_LINKS-1:0][1:0][7:0] phy_rx_data_i,
  input  logic [NUM_LINKS-1:0][1:0]      phy_rx_valid_i,
  output logic [NUM_LINKS-1:0][7:0]      ret_tx_data_o,
  input  logic [11:0]                    paddr_i,
  input  logic                           psel_i,
  input  logic                           penable_i,
  input  logic                           pwrite_i,
  input  logic [31:0]                    pwdata_i,
  input  logic [3:0]                     pstrb_i,
  input  logic [2:0]                     pprot_i,
  output logic [31:0]                    prdata_o,
  output logic                           pready_o,
  output logic                           pslverr_o,
  output logic [NUM_PORTS-1:0]           m_axis_tvalid_o,
  input  logic [NUM_PORTS-1:0]           m_axis_tready_i,
  output logic [NUM_PORTS-1:0][63:0]     m_axis_tdata_o,
  output logic [NUM_PORTS-1:0][18:0]     m_axis_tuser_o,
  output logic [NUM_PORTS-1:0]           m_axis_tlast_o,
  output logic                           irq_o
);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_tx
    ksc_tx_top u_tx (
      .clk_i          (clk_i),
      .rst_ni         (tx_rst_ni[link]),
      .round_strobe_i (round_strobe_i),
      .s_axis_tvalid_i(s_axis_tvalid_i[link]),
      .s_axis_tready_o(s_axis_tready_o[link]),
      .s_axis_tdata_i (s_axis_tdata_i[link]),
      .s_axis_tlast_i (s_axis_tlast_i[link]),
      .s_axis_tuser_i (s_axis_tuser_i[link]),
      .phy_tx_data_o  (phy_tx_data_o[link]),
      .ret_rx_data_i  (ret_rx_data_i[link]),
      .ret_rx_valid_i (ret_rx_valid_i[link])
    );
  end

`ifndef KSC_TB_TX_ONLY
  ksc_rx_top #(
    .NUM_LINKS(NUM_LINKS),
    .NUM_PORTS(NUM_PORTS)
  ) u_rx (
    .clk_i          (clk_i),
    .rst_ni         (rx_rst_ni),
    .round_strobe_i (round_strobe_i),
    .phy_rx_data_i  (phy_rx_data_i),
    .phy_rx_valid_i (phy_rx_valid_i),
    .ret_tx_data_o  (ret_tx_data_o),
    .paddr_i        (paddr_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .irq_o          (irq_o)
  );
`else
  // The stand-in receiver of the testbench drives the APB answer and the return lanes
  assign ret_tx_data_o = '1;
  assign prdata_o = '0;
  assign pready_o = 1'b0;
  assign pslverr_o = 1'b0;
  assign m_axis_tvalid_o = '0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tuser_o = '0;
  assign m_axis_tlast_o = '0;
  assign irq_o = 1'b0;
`endif

endmodule
