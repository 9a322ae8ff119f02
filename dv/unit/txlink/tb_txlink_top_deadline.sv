// Transmit build end to end, with the send deadline of every segment checked at its ports
`timescale 1ns / 1ps

module tb_txlink_top_deadline;

  // The end-to-end testbench never writes SEND_DEADLINE, so it keeps its reset value
  localparam int unsigned SendDeadline = 965;

  tb_txlink_top u_top ();

  tb_tx_deadline_check u_deadline (
      .clk_i          (u_top.clk),
      .rst_ni         (u_top.rst_n),
      .round_strobe_i (u_top.round_strobe),
      .s_axis_tvalid_i(u_top.s_valid),
      .s_axis_tready_i(u_top.s_ready),
      .s_axis_tlast_i (u_top.s_last),
      .s_axis_tuser_i (u_top.s_user),
      .phy_tx_data_i  (u_top.phy),
      .send_deadline_i(SendDeadline),
      .drop_bytes_i   (0)
  );

endmodule
