// Random segment ends through the sequence window proof harness
`timescale 1ns / 1ps

module tb_formal_window;

  import ksc_pkg::*;

  parameter int unsigned CYCLES = 60000;
  parameter bit CHECK_EXPECTED = 1'b1;

  localparam int unsigned MinReplays = 20;
  localparam int unsigned EndGap = 4;

  logic clk;
  logic rst_n;
  logic init;
  logic [KSC_SEQ_W-1:0] track_seq;
  logic enable;
  logic restart;
  logic end_valid;
  ksc_seg_header_t end_header;
  logic end_crc_ok;
  logic assign_number;
  logic send_number;
  logic end_search;
  logic end_fits;
  logic [3:0] end_words;
  logic [KSC_COUNT_W-1:0] end_raw_count;
  logic [KSC_WORD_W-1:0] end_payload;
  logic [KSC_ROUND_W-1:0] round;
  logic round_valid;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_ROUND_W-1:0] slot_round;
  logic [KSC_OPEN_ROUNDS-1:0][KSC_CYCLE_W-1:0] due;
  logic [KSC_OPEN_ROUNDS-1:0] slot_valid;
  logic [KSC_CYCLE_W-1:0] cycle;
  logic [15:0] retry_budget;
  logic nak_ready;

  ksc_formal_window #(
      .CHECK_EXPECTED(CHECK_EXPECTED),
      .TX_RULES      (CHECK_EXPECTED)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_i         (init),
      .track_seq_i    (track_seq),
      .enable_i       (enable),
      .restart_i      (restart),
      .end_valid_i    (end_valid),
      .end_header_i   (end_header),
      .end_crc_ok_i   (end_crc_ok),
      .assign_i       (assign_number),
      .send_i         (send_number),
      .end_search_i   (end_search),
      .end_fits_i     (end_fits),
      .end_words_i    (end_words),
      .end_raw_count_i(end_raw_count),
      .end_payload_i  (end_payload),
      .round_i        (round),
      .round_index_i  (round),
      .round_valid_i  (round_valid),
      .slot_round_i   (slot_round),
      .slot_filled_i  ('1),
      .due_i          (due),
      .slot_valid_i   (slot_valid),
      .cycle_i        (cycle),
      .retry_budget_i (retry_budget),
      .nak_ready_i    (nak_ready)
  );

  // Open rounds without a ROUND write: the index equals the number
  always_comb begin
    for (int k = 0; k < KSC_OPEN_ROUNDS; k++) begin
      slot_round[KSC_ROUND_SLOT_W'(round-KSC_ROUND_W'(k))] = round - KSC_ROUND_W'(k);
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Numbers mostly just ahead of E, sometimes a little behind it, and now
  // and then anywhere; the tracked number is picked often. With the
  // transmitter's rules the numbers gather below its newest one instead, and
  // the harness fails the CRC-32 of any good segment it could not have sent.
  function automatic logic [KSC_SEQ_W-1:0] pick_seq(logic [KSC_SEQ_W-1:0] expected);
    int unsigned roll;
    roll = $urandom_range(99);
    if (CHECK_EXPECTED && (roll >= 15) && (roll < 80)) begin
      return u_harness.newest_q - KSC_SEQ_W'($urandom_range(roll < 60 ? 3 : 70));
    end
    if (roll < 15) begin
      return track_seq;
    end else if (roll < 55) begin
      return expected + KSC_SEQ_W'($urandom_range(3));
    end else if (roll < 90) begin
      return expected - KSC_SEQ_W'($urandom_range(1, 12));
    end else begin
      return KSC_SEQ_W'($urandom);
    end
  endfunction

  task automatic drive_end();
    ksc_seg_header_t header;
    logic fits;
    header = '0;
    header.kind = chance(90) ? SEG_DATA : ksc_seg_kind_e'($urandom_range(3));
    header.coding = 3'($urandom);
    header.replay = chance(40);
    header.round = round[KSC_ROUND_TAG_W-1:0] - 4'($urandom_range(chance(95) ? 2 : 15));
    header.seq = pick_seq(u_harness.expected);
    if (CHECK_EXPECTED && (header.kind == SEG_CONTROL) && chance(50)) begin
      header.seq = u_harness.newest_q + 1'b1;
    end
    header.length = KSC_LEN_W'($urandom_range(KSC_MAX_PAYLOAD));
    end_valid  <= 1'b1;
    end_header <= header;
    end_crc_ok <= chance(80);
    end_search <= chance(5);
    fits = chance(97);
    end_fits <= fits;
    end_words <= fits ? 4'($urandom_range(10)) : '0;
    end_raw_count <= KSC_COUNT_W'($urandom);
    end_payload <= {$urandom, $urandom};
  endtask

  int unsigned replays_delivered;
  int unsigned replays_moved;
  int unsigned gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replays_delivered <= 0;
      replays_moved <= 0;
    end else begin
      if (u_harness.track_delivered && end_header.replay) begin
        replays_delivered <= replays_delivered + 1;
      end
      if (u_harness.replay_seen_q && u_harness.moved) begin
        replays_moved <= replays_moved + 1;
      end
    end
  end

  initial begin
    int unsigned errors;
    tb_ksc_common_pkg::tb_seed_process(0);
    errors = 0;
    rst_n = 1'b0;
    init = 1'b1;
    track_seq = KSC_SEQ_W'($urandom);
    enable = 1'b1;
    restart = 1'b0;
    end_valid = 1'b0;
    end_header = '0;
    end_crc_ok = 1'b0;
    assign_number = 1'b0;
    send_number = 1'b0;
    end_search = 1'b0;
    end_fits = 1'b1;
    end_words = '0;
    end_raw_count = '0;
    end_payload = '0;
    round = 16'd20;
    round_valid = 1'b1;
    due = '0;
    slot_valid = '1;
    cycle = '0;
    retry_budget = 16'd40;
    nak_ready = 1'b1;
    gap = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      cycle <= cycle + 1'b1;
      nak_ready <= chance(70);
      assign_number <= chance(20);
      send_number <= chance(25);
      restart <= chance(1) && chance(10);
      enable <= !(chance(1) && chance(20)) && (enable || chance(5));
      if (chance(1)) begin
        round <= round + 1'b1;
      end
      for (int s = 0; s < KSC_OPEN_ROUNDS; s++) begin
        due[s] <= cycle + KSC_CYCLE_W'($urandom_range(200));
      end
      if (gap >= EndGap - 1 && chance(60)) begin
        drive_end();
        gap = 0;
      end else begin
        end_valid <= 1'b0;
        gap++;
      end
      @(posedge clk);
    end
    $display("good replays of number %0d delivered: %0d", track_seq, replays_delivered);
    if (replays_delivered < MinReplays) begin
      $error("too few replays of the tracked number to cover the property");
      errors++;
    end
    if (CHECK_EXPECTED) begin
      $display("good replays that moved E: %0d", replays_moved);
      if (replays_moved < MinReplays) begin
        $error("too few replays moved E to cover the property");
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
