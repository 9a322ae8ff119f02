// Receive build with its clock, APB requester and ports, for testbenches of the whole build

  logic clk;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  tb_ksc_apb_if apb (.clk_i(clk));

  logic round_strobe;
  logic [NUM_LINKS-1:0][KSC_NUM_LANES-1:0][7:0] phy_rx_data;
  logic [NUM_LINKS-1:0][KSC_NUM_LANES-1:0] phy_rx_valid;
  logic [NUM_LINKS-1:0][7:0] ret_tx_data;
  logic [NUM_PORTS-1:0] tvalid;
  logic [NUM_PORTS-1:0] tready;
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
      .paddr_i        (apb.request.addr),
      .psel_i         (apb.request.sel),
      .penable_i      (apb.request.enable),
      .pwrite_i       (apb.request.write),
      .pwdata_i       (apb.request.wdata),
      .pstrb_i        (apb.request.strb),
      .pprot_i        (apb.request.prot),
      .prdata_o       (apb.response.rdata),
      .pready_o       (apb.response.ready),
      .pslverr_o      (apb.response.slverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );
