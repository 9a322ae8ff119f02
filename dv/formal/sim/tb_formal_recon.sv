// Random rounds, one per reset, through the coder and reconstruction harness
`timescale 1ns / 1ps

module tb_formal_recon;

  import ksc_pkg::*;
  import tb_formal_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned ROUNDS = 400;
  parameter bit SPEC_SOURCE = 1'b0;

  localparam int unsigned MaxCycles = (DIST_CODE == 4'd1) ? 30 : 40;
  localparam int unsigned FirstCycle = 13;
  localparam int unsigned LastCycle = (DIST_CODE == 4'd1) ? 13 : 15;
  localparam int unsigned Stabilizers = (2 * DIST_CODE + 1) * (2 * DIST_CODE + 1) - 1;

  logic clk;
  logic rst_n;
  logic init;
  logic [KSC_WORD_W-1:0] events;
  ksc_comp_mode_e comp_mode;
  logic [KSC_STAB_W-1:0] track_index;
  logic offer;
  logic [KSC_WORD_W-1:0] fill;
  int unsigned offer_cycle;

  ksc_formal_recon #(
      .DIST_CODE  (DIST_CODE),
      .MAX_CYCLES (MaxCycles),
      .SPEC_SOURCE(SPEC_SOURCE),
      .FIRST_CYCLE(FirstCycle),
      .LAST_CYCLE (LastCycle)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_i       (init),
      .events_i     (events),
      .comp_mode_i  (comp_mode),
      .track_index_i(track_index),
      .offer_i      (offer),
      .fill_i       (fill)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Latency of each round, from the end of reset to its last cell
  int unsigned worst;

  // The specification's segment is first offered in the coder's window
  always @(posedge clk) begin
    offer <= rst_n && (u_harness.cycles_q + 1 >= offer_cycle);
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.cell_done && !u_harness.done_q && (u_harness.cycles_q > worst)) begin
      worst <= u_harness.cycles_q;
    end
  end

  initial begin
    int unsigned errors;
    int unsigned done;
    tb_ksc_common_pkg::tb_seed_process(0);
    worst  = 0;
    errors = 0;
    done   = 0;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      rst_n <= 1'b0;
      init <= 1'b1;
      events <= pick_events(Stabilizers);
      comp_mode <= ksc_comp_mode_e'($urandom_range(3));
      track_index <= KSC_STAB_W'($urandom_range(Stabilizers - 1));
      fill <= {$urandom(), $urandom()};
      offer_cycle = $urandom_range(LastCycle, FirstCycle);
      @(posedge clk);
      @(posedge clk);
      rst_n <= 1'b1;
      init  <= 1'b0;
      repeat (MaxCycles + 4) @(posedge clk);
      done += int'(u_harness.done_q);
    end
    $display(
        "distance %0d: %0d of %0d rounds reconstructed, last cell at most %0d cycles after reset",
        2 * DIST_CODE + 1, done, ROUNDS, worst);
    if (done != ROUNDS) begin
      $error("a round did not come out");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
