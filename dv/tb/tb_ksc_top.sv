// Back-to-back top-level testbench: NUM_LINKS transmit builds and one receive build on one clock.
// The stimulus and the dumps follow the top-level test formats of the reference model; the case
// folder comes in as +case. Define KSC_TB_TX_ONLY to run the transmitters against a stand-in
// receiver that only forwards register writes.
module tb_ksc_top
  import tb_ksc_pkg::*;
#(
  parameter int unsigned NUM_LINKS = 8,
  parameter int unsigned NUM_PORTS = 8
);

  timeunit 1ns; timeprecision 1ps;

  localparam realtime HalfPeriod = 1.389ns;
  localparam longint WATCHDOG_MARGIN = 20000;

  tb_ksc_case scenario;
  logic       clk;
  longint     cycle_q;
  int         strobe_fd;
  longint     watchdog;
  bit         ending;
  bit         hung;
  longint     last_cycle;

  // Resets and strobe
  logic [NUM_LINKS-1:0] tx_rst_n;
  logic                 rx_rst_n;
  logic                 strobe;

  // Transmit builds
  logic [NUM_LINKS-1:0]            s_tvalid;
  logic [NUM_LINKS-1:0]            s_tready;
  logic [NUM_LINKS-1:0][63:0]      s_tdata;
  logic [NUM_LINKS-1:0]            s_tlast;
  logic [NUM_LINKS-1:0][20:0]      s_tuser;
  logic [NUM_LINKS-1:0][1:0][7:0]  tx_lane;
  logic [NUM_LINKS-1:0][7:0]       tx_ret_data;
  logic [NUM_LINKS-1:0]            tx_ret_valid;

  // Receive build
  logic [NUM_LINKS-1:0][1:0][7:0]  rx_lane;
  logic [NUM_LINKS-1:0][1:0]       rx_lane_valid;
  logic [NUM_LINKS-1:0][7:0]       rx_ret_data;
  logic [11:0]                     paddr;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [31:0]                     pwdata;
  logic [3:0]                      pstrb;
  logic [2:0]                      pprot;
  logic [31:0]                     prdata;
  logic                            pready;
  logic                            pslverr;
  logic [NUM_PORTS-1:0]            m_tvalid;
  logic [NUM_PORTS-1:0]            m_tready;
  logic [NUM_PORTS-1:0][63:0]      m_tdata;
  logic [NUM_PORTS-1:0][18:0]      m_tuser;
  logic [NUM_PORTS-1:0]            m_tlast;
  logic                            irq;

  // Receive-build answers, replaced by the stand-in in a transmit-only run
  logic [NUM_LINKS-1:0][7:0]       build_ret_data;
  logic [31:0]                     build_prdata;
  logic                            build_pready;
  logic                            build_pslverr;

  // Register writes seen by the release checker, and the end of the APB plan
  logic        write_valid;
  logic [11:0] write_addr;
  logic [31:0] write_data;
  logic        apb_done;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    cycle_q = 0;
    strobe = 1'b0;
    ending = 0;
    hung = 0;
    last_cycle = 0;
    scenario = get_case();
    if (scenario.num_links != NUM_LINKS || scenario.num_ports != NUM_PORTS) begin
      $fatal(1, "tb: the case wants %0d links and %0d ports, the testbench is built with %0d and %0d",
             scenario.num_links, scenario.num_ports, NUM_LINKS, NUM_PORTS);
    end
    if (scenario.links > NUM_LINKS || scenario.ports > NUM_PORTS) begin
      $fatal(1, "tb: the case uses more links or ports than the build has");
    end
    if (scenario.random_init != 0) begin
      $display("tb: the case asks for a random initial state (seed %0d); the test line sets it up",
               scenario.random_init);
    end
    watchdog = scenario.end_cycle + scenario.poll_timeout + WATCHDOG_MARGIN;
    strobe_fd = $fopen(scenario.path("dump_strobe.txt"), "w");
    if (strobe_fd == 0) begin
      $fatal(1, "tb: can't write dump_strobe.txt");
    end
`ifdef KSC_TB_TX_ONLY
    $display("tb: transmit-only run, the receiver is a stand-in that forwards register writes");
`endif
  end

  // Start the resets high and pull them low before the first edge; a build with a random
  // initial state sees no falling edge otherwise and stays unreset until its first clock
  initial begin
    tx_rst_n = '1;
    rx_rst_n = 1'b1;
    #(HalfPeriod / 2);
    tx_rst_n = '0;
    rx_rst_n = 1'b0;
  end

  // Resets and strobe are set one cycle ahead
  always @(posedge clk) begin
    longint cycle;
    cycle = cycle_q;
    cycle_q <= cycle + 1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      tx_rst_n[link] <= !scenario.tx_asserted(link, cycle + 1);
    end
    rx_rst_n <= !scenario.rx_asserted(cycle + 1);
    strobe <= scenario.is_strobe(cycle + 1);
    if (strobe) begin
      $fwrite(strobe_fd, "%0d\n", cycle);
    end
    if ($isunknown(irq) && cycle > 0 && !scenario.rx_asserted(cycle)) begin
      fail($sformatf("cycle %0d: irq_o is unknown", cycle));
    end

    if (!ending && apb_done && cycle >= scenario.end_cycle) begin
      ending <= 1'b1;
      last_cycle <= cycle;
    end else if (!ending && cycle >= watchdog) begin
      $display("TEST FAILED watchdog");
      fail($sformatf("cycle %0d: watchdog, the run did not end by cycle %0d", cycle, watchdog));
      ending <= 1'b1;
      hung <= 1'b1;
      last_cycle <= cycle;
    end
  end

  // Stop between edges, once every unit has dumped the last cycle
  always @(negedge clk) begin
    if (ending) begin
      finish(last_cycle, hung);
    end
  end

  task automatic finish(longint cycle, bit timed_out);
    int end_fd;
    end_fd = $fopen(scenario.path("dump_end.txt"), "w");
    if (end_fd == 0) begin
      $fatal(1, "tb: can't write dump_end.txt");
    end
    $fwrite(end_fd, "end_cycle %0d\n", cycle);
    $fwrite(end_fd, "tb_errors %0d\n", errors);
    $fclose(end_fd);
    $fclose(strobe_fd);
    $display("tb: run ended at cycle %0d with %0d testbench errors", cycle, errors);
    $fflush();
    if (errors != 0 || timed_out) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1, "tb: %0d testbench checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // Both builds
  tb_ksc_builds #(
    .NUM_LINKS(NUM_LINKS),
    .NUM_PORTS(NUM_PORTS)
  ) u_builds (
    .clk_i          (clk),
    .tx_rst_ni      (tx_rst_n),
    .rx_rst_ni      (rx_rst_n),
    .round_strobe_i (strobe),
    .s_axis_tvalid_i(s_tvalid),
    .s_axis_tready_o(s_tready),
    .s_axis_tdata_i (s_tdata),
    .s_axis_tlast_i (s_tlast),
    .s_axis_tuser_i (s_tuser),
    .phy_tx_data_o  (tx_lane),
    .ret_rx_data_i  (tx_ret_data),
    .ret_rx_valid_i (tx_ret_valid),
    .phy_rx_data_i  (rx_lane),
    .phy_rx_valid_i (rx_lane_valid),
    .ret_tx_data_o  (build_ret_data),
    .paddr_i        (paddr),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (build_prdata),
    .pready_o       (build_pready),
    .pslverr_o      (build_pslverr),
    .m_axis_tvalid_o(m_tvalid),
    .m_axis_tready_i(m_tready),
    .m_axis_tdata_o (m_tdata),
    .m_axis_tuser_o (m_tuser),
    .m_axis_tlast_o (m_tlast),
    .irq_o          (irq)
  );

  // Readout chain and channel per link
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    tb_ksc_ingest #(
      .LINK(link)
    ) u_ingest (
      .clk_i   (clk),
      .cycle_i (cycle_q),
      .tvalid_o(s_tvalid[link]),
      .tready_i(s_tready[link]),
      .tdata_o (s_tdata[link]),
      .tlast_o (s_tlast[link]),
      .tuser_o (s_tuser[link])
    );

    tb_ksc_channel #(
      .LINK(link)
    ) u_channel (
      .clk_i         (clk),
      .cycle_i       (cycle_q),
      .tx_word_i     (tx_lane[link]),
      .rx_word_o     (rx_lane[link]),
      .rx_valid_o    (rx_lane_valid[link]),
      .ret_word_i    (rx_ret_data[link]),
      .ret_rx_word_o (tx_ret_data[link]),
      .ret_rx_valid_o(tx_ret_valid[link])
    );
  end

`ifndef KSC_TB_TX_ONLY
  assign rx_ret_data = build_ret_data;
  assign prdata = build_prdata;
  assign pready = build_pready;
  assign pslverr = build_pslverr;
`else
  tb_ksc_tx_host #(
    .NUM_LINKS(NUM_LINKS)
  ) u_host (
    .clk_i     (clk),
    .cycle_i   (cycle_q),
    .paddr_i   (paddr),
    .psel_i    (psel),
    .penable_i (penable),
    .pwrite_i  (pwrite),
    .pwdata_i  (pwdata),
    .prdata_o  (prdata),
    .pready_o  (pready),
    .pslverr_o (pslverr),
    .ret_word_o(rx_ret_data)
  );
`endif

  tb_ksc_apb #(
`ifdef KSC_TB_TX_ONLY
    .FORWARD_ONLY(1)
`else
    .FORWARD_ONLY(0)
`endif
  ) u_apb (
    .clk_i        (clk),
    .cycle_i      (cycle_q),
    .paddr_o      (paddr),
    .psel_o       (psel),
    .penable_o    (penable),
    .pwrite_o     (pwrite),
    .pwdata_o     (pwdata),
    .pstrb_o      (pstrb),
    .pprot_o      (pprot),
    .prdata_i     (prdata),
    .pready_i     (pready),
    .pslverr_i    (pslverr),
    .write_valid_o(write_valid),
    .write_addr_o (write_addr),
    .write_data_o (write_data),
    .done_o       (apb_done)
  );

  // Decoder ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    tb_ksc_port_sink #(
      .PORT(port)
    ) u_sink (
      .clk_i   (clk),
      .cycle_i (cycle_q),
      .tvalid_i(m_tvalid[port]),
      .tready_o(m_tready[port]),
      .tdata_i (m_tdata[port]),
      .tuser_i (m_tuser[port]),
      .tlast_i (m_tlast[port])
    );
  end

`ifndef KSC_TB_TX_ONLY
`ifndef KSC_TB_RX_NETLIST
  // Crossbar exit into the release stores, observed for the latency measurement only.
  // A receive netlist has no such net, so its runs leave the monitor out.
  tb_ksc_latency #(
    .NUM_PORTS(NUM_PORTS)
  ) u_latency (
    .clk_i       (clk),
    .cycle_i     (cycle_q),
    .cell_valid_i(u_builds.u_rx.out_valid),
    .cell_i      (u_builds.u_rx.out_cell)
  );
`endif
`endif

  tb_ksc_release_check #(
    .NUM_PORTS(NUM_PORTS)
  ) u_release (
    .clk_i        (clk),
    .cycle_i      (cycle_q),
    .tvalid_i     (m_tvalid),
    .tready_i     (m_tready),
    .tuser_i      (m_tuser),
    .write_valid_i(write_valid),
    .write_addr_i (write_addr),
    .write_data_i (write_data)
  );

endmodule
