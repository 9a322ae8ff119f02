// Decoder sink of one port: TREADY with stall events, stream rules and the port dump
module tb_ksc_port_sink
  import tb_ksc_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic        clk_i,
  input  longint      cycle_i,
  input  logic        tvalid_i,
  output logic        tready_o,
  input  logic [63:0] tdata_i,
  input  logic [18:0] tuser_i,
  input  logic        tlast_i
);

  tb_ksc_case  scenario;
  bit          dumping;
  int          port_fd;
  bit          held_q;
  longint      first_q;
  logic [63:0] held_data_q;
  logic [18:0] held_user_q;
  logic        held_last_q;
  int          beats;

  initial begin
    scenario = get_case();
    dumping = PORT < scenario.ports;
    held_q = 0;
    beats = 0;
    tready_o = 1'b1;
    if (dumping) begin
      port_fd = $fopen(scenario.path($sformatf("dump_port_%0d.txt", PORT)), "w");
      if (port_fd == 0) begin
        $fatal(1, "tb: can't write the dump of port %0d", PORT);
      end
    end
  end

  always @(posedge clk_i) begin
    longint cycle;
    longint first;
    cycle = cycle_i;

    if (!scenario.settled(cycle)) begin
      // nothing of the design is seen yet
    end else if ($isunknown(tvalid_i)) begin
      if (!scenario.rx_asserted(cycle) && cycle > 0) begin
        fail($sformatf("cycle %0d: m_axis_tvalid_o of port %0d is unknown", cycle, PORT));
      end
    end else if (tvalid_i && scenario.rx_down(cycle) && scenario.rx_down(cycle - 1)) begin
      fail($sformatf("cycle %0d: port %0d presents a beat while the receiver is in reset", cycle, PORT));
    end else if (held_q && !scenario.rx_down(cycle)) begin
      // A beat that was not taken stays as it was
      if (!tvalid_i || tdata_i !== held_data_q || tuser_i !== held_user_q || tlast_i !== held_last_q) begin
        fail($sformatf("cycle %0d: port %0d changed or withdrew a beat that was not taken", cycle, PORT));
      end
    end

    if (tvalid_i === 1'b1 && scenario.settled(cycle)) begin
      first = held_q ? first_q : cycle;
      if ($isunknown({tdata_i, tuser_i, tlast_i})) begin
        fail($sformatf("cycle %0d: port %0d presents a beat with unknown bits", cycle, PORT));
      end
      if (tready_o) begin
        beats++;
        if (dumping) begin
          $fwrite(port_fd, "%0d %0d %0d %0d %0d %016h\n", first, cycle, tuser_i[18:16], tuser_i[15:0],
                  tlast_i, tdata_i);
        end else begin
          fail($sformatf("cycle %0d: port %0d is not in use but sends a beat", cycle, PORT));
        end
        held_q <= 0;
      end else begin
        held_q <= 1;
        first_q <= first;
        held_data_q <= tdata_i;
        held_user_q <= tuser_i;
        held_last_q <= tlast_i;
      end
    end else begin
      held_q <= 0;
    end

    tready_o <= !scenario.stalled(PORT, cycle + 1);
  end

  final begin
    if (dumping) begin
      $fclose(port_fd);
      $display("tb: port %0d: %0d beats", PORT, beats);
    end
  end

endmodule
