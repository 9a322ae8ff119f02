// Random rounds, one per reset, through the coder harness
`timescale 1ns / 1ps

module tb_formal_coder;

  import ksc_pkg::*;
  import tb_formal_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned ROUNDS = 400;

  localparam int unsigned FirstCycle = 2;
  localparam int unsigned LastCycle = (DIST_CODE == 4'd1) ? 16 : 20;
  localparam int unsigned Stabilizers = (2 * DIST_CODE + 1) * (2 * DIST_CODE + 1) - 1;

  logic clk;
  logic rst_n;
  logic init;
  logic [KSC_WORD_W-1:0] events;
  ksc_comp_mode_e comp_mode;
  logic seg_ready;

  ksc_formal_coder #(
      .DIST_CODE  (DIST_CODE),
      .FIRST_CYCLE(FirstCycle),
      .LAST_CYCLE (LastCycle)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_i     (init),
      .events_i   (events),
      .comp_mode_i(comp_mode),
      .seg_ready_i(seg_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Window of the segment's first cycle
  int unsigned earliest;
  int unsigned latest;
  int unsigned taken;
  logic seen_q;

  initial begin
    tb_ksc_common_pkg::tb_seed_process(1);
    forever @(posedge clk) begin
      seg_ready <= ($urandom_range(3) != 0);
      if (!rst_n) begin
        seen_q <= 1'b0;
      end else if (u_harness.seg_valid && !seen_q) begin
        seen_q   <= 1'b1;
        earliest <= (u_harness.cycles_q < earliest) ? u_harness.cycles_q : earliest;
        latest   <= (u_harness.cycles_q > latest) ? u_harness.cycles_q : latest;
      end
      if (rst_n && u_harness.seg_valid && seg_ready) begin
        taken <= taken + 1;
      end
    end
  end

  initial begin
    tb_ksc_common_pkg::tb_seed_process(0);
    earliest = '1;
    latest = 0;
    taken = 0;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      rst_n <= 1'b0;
      init <= 1'b1;
      events <= pick_events(Stabilizers);
      comp_mode <= ksc_comp_mode_e'($urandom_range(3));
      @(posedge clk);
      @(posedge clk);
      rst_n <= 1'b1;
      init  <= 1'b0;
      repeat (LastCycle + 8) @(posedge clk);
    end
    $display("distance %0d: %0d segments of %0d rounds, first shown %0d to %0d cycles after reset",
             2 * DIST_CODE + 1, taken, ROUNDS, earliest, latest);
    if (taken == ROUNDS) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (segments missing)");
    end
    $finish;
  end

endmodule
