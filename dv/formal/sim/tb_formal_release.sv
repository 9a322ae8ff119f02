// Strobes, round sets and random cells through the release proof harness
`timescale 1ns / 1ps

module tb_formal_release;

  import ksc_pkg::*;

  parameter int unsigned CYCLES = 60000;
  // Period and latency of the bounded proof, or 0 for random ones
  parameter int unsigned PERIOD = 0;
  parameter int unsigned LATENCY = 0;
  // Free due cycles: each round's lead is drawn within DueApart, up to 3P
  parameter bit FREE_DUE = 1'b0;

  localparam int unsigned MinWords = 50;

  logic clk;
  logic rst_n;
  logic init;
  logic [KSC_PERIOD_W-1:0] period;
  logic [KSC_LATENCY_W-1:0] latency;
  logic [KSC_SLOTS-1:0] slots;
  logic enable;
  logic round_strobe;
  logic round_set_valid;
  logic [KSC_ROUND_W-1:0] round_set;
  logic cell_req;
  ksc_cell_t cell_in;
  logic [KSC_ROUND_SLOT_W-1:0] cell_age;
  logic [KSC_LATENCY_W-1:0] lead;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] spare_due;

  ksc_formal_release #(
      .PERIOD  (PERIOD),
      .LATENCY (LATENCY),
      .FREE_DUE(FREE_DUE)
  ) u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_i           (init),
      .period_i         (period),
      .latency_i        (latency),
      .slots_i          (slots),
      .enable_i         (enable),
      .round_strobe_i   (round_strobe),
      .round_set_valid_i(round_set_valid),
      .round_set_i      (round_set),
      .cell_req_i       (cell_req),
      .cell_i           (cell_in),
      .cell_age_i       (cell_age),
      .lead_i           (lead),
      .spare_due_i      (spare_due)
  );

  // The timebase proof's harness sees the same strobes where P is within
  // the specification
  if (PERIOD == 0 && !FREE_DUE) begin : gen_timebase_check
    ksc_formal_timebase u_timebase_harness (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .init_i           (init),
        .period_i         (period),
        .latency_i        (latency),
        .round_strobe_i   (round_strobe),
        .round_set_valid_i(round_set_valid),
        .round_set_i      (round_set)
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic drive_cell();
    ksc_cell_t next;
    next = {$urandom, $urandom, $urandom};
    next.tag.kind = chance(20) ? CELL_FINAL : CELL_DEFECT;
    if (chance(70)) begin
      next.data[63:60] = 4'(REC_DATA);
    end
    cell_req <= chance(30);
    cell_in  <= next;
    cell_age <= KSC_ROUND_SLOT_W'($urandom);
  endtask

  // A lead at least 32 cycles beyond every due cycle still ahead, at least
  // L_min and at most 3P
  function automatic logic [KSC_LATENCY_W-1:0] pick_lead();
    int unsigned low;
    low = KSC_LATENCY_MIN;
    for (int unsigned s = 0; s < KSC_OPEN_ROUNDS; s++) begin
      if (u_harness.waiting[s] && (int'(u_harness.rem[s]) + KSC_CUTOFF_CYCLES > low)) begin
        low = int'(u_harness.rem[s]) + KSC_CUTOFF_CYCLES;
      end
    end
    return KSC_LATENCY_W'($urandom_range(low, 3 * int'(period)));
  endfunction

  int unsigned words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words <= 0;
    end else if (u_harness.word_beat) begin
      words <= words + 1;
    end
  end

  initial begin
    int unsigned errors;
    int unsigned gap;
    tb_ksc_common_pkg::tb_seed_process(0);
    errors = 0;
    rst_n = 1'b0;
    init = 1'b1;
    period = KSC_PERIOD_W'($urandom_range(KSC_PERIOD_MIN, 520));
    latency = KSC_LATENCY_W'($urandom_range(KSC_LATENCY_MIN, 3 * period));
    if (PERIOD != 0) begin
      period = KSC_PERIOD_W'(PERIOD);
    end
    if (LATENCY != 0) begin
      latency = KSC_LATENCY_W'(LATENCY);
    end
    slots = KSC_SLOTS'($urandom) | KSC_SLOTS'(1);
    enable = 1'b1;
    round_strobe = 1'b0;
    round_set_valid = 1'b0;
    round_set = '0;
    cell_req = 1'b0;
    cell_in = '0;
    cell_age = '0;
    lead = latency;
    spare_due = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    gap = period;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      logic strobe_now;
      strobe_now = (gap >= period) && chance(50);
      round_strobe <= strobe_now;
      gap = strobe_now ? 1 : gap + 1;
      if (FREE_DUE) begin
        // The lead reads the harness's slots after this cycle's updates
        @(negedge clk);
        lead <= pick_lead();
        spare_due <= {$urandom, $urandom, $urandom};
      end
      round_set_valid <= !u_harness.strobed_q && !strobe_now && chance(5);
      round_set <= KSC_ROUND_W'($urandom);
      drive_cell();
      @(posedge clk);
    end
    $display("P %0d, L %0d%s, slots %h: %0d release words", period, latency,
             FREE_DUE ? " (free leads up to 3P)" : "", slots, words);
    if (words < MinWords) begin
      $error("too few release words to cover the properties");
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
