// Repeat mask gather of coder pass one. For every stored event word the bits
// of the round under the previous round's events are compressed to the bottom
// of a word (bit j says whether the j-th previous event repeats), and the
// compressed words are packed end to end into the mask ring from the round's
// first ring address. The compress network moves each bit down by its count
// of clear previous bits, one binary digit of that count per level.
`include "ksc_assert.svh"

module ksc_tx_coder_mask
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  in_valid_i,
    input  logic                                                  in_first_i,
    input  logic [KSC_STORE_ADDR_W-1:0]                           in_addr_i,
    input  logic [      KSC_WORD_W-1:0]                           in_events_i,
    input  logic [      KSC_WORD_W-1:0]                           in_prev_i,
    output logic [  KSC_MASK_BANKS-1:0]                           mask_we_o,
    output logic [  KSC_MASK_BANKS-1:0][KSC_MASK_BANK_ADDR_W-1:0] mask_waddr_o,
    output logic [  KSC_MASK_BANKS-1:0][          KSC_WORD_W-1:0] mask_wdata_o
);

  localparam int unsigned Bytes = KSC_WORD_W / 8;
  localparam int unsigned Levels = KSC_POS_W;

  // ---------------------------------------------------------------------------
  // Clear previous bits below each byte, and the word's count
  // ---------------------------------------------------------------------------

  logic [    Bytes-1:0][          3:0] byte_count;
  logic [    Bytes-1:0][KSC_POS_W-1:0] byte_base;
  logic [KSC_POS_W-1:0]                pair_01;
  logic [KSC_POS_W-1:0]                pair_45;
  logic [KSC_POS_W-1:0]                quad_0123;
  logic [    Bytes-1:0][KSC_POS_W-1:0] zero_base;
  logic [KSC_POP_W-1:0]                total;

  always_comb begin
    for (int byte_index = 0; byte_index < Bytes; byte_index++) begin
      byte_count[byte_index] = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        byte_count[byte_index] += 4'(in_prev_i[8*byte_index+bit_index]);
      end
    end

    // Exclusive prefix over bytes as a tree
    pair_01 = KSC_POS_W'(byte_count[0]) + KSC_POS_W'(byte_count[1]);
    pair_45 = KSC_POS_W'(byte_count[4]) + KSC_POS_W'(byte_count[5]);
    quad_0123 = pair_01 + KSC_POS_W'(byte_count[2]) + KSC_POS_W'(byte_count[3]);
    byte_base[0] = '0;
    byte_base[1] = KSC_POS_W'(byte_count[0]);
    byte_base[2] = pair_01;
    byte_base[3] = pair_01 + KSC_POS_W'(byte_count[2]);
    byte_base[4] = quad_0123;
    byte_base[5] = quad_0123 + KSC_POS_W'(byte_count[4]);
    byte_base[6] = quad_0123 + pair_45;
    byte_base[7] = quad_0123 + pair_45 + KSC_POS_W'(byte_count[6]);
    for (int byte_index = 0; byte_index < Bytes; byte_index++) begin
      zero_base[byte_index] = KSC_POS_W'(8 * byte_index) - byte_base[byte_index];
    end
    total = KSC_POP_W'(byte_base[Bytes-1]) + KSC_POP_W'(byte_count[Bytes-1]);
  end

  logic                                       count_valid_q;
  logic                                       count_first_q;
  logic [KSC_STORE_ADDR_W-1:0]                count_addr_q;
  logic [      KSC_WORD_W-1:0]                count_hits_q;
  logic [      KSC_WORD_W-1:0]                count_prev_q;
  logic [           Bytes-1:0][KSC_POS_W-1:0] count_zero_base_q;
  logic [       KSC_POP_W-1:0]                count_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_first_q <= 1'b0;
      count_addr_q  <= '0;
      count_total_q <= '0;
    end else begin
      count_valid_q <= in_valid_i;
      if (in_valid_i) begin
        count_first_q <= in_first_i;
        count_addr_q  <= in_addr_i;
        count_total_q <= total;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      count_hits_q      <= in_events_i & in_prev_i;
      count_prev_q      <= in_prev_i;
      count_zero_base_q <= zero_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Compress stage
  // ---------------------------------------------------------------------------

  logic [KSC_WORD_W-1:0][KSC_POS_W-1:0] first_shift;
  logic [KSC_WORD_W-1:0] compact;

  // Clear previous bits below each bit is its distance to its place
  always_comb begin
    logic [2:0] zeros;
    for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
      zeros = '0;
      for (int below = 8 * (bit_index / 8); below < bit_index; below++) begin
        zeros += 3'(!count_prev_q[below]);
      end
      first_shift[bit_index] = count_zero_base_q[bit_index/8] + KSC_POS_W'(zeros);
    end
  end

  // Two kept bits never meet on a level, so each place takes at most one
  for (genvar level = 0; level < Levels; level++) begin : gen_level
    logic [KSC_WORD_W-1:0] data_in;
    logic [KSC_WORD_W-1:0] keep_in;
    logic [KSC_WORD_W-1:0][KSC_POS_W-1:0] shift_in;
    logic [KSC_WORD_W-1:0] data;
    logic [KSC_WORD_W-1:0] keep;
    logic [KSC_WORD_W-1:0][KSC_POS_W-1:0] shift;

    if (level == 0) begin : gen_first
      assign data_in  = count_hits_q;
      assign keep_in  = count_prev_q;
      assign shift_in = first_shift;
    end else begin : gen_next
      assign data_in  = gen_level[level-1].data;
      assign keep_in  = gen_level[level-1].keep;
      assign shift_in = gen_level[level-1].shift;
    end

    for (genvar place = 0; place < KSC_WORD_W; place++) begin : gen_place
      logic stay;
      logic move;
      assign stay = keep_in[place] && !shift_in[place][level];
      if (place + (1 << level) < KSC_WORD_W) begin : gen_from_above
        assign move = keep_in[place+(1<<level)] && shift_in[place+(1<<level)][level];
        assign data[place] = move ? data_in[place+(1<<level)] : (stay && data_in[place]);
        assign shift[place] = move ? shift_in[place+(1<<level)] : shift_in[place];
      end else begin : gen_top
        assign move = 1'b0;
        assign data[place] = stay && data_in[place];
        assign shift[place] = shift_in[place];
      end
      assign keep[place] = stay || move;
    end
  end

  logic unused_last_shift;
  assign unused_last_shift = ^gen_level[Levels-1].shift;
  assign compact = gen_level[Levels-1].data & gen_level[Levels-1].keep;

  logic                        packed_valid_q;
  logic                        packed_first_q;
  logic [KSC_STORE_ADDR_W-1:0] packed_addr_q;
  logic [      KSC_WORD_W-1:0] packed_bits_q;
  logic [       KSC_POP_W-1:0] packed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packed_valid_q <= 1'b0;
      packed_first_q <= 1'b0;
      packed_addr_q  <= '0;
      packed_count_q <= '0;
    end else begin
      packed_valid_q <= count_valid_q;
      if (count_valid_q) begin
        packed_first_q <= count_first_q;
        packed_addr_q  <= count_addr_q;
        packed_count_q <= count_total_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_valid_q) begin
      packed_bits_q <= compact;
    end
  end

  // ---------------------------------------------------------------------------
  // Gather into the mask ring
  // ---------------------------------------------------------------------------

  logic [  KSC_MASK_LEN_W-1:0] fill_q;
  logic [      KSC_WORD_W-1:0] open_q;
  logic [KSC_STORE_ADDR_W-1:0] start_q;
  logic [  KSC_MASK_LEN_W-1:0] fill_before;
  logic [      KSC_WORD_W-1:0] open_before;
  logic [KSC_STORE_ADDR_W-1:0] start;
  logic [    2*KSC_WORD_W-1:0] merged;
  logic [       KSC_POP_W-1:0] reach;
  logic                        spill;
  logic                        full;
  logic [KSC_STORE_ADDR_W-1:0] low_addr;
  logic [KSC_STORE_ADDR_W-1:0] high_addr;

  assign fill_before = packed_first_q ? '0 : fill_q;
  assign open_before = packed_first_q ? '0 : open_q;
  assign start = packed_first_q ? packed_addr_q : start_q;
  assign merged = ((2 * KSC_WORD_W)'(packed_bits_q) << fill_before[KSC_POS_W-1:0]) |
      (2 * KSC_WORD_W)'(open_before);
  assign reach = KSC_POP_W'(fill_before[KSC_POS_W-1:0]) + packed_count_q;
  assign full = reach >= KSC_POP_W'(KSC_WORD_W);
  assign spill = reach > KSC_POP_W'(KSC_WORD_W);
  assign low_addr = start + KSC_STORE_ADDR_W'(fill_before >> KSC_POS_W);
  assign high_addr = low_addr + 1'b1;

  // The open word is rewritten as it fills, and a spill starts the next one
  always_comb begin
    mask_we_o    = '0;
    mask_waddr_o = '0;
    mask_wdata_o = '0;
    if (packed_valid_q) begin
      mask_we_o[low_addr[0]] = 1'b1;
      mask_waddr_o[low_addr[0]] = low_addr[KSC_STORE_ADDR_W-1:1];
      mask_wdata_o[low_addr[0]] = merged[KSC_WORD_W-1:0];
      if (spill) begin
        mask_we_o[high_addr[0]] = 1'b1;
        mask_waddr_o[high_addr[0]] = high_addr[KSC_STORE_ADDR_W-1:1];
        mask_wdata_o[high_addr[0]] = merged[2*KSC_WORD_W-1:KSC_WORD_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      open_q  <= '0;
      start_q <= '0;
    end else if (packed_valid_q) begin
      fill_q  <= fill_before + KSC_MASK_LEN_W'(packed_count_q);
      open_q  <= full ? merged[2*KSC_WORD_W-1:KSC_WORD_W] : merged[KSC_WORD_W-1:0];
      start_q <= start;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Mask words of a round stay inside the event words stored so far
  logic [KSC_STORE_ADDR_W-1:0] word_offset;
  assign word_offset = packed_addr_q - start;

  `KSC_ASSERT_KNOWN(ControlKnown, in_valid_i)
  `KSC_ASSERT(MaskWithinWords, packed_valid_q |-> (low_addr - start) <= word_offset)
  `KSC_ASSERT(SpillWithinWords, packed_valid_q && spill |-> (high_addr - start) <= word_offset)
  `KSC_ASSERT(NothingAboveCount, packed_valid_q |-> (packed_bits_q >> packed_count_q) == '0)
  `KSC_ASSERT(FillInRound, fill_q <= KSC_MASK_LEN_W'(KSC_MAX_BEATS * KSC_WORD_W))

endmodule
