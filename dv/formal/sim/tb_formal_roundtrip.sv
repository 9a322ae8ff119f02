// Event sets and modes through the one-step round-trip harness: every event
// set at d = 3, random ones (sparse, dense and full) at d = 5
`timescale 1ns / 1ps

module tb_formal_roundtrip;

  import ksc_pkg::*;
  import tb_formal_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned SETS = 40000;

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;

  logic clk;
  logic rst_n;
  logic [KSC_WORD_W-1:0] events;
  ksc_comp_mode_e comp_mode;

  ksc_formal_roundtrip #(
      .DIST_CODE(DIST_CODE)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .events_i   (events),
      .comp_mode_i(comp_mode)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned sets;
  int unsigned codings[8];

  always @(posedge clk) begin
    if (rst_n) begin
      sets <= sets + 1;
      codings[u_harness.coding] <= codings[u_harness.coding] + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    events = '0;
    comp_mode = COMP_AUTO;
    sets = 0;
    foreach (codings[i]) codings[i] = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    if (Stabilizers <= 12) begin
      // Every event set in every mode
      for (int unsigned m = 0; m < 4; m++) begin
        for (int unsigned e = 0; e < (1 << Stabilizers); e++) begin
          events <= KSC_WORD_W'(e);
          comp_mode <= ksc_comp_mode_e'(m);
          @(posedge clk);
        end
      end
    end else begin
      for (int unsigned c = 0; c < SETS; c++) begin
        events <= pick_events(Stabilizers);
        comp_mode <= ksc_comp_mode_e'($urandom_range(3));
        @(posedge clk);
      end
    end
    @(posedge clk);
    $display("distance %0d: %0d event sets; RAW %0d, SPARSE %0d, RICE2 to RICE6 %0d %0d %0d %0d %0d",
             Distance, sets, codings[0], codings[1], codings[2], codings[3], codings[4],
             codings[5], codings[6]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
