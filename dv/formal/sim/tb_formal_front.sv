// Random one-word segments through the front-end harness, with the PAIR
// engine, the reference store and the bitmap cells in place
`timescale 1ns / 1ps

module tb_formal_front;

  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;

  parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1;
  parameter int unsigned CYCLES = 40000;
  parameter int unsigned PERIOD = KSC_PERIOD_MIN;
  // One strobe in four lands a round counter write that moves the number on
  parameter bit ROUND_WRITES = 1'b0;

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;

  logic clk;
  logic rst_n;
  logic init;
  logic seg_valid;
  ksc_rx_payload_t seg;
  ksc_link_map_t map_old;
  ksc_link_map_t map_new;
  ksc_rx_version_t version;
  logic [KSC_ROUND_W-1:0] round;
  logic strobe;
  logic clear;
  logic reserve_ok;

  ksc_formal_front #(
      .DIST_CODE (DIST_CODE),
      .MAX_CYCLES((DIST_CODE == 4'd1) ? 4 : 7),
      .FIT       (1'b1)
  ) u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_i           (init),
      .seg_valid_i      (seg_valid),
      .seg_i            (seg),
      .map_old_i        (map_old),
      .map_new_i        (map_new),
      .version_i        (version),
      .round_i          (round),
      .strobe_i         (strobe),
      .reference_clear_i(clear),
      .reserve_ok_i     (reserve_ok)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned segments;
  int unsigned records;
  int unsigned contexts;
  int unsigned until_strobe;

  always @(posedge clk) begin
    if (rst_n && seg_valid && u_harness.seg_ready && seg.last) begin
      segments <= segments + 1;
    end
    if (rst_n && u_harness.context_valid) begin
      contexts <= contexts + 1;
    end
    if (rst_n) begin
      records <= records + $countones(u_harness.record_valid);
    end
  end

  // A legal one-word segment of our distance
  function automatic ksc_rx_payload_t random_segment(input logic [KSC_ROUND_W-1:0] now);
    ksc_rx_payload_t word;
    word = '0;
    word.first = 1'b1;
    word.last = 1'b1;
    word.desc.distance = DIST_CODE;
    word.desc.patch = KSC_PATCH_W'($urandom_range(15));
    // The segment checker passes the current round and the three before
    word.desc.round = now - KSC_ROUND_W'($urandom_range(3));
    word.desc.round_index = word.desc.round;
    word.desc.seq = KSC_SEQ_W'($urandom);
    word.desc.status = ($urandom_range(5) == 0) ? ksc_release_rec_e'($urandom_range(3, 10)) :
        (($urandom_range(7) == 0) ? REC_DATA_RESET : REC_DATA);
    word.desc.coding = 3'($urandom_range(6));
    word.data = {$urandom, $urandom};
    if (word.desc.coding == CODING_RAW) begin
      word.bytes = 4'(RawBytes);
      word.data = word.data & ((64'd1 << Stabilizers) - 1);
      word.desc.raw_count = KSC_COUNT_W'($countones(word.data));
    end else begin
      word.bytes = 4'($urandom_range(RawBytes));
      if ($urandom_range(3) == 0) begin
        word.data = word.data & ~(64'd1 << $urandom_range(63));
      end
    end
    word.desc.length = KSC_LEN_W'(word.bytes);
    return word;
  endfunction

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    segments = 0;
    records = 0;
    contexts = 0;
    seg_valid = 1'b0;
    seg = '0;
    map_old = '0;
    map_new = '0;
    version = '0;
    version.old_valid = 1'b1;
    round = 16'd100;
    strobe = 1'b0;
    clear = 1'b0;
    until_strobe = $urandom_range(PERIOD - 1);
    reserve_ok = 1'b0;
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      map_old[p].enable = ($urandom_range(7) != 0);
      map_old[p].bitmap = ($urandom_range(5) == 0);
      map_old[p].port = KSC_PORT_W'($urandom);
      map_old[p].slot = KSC_SLOT_W'($urandom);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      // Hold the word until it is taken, then offer the next after a gap
      if (!seg_valid || u_harness.seg_ready) begin
        if ($urandom_range(3) != 0) begin
          seg_valid <= 1'b1;
          seg <= random_segment(round);
        end else begin
          seg_valid <= 1'b0;
        end
      end

      // The reference store drops a slot by the round number in the strobe's
      // cycle, so the number steps with the strobe as the timebase gives it.
      // Strobes closer than the shortest round period would let a segment of
      // round r write its slot after round r + 4 began, which no legal system
      // can do.
      strobe <= (until_strobe == 0);
      clear  <= 1'b0;
      if (until_strobe == 0) begin
        if (ROUND_WRITES && ($urandom_range(3) == 0)) begin
          clear <= 1'b1;
          round <= round + KSC_ROUND_W'($urandom_range(5, 1000));
        end else begin
          round <= round + 1'b1;
        end
        until_strobe = PERIOD - 1;
      end else begin
        until_strobe--;
      end

      @(negedge clk);
      reserve_ok = u_harness.u_recon.reserve_valid_o && ($urandom_range(7) != 0);
      @(posedge clk);
    end
    $display("%0d segments, %0d contexts, %0d records", segments, contexts, records);
    if (segments > 2000 && contexts > 1000 && records > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few segments, contexts or records)");
    end
    $finish;
  end

endmodule
