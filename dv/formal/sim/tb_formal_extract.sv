// Random words, slices and stalls through the extraction stage harness
`timescale 1ns / 1ps

module tb_formal_extract;

  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
  import tb_formal_pkg::*;

  parameter int unsigned CYCLES = 40000;

  localparam int unsigned MinSlices = 10000;

  logic clk;
  logic rst_n;
  logic init;
  logic enable;
  logic in_valid;
  logic [KSC_WORD_W-1:0] in_events;
  logic [KSC_SLICE_W-1:0] in_slice;
  logic [KSC_BEAT_W-1:0] in_beat;
  logic in_restart;
  logic [1:0] in_side;

  ksc_formal_extract u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init),
      .enable_i    (enable),
      .in_valid_i  (in_valid),
      .in_events_i (in_events),
      .in_slice_i  (in_slice),
      .in_beat_i   (in_beat),
      .in_restart_i(in_restart),
      .in_side_i   (in_side)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned slices;
  int unsigned full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slices <= 0;
      full <= 0;
    end else if (u_harness.out_valid && enable) begin
      slices <= slices + 1;
      if (u_harness.out_found == '1) begin
        full <= full + 1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    enable = 1'b0;
    in_valid = 1'b0;
    in_events = '0;
    in_slice = '0;
    in_beat = '0;
    in_restart = 1'b0;
    in_side = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    // Rounds as the coder sends them: words of ascending beats, each word's
    // slices in order, the restart on a round's first slice, and stalls
    begin
      automatic int unsigned beat = 0;
      automatic int unsigned slice = 0;
      automatic int unsigned last_slice = 0;
      automatic logic first = 1'b1;
      automatic logic [KSC_WORD_W-1:0] word = '0;
      for (int unsigned c = 0; c < CYCLES; c++) begin
        automatic logic go = ($urandom_range(3) != 0);
        enable <= ($urandom_range(7) != 0);
        // The inputs hold while the pipeline is stalled
        if (!enable || !go) begin
          in_valid <= enable ? 1'b0 : in_valid;
        end else begin
          if (slice > last_slice) begin
            // Next word of this round, or a new round
            if (beat + 1 < KSC_MAX_BEATS && $urandom_range(2) != 0) begin
              beat = beat + 1 + $urandom_range(1);
              if (beat >= KSC_MAX_BEATS) beat = KSC_MAX_BEATS - 1;
            end else begin
              beat = 0;
              first = 1'b1;
            end
            word = ($urandom_range(7) == 0) ? '1 : pick_events(KSC_WORD_W);
            slice = 0;
            last_slice = ($countones(word) > 8) ? ($countones(word) - 1) / 8 : 0;
          end
          in_valid <= 1'b1;
          in_events <= word;
          in_slice <= KSC_SLICE_W'(slice);
          in_beat <= KSC_BEAT_W'(beat);
          in_restart <= first;
          in_side <= 2'($urandom);
          first = 1'b0;
          slice++;
        end
        @(posedge clk);
      end
    end
    $display("%0d slices, %0d of them with eight defects", slices, full);
    if (slices >= MinSlices && full > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few slices)");
    end
    $finish;
  end

endmodule
