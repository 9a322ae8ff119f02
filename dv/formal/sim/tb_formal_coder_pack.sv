// Random slices and ready through the coder packer harness
`timescale 1ns / 1ps

module tb_formal_coder_pack;

  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;

  parameter int unsigned CYCLES = 40000;

  logic clk;
  logic rst_n;
  logic init;
  logic slice_valid;
  logic final_slice;
  logic [1:0] run_words;
  logic [KSC_CHUNK_LEN_W-1:0] length;
  logic [KSC_CHUNK_W-1:0] bits;
  ksc_tx_seg_desc_t desc;
  logic pad_ones;
  logic [9:0] position;
  logic word_ready;
  ksc_tx_seg_desc_t next_desc;

  ksc_formal_coder_pack u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_i       (init),
      .slice_valid_i(slice_valid),
      .final_i      (final_slice),
      .run_words_i  (run_words),
      .length_i     (length),
      .bits_i       (bits),
      .desc_i       (desc),
      .pad_ones_i   (pad_ones),
      .position_i   (position),
      .word_ready_i (word_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned words;
  int unsigned segments;
  int unsigned runs;

  always @(posedge clk) begin
    if (rst_n && u_harness.emit) begin
      words <= words + 1;
      if (u_harness.word.last) begin
        segments <= segments + 1;
      end
    end
    if (rst_n && u_harness.accept && u_harness.pend_q.run_words != '0) begin
      runs <= runs + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    words = 0;
    segments = 0;
    runs = 0;
    slice_valid = 1'b0;
    final_slice = 1'b0;
    run_words = '0;
    length = '0;
    bits = '0;
    desc = '0;
    pad_ones = 1'b0;
    position = '0;
    word_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      slice_valid <= ($urandom_range(3) != 0);
      final_slice <= ($urandom_range(3) == 0);
      run_words <= ($urandom_range(7) == 0) ? 2'($urandom_range(3)) : '0;
      length <= ($urandom_range(3) == 0) ? KSC_CHUNK_LEN_W'($urandom_range(128)) :
                                           KSC_CHUNK_LEN_W'($urandom_range(24));
      bits <= {$urandom(), $urandom(), $urandom(), $urandom()};
      // Short segments and early positions half of the time, so that the
      // tracked position often lands on a segment's last bits and padding
      next_desc = {$urandom(), $urandom(), $urandom()};
      if ($urandom_range(1) != 0) begin
        next_desc.length = KSC_LEN_W'($urandom_range(16));
      end
      desc <= next_desc;
      pad_ones <= $urandom_range(1);
      position <= ($urandom_range(1) != 0) ? 10'($urandom_range(127)) : 10'($urandom_range(1023));
      word_ready <= ($urandom_range(3) != 0);
      @(posedge clk);
    end
    $display("%0d words in %0d segments, %0d slices with run words", words, segments, runs);
    if (segments > 1000 && runs > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few segments or runs)");
    end
    $finish;
  end

endmodule
