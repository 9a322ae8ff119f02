// Random traffic through the reference store harness
`timescale 1ns / 1ps

module tb_formal_ref;

  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;

  parameter int unsigned CYCLES = 200000;

  localparam int unsigned Lanes = 4;
  localparam int unsigned BitmapBits = KSC_MAX_BEATS * KSC_WORD_W;

  logic clk;
  logic rst_n;
  logic init;
  logic strobe;
  logic [KSC_ROUND_W-1:0] round;
  logic clear;
  logic capture_start;
  logic [KSC_PATCH_W-1:0] capture_patch;
  logic [KSC_ROUND_W-1:0] capture_round;
  logic [KSC_DIST_W-1:0] capture_distance;
  logic [Lanes-1:0] index_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] index;
  logic capture_end;
  logic word_valid;
  logic word_first;
  logic word_last;
  logic [KSC_WORD_W-1:0] word;
  logic [KSC_PATCH_W-1:0] lookup_patch;
  logic [KSC_ROUND_SLOT_W-1:0] lookup_slot;
  logic read;
  logic [KSC_RECON_REF_ADDR_W-1:0] read_address_next;
  logic [KSC_ROUND_SLOT_W-1:0] track_slot;
  logic [KSC_PATCH_W-1:0] track_patch;
  logic [KSC_BEAT_W-1:0] track_word;

  ksc_formal_ref u_harness (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_i               (init),
      .strobe_i             (strobe),
      .round_i              (round),
      .clear_i              (clear),
      .capture_start_i      (capture_start),
      .capture_patch_i      (capture_patch),
      .capture_round_i      (capture_round),
      .capture_distance_i   (capture_distance),
      .capture_index_valid_i(index_valid),
      .capture_index_i      (index),
      .capture_end_i        (capture_end),
      .capture_word_valid_i (word_valid),
      .capture_word_first_i (word_first),
      .capture_word_last_i  (word_last),
      .capture_word_i       (word),
      .lookup_patch_i       (lookup_patch),
      .lookup_slot_i        (lookup_slot),
      .read_i               (read),
      .read_address_next_i  (read_address_next),
      .track_slot_i         (track_slot),
      .track_patch_i        (track_patch),
      .track_word_i         (track_word)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Figures of what was checked
  int unsigned reads_checked;
  int unsigned tags_valid;
  int unsigned tags_empty;
  int unsigned row_writes;
  int unsigned bypass_reads;
  int unsigned clears;
  int unsigned lost;
  logic [1:0] bypass_age;

  always @(posedge clk) begin
    if (rst_n) begin
      reads_checked <= reads_checked + int'(u_harness.expect_q);
      if (u_harness.lookup_tracked) begin
        if (u_harness.lookup_tag.valid) begin
          tags_valid <= tags_valid + 1;
        end else begin
          tags_empty <= tags_empty + 1;
        end
      end
      row_writes <= row_writes + int'(u_harness.row_written);
      lost <= lost + int'(u_harness.row_written && u_harness.head_lost);
      clears <= clears + int'(clear);
      // A read of the row two cycles after a bypassed lookup of it
      bypass_age <= {
        bypass_age[0],
        u_harness.lookup_bypass && u_harness.lookup_tracked &&
          u_harness.row_written && !u_harness.head_lost
      };
      bypass_reads <= bypass_reads + int'(bypass_age[1] && u_harness.read_tracked &&
          u_harness.shadow_q.valid);
    end
  end

  function automatic logic [KSC_PATCH_W-1:0] pick_patch();
    return ($urandom_range(1) == 0) ? track_patch : KSC_PATCH_W'($urandom_range(3));
  endfunction

  function automatic logic [KSC_WORD_W-1:0] sparse_word();
    logic [KSC_WORD_W-1:0] value;
    value = '0;
    unique case ($urandom_range(
        3
    ))
      0: value = '0;
      1: value[$urandom_range(KSC_WORD_W-1)] = 1'b1;
      2: value = {$urandom, $urandom} & {$urandom, $urandom};
      default: value = {$urandom, $urandom};
    endcase
    return value;
  endfunction

  int strobe_wait;
  int words_left;

  // Inputs change at the falling edge, from the harness's registered state
  initial begin
    rst_n = 1'b0;
    init = 1'b1;
    strobe = 1'b0;
    round = KSC_ROUND_W'($urandom);
    clear = 1'b0;
    capture_start = 1'b0;
    capture_patch = '0;
    capture_round = '0;
    capture_distance = '0;
    index_valid = '0;
    index = '0;
    capture_end = 1'b0;
    word_valid = 1'b0;
    word_first = 1'b0;
    word_last = 1'b0;
    word = '0;
    lookup_patch = '0;
    lookup_slot = '0;
    read = 1'b0;
    read_address_next = '0;
    track_slot = KSC_ROUND_SLOT_W'($urandom);
    track_patch = KSC_PATCH_W'($urandom);
    track_word = KSC_BEAT_W'($urandom_range(KSC_MAX_BEATS - 1));
    reads_checked = 0;
    tags_valid = 0;
    tags_empty = 0;
    row_writes = 0;
    bypass_reads = 0;
    clears = 0;
    lost = 0;
    bypass_age = '0;
    strobe_wait = 10;
    words_left = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init  = 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      automatic logic filling = u_harness.filling;
      automatic logic filling_words = u_harness.filling_words;
      automatic logic ending = 1'b0;
      automatic int   next_index;

      // Strobes, and now and then a counter write
      strobe = 1'b0;
      clear  = 1'b0;
      if (strobe_wait == 0) begin
        strobe = 1'b1;
        strobe_wait = $urandom_range(8, 60);
        if ($urandom_range(11) == 0) begin
          clear = 1'b1;
          round = KSC_ROUND_W'($urandom);
        end else begin
          round = round + 1'b1;
        end
      end else begin
        strobe_wait--;
      end

      // Indices and the end of the index capture that is filling
      capture_start = 1'b0;
      index_valid = '0;
      index = '0;
      capture_end = 1'b0;
      word_valid = 1'b0;
      word_first = 1'b0;
      word_last = 1'b0;
      word = '0;
      if (filling && !filling_words && ($urandom_range(3) != 0)) begin
        next_index = u_harness.entry_q[u_harness.fill_q].any_index ?
            int'(u_harness.entry_q[u_harness.fill_q].last_index) + 1 : 0;
        for (int lane = 0; lane < Lanes; lane++) begin
          next_index += ($urandom_range(3) == 0) ? $urandom_range(80) : $urandom_range(4);
          if ((next_index < BitmapBits) && ($urandom_range(2) != 0)) begin
            index_valid[lane] = 1'b1;
            index[lane] = KSC_STAB_W'(next_index);
            next_index++;
          end else begin
            break;
          end
        end
        ending = ($urandom_range(5) == 0) || (next_index >= BitmapBits - 8);
        capture_end = ending;
      end

      // The next word of a bitmap capture
      if (filling_words && ($urandom_range(3) != 0)) begin
        word_valid = 1'b1;
        word = sparse_word();
        words_left--;
        word_last = words_left == 0;
      end

      // A new capture, of the current round or one of the three before it
      if (!word_valid && u_harness.capture_ready && ($urandom_range(2) == 0)) begin
        capture_patch = pick_patch();
        capture_round = round - KSC_ROUND_W'($urandom_range(3));
        capture_distance = KSC_DIST_W'($urandom_range(1, 12));
        if ((!filling || ending) && ($urandom_range(1) == 0)) begin
          capture_start = 1'b1;
        end else if (!filling && (index_valid == '0)) begin
          word_valid = 1'b1;
          word_first = 1'b1;
          word = sparse_word();
          words_left = $urandom_range(KSC_MAX_BEATS - 1);
          word_last = words_left == 0;
        end
      end

      // Lookups and reads, mostly of the tracked row
      if ($urandom_range(1) == 0) begin
        lookup_slot  = track_slot;
        lookup_patch = track_patch;
      end else begin
        lookup_slot  = KSC_ROUND_SLOT_W'($urandom);
        lookup_patch = pick_patch();
      end
      unique case ($urandom_range(
          3
      ))
        0, 1: read_address_next = u_harness.track_address;
        2:
        read_address_next = ksc_recon_ref_address(track_slot, track_patch,
                                                  KSC_BEAT_W'($urandom_range(KSC_MAX_BEATS - 1)));
        default: read_address_next = KSC_RECON_REF_ADDR_W'($urandom_range(KSC_REF_WORDS - 1));
      endcase
      read = ($urandom_range(3) != 0) &&
          ((u_harness.read_address_q != u_harness.track_address) || u_harness.read_allowed);

      @(negedge clk);
    end
    $display("%0d tracked reads checked, %0d lookups with a reference and %0d without",
             reads_checked, tags_valid, tags_empty);
    $display("%0d writes of the tracked row (%0d cancelled), %0d counter writes", row_writes, lost,
             clears);
    $display("%0d reads two cycles after a bypass", bypass_reads);
    if ((reads_checked > 1000) && (tags_valid > 1000) && (tags_empty > 1000) && (lost > 0) &&
        (bypass_reads > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (too few checks of some kind)");
    end
    $finish;
  end

endmodule
