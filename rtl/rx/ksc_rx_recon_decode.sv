// Defect decoder of one DATA segment: turns RAW, SPARSE or RICE k payload
// words into ascending stabilizer indices, up to two per cycle. RAW scans the
// set bits of each word. SPARSE and RICE cut two codes a cycle from a 128-bit
// bit buffer, topped up by one word at 64 bits or fewer, and turn them into
// indices a cycle later. After a stop rule fires, the rest is drained.
`include "ksc_assert.svh"

module ksc_rx_recon_decode
  import ksc_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic [           2:0]                 coding_i,
    input  logic [KSC_DIST_W-1:0]                 code_i,
    input  logic                                  word_valid_i,
    output logic                                  word_ready_o,
    input  logic [KSC_WORD_W-1:0]                 word_i,
    input  logic [           3:0]                 word_bytes_i,
    input  logic                                  word_last_i,
    output logic [           1:0]                 index_valid_o,
    output logic [           1:0][KSC_STAB_W-1:0] index_o,
    output logic                                  done_o
);

  localparam int unsigned BufW = 2 * KSC_WORD_W;
  localparam int unsigned BitsW = $clog2(BufW + 1);
  localparam int unsigned ShiftW = $clog2(KSC_WORD_W);
  localparam int unsigned RunW = KSC_STAB_W;

  // Lowest set bit of a word
  function automatic logic [ShiftW-1:0] lowest_set(input logic [KSC_WORD_W-1:0] value);
    logic [ShiftW-1:0] result;
    result = '0;
    for (int b = KSC_WORD_W - 1; b >= 0; b--) begin
      if (value[b]) begin
        result = ShiftW'(b);
      end
    end
    return result;
  endfunction

  // At most two set bits, by a tree of counts that stop at three
  function automatic logic at_most_two(input logic [KSC_WORD_W-1:0] value);
    logic [KSC_WORD_W-1:0][1:0] count;
    logic [2:0] sum;
    for (int b = 0; b < KSC_WORD_W; b++) begin
      count[b] = {1'b0, value[b]};
    end
    for (int width = KSC_WORD_W; width > 1; width = width / 2) begin
      for (int b = 0; b < width / 2; b++) begin
        sum = 3'(count[2*b]) + 3'(count[2*b+1]);
        count[b] = (sum > 3'd3) ? 2'd3 : sum[1:0];
      end
    end
    return count[0] <= 2'd2;
  endfunction

  function automatic logic [KSC_WORD_W-1:0] byte_mask(input logic [3:0] bytes);
    logic [KSC_WORD_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) < bytes) begin
        mask[8*b+:8] = 8'hFF;
      end
    end
    return mask;
  endfunction

  // Segment context
  logic raw_q;
  logic sparse_q;
  logic [3:0] rice_k_q;
  logic [3:0] width_q;
  logic [KSC_STAB_W-1:0] stabilizers_q;
  logic busy_q;
  logic all_in_q;
  logic stopped_q;
  logic first_q;
  logic [KSC_STAB_W-1:0] prev_q;

  logic take_word;
  logic [KSC_WORD_W-1:0] word_masked;

  assign word_masked = word_i & byte_mask(word_bytes_i);

  // ---------------------------------------------------------------------------
  // RAW: two lowest set bits per cycle
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0] raw_bits_q;
  logic raw_loaded_q;
  // Whether raw_left is empty, kept in a register so that the word ready
  // does not wait for the two lowest bits to be cleared
  logic raw_few_q;
  logic [KSC_STAB_W-1:0] raw_base_q;
  logic [ShiftW-1:0] raw_first_bit;
  logic [ShiftW-1:0] raw_second_bit;
  logic [KSC_WORD_W-1:0] raw_after_one;
  logic [KSC_WORD_W-1:0] raw_after_two;
  logic [KSC_WORD_W-1:0] raw_left;
  logic [1:0] raw_valid;

  assign raw_first_bit = lowest_set(raw_bits_q);
  assign raw_after_one = raw_bits_q & (raw_bits_q - 1'b1);
  assign raw_second_bit = lowest_set(raw_after_one);
  assign raw_after_two = raw_after_one & (raw_after_one - 1'b1);
  assign raw_valid[0] = raw_loaded_q && (raw_bits_q != '0);
  assign raw_valid[1] = raw_loaded_q && (raw_after_one != '0);
  assign raw_left = raw_loaded_q ? raw_after_two : '0;

  // ---------------------------------------------------------------------------
  // SPARSE and RICE, first stage: bit buffer
  // ---------------------------------------------------------------------------

  // This stage only splits the stream into codes and never looks at their
  // values, so its loop through the buffer stays short. The second stage turns
  // the codes into indices, and a code it rejects stops the segment there.

  logic [BufW-1:0] buffer_q;
  logic [BitsW-1:0] bits_q;
  logic [KSC_WORD_W-1:0] window;
  logic [KSC_WORD_W-1:0] avail_mask;
  logic scan;

  assign window = buffer_q[KSC_WORD_W-1:0];
  assign scan   = busy_q && !raw_q && !stopped_q;

  always_comb begin
    for (int b = 0; b < KSC_WORD_W; b++) begin
      avail_mask[b] = (bits_q > BitsW'(b));
    end
  end

  // SPARSE fields
  logic [KSC_STAB_W-1:0] field_mask;
  logic [1:0][KSC_STAB_W-1:0] sparse_field;
  logic [1:0] sparse_codes;
  logic sparse_end;
  logic [BitsW-1:0] sparse_used;

  assign field_mask = KSC_STAB_W'((11'd1 << width_q) - 11'd1);
  assign sparse_field[0] = KSC_STAB_W'(window) & field_mask;
  assign sparse_field[1] = KSC_STAB_W'(window >> width_q) & field_mask;
  assign sparse_codes[0] = (bits_q >= BitsW'(width_q));
  assign sparse_codes[1] = (bits_q >= BitsW'({width_q, 1'b0}));
  assign sparse_end = !sparse_codes[0] && all_in_q;
  assign sparse_used = sparse_codes[1] ? BitsW'({width_q, 1'b0}) :
      (sparse_codes[0] ? BitsW'(width_q) : '0);

  // RICE codes: ones, a zero, then k low bits. The first zero at or above
  // every bit of the window is found in one scan, with whether a code ending
  // there fits, so the second code's zero is a lookup at z1 + k + 1 rather
  // than a second search behind the first.
  typedef struct packed {
    logic              found;
    logic              fits;
    logic              avail;
    logic [ShiftW-1:0] at;
  } zero_t;

  logic [KSC_WORD_W-1:0] rice_low;
  logic [KSC_WORD_W-1:0] code_fits;
  zero_t [KSC_WORD_W-1:0] next_zero;
  zero_t [KSC_WORD_W-1:0] after_first;
  zero_t zero_one;
  zero_t zero_two;
  logic [ShiftW:0] ones_one;
  logic [ShiftW:0] ones_two;
  logic [ShiftW:0] zero_two_at;
  logic [ShiftW+1:0] length_one;
  logic [ShiftW+1:0] length_both;
  logic [1:0][KSC_STAB_W-1:0] rice_field;
  logic run_to_end;
  logic [1:0] rice_codes;
  logic rice_run;
  logic rice_end;
  logic [BitsW-1:0] rice_used;

  assign rice_low = (KSC_WORD_W'(1) << rice_k_q) - 1'b1;

  // A code whose zero is at b ends at b + k, which must lie in the window and
  // under the bit count. Both depend on registers only.
  always_comb begin
    for (int b = 0; b < KSC_WORD_W; b++) begin
      code_fits[b] = (b + int'(rice_k_q) < KSC_WORD_W) && (bits_q > BitsW'(b + int'(rice_k_q)));
    end
  end

  // First zero at or above each bit, in log depth
  always_comb begin
    for (int b = 0; b < KSC_WORD_W; b++) begin
      next_zero[b].found = !window[b];
      next_zero[b].fits = code_fits[b];
      next_zero[b].avail = avail_mask[b];
      next_zero[b].at = ShiftW'(b);
    end
    for (int s = 1; s < KSC_WORD_W; s = s * 2) begin
      for (int b = 0; b + s < KSC_WORD_W; b++) begin
        if (!next_zero[b].found) begin
          next_zero[b] = next_zero[b+s];
        end
      end
    end
  end

  // The second code starts k + 1 bits above the first code's zero
  always_comb begin
    for (int b = 0; b < KSC_WORD_W; b++) begin
      after_first[b] = '0;
      if (b + int'(rice_k_q) + 1 < KSC_WORD_W) begin
        after_first[b] = next_zero[b+int'(rice_k_q)+1];
      end
    end
  end

  assign zero_one = next_zero[0];
  assign zero_two = zero_one.found ? after_first[zero_one.at] : '0;

  assign ones_one = zero_one.found ? (ShiftW + 1)'(zero_one.at) : (ShiftW + 1)'(KSC_WORD_W);
  assign zero_two_at = zero_two.found ? (ShiftW + 1)'(zero_two.at) : '0;
  assign length_one = (ShiftW + 2)'(ones_one) + (ShiftW + 2)'(rice_k_q) + 1'b1;
  assign length_both = (ShiftW + 2)'(zero_two_at) + (ShiftW + 2)'(rice_k_q) + 1'b1;
  assign ones_two = (ShiftW + 1)'(zero_two_at - length_one);
  assign rice_field[0] = KSC_STAB_W'(window >> (ones_one + 1'b1)) & KSC_STAB_W'(rice_low);
  assign rice_field[1] = KSC_STAB_W'(window >> (zero_two_at + 1'b1)) & KSC_STAB_W'(rice_low);

  // A code fits when its last bit lies under the bit count
  assign run_to_end = !(zero_one.found && zero_one.avail);
  assign rice_codes[0] = zero_one.found && zero_one.fits;
  assign rice_codes[1] = rice_codes[0] && zero_two.found && zero_two.fits;

  always_comb begin
    rice_run = 1'b0;
    rice_end = 1'b0;
    if (run_to_end) begin
      // A run that reaches the end of the data ends the stream
      if (all_in_q) begin
        rice_end = 1'b1;
      end else if (bits_q != '0) begin
        rice_run = 1'b1;
      end
    end else if (!rice_codes[0]) begin
      if (all_in_q) begin
        rice_end = 1'b1;
      end else if (ones_one != '0) begin
        rice_run = 1'b1;
      end
    end
  end

  always_comb begin
    if (rice_codes[1]) begin
      rice_used = BitsW'(length_both);
    end else if (rice_codes[0]) begin
      rice_used = BitsW'(length_one);
    end else if (rice_run) begin
      rice_used = BitsW'(ones_one);
    end else begin
      rice_used = '0;
    end
  end

  logic [BitsW-1:0] used;
  logic buffer_take;
  logic [BufW-1:0] buffer_filled;

  assign used = sparse_q ? sparse_used : rice_used;

  // Same as take_word while scanning, but kept off the RAW ready logic
  assign buffer_take = word_valid_i && !all_in_q && (bits_q <= BitsW'(KSC_WORD_W));
  assign buffer_filled = buffer_take ? buffer_q | (BufW'(word_masked) << bits_q) : buffer_q;

  // Codes handed to the second stage
  logic [1:0] token_codes_q;
  logic token_run_q;
  logic token_end_q;
  logic [1:0][ShiftW:0] token_ones_q;
  logic [1:0][KSC_STAB_W-1:0] token_field_q;

  // ---------------------------------------------------------------------------
  // SPARSE and RICE, second stage: indices
  // ---------------------------------------------------------------------------

  logic [RunW-1:0] run_q;
  logic [RunW-1:0] gap_one;
  logic [RunW-1:0] gap_two;
  logic [KSC_STAB_W:0] rice_index_one;
  logic [KSC_STAB_W:0] rice_index_two;
  logic [1:0] accept;
  logic [1:0] index_valid;
  logic [1:0][KSC_STAB_W-1:0] index;
  logic stop;

  assign gap_one = (KSC_STAB_W'(run_q + RunW'(token_ones_q[0])) << rice_k_q) | token_field_q[0];
  assign gap_two = (KSC_STAB_W'(token_ones_q[1]) << rice_k_q) | token_field_q[1];
  assign rice_index_one = first_q ? (KSC_STAB_W + 1)'(gap_one) :
      (KSC_STAB_W + 1)'(prev_q) + (KSC_STAB_W + 1)'(gap_one) + 1'b1;
  assign rice_index_two = rice_index_one + (KSC_STAB_W + 1)'(gap_two) + 1'b1;

  always_comb begin
    if (sparse_q) begin
      index[0]  = token_field_q[0];
      index[1]  = token_field_q[1];
      accept[0] = (first_q || token_field_q[0] > prev_q) && token_field_q[0] < stabilizers_q;
      accept[1] = token_field_q[1] > token_field_q[0] && token_field_q[1] < stabilizers_q;
    end else begin
      index[0]  = rice_index_one[KSC_STAB_W-1:0];
      index[1]  = rice_index_two[KSC_STAB_W-1:0];
      accept[0] = rice_index_one < (KSC_STAB_W + 1)'(stabilizers_q);
      accept[1] = rice_index_two < (KSC_STAB_W + 1)'(stabilizers_q);
    end
  end

  // The first rejected code stops the segment
  always_comb begin
    index_valid = '0;
    stop = 1'b0;
    if (busy_q && !raw_q && !stopped_q) begin
      if (token_end_q) begin
        stop = 1'b1;
      end else if (token_codes_q[0]) begin
        if (!accept[0]) begin
          stop = 1'b1;
        end else begin
          index_valid[0] = 1'b1;
          if (token_codes_q[1]) begin
            index_valid[1] = accept[1];
            stop = !accept[1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state
  // ---------------------------------------------------------------------------

  always_comb begin
    index_valid_o = '0;
    index_o = '0;
    if (busy_q && raw_q) begin
      index_valid_o = raw_valid;
      index_o[0] = raw_base_q + KSC_STAB_W'(raw_first_bit);
      index_o[1] = raw_base_q + KSC_STAB_W'(raw_second_bit);
    end else begin
      index_valid_o = index_valid;
      index_o = index;
    end
  end

  always_comb begin
    if (!busy_q || all_in_q) begin
      word_ready_o = 1'b0;
    end else if (raw_q) begin
      word_ready_o = raw_few_q;
    end else begin
      word_ready_o = stopped_q || (bits_q <= BitsW'(KSC_WORD_W));
    end
  end

  assign take_word = word_valid_i && word_ready_o;

  // Done once every word is in and nothing is left to read
  always_comb begin
    done_o = 1'b0;
    if (busy_q && all_in_q) begin
      if (raw_q) begin
        done_o = raw_few_q;
      end else begin
        done_o = stopped_q || stop;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= 1'b0;
      sparse_q <= 1'b0;
      rice_k_q <= '0;
      width_q <= '0;
      stabilizers_q <= '0;
      busy_q <= 1'b0;
      all_in_q <= 1'b0;
      stopped_q <= 1'b0;
      first_q <= 1'b1;
      prev_q <= '0;
      raw_bits_q <= '0;
      raw_loaded_q <= 1'b0;
      raw_few_q <= 1'b1;
      raw_base_q <= '0;
      buffer_q <= '0;
      bits_q <= '0;
      token_codes_q <= '0;
      token_run_q <= 1'b0;
      token_end_q <= 1'b0;
      token_ones_q <= '0;
      token_field_q <= '0;
      run_q <= '0;
    end else if (start_i) begin
      raw_q <= (coding_i == CODING_RAW);
      sparse_q <= (coding_i == CODING_SPARSE);
      rice_k_q <= {1'b0, coding_i};
      width_q <= ksc_index_width(code_i);
      stabilizers_q <= ksc_stabilizers(code_i);
      busy_q <= 1'b1;
      all_in_q <= 1'b0;
      stopped_q <= 1'b0;
      first_q <= 1'b1;
      prev_q <= '0;
      raw_bits_q <= '0;
      raw_loaded_q <= 1'b0;
      raw_few_q <= 1'b1;
      raw_base_q <= '0;
      buffer_q <= '0;
      bits_q <= '0;
      token_codes_q <= '0;
      token_run_q <= 1'b0;
      token_end_q <= 1'b0;
      token_ones_q <= '0;
      token_field_q <= '0;
      run_q <= '0;
    end else if (busy_q) begin
      if (done_o) begin
        busy_q <= 1'b0;
      end
      if (take_word && word_last_i) begin
        all_in_q <= 1'b1;
      end

      if (raw_q) begin
        if (take_word) begin
          raw_bits_q   <= word_masked;
          raw_loaded_q <= 1'b1;
          raw_few_q    <= at_most_two(word_masked);
          if (raw_loaded_q) begin
            raw_base_q <= raw_base_q + KSC_STAB_W'(KSC_WORD_W);
          end
        end else begin
          raw_bits_q <= raw_left;
          raw_few_q  <= at_most_two(raw_left);
        end
      end else begin
        if (stop) begin
          stopped_q <= 1'b1;
        end

        // First stage
        token_codes_q <= '0;
        token_run_q   <= 1'b0;
        token_end_q   <= 1'b0;
        if (scan) begin
          buffer_q <= buffer_filled >> used;
          bits_q   <= bits_q - used + (buffer_take ? BitsW'({word_bytes_i, 3'b000}) : '0);
          if (sparse_q) begin
            token_codes_q <= sparse_codes;
            token_end_q   <= sparse_end;
            token_field_q <= sparse_field;
          end else begin
            token_codes_q <= rice_codes;
            token_run_q   <= rice_run;
            token_end_q   <= rice_end;
            token_ones_q  <= {ones_two, ones_one};
            token_field_q <= rice_field;
          end
        end

        // Second stage
        if (!stopped_q) begin
          if (index_valid[1]) begin
            prev_q  <= index[1];
            first_q <= 1'b0;
          end else if (index_valid[0]) begin
            prev_q  <= index[0];
            first_q <= 1'b0;
          end
          if (token_run_q) begin
            run_q <= run_q + RunW'(token_ones_q[0]);
          end else if (index_valid[0]) begin
            run_q <= '0;
          end
        end
      end
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {start_i, word_valid_i})
  `KSC_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `KSC_ASSERT(BufferFits, busy_q |-> (int'(bits_q) <= BufW))
  `KSC_ASSERT(WordFitsBuffer, (take_word && scan) |-> (int'(bits_q) <= KSC_WORD_W))
  `KSC_ASSERT(TakeWhileScanning, scan |-> (buffer_take == take_word))
  `KSC_ASSERT(UsedWithinBuffer, scan |-> (used <= bits_q))
  `KSC_ASSERT(OneKindOfToken, $onehot0({token_codes_q[0], token_run_q, token_end_q}))
  `KSC_ASSERT(SecondCodeNeedsFirst, token_codes_q[1] |-> token_codes_q[0])
  `KSC_ASSERT(IndicesAscend, index_valid_o[1] |-> (index_o[1] > index_o[0]))
  `KSC_ASSERT(SecondNeedsFirst, index_valid_o[1] |-> index_valid_o[0])
  `KSC_ASSERT(RawFewMatches, raw_few_q == (raw_left == '0))
  `KSC_ASSERT(WordBytesInRange, take_word |-> (word_bytes_i <= 4'd8))

endmodule
