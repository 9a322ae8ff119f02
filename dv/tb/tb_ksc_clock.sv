// Unit testbench clock at 360 MHz and its active-low reset
`timescale 1ns / 1ps

module tb_ksc_clock #(
    parameter realtime HALF_PERIOD = 1.389
) (
    output logic clk_o = 1'b0,
    output logic rst_no
);

  // The clock starts low with no edge at time zero, so the first falling
  // edge a testbench waits for is the one after the first rising edge
  always #HALF_PERIOD clk_o = !clk_o;

  // The reset is asserted at time zero, which resets the design at once
  initial begin
    rst_no = 1'b0;
  end

  task automatic hold_reset();
    rst_no = 1'b0;
  endtask

  // Release at the given falling clock edge from now, or at once for 0
  task automatic release_reset(input int unsigned edges);
    repeat (edges) @(negedge clk_o);
    rst_no = 1'b1;
  endtask

endmodule
