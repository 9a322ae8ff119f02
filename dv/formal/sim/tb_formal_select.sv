// Random round totals through the choice stage harness: the totals that
// the proof cuts free are forced to random values in every cycle
`timescale 1ns / 1ps

module tb_formal_select;

  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;

  parameter int unsigned CYCLES = 40000;
  parameter bit PAIR_FREE = 1'b0;

  logic clk;
  logic rst_n;
  logic init;
  logic [KSC_MAX_PATCHES-1:0] pair_allowed;

  ksc_formal_select #(
      .PAIR_FREE(PAIR_FREE)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_i        (init),
      .pair_allowed_i(pair_allowed)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Bit counts near the RAW bytes, so that ties and the RAW fall-back come
  // often, and now and then far from them
  function automatic logic [KSC_SIZE_BITS_W-1:0] pick_bits(input int unsigned raw_bytes);
    int unsigned bytes;
    bytes = ($urandom_range(7) == 0) ? $urandom_range(1023) : $urandom_range(raw_bytes + 2);
    return KSC_SIZE_BITS_W'((8 * bytes) - $urandom_range((bytes == 0) ? 0 : 7));
  endfunction

  // PAIR sizes: a short mask, and N(r) empty a quarter of the time
  function automatic logic [KSC_SIZE_BITS_W-1:0] pick_new_bits(input int unsigned raw_bytes,
                                                               input bit empty);
    return empty ? '0 : pick_bits(raw_bytes);
  endfunction

  int unsigned rounds;
  int unsigned codings[8];
  int unsigned pair_none;
  int unsigned pair_always;

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    rounds = 0;
    pair_none = 0;
    pair_always = 0;
    pair_allowed = '0;
    foreach (codings[i]) codings[i] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      automatic logic [KSC_DIST_W-1:0] distance = KSC_DIST_W'($urandom_range(1, 12));
      automatic int unsigned raw_bytes = int'(ksc_raw_bytes(distance));
      force u_harness.u_size.total_valid_q = ($urandom_range(2) != 0);
      force u_harness.u_size.total_round_q.distance = distance;
      force u_harness.u_size.total_round_q.words = ksc_beats(distance);
      force u_harness.u_size.total_round_q.comp_mode = ksc_comp_mode_e'($urandom_range(3));
      force u_harness.u_size.total_round_q.status =
          ($urandom_range(7) == 0) ? ksc_round_status_e'($urandom_range(3)) : ROUND_OK;
      force u_harness.u_size.total_sparse_q = pick_bits(raw_bytes);
      force u_harness.u_size.total_rice_q[0] = pick_bits(raw_bytes);
      force u_harness.u_size.total_rice_q[1] = pick_bits(raw_bytes);
      force u_harness.u_size.total_rice_q[2] = pick_bits(raw_bytes);
      force u_harness.u_size.total_rice_q[3] = pick_bits(raw_bytes);
      force u_harness.u_size.total_rice_q[4] = pick_bits(raw_bytes);
      if (PAIR_FREE) begin
        automatic bit empty = ($urandom_range(3) == 0);
        force u_harness.u_size.total_round_q.patch = KSC_PATCH_W'($urandom);
        force u_harness.u_size.total_round_q.prev_data = ($urandom_range(7) != 0);
        force u_harness.u_size.total_round_q.reset = ($urandom_range(7) == 0);
        force u_harness.u_size.total_round_q.pair_mode = ksc_pair_mode_e'($urandom_range(3));
        force u_harness.u_size.total_mask_q = KSC_MASK_LEN_W'($urandom_range(4 * raw_bytes));
        force u_harness.u_size.total_new_sparse_q = pick_new_bits(raw_bytes, empty);
        force u_harness.u_size.total_new_rice_q[0] = pick_new_bits(raw_bytes, empty);
        force u_harness.u_size.total_new_rice_q[1] = pick_new_bits(raw_bytes, empty);
        force u_harness.u_size.total_new_rice_q[2] = pick_new_bits(raw_bytes, empty);
        force u_harness.u_size.total_new_rice_q[3] = pick_new_bits(raw_bytes, empty);
        force u_harness.u_size.total_new_rice_q[4] = pick_new_bits(raw_bytes, empty);
        pair_allowed = KSC_MAX_PATCHES'($urandom);
      end
      @(posedge clk);
      if (u_harness.round_valid && u_harness.round.desc.kind == SEG_DATA) begin
        rounds++;
        codings[u_harness.round.desc.coding]++;
        if (u_harness.round.pair && u_harness.round.inner == INNER_NONE) pair_none++;
        if (u_harness.round.pair && u_harness.pair_mode_q == PAIR_ALWAYS) pair_always++;
      end
    end
    $display("%0d data rounds; RAW %0d, SPARSE %0d, RICE2 to RICE6 %0d %0d %0d %0d %0d", rounds,
             codings[0], codings[1], codings[2], codings[3], codings[4], codings[5], codings[6]);
    $display("PAIR %0d, with inner NONE %0d, under ALWAYS %0d", codings[7], pair_none, pair_always);
    if (rounds > 10000 && codings[0] > 0 && codings[1] > 0 && codings[2] > 0 && codings[6] > 0 &&
        (!PAIR_FREE || (codings[7] > 1000 && pair_none > 100 && pair_always > 100)))
    begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few rounds or codings)");
    end
    $finish;
  end

endmodule
