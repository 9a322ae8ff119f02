// Defect decoder of one DATA segment: turns RAW, SPARSE or RICE k payload
// words into ascending stabilizer indices, up to two per cycle. RAW scans the
// set bits of each word. SPARSE and RICE read fields from a 128-bit bit
// buffer that is topped up by one payload word whenever it holds 64 bits or
// fewer. After a stop rule fires, the rest of the segment is drained.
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

  // Trailing ones of a word, 64 when all are set
  function automatic logic [ShiftW:0] trailing_ones(input logic [KSC_WORD_W-1:0] value);
    logic [ShiftW:0] result;
    result = (ShiftW + 1)'(KSC_WORD_W);
    for (int b = KSC_WORD_W - 1; b >= 0; b--) begin
      if (!value[b]) begin
        result = (ShiftW + 1)'(b);
      end
    end
    return result;
  endfunction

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
  // SPARSE and RICE: bit buffer
  // ---------------------------------------------------------------------------

  logic [BufW-1:0] buffer_q;
  logic [BitsW-1:0] bits_q;
  logic [RunW-1:0] run_q;
  logic [KSC_WORD_W-1:0] window;
  logic [ShiftW:0] avail;

  assign window = buffer_q[KSC_WORD_W-1:0];
  assign avail = (bits_q >= BitsW'(KSC_WORD_W)) ? (ShiftW + 1)'(KSC_WORD_W) : (ShiftW + 1)'(bits_q);

  // SPARSE fields
  logic [KSC_STAB_W-1:0] field_mask;
  logic [KSC_STAB_W-1:0] field_one;
  logic [KSC_STAB_W-1:0] field_two;
  logic sparse_one;
  logic sparse_two;
  logic sparse_stop;
  logic [BitsW-1:0] sparse_used;

  assign field_mask = KSC_STAB_W'((11'd1 << width_q) - 11'd1);
  assign field_one  = KSC_STAB_W'(window) & field_mask;
  assign field_two  = KSC_STAB_W'(window >> width_q) & field_mask;

  always_comb begin
    sparse_one  = 1'b0;
    sparse_two  = 1'b0;
    sparse_stop = 1'b0;
    if (bits_q >= BitsW'(width_q)) begin
      if ((first_q || field_one > prev_q) && field_one < stabilizers_q) begin
        sparse_one = 1'b1;
        if (bits_q >= BitsW'({width_q, 1'b0})) begin
          if (field_two > field_one && field_two < stabilizers_q) begin
            sparse_two = 1'b1;
          end else begin
            sparse_stop = 1'b1;
          end
        end
      end else begin
        sparse_stop = 1'b1;
      end
    end else if (all_in_q) begin
      sparse_stop = 1'b1;
    end
  end

  assign sparse_used = sparse_two ? BitsW'({width_q, 1'b0}) : (sparse_one ? BitsW'(width_q) : '0);

  // RICE codes: gap = ones << k | k low bits, after the zero
  logic [ShiftW:0] ones_one;
  logic [ShiftW+1:0] length_one;
  logic [KSC_WORD_W-1:0] window_two;
  logic [ShiftW+1:0] avail_two;
  logic [ShiftW:0] ones_two;
  logic [ShiftW+1:0] length_two;
  logic [RunW-1:0] gap_one;
  logic [RunW-1:0] gap_two;
  logic [KSC_STAB_W:0] rice_index_one;
  logic [KSC_STAB_W:0] rice_index_two;
  logic [KSC_STAB_W-1:0] rice_mask;
  logic rice_one;
  logic rice_two;
  logic rice_stop;
  logic rice_run;
  logic [BitsW-1:0] rice_used;

  assign rice_mask = KSC_STAB_W'((11'd1 << rice_k_q) - 11'd1);
  assign ones_one = trailing_ones(window);
  assign length_one = (ShiftW + 2)'(ones_one) + (ShiftW + 2)'(rice_k_q) + 1'b1;
  assign gap_one = (KSC_STAB_W'(run_q + RunW'(ones_one)) << rice_k_q) |
      (KSC_STAB_W'(window >> (ones_one + 1'b1)) & rice_mask);
  assign rice_index_one = first_q ? (KSC_STAB_W + 1)'(gap_one) :
      (KSC_STAB_W + 1)'(prev_q) + (KSC_STAB_W + 1)'(gap_one) + 1'b1;

  assign window_two = window >> length_one;
  assign avail_two = (ShiftW + 2)'(avail) - length_one;
  assign ones_two = trailing_ones(window_two);
  assign length_two = (ShiftW + 2)'(ones_two) + (ShiftW + 2)'(rice_k_q) + 1'b1;
  assign gap_two = (KSC_STAB_W'(ones_two) << rice_k_q) |
      (KSC_STAB_W'(window_two >> (ones_two + 1'b1)) & rice_mask);
  assign rice_index_two = rice_index_one + (KSC_STAB_W + 1)'(gap_two) + 1'b1;

  always_comb begin
    rice_one  = 1'b0;
    rice_two  = 1'b0;
    rice_stop = 1'b0;
    rice_run  = 1'b0;
    if (ones_one >= avail) begin
      // A run that reaches the end of the data ends the stream
      if (all_in_q) begin
        rice_stop = 1'b1;
      end else if (avail != '0) begin
        rice_run = 1'b1;
      end
    end else if (length_one <= (ShiftW + 2)'(avail)) begin
      if (rice_index_one < (KSC_STAB_W + 1)'(stabilizers_q)) begin
        rice_one = 1'b1;
        if (length_two <= avail_two && ones_two < (ShiftW + 1)'(KSC_WORD_W) &&
            rice_index_two < (KSC_STAB_W + 1)'(stabilizers_q)) begin
          rice_two = 1'b1;
        end
      end else begin
        rice_stop = 1'b1;
      end
    end else if (all_in_q) begin
      rice_stop = 1'b1;
    end else if (ones_one != '0) begin
      rice_run = 1'b1;
    end
  end

  always_comb begin
    if (rice_two) begin
      rice_used = BitsW'(length_one) + BitsW'(length_two);
    end else if (rice_one) begin
      rice_used = BitsW'(length_one);
    end else if (rice_run) begin
      rice_used = BitsW'(ones_one);
    end else begin
      rice_used = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state
  // ---------------------------------------------------------------------------

  logic [BitsW-1:0] used;
  logic stop;
  logic [BitsW-1:0] bits_left;

  assign used = sparse_q ? sparse_used : rice_used;
  assign stop = busy_q && !raw_q && !stopped_q && (sparse_q ? sparse_stop : rice_stop);
  assign bits_left = bits_q - used;

  always_comb begin
    index_valid_o = '0;
    index_o = '0;
    if (busy_q && raw_q) begin
      index_valid_o = raw_valid;
      index_o[0] = raw_base_q + KSC_STAB_W'(raw_first_bit);
      index_o[1] = raw_base_q + KSC_STAB_W'(raw_second_bit);
    end else if (busy_q && !stopped_q && sparse_q) begin
      index_valid_o = {sparse_two, sparse_one};
      index_o[0] = field_one;
      index_o[1] = field_two;
    end else if (busy_q && !stopped_q) begin
      index_valid_o = {rice_two, rice_one};
      index_o[0] = rice_index_one[KSC_STAB_W-1:0];
      index_o[1] = rice_index_two[KSC_STAB_W-1:0];
    end
  end

  always_comb begin
    if (!busy_q || all_in_q) begin
      word_ready_o = 1'b0;
    end else if (raw_q) begin
      word_ready_o = (raw_left == '0);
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
        done_o = (raw_left == '0);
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
      raw_base_q <= '0;
      buffer_q <= '0;
      bits_q <= '0;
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
      raw_base_q <= '0;
      buffer_q <= '0;
      bits_q <= '0;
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
          if (raw_loaded_q) begin
            raw_base_q <= raw_base_q + KSC_STAB_W'(KSC_WORD_W);
          end
        end else begin
          raw_bits_q <= raw_left;
        end
      end else begin
        if (stop) begin
          stopped_q <= 1'b1;
        end
        if (!stopped_q) begin
          if (take_word) begin
            buffer_q <= (buffer_q >> used) | (BufW'(word_masked) << bits_left);
            bits_q   <= bits_left + BitsW'({word_bytes_i, 3'b000});
          end else begin
            buffer_q <= buffer_q >> used;
            bits_q   <= bits_left;
          end
          if (index_valid_o[1]) begin
            prev_q  <= index_o[1];
            first_q <= 1'b0;
          end else if (index_valid_o[0]) begin
            prev_q  <= index_o[0];
            first_q <= 1'b0;
          end
          if (rice_run && !sparse_q) begin
            run_q <= run_q + RunW'(ones_one);
          end else if (index_valid_o[0]) begin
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
  `KSC_ASSERT(IndicesAscend, index_valid_o[1] |-> (index_o[1] > index_o[0]))
  `KSC_ASSERT(SecondNeedsFirst, index_valid_o[1] |-> index_valid_o[0])
  `KSC_ASSERT(WordBytesInRange, take_word |-> (word_bytes_i <= 4'd8))

endmodule
