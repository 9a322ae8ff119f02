// Proof harness of the coder's bit packer, one tracked stream position per segment
`include "ksc_assert.svh"

module ksc_formal_coder_pack
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              init_i,
    input logic                              slice_valid_i,
    input logic                              final_i,
    input logic             [           1:0] run_words_i,
    input logic             [KSC_CHUNK_LEN_W-1:0] length_i,
    input logic             [    KSC_CHUNK_W-1:0] bits_i,
    input ksc_tx_seg_desc_t                  desc_i,
    input logic                              pad_ones_i,
    input logic             [           9:0] position_i,
    input logic                              word_ready_i
);

  localparam int unsigned StreamW = 10;
  localparam int unsigned AccWidth = 2 * KSC_CHUNK_W;
  localparam int unsigned MaxWords = (KSC_MAX_PAYLOAD + KSC_BYTES_PER_WORD - 1) / KSC_BYTES_PER_WORD;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  function automatic logic [StreamW-1:0] words_of(input logic [KSC_LEN_W-1:0] length);
    logic [StreamW-1:0] words;
    words = StreamW'((length + KSC_LEN_W'(KSC_BYTES_PER_WORD - 1)) >> 3);
    return (words == '0) ? StreamW'(1) : words;
  endfunction

  // A RAW payload fills its words (zeros above n), every other stream fits its bytes
  function automatic logic [StreamW-1:0] limit_of(input ksc_tx_seg_desc_t desc);
    if (desc.kind == SEG_DATA && desc.coding == CODING_RAW) begin
      return {words_of(desc.length), 6'b000000};
    end
    return StreamW'({desc.length, 3'b000});
  endfunction

  // ---------------------------------------------------------------------------
  // Our books of the segment being taken in
  // ---------------------------------------------------------------------------

  logic                     pend_valid_q;
  ksc_coder_slice_t         pend_q;
  logic                     in_started_q;
  ksc_tx_seg_desc_t         in_desc_q;
  logic                     in_pad_q;
  logic [      StreamW-1:0] in_bits_q;
  logic [      StreamW-1:0] in_position_q;
  logic                     in_bit_q;

  // A segment whose final slice was taken and whose last word is not out yet
  logic                     closing_q;
  ksc_tx_seg_desc_t         closing_desc_q;
  logic                     closing_pad_q;
  logic [      StreamW-1:0] closing_bits_q;
  logic [      StreamW-1:0] closing_position_q;
  logic                     closing_bit_q;

  logic [      StreamW-1:0] out_words_q;

  // Positions fold into the words of the longest segment
  logic [      StreamW-1:0] position;

  assign position = (position_i >= StreamW'(MaxWords * KSC_WORD_W)) ?
      position_i - StreamW'(MaxWords * KSC_WORD_W) : position_i;

  logic                     accept;
  logic                     slice_ready;
  logic                     word_valid;
  ksc_tx_payload_t          word;
  logic                     emit;
  logic                     emit_last;

  ksc_tx_coder_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_valid_i(pend_valid_q),
      .slice_ready_o(slice_ready),
      .slice_i      (pend_q),
      .word_valid_o (word_valid),
      .word_ready_i (word_ready_i),
      .word_o       (word)
  );

  assign accept = pend_valid_q && slice_ready;
  assign emit = word_valid && word_ready_i;
  assign emit_last = emit && word.last;

  // ---------------------------------------------------------------------------
  // Slices under the input rules
  // ---------------------------------------------------------------------------

  logic                     new_segment;
  ksc_tx_seg_desc_t         form_desc;
  logic                     form_pad;
  logic [      StreamW-1:0] form_base;
  logic [      StreamW-1:0] form_limit;
  logic [      StreamW-1:0] form_room;
  logic [              1:0] form_runs;
  logic [KSC_CHUNK_LEN_W-1:0] form_length;
  logic [      StreamW-1:0] form_end;
  logic                     form_final;
  ksc_coder_slice_t         form;
  logic [      StreamW-1:0] pend_end;

  assign pend_end = in_bits_q + StreamW'({pend_q.run_words, 6'b000000}) + StreamW'(pend_q.length);

  always_comb begin
    // The slice formed now opens a segment after a final slice or at the start
    new_segment = accept ? pend_q.final_slice : !in_started_q;
    form_desc = new_segment ? desc_i : in_desc_q;
    form_desc.length = (form_desc.length > KSC_LEN_W'(KSC_MAX_PAYLOAD)) ?
        KSC_LEN_W'(KSC_MAX_PAYLOAD) : form_desc.length;
    form_pad = new_segment ? pad_ones_i : in_pad_q;
    form_base = new_segment ? '0 : (accept ? pend_end : in_bits_q);
    form_limit = limit_of(form_desc);
    form_room = form_limit - form_base;

    form_runs = run_words_i;
    if (StreamW'({run_words_i, 6'b000000}) > form_room) begin
      form_runs = '0;
    end
    form_length = length_i;
    if (form_length > KSC_CHUNK_LEN_W'(KSC_CHUNK_W)) begin
      form_length = KSC_CHUNK_LEN_W'(KSC_CHUNK_W);
    end
    if (StreamW'(form_length) > form_room - StreamW'({form_runs, 6'b000000})) begin
      form_length = KSC_CHUNK_LEN_W'(form_room - StreamW'({form_runs, 6'b000000}));
    end
    form_end = form_base + StreamW'({form_runs, 6'b000000}) + StreamW'(form_length);
    form_final = final_i && ((form_end > {words_of(form_desc.length) - 1'b1, 6'b000000}) ||
                             (words_of(form_desc.length) == StreamW'(1)));

    form = '0;
    form.desc = form_desc;
    form.final_slice = form_final;
    form.pad_ones = form_pad;
    form.run_words = form_runs;
    form.length = form_length;
    for (int unsigned b = 0; b < KSC_CHUNK_W; b++) begin
      form.bits[b] = bits_i[b] && (b < int'(form_length));
    end
  end

  // The bit at our position, if the slice taken holds it
  logic                     taken_holds;
  logic                     taken_bit;
  logic [      StreamW-1:0] run_end;

  always_comb begin
    run_end = in_bits_q + StreamW'({pend_q.run_words, 6'b000000});
    taken_holds = (in_position_q >= in_bits_q) && (in_position_q < pend_end);
    taken_bit = 1'b1;
    if (in_position_q >= run_end) begin
      taken_bit = pend_q.bits[7'(in_position_q-run_end)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q       <= 1'b0;
      pend_q             <= '0;
      in_started_q       <= 1'b0;
      in_desc_q          <= '0;
      in_pad_q           <= 1'b0;
      in_bits_q          <= '0;
      in_position_q      <= '0;
      in_bit_q           <= 1'b0;
      closing_q          <= 1'b0;
      closing_desc_q     <= '0;
      closing_pad_q      <= 1'b0;
      closing_bits_q     <= '0;
      closing_position_q <= '0;
      closing_bit_q      <= 1'b0;
      out_words_q        <= '0;
    end else begin
      if (!pend_valid_q || accept) begin
        pend_valid_q <= slice_valid_i;
        if (slice_valid_i) begin
          pend_q       <= form;
          in_started_q <= 1'b1;
          in_desc_q    <= form_desc;
          in_pad_q     <= form_pad;
        end else if (accept && pend_q.final_slice) begin
          in_started_q <= 1'b0;
        end
      end

      if (emit_last) begin
        closing_q   <= 1'b0;
        out_words_q <= '0;
      end else if (emit) begin
        out_words_q <= out_words_q + 1'b1;
      end

      if (!in_started_q) begin
        in_position_q <= position;
      end

      // A final slice is taken only in the cycle of the last word before it
      // or with no segment going out, so its closing wins over that word's
      if (accept) begin
        if (taken_holds) begin
          in_bit_q <= taken_bit;
        end
        if (pend_q.final_slice) begin
          closing_q          <= 1'b1;
          closing_desc_q     <= pend_q.desc;
          closing_pad_q      <= pend_q.pad_ones;
          closing_bits_q     <= pend_end;
          closing_position_q <= in_position_q;
          closing_bit_q      <= taken_holds ? taken_bit : in_bit_q;
          in_bits_q          <= '0;
          in_position_q      <= position;
        end else begin
          in_bits_q <= pend_end;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The segment whose words are going out
  // ---------------------------------------------------------------------------

  ksc_tx_seg_desc_t     out_desc;
  logic                 out_pad;
  logic [  StreamW-1:0] out_bits;
  logic [  StreamW-1:0] out_position;
  logic                 out_bit;
  logic [  StreamW-1:0] out_words;
  logic [  StreamW-1:0] out_done;
  logic [  StreamW-1:0] runs_end;

  assign out_desc = closing_q ? closing_desc_q : in_desc_q;
  assign out_pad = closing_q ? closing_pad_q : in_pad_q;
  assign out_bits = closing_q ? closing_bits_q : in_bits_q;
  assign out_position = closing_q ? closing_position_q : in_position_q;
  assign out_bit = closing_q ? closing_bit_q : in_bit_q;
  assign out_words = words_of(out_desc.length);
  assign out_done = {out_words_q, 6'b000000};
  assign runs_end = out_bits + (closing_q ? '0 : StreamW'({u_pack.runs_done_q, 6'b000000}));

  // The expected value of our bit: recorded, in a run not yet taken with
  // its slice, or padding after the stream
  logic expected_bit;

  always_comb begin
    if (out_position < out_bits) begin
      expected_bit = out_bit;
    end else if (out_position < runs_end) begin
      expected_bit = 1'b1;
    end else begin
      expected_bit = out_pad;
    end
  end

  logic word_exact;
  logic word_is_last;

  assign word_is_last = (out_words_q == out_words - 1'b1);

  always_comb begin
    word_exact = (word.desc == out_desc) && (word.first == (out_words_q == '0)) &&
        (word.last == word_is_last) && (!word.last || closing_q) &&
        (word.bytes == (word.last ? 4'(out_desc.length - KSC_LEN_W'({out_words_q[3:0], 3'b000})) :
                                    4'(KSC_BYTES_PER_WORD)));
    if (out_position >= out_done && out_position < out_done + StreamW'(KSC_WORD_W)) begin
      if (word.data[6'(out_position-out_done)] != expected_bit) begin
        word_exact = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  logic segment_open;
  logic packer_matches;
  logic acc_matches;
  logic pending_matches;
  logic books_fit;

  // A word that is not the last needs a whole word of stream
  assign segment_open = closing_q || (runs_end >= out_done + StreamW'(KSC_WORD_W));

  assign packer_matches = (u_pack.flush_q == closing_q) &&
      (!closing_q || (u_pack.runs_done_q == '0 && u_pack.open_q)) &&
      (!u_pack.open_q || ((u_pack.desc_q == out_desc) && (u_pack.pad_q == out_pad) &&
       (u_pack.left_q == out_desc.length - KSC_LEN_W'({out_words_q[3:0], 3'b000})) &&
       (u_pack.first_q == (out_words_q == '0)))) &&
      (u_pack.open_q || ((in_bits_q == '0) && (u_pack.runs_done_q == '0) &&
       (u_pack.level_q == '0) && (out_words_q == '0))) &&
      (StreamW'(u_pack.level_q) == runs_end - out_done) && (runs_end >= out_done) &&
      (u_pack.level_q <= 9'(AccWidth));

  // Nothing above the level, and our bit in its place
  always_comb begin
    acc_matches = 1'b1;
    for (int unsigned b = 0; b < AccWidth; b++) begin
      if (b >= int'(u_pack.level_q) && u_pack.acc_q[b]) begin
        acc_matches = 1'b0;
      end
    end
    if (out_position >= out_done && out_position < runs_end) begin
      if (u_pack.acc_q[8'(out_position-out_done)] != expected_bit) begin
        acc_matches = 1'b0;
      end
    end
  end

  // The slice on offer belongs to the segment being taken in, and no run of
  // it is in the packer while a closing segment is still going out
  assign pending_matches = (!pend_valid_q || ((pend_q.desc == in_desc_q) &&
      (pend_q.pad_ones == in_pad_q) && (u_pack.runs_done_q <= pend_q.run_words) &&
      (pend_end <= limit_of(in_desc_q)) &&
      (!pend_q.final_slice || (pend_end > {words_of(in_desc_q.length) - 1'b1, 6'b000000}) ||
       (words_of(in_desc_q.length) == StreamW'(1))) &&
      (pend_q.length <= KSC_CHUNK_LEN_W'(KSC_CHUNK_W)) &&
      ((pend_q.bits >> pend_q.length) == '0))) &&
      (pend_valid_q || u_pack.runs_done_q == '0) &&
      (!closing_q || in_bits_q == '0);

  // Positions and counts within the segment's words
  assign books_fit = (in_desc_q.length <= KSC_LEN_W'(KSC_MAX_PAYLOAD)) &&
      (closing_desc_q.length <= KSC_LEN_W'(KSC_MAX_PAYLOAD)) &&
      (in_position_q < StreamW'(MaxWords * KSC_WORD_W)) &&
      (closing_position_q < StreamW'(MaxWords * KSC_WORD_W)) &&
      (out_words_q < out_words) && (runs_end <= limit_of(out_desc)) &&
      (!closing_q || (closing_bits_q > {out_words - 1'b1, 6'b000000}) ||
       (out_words == StreamW'(1))) &&
      (in_started_q || (in_bits_q == '0 && !pend_valid_q)) &&
      (in_started_q || closing_q || !u_pack.open_q) &&
      (in_bits_q <= limit_of(in_desc_q));

`ifdef FORMAL
  WordExact :
  assert property (@(posedge clk_i) !rst_ni || !word_valid || word_exact);
  WordInSegment :
  assert property (@(posedge clk_i) !rst_ni || !word_valid || segment_open);
  PackerMatches :
  assert property (@(posedge clk_i) !rst_ni || packer_matches);
  AccMatches :
  assert property (@(posedge clk_i) !rst_ni || acc_matches);
  PendingMatches :
  assert property (@(posedge clk_i) !rst_ni || pending_matches);
  BooksFit :
  assert property (@(posedge clk_i) !rst_ni || books_fit);
`else
  `KSC_ASSERT(WordExact, word_valid |-> word_exact)
  `KSC_ASSERT(WordInSegment, word_valid |-> segment_open)
  `KSC_ASSERT(PackerMatches, packer_matches)
  `KSC_ASSERT(AccMatches, acc_matches)
  `KSC_ASSERT(PendingMatches, pending_matches)
  `KSC_ASSERT(BooksFit, books_fit)
`endif

endmodule
