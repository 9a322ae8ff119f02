// Defect decoder of one DATA segment: turns RAW, SPARSE or RICE k payload
// words into ascending stabilizer indices, up to IndexPerCycle per cycle. RAW
// takes the lowest set bits of each word by a prefix count, and SPARSE and RICE
// cut up to IndexPerCycle codes a cycle from a 128-bit bit buffer and turn them
// into indices a cycle later. A segment may start in the cycle of the previous
// one's done, with its first word, and after a stop rule fires the rest of its
// words are drained.
`include "ksc_assert.svh"

module ksc_rx_recon_decode
  import ksc_pkg::*;
#(
    parameter int unsigned IndexPerCycle = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic [                2:0]                 coding_i,
    input  logic [     KSC_DIST_W-1:0]                 code_i,
    input  logic                                       word_valid_i,
    output logic                                       word_ready_o,
    input  logic [     KSC_WORD_W-1:0]                 word_i,
    input  logic [KSC_WORD_BITS_W-1:0]                 word_bits_i,
    input  logic                                       word_last_i,
    output logic [  IndexPerCycle-1:0]                 index_valid_o,
    output logic [  IndexPerCycle-1:0][KSC_STAB_W-1:0] index_o,
    output logic                                       done_o
);

  localparam int unsigned Lanes = IndexPerCycle;
  localparam int unsigned BufW = 2 * KSC_WORD_W;
  localparam int unsigned BitsW = $clog2(BufW + 1);
  localparam int unsigned ShiftW = $clog2(KSC_WORD_W);
  localparam int unsigned PosW = ShiftW + 1;
  localparam int unsigned RunW = KSC_STAB_W;
  localparam int unsigned ScanLevels = $clog2(KSC_WORD_W);
  localparam int unsigned KMin = 2;
  localparam int unsigned KMax = 6;
  localparam int unsigned GapW = RunW + 1 + KMax;
  localparam int unsigned SumW = KSC_STAB_W + 3;

  // Codes after the first go through a chain that only sees codes of at most
  // ShortW bits, so that a chain step is a narrow AND-OR. A longer code ends
  // the cycle's chain, and the next cycle takes it as its first code.
  localparam int unsigned ShortW = 16;
  localparam int unsigned ShortOnesW = $clog2(ShortW);

  // RAW counts saturate one above two cycles' worth of indices
  localparam int unsigned RawLimit = 2 * Lanes + 1;
  localparam int unsigned CountW = $clog2(RawLimit + 1);

  function automatic logic [KSC_WORD_W-1:0] bit_mask(input logic [KSC_WORD_BITS_W-1:0] bits);
    logic [KSC_WORD_W-1:0] mask;
    for (int b = 0; b < KSC_WORD_W; b++) begin
      mask[b] = KSC_WORD_BITS_W'(b) < bits;
    end
    return mask;
  endfunction

  function automatic logic [CountW-1:0] count_add(input logic [CountW-1:0] a,
                                                  input logic [CountW-1:0] b);
    logic [CountW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (CountW + 1)'(RawLimit)) ? CountW'(RawLimit) : sum[CountW-1:0];
  endfunction

  // At most Lanes set bits, by a tree of saturating counts
  function automatic logic at_most_lanes(input logic [KSC_WORD_W-1:0] value);
    logic [KSC_WORD_W-1:0][CountW-1:0] count;
    for (int b = 0; b < KSC_WORD_W; b++) begin
      count[b] = CountW'(value[b]);
    end
    for (int width = KSC_WORD_W; width > 1; width = width / 2) begin
      for (int b = 0; b < width / 2; b++) begin
        count[b] = count_add(count[2*b], count[2*b+1]);
      end
    end
    return count[0] <= CountW'(Lanes);
  endfunction

  // Position of the one set bit of a one-hot vector
  function automatic logic [PosW-1:0] hot_position(input logic [KSC_WORD_W:0] hot);
    logic [PosW-1:0] result;
    result = '0;
    for (int b = 0; b <= KSC_WORD_W; b++) begin
      if (hot[b]) begin
        result = result | PosW'(b);
      end
    end
    return result;
  endfunction

  // Segment context
  logic raw_q;
  logic sparse_q;
  logic [3:0] rice_k_q;
  logic [KMax:KMin] rice_k_hot_q;
  logic [3:0] width_q;
  logic [Lanes+1:0][BitsW-1:0] field_at_q;
  logic [KSC_STAB_W-1:0] stabilizers_q;
  logic busy_q;
  logic all_in_q;
  logic stopped_q;
  logic [KSC_STAB_W-1:0] next_q;

  logic take_word;
  logic [KSC_WORD_W-1:0] word_masked;

  // Words come with a bit count rather than bytes, because the inner stream
  // of a PAIR payload starts at bit 3 + m and so can end inside a byte
  assign word_masked = word_i & bit_mask(word_bits_i);

  // ---------------------------------------------------------------------------
  // RAW: the lowest Lanes set bits per cycle
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0] raw_bits_q;
  logic raw_loaded_q;
  // Whether at most Lanes bits are left, kept in a register so that the word
  // ready does not wait for the prefix count
  logic raw_few_q;
  logic [KSC_STAB_W-ShiftW-1:0] raw_word_q;

  logic [ScanLevels:0][KSC_WORD_W-1:0][CountW-1:0] raw_scan;
  logic [KSC_WORD_W-1:0][CountW-1:0] raw_below;
  logic [CountW-1:0] raw_total;
  logic [Lanes-1:0][KSC_WORD_W-1:0] raw_hot;
  logic [Lanes-1:0][ShiftW-1:0] raw_bit;
  logic [Lanes-1:0] raw_valid;
  logic [KSC_WORD_W-1:0] raw_left;

  // Set bits at or below each bit, in log depth
  for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_raw_leaf
    assign raw_scan[0][b] = CountW'(raw_bits_q[b]);
  end

  for (genvar level = 0; level < ScanLevels; level++) begin : gen_raw_level
    for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_raw_bit
      if (b >= (1 << level)) begin : gen_pair
        assign raw_scan[level+1][b] = count_add(raw_scan[level][b], raw_scan[level][b-(1<<level)]);
      end else begin : gen_low
        assign raw_scan[level+1][b] = raw_scan[level][b];
      end
    end
  end

  always_comb begin
    raw_below[0] = '0;
    for (int b = 1; b < KSC_WORD_W; b++) begin
      raw_below[b] = raw_scan[ScanLevels][b-1];
    end
  end

  assign raw_total = raw_scan[ScanLevels][KSC_WORD_W-1];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int b = 0; b < KSC_WORD_W; b++) begin
        raw_hot[lane][b] = raw_bits_q[b] && (raw_below[b] == CountW'(lane));
      end
      raw_bit[lane]   = ShiftW'(hot_position((KSC_WORD_W + 1)'(raw_hot[lane])));
      raw_valid[lane] = raw_loaded_q && (raw_hot[lane] != '0);
    end
    for (int b = 0; b < KSC_WORD_W; b++) begin
      raw_left[b] = raw_loaded_q && raw_bits_q[b] && (raw_below[b] >= CountW'(Lanes));
    end
  end

  // ---------------------------------------------------------------------------
  // SPARSE and RICE, first stage: bit buffer
  // ---------------------------------------------------------------------------

  // This stage only splits the stream into codes and never looks at their
  // values, so its loop through the buffer stays short. The second stage turns
  // the codes into indices, and a code it rejects stops the segment there.

  logic [BufW-1:0] buffer_q;
  logic [BitsW-1:0] bits_q;
  logic [KSC_WORD_W-1:0] window;
  logic [KSC_WORD_W:0] end_avail;
  logic scan;

  assign window = buffer_q[KSC_WORD_W-1:0];
  assign scan   = busy_q && !raw_q && !stopped_q;

  // A code may end at bit q when all bits below q are in the buffer
  always_comb begin
    for (int q = 0; q <= KSC_WORD_W; q++) begin
      end_avail[q] = (bits_q >= BitsW'(q));
    end
  end

  // SPARSE fields
  logic [KSC_STAB_W-1:0] field_mask;
  logic [Lanes-1:0][KSC_STAB_W-1:0] sparse_field;
  logic [Lanes-1:0] sparse_codes;
  logic sparse_end;
  logic [BitsW-1:0] sparse_used;

  assign field_mask = KSC_STAB_W'((11'd1 << width_q) - 11'd1);

  always_comb begin
    sparse_used = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      sparse_field[lane] = KSC_STAB_W'(window >> field_at_q[lane]) & field_mask;
      sparse_codes[lane] = (bits_q >= field_at_q[lane+1]);
      if (sparse_codes[lane]) begin
        sparse_used = field_at_q[lane+1];
      end
    end
  end

  // The stream also ends with the cycle's fields when no whole field is left
  assign sparse_end = all_in_q && (bits_q < field_at_q[Lanes+1]);

  // RICE codes: ones, a zero, then k low bits. The first code is found by a
  // scan for the first zero of the window, so it may be as long as the
  // window. The later ones come from a chain of one-hot code starts, where a
  // step looks up the speculative code length at every bit.
  logic [KSC_STAB_W-1:0] rice_low;
  logic [ShiftW-1:0] zero_at;
  logic zero_found;
  logic zero_fits;
  logic [PosW-1:0] ones_one;
  logic [PosW:0] length_one;
  logic run_to_end;
  logic rice_run;
  logic rice_end;

  assign rice_low = (KSC_STAB_W'(1) << rice_k_q) - 1'b1;

  // First zero of the window, in log depth
  logic [ScanLevels:0][KSC_WORD_W-1:0] zero_scan_found;
  logic [ScanLevels:0][KSC_WORD_W-1:0][ShiftW-1:0] zero_scan_at;

  for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_zero_leaf
    assign zero_scan_found[0][b] = !window[b];
    assign zero_scan_at[0][b] = ShiftW'(b);
  end

  for (genvar level = 0; level < ScanLevels; level++) begin : gen_zero_level
    for (genvar b = 0; b < (KSC_WORD_W >> (level + 1)); b++) begin : gen_zero_pair
      assign zero_scan_found[level+1][b] = zero_scan_found[level][2*b] || zero_scan_found[level][2*b+1];
      assign zero_scan_at[level+1][b] = zero_scan_found[level][2*b] ? zero_scan_at[level][2*b] : zero_scan_at[level][2*b+1];
    end
    for (genvar b = (KSC_WORD_W >> (level + 1)); b < KSC_WORD_W; b++) begin : gen_zero_unused
      assign zero_scan_found[level+1][b] = 1'b0;
      assign zero_scan_at[level+1][b] = '0;
    end
  end

  assign zero_found = zero_scan_found[ScanLevels][0];
  assign zero_at = zero_scan_at[ScanLevels][0];
  assign ones_one = zero_found ? PosW'(zero_at) : PosW'(KSC_WORD_W);
  assign length_one = (PosW + 1)'(ones_one) + (PosW + 1)'(rice_k_q) + 1'b1;

  // The code ends inside the window and under the bit count
  assign zero_fits = zero_found && (length_one <= (PosW + 1)'(KSC_WORD_W)) &&
      (length_one <= (PosW + 1)'(bits_q));

  // The data may end inside the run only when the window holds all of it
  assign run_to_end = zero_found ? (BitsW'(zero_at) >= bits_q) : (bits_q <= BitsW'(KSC_WORD_W));

  // A first code that does not fit either ends the stream, when the data ends
  // inside its run or its low bits, or gives up its ones to the run counter
  always_comb begin
    rice_run = 1'b0;
    rice_end = 1'b0;
    if (!zero_fits) begin
      if (all_in_q && (run_to_end || (length_one > (PosW + 1)'(bits_q)))) begin
        rice_end = 1'b1;
      end else if (ones_one != '0 && bits_q != '0) begin
        rice_run = 1'b1;
      end
    end
  end

  // Short codes at every bit p: first_zero[o] when bits p to p + o - 1 are
  // ones and bit p + o is zero, and code_end[p][q] when the code starting at p
  // ends just below q with every bit in the buffer
  logic [KSC_WORD_W-1:0][  KSC_WORD_W:0] code_end;
  logic [KSC_WORD_W-1:0][ShortOnesW-1:0] short_ones;
  logic [  KSC_WORD_W:0][KSC_STAB_W-1:0] field_below;

  for (genvar p = 0; p < KSC_WORD_W; p++) begin : gen_short
    logic [ShortW-1:0] first_zero;

    always_comb begin
      first_zero = '0;
      for (int o = 0; o < ShortW; o++) begin
        if (p + o < KSC_WORD_W) begin
          first_zero[o] = !window[p+o] && ((window >> p) & ((KSC_WORD_W'(1) << o) - 1'b1)) ==
              ((KSC_WORD_W'(1) << o) - 1'b1);
        end
      end
    end

    always_comb begin
      short_ones[p] = '0;
      for (int o = 0; o < ShortW; o++) begin
        if (first_zero[o]) begin
          short_ones[p] = short_ones[p] | ShortOnesW'(o);
        end
      end
      code_end[p] = '0;
      for (int k = KMin; k <= KMax; k++) begin
        for (int o = 0; o + k + 1 <= ShortW; o++) begin
          if (p + o + k + 1 <= KSC_WORD_W) begin
            code_end[p][p+o+k+1] = code_end[p][p+o+k+1] ||
                (rice_k_hot_q[k] && first_zero[o] && end_avail[p+o+k+1]);
          end
        end
      end
    end
  end

  // The k low bits of a code that ends just below q
  always_comb begin
    for (int q = 0; q <= KSC_WORD_W; q++) begin
      field_below[q] = '0;
      for (int k = KMin; k <= KMax; k++) begin
        if (q >= k + 1 && rice_k_hot_q[k]) begin
          field_below[q] = field_below[q] | KSC_STAB_W'((window >> (q - k)) & ((KSC_WORD_W'(1) << k) - 1'b1));
        end
      end
    end
  end

  // Chain of code starts, one-hot over bits 0 to 64
  logic [Lanes:0][KSC_WORD_W:0] start_hot;
  logic [Lanes-1:0] short_codes;

  // One process for the whole chain, so that no simulator sees a loop
  // between processes through start_hot
  always_comb begin
    start_hot = '0;
    start_hot[0][0] = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int q = KMin + 1; q <= KSC_WORD_W; q++) begin
        for (int length = KMin + 1; length <= ShortW && length <= q; length++) begin
          start_hot[lane+1][q] = start_hot[lane+1][q] ||
              (start_hot[lane][q-length] && code_end[q-length][q]);
        end
      end
      short_codes[lane] = (start_hot[lane+1] != '0);
    end
  end

  // Codes after the first, from their one-hot start and end
  logic [Lanes-1:0][PosW-1:0] chain_ones;
  logic [Lanes-1:0][KSC_STAB_W-1:0] chain_field;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      chain_ones[lane]  = '0;
      chain_field[lane] = '0;
      for (int p = 0; p < KSC_WORD_W; p++) begin
        if (start_hot[lane][p]) begin
          chain_ones[lane] = chain_ones[lane] | PosW'(short_ones[p]);
        end
      end
      for (int q = 0; q <= KSC_WORD_W; q++) begin
        if (start_hot[lane+1][q]) begin
          chain_field[lane] = chain_field[lane] | field_below[q];
        end
      end
    end
  end

  // The first code may be long, the later ones come from the chain only
  logic [Lanes-1:0] rice_codes;
  logic [Lanes-1:0][PosW-1:0] rice_ones;
  logic [Lanes-1:0][KSC_STAB_W-1:0] rice_field;
  logic [KSC_WORD_W:0] chain_end_hot;
  logic [BitsW-1:0] rice_used;

  always_comb begin
    rice_codes    = short_codes;
    rice_codes[0] = zero_fits;
    rice_ones     = chain_ones;
    rice_ones[0]  = ones_one;
    rice_field    = chain_field;
    rice_field[0] = KSC_STAB_W'(window >> (PosW'(zero_at) + 1'b1)) & rice_low;
  end

  // The stream ends with the chain's codes when every bit left is a one of
  // the padding, which saves the cycle that would only find the end
  logic [KSC_WORD_W:0] zero_above;
  logic chain_tail_ones;

  // Zeros of the data at or above each bit, in log depth
  logic [ScanLevels:0][KSC_WORD_W-1:0] zero_suffix;

  for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_suffix_leaf
    assign zero_suffix[0][b] = !window[b] && (bits_q > BitsW'(b));
  end

  for (genvar level = 0; level < ScanLevels; level++) begin : gen_suffix_level
    for (genvar b = 0; b < KSC_WORD_W; b++) begin : gen_suffix_bit
      if (b + (1 << level) < KSC_WORD_W) begin : gen_pair
        assign zero_suffix[level+1][b] = zero_suffix[level][b] || zero_suffix[level][b+(1<<level)];
      end else begin : gen_top
        assign zero_suffix[level+1][b] = zero_suffix[level][b];
      end
    end
  end

  assign zero_above = {1'b0, zero_suffix[ScanLevels]};

  // Checked after each code rather than after the last one, to keep the
  // chain's priority select off this path. A code with only ones after it is
  // the last one anyway.
  always_comb begin
    chain_tail_ones = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      chain_tail_ones = chain_tail_ones || ((start_hot[lane+1] & ~zero_above) != '0);
    end
    chain_tail_ones = chain_tail_ones && all_in_q && (bits_q <= BitsW'(KSC_WORD_W));
  end

  always_comb begin
    chain_end_hot = start_hot[1];
    for (int lane = 1; lane < Lanes; lane++) begin
      if (short_codes[lane]) begin
        chain_end_hot = start_hot[lane+1];
      end
    end
  end

  always_comb begin
    if (short_codes[0]) begin
      rice_used = BitsW'(hot_position(chain_end_hot));
    end else if (zero_fits) begin
      rice_used = BitsW'(length_one);
    end else if (rice_run) begin
      rice_used = BitsW'(ones_one);
    end else begin
      rice_used = '0;
    end
  end

  logic [BitsW-1:0] used;
  logic room;
  logic buffer_take;
  logic [BufW-1:0] buffer_filled;

  assign used = sparse_q ? sparse_used : rice_used;

  // A word fits once 64 bits or fewer are left. SPARSE knows its fields from
  // the bit count alone, so it counts them out first and keeps the window full;
  // RICE would need the chain's result, which is too late for the ready.
  assign room = (sparse_q ? bits_q - sparse_used : bits_q) <= BitsW'(KSC_WORD_W);

  // Same as take_word while scanning, but kept off the RAW ready logic
  assign buffer_take = word_valid_i && !all_in_q && room;
  // SPARSE drops its fields before the word goes in, RICE after, so that
  // the late chain result only drives the last shift
  logic [BitsW-1:0] used_before;
  logic [BitsW-1:0] used_after;
  logic [ BufW-1:0] buffer_kept;

  assign used_before = sparse_q ? sparse_used : '0;
  assign used_after = sparse_q ? '0 : rice_used;
  assign buffer_kept = buffer_q >> used_before;
  assign buffer_filled = buffer_take ?
      buffer_kept | (BufW'(word_masked) << (bits_q - used_before)) : buffer_kept;

  // Codes handed to the second stage
  logic [Lanes-1:0] token_codes_q;
  logic token_run_q;
  logic token_end_q;
  logic [Lanes-1:0][PosW-1:0] token_ones_q;
  logic [Lanes-1:0][KSC_STAB_W-1:0] token_field_q;

  // ---------------------------------------------------------------------------
  // SPARSE and RICE, second stage: indices
  // ---------------------------------------------------------------------------

  // Gaps are kept wide enough that no code can wrap an index back under n
  logic [RunW-1:0] run_q;
  logic [RunW:0] run_total;
  logic [Lanes-1:0][GapW-1:0] gap_wide;
  logic [Lanes-1:0] gap_big;
  logic [Lanes-1:0][SumW-1:0] rice_index;
  logic [Lanes-1:0] rice_big;
  logic [Lanes-1:0] accept;
  logic [Lanes-1:0] index_valid;
  logic [Lanes-1:0][KSC_STAB_W-1:0] index;
  logic stop;

  assign run_total = (RunW + 1)'(run_q) + (RunW + 1)'(token_ones_q[0]);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane == 0) begin
        gap_wide[lane] = (GapW'(run_total) << rice_k_q) | GapW'(token_field_q[lane]);
      end else begin
        gap_wide[lane] = (GapW'(token_ones_q[lane]) << rice_k_q) | GapW'(token_field_q[lane]);
      end
      gap_big[lane] = (gap_wide[lane] >> KSC_STAB_W) != '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane == 0) begin
        rice_index[lane] = SumW'(next_q) + SumW'(gap_wide[lane][KSC_STAB_W-1:0]);
        rice_big[lane]   = gap_big[lane];
      end else begin
        rice_index[lane] = rice_index[lane-1] + SumW'(gap_wide[lane][KSC_STAB_W-1:0]) + 1'b1;
        rice_big[lane]   = rice_big[lane-1] || gap_big[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (sparse_q) begin
        index[lane] = token_field_q[lane];
        if (lane == 0) begin
          accept[lane] = token_field_q[lane] >= next_q;
        end else begin
          accept[lane] = token_field_q[lane] > token_field_q[lane-1];
        end
        accept[lane] = accept[lane] && (token_field_q[lane] < stabilizers_q);
      end else begin
        index[lane]  = rice_index[lane][KSC_STAB_W-1:0];
        accept[lane] = !rice_big[lane] && (rice_index[lane] < SumW'(stabilizers_q));
      end
    end
  end

  // The first rejected code stops the segment
  always_comb begin
    logic accepted;
    index_valid = '0;
    stop = 1'b0;
    accepted = 1'b1;
    if (busy_q && !raw_q && !stopped_q) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (token_codes_q[lane] && accepted) begin
          if (accept[lane]) begin
            index_valid[lane] = 1'b1;
          end else begin
            stop = 1'b1;
          end
        end
        accepted = accepted && accept[lane];
      end
      if (token_end_q) begin
        stop = 1'b1;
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
      for (int lane = 0; lane < Lanes; lane++) begin
        index_o[lane] = {raw_word_q, raw_bit[lane]};
      end
    end else begin
      index_valid_o = index_valid;
      index_o = index;
    end
  end

  always_comb begin
    if (start_i) begin
      word_ready_o = 1'b1;
    end else if (!busy_q || all_in_q) begin
      word_ready_o = 1'b0;
    end else if (raw_q) begin
      word_ready_o = raw_few_q;
    end else begin
      word_ready_o = stopped_q || room;
    end
  end

  assign take_word = word_valid_i && word_ready_o;

  // Done once every word is in and nothing is left to read. The next segment
  // may start on done, so done only looks at the end token and not at a
  // rejected code, whose stop shows a cycle later through stopped_q.
  always_comb begin
    done_o = 1'b0;
    if (busy_q && all_in_q) begin
      if (raw_q) begin
        done_o = raw_few_q;
      end else begin
        done_o = stopped_q || token_end_q;
      end
    end
  end

  logic [KSC_STAB_W-1:0] last_index;

  always_comb begin
    last_index = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (index_valid[lane]) begin
        last_index = index[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= 1'b0;
      sparse_q <= 1'b0;
      rice_k_q <= '0;
      rice_k_hot_q <= '0;
      width_q <= '0;
      field_at_q <= '0;
      stabilizers_q <= '0;
      busy_q <= 1'b0;
      all_in_q <= 1'b0;
      stopped_q <= 1'b0;
      next_q <= '0;
      raw_bits_q <= '0;
      raw_loaded_q <= 1'b0;
      raw_few_q <= 1'b1;
      raw_word_q <= '0;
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
      for (int k = KMin; k <= KMax; k++) begin
        rice_k_hot_q[k] <= (coding_i == 3'(k));
      end
      width_q <= ksc_index_width(code_i);
      for (int lane = 0; lane <= Lanes + 1; lane++) begin
        field_at_q[lane] <= BitsW'(lane * int'(ksc_index_width(code_i)));
      end
      stabilizers_q <= ksc_stabilizers(code_i);
      busy_q <= 1'b1;
      all_in_q <= 1'b0;
      stopped_q <= 1'b0;
      next_q <= '0;
      raw_bits_q <= '0;
      raw_loaded_q <= 1'b0;
      raw_few_q <= 1'b1;
      raw_word_q <= '0;
      buffer_q <= '0;
      bits_q <= '0;
      token_codes_q <= '0;
      token_run_q <= 1'b0;
      token_end_q <= 1'b0;
      token_ones_q <= '0;
      token_field_q <= '0;
      run_q <= '0;

      // The first word may come with the start
      if (word_valid_i) begin
        all_in_q <= word_last_i;
        if (coding_i == CODING_RAW) begin
          raw_bits_q   <= word_masked;
          raw_loaded_q <= 1'b1;
          raw_few_q    <= at_most_lanes(word_masked);
        end else begin
          buffer_q <= BufW'(word_masked);
          bits_q   <= BitsW'(word_bits_i);
        end
      end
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
          raw_few_q    <= at_most_lanes(word_masked);
          if (raw_loaded_q) begin
            raw_word_q <= raw_word_q + 1'b1;
          end
        end else begin
          raw_bits_q <= raw_left;
          raw_few_q  <= !raw_loaded_q || (raw_total <= CountW'(2 * Lanes));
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
          buffer_q <= buffer_filled >> used_after;
          bits_q   <= bits_q - used + (buffer_take ? BitsW'(word_bits_i) : '0);
          if (sparse_q) begin
            token_codes_q <= sparse_codes;
            token_end_q   <= sparse_end;
            token_field_q <= sparse_field;
          end else begin
            token_codes_q <= rice_codes;
            token_run_q   <= rice_run;
            token_end_q   <= rice_end || chain_tail_ones;
            token_ones_q  <= rice_ones;
            token_field_q <= rice_field;
          end
        end

        // Second stage
        if (!stopped_q) begin
          if (index_valid != '0) begin
            next_q <= last_index + 1'b1;
          end
          if (token_run_q) begin
            run_q <= RunW'(run_total);
          end else if (index_valid[0]) begin
            run_q <= '0;
          end
        end
      end
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {start_i, word_valid_i})
  `KSC_ASSERT(StartWhenIdle, start_i |-> (!busy_q || done_o))
  `KSC_ASSERT(LanesSupported, (Lanes == 2) || (Lanes == 4))
  `KSC_ASSERT(BufferFits, busy_q |-> (int'(bits_q) <= BufW))
  `KSC_ASSERT(WordFitsBuffer,
              (take_word && scan && !start_i) |-> ((bits_q - used_before) <= BitsW'(KSC_WORD_W)))
  `KSC_ASSERT(TakeWhileScanning, (scan && !start_i) |-> (buffer_take == take_word))
  `KSC_ASSERT(UsedWithinBuffer, scan |-> (used <= bits_q))
  `KSC_ASSERT(ChainAgreesWithScan,
              (scan && !sparse_q && short_codes[0]) |-> (zero_fits && (hot_position(start_hot[1]
              ) == PosW'(length_one))))
  `KSC_ASSERT(OneStartPerCode, scan |-> $onehot0(chain_end_hot))
  `KSC_ASSERT(RunFitsCounter, (busy_q && token_run_q) |-> !run_total[RunW])
  `KSC_ASSERT(RunAlone, token_run_q |-> !(token_codes_q[0] || token_end_q))
  `KSC_ASSERT(CodesInOrder, ((token_codes_q + 1'b1) & token_codes_q) == '0)
  `KSC_ASSERT(ValidInOrder, ((index_valid_o + 1'b1) & index_valid_o) == '0)
  `KSC_ASSERT(RawFewMatches, (busy_q && raw_q && raw_loaded_q) |-> (raw_few_q == (raw_left == '0)))
  `KSC_ASSERT(WordBitsInRange, take_word |-> (word_bits_i <= KSC_WORD_BITS_W'(KSC_WORD_W)))
  `KSC_ASSERT(
      RawWordsFull,
      (take_word && raw_q && !word_last_i) |-> (word_bits_i == KSC_WORD_BITS_W'(KSC_WORD_W)))

  for (genvar lane = 1; lane < Lanes; lane++) begin : gen_lane_checks
    `KSC_ASSERT(IndicesAscend, index_valid_o[lane] |-> (index_o[lane] > index_o[lane-1]))
  end

endmodule
