// Random rounds through the sizing stage harness: every round's totals
// against the specification's stream bits, PAIR's included
`timescale 1ns / 1ps

module tb_formal_size;

  import ksc_pkg::*;
  import tb_formal_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned CYCLES = 40000;

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;

  logic clk;
  logic rst_n;
  logic init;
  logic evt_valid;
  logic [KSC_WORD_W-1:0] events;
  logic [KSC_WORD_W-1:0] prev_events;
  ksc_comp_mode_e comp_mode;
  logic free_valid;

  ksc_formal_size #(
      .DIST_CODE(DIST_CODE)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_i       (init),
      .evt_valid_i  (evt_valid),
      .events_i     (events),
      .prev_events_i(prev_events),
      .comp_mode_i  (comp_mode),
      .free_valid_i (free_valid)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned rounds;

  always @(posedge clk) begin
    if (rst_n && u_harness.total_valid) begin
      rounds <= rounds + 1;
    end
  end

  logic [KSC_WORD_W-1:0] next_events;

  initial begin
    rounds = 0;
    rst_n = 1'b0;
    init = 1'b1;
    evt_valid = 1'b0;
    events = '0;
    prev_events = '0;
    comp_mode = COMP_AUTO;
    free_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      // A beat offered is held until it is taken
      if (!evt_valid || u_harness.evt_ready) begin
        evt_valid <= ($urandom_range(3) != 0);
        // Half of the rounds repeat most of the previous round's events
        next_events = pick_events(Stabilizers);
        events <= next_events;
        if ($urandom_range(1) != 0) begin
          prev_events <= pick_events(Stabilizers);
        end else begin
          prev_events <= next_events ^ (pick_events(Stabilizers) & pick_events(Stabilizers));
        end
        comp_mode <= ksc_comp_mode_e'($urandom_range(3));
      end
      free_valid <= ($urandom_range(1) != 0);
      @(posedge clk);
    end
    $display("distance %0d: %0d rounds sized", Distance, rounds);
    if (rounds > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few rounds)");
    end
    $finish;
  end

endmodule
