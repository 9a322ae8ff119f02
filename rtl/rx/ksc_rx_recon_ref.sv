// Reference store of one link for pair coding. Each decoded DATA segment
// fills one of two event bitmaps, from the decoder's indices or from RAW
// words, and a full bitmap is then written into slot round mod 4 of its patch,
// one word with an event per cycle through a write register, and its tag is
// set with the last word. The tags sit in flops, the strobe of round q or a
// round counter write clears them, and a lookup in the cycle a tag is set
// gets the new tag. The RAM reads from an address register that the PAIR
// engine loads a cycle ahead of each read.
`include "ksc_assert.svh"

module ksc_rx_recon_ref
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          strobe_i,
    input  logic               [         KSC_ROUND_W-1:0]                 round_i,
    input  logic                                                          clear_i,
    input  logic                                                          capture_start_i,
    input  logic               [         KSC_PATCH_W-1:0]                 capture_patch_i,
    input  logic               [         KSC_ROUND_W-1:0]                 capture_round_i,
    input  logic               [          KSC_DIST_W-1:0]                 capture_distance_i,
    input  logic               [               LANES-1:0]                 capture_index_valid_i,
    input  logic               [               LANES-1:0][KSC_STAB_W-1:0] capture_index_i,
    input  logic                                                          capture_end_i,
    input  logic                                                          capture_word_valid_i,
    input  logic                                                          capture_word_first_i,
    input  logic                                                          capture_word_last_i,
    input  logic               [          KSC_WORD_W-1:0]                 capture_word_i,
    output logic                                                          capture_ready_o,
    output logic                                                          settled_o,
    output logic                                                          patch_settled_o,
    input  logic               [         KSC_PATCH_W-1:0]                 lookup_patch_i,
    input  logic               [    KSC_ROUND_SLOT_W-1:0]                 lookup_slot_i,
    output ksc_recon_ref_tag_t                                            lookup_tag_o,
    output logic                                                          lookup_bypass_o,
    input  logic                                                          read_i,
    input  logic               [KSC_RECON_REF_ADDR_W-1:0]                 read_address_next_i,
    output logic               [          KSC_WORD_W-1:0]                 read_data_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned Words = KSC_MAX_BEATS;
  localparam int unsigned BitmapW = Words * KSC_WORD_W;
  localparam int unsigned Depth = KSC_REF_WORDS;
  localparam int unsigned AddrW = KSC_RECON_REF_ADDR_W;
  localparam int unsigned Slots = KSC_REF_SLOTS;
  localparam int unsigned Patches = KSC_MAX_PATCHES;

  typedef enum logic [1:0] {
    BUFFER_IDLE = 2'd0,
    BUFFER_FILL = 2'd1,
    BUFFER_FULL = 2'd2
  } buffer_state_e;

  function automatic logic [6:0] word_events(input logic [KSC_WORD_W-1:0] word);
    logic [6:0] total;
    total = '0;
    for (int b = 0; b < KSC_WORD_W; b++) begin
      total = total + 7'(word[b]);
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Bitmaps
  // ---------------------------------------------------------------------------

  buffer_state_e [Buffers-1:0] state_q;
  logic [Buffers-1:0][BitmapW-1:0] bits_q;
  logic [Buffers-1:0][KSC_PATCH_W-1:0] patch_q;
  logic [Buffers-1:0][KSC_ROUND_W-1:0] round_q;
  logic [Buffers-1:0][KSC_DIST_W-1:0] distance_q;
  logic [Buffers-1:0][KSC_COUNT_W-1:0] count_q;
  logic [Buffers-1:0] cancel_q;
  logic [Buffers-1:0][KSC_BEAT_W-1:0] word_q;
  logic [Buffers-1:0][Words-1:0] written_q;
  logic [Buffers-1:0][Words-1:0] nonzero_q;
  logic [Buffers-1:0][AddrW-1:0] base_q;
  logic next_q;
  logic fill_q;
  logic drain_q;

  logic start;
  logic word_target;
  logic [BitmapW-1:0] index_bits;
  logic [KSC_COUNT_W-1:0] index_count;
  logic [KSC_COUNT_W-1:0] word_count;
  logic [Words-1:0] index_words;

  // Indices belong to the capture that is filling, also in the cycle that
  // starts the next one. A word capture starts with its first word.
  assign start = capture_start_i || (capture_word_valid_i && capture_word_first_i);
  assign word_target = capture_word_first_i ? next_q : fill_q;

  always_comb begin
    index_bits  = '0;
    index_count = '0;
    index_words = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (capture_index_valid_i[lane]) begin
        index_bits[capture_index_i[lane]] = 1'b1;
        index_count = index_count + 1'b1;
        index_words[capture_index_i[lane][KSC_STAB_W-1-:KSC_BEAT_W]] = 1'b1;
      end
    end
  end

  assign word_count = KSC_COUNT_W'(word_events(capture_word_i));

  // ---------------------------------------------------------------------------
  // Drain into the RAM
  // ---------------------------------------------------------------------------

  logic [Words-1:0] nonzero;
  logic [Words-1:0] remaining;
  logic [Words-1:0] pick;
  logic [KSC_BEAT_W-1:0] pick_word;
  logic draining;
  logic drain_done;
  logic drain_cancel;
  logic ram_write;
  logic [AddrW-1:0] ram_waddr;
  logic [KSC_WORD_W-1:0] ram_wdata;
  logic write_q;
  logic [AddrW-1:0] write_addr_q;
  logic [KSC_WORD_W-1:0] write_data_q;
  logic [AddrW-1:0] read_address_q;

  // Words with an event are flagged as they fill, so the drain's pick and
  // address come from flags and the row's base address
  assign nonzero = nonzero_q[drain_q];

  assign remaining = nonzero & ~written_q[drain_q];
  assign pick = remaining & (~remaining + 1'b1);

  always_comb begin
    pick_word = '0;
    for (int w = 0; w < Words; w++) begin
      if (pick[w]) begin
        pick_word = pick_word | KSC_BEAT_W'(w);
      end
    end
  end

  // The last word and the tag go in the same cycle
  assign draining = state_q[drain_q] == BUFFER_FULL;
  assign drain_done = draining && ((remaining & (remaining - 1'b1)) == '0);
  assign drain_cancel = cancel_q[drain_q] || clear_i ||
      (strobe_i && (round_q[drain_q][KSC_ROUND_SLOT_W-1:0] == round_i[KSC_ROUND_SLOT_W-1:0]));

  assign ram_write = draining && (remaining != '0);
  assign ram_waddr = base_q[drain_q] + AddrW'(pick_word);
  assign ram_wdata = bits_q[drain_q][pick_word*KSC_WORD_W+:KSC_WORD_W];

  // The write register keeps the pick out of the RAM's address path. A word is
  // read at the earliest two cycles after its tag is set, so it is in the RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
    end else begin
      write_q <= ram_write;
      if (ram_write) begin
        write_addr_q <= ram_waddr;
        write_data_q <= ram_wdata;
      end
    end
  end

  // The read address register is loaded in every cycle, so that the RAM's
  // address pins start at a flop. The engine gives the next read's address,
  // or the first word of its next segment while it has nothing to read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_address_q <= '0;
    end else begin
      read_address_q <= read_address_next_i;
    end
  end

  ksc_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(KSC_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_q),
      .waddr_i(write_addr_q),
      .wdata_i(write_data_q),
      .re_i   (read_i),
      .raddr_i(read_address_q),
      .rdata_o(read_data_o)
  );

  assign capture_ready_o = (state_q[next_q] == BUFFER_IDLE) || (drain_done && (drain_q == next_q));

  // A capture older than the slots on its first cycle is dropped. A counter
  // write can land between a segment's head and the start of its capture, and
  // its strobe has then already cleared the slot that the capture would fill.
  logic capture_stale;

  assign capture_stale = (round_i - capture_round_i) >= KSC_ROUND_W'(Slots);
  assign settled_o = (state_q[0] == BUFFER_IDLE) && (state_q[1] == BUFFER_IDLE);

  // Nothing on its way into the store for the patch looked up
  always_comb begin
    patch_settled_o = 1'b1;
    for (int b = 0; b < Buffers; b++) begin
      if (state_q[b] != BUFFER_IDLE && patch_q[b] == lookup_patch_i) begin
        patch_settled_o = 1'b0;
      end
    end
  end

  for (genvar b = 0; b < Buffers; b++) begin : gen_buffer
    logic take;
    logic index_hit;
    logic word_hit;
    logic lose;
    logic [KSC_BEAT_W-1:0] word_at;

    assign take = start && (next_q == 1'(b));
    assign index_hit = (state_q[b] == BUFFER_FILL) && (fill_q == 1'(b)) && !capture_word_valid_i;
    assign word_hit = capture_word_valid_i && (word_target == 1'(b));
    assign word_at = take ? '0 : word_q[b];
    assign lose = clear_i ||
        (strobe_i && (round_q[b][KSC_ROUND_SLOT_W-1:0] == round_i[KSC_ROUND_SLOT_W-1:0]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[b] <= BUFFER_IDLE;
        bits_q[b] <= '0;
        patch_q[b] <= '0;
        round_q[b] <= '0;
        distance_q[b] <= '0;
        count_q[b] <= '0;
        cancel_q[b] <= 1'b0;
        word_q[b] <= '0;
        written_q[b] <= '0;
        nonzero_q[b] <= '0;
        base_q[b] <= '0;
      end else begin
        if (drain_q == 1'(b) && draining) begin
          written_q[b] <= written_q[b] | pick;
          if (drain_done) begin
            state_q[b]   <= BUFFER_IDLE;
            written_q[b] <= '0;
          end
        end

        if (state_q[b] != BUFFER_IDLE && lose) begin
          cancel_q[b] <= 1'b1;
        end

        if (take) begin
          state_q[b] <= BUFFER_FILL;
          patch_q[b] <= capture_patch_i;
          round_q[b] <= capture_round_i;
          distance_q[b] <= capture_distance_i;
          cancel_q[b] <= clear_i || capture_stale;
          word_q[b] <= '0;
          written_q[b] <= '0;
          bits_q[b] <= '0;
          count_q[b] <= '0;
          nonzero_q[b] <= '0;
          base_q[b] <= ksc_recon_ref_address(capture_round_i[KSC_ROUND_SLOT_W-1:0], capture_patch_i,
                                             '0);
        end

        if (index_hit) begin
          bits_q[b]  <= bits_q[b] | index_bits;
          nonzero_q[b] <= nonzero_q[b] | index_words;
          count_q[b] <= count_q[b] + index_count;
          if (capture_end_i) begin
            state_q[b] <= BUFFER_FULL;
          end
        end

        if (word_hit) begin
          bits_q[b][word_at*KSC_WORD_W+:KSC_WORD_W] <= capture_word_i;
          nonzero_q[b][word_at] <= capture_word_i != '0;
          word_q[b] <= word_at + 1'b1;
          count_q[b] <= (take ? '0 : count_q[b]) + word_count;
          if (capture_word_last_i) begin
            state_q[b] <= BUFFER_FULL;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= 1'b0;
      fill_q  <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      if (start) begin
        next_q <= !next_q;
        fill_q <= next_q;
      end
      if (drain_done) begin
        drain_q <= !drain_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  ksc_recon_ref_tag_t [Slots-1:0][Patches-1:0] tags_q;
  ksc_recon_ref_tag_t drained_tag;

  // The tag that the drain's last word sets
  always_comb begin
    drained_tag.valid = !drain_cancel;
    drained_tag.round = round_q[drain_q];
    drained_tag.distance = distance_q[drain_q];
    drained_tag.count = count_q[drain_q];
    drained_tag.mask = nonzero;
  end

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    for (genvar p = 0; p < Patches; p++) begin : gen_patch
      logic write;

      assign write = drain_done &&
          (round_q[drain_q][KSC_ROUND_SLOT_W-1:0] == KSC_ROUND_SLOT_W'(s)) &&
          (patch_q[drain_q] == KSC_PATCH_W'(p));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tags_q[s][p] <= '0;
        end else if (clear_i || (strobe_i && round_i[KSC_ROUND_SLOT_W-1:0] == KSC_ROUND_SLOT_W'(s))) begin
          tags_q[s][p].valid <= 1'b0;
        end else if (write) begin
          tags_q[s][p] <= drained_tag;
        end
      end

      // A valid slot is at most four rounds old, and only in the cycle of
      // the strobe that clears it
      `KSC_ASSERT(TagAge,
                  (tags_q[s][p].valid && !clear_i) |->
                  ((round_i - tags_q[s][p].round) <= KSC_ROUND_W'(Slots)))
      `KSC_ASSERT(
          TagInItsSlot,
          tags_q[s][p].valid |-> (tags_q[s][p].round[KSC_ROUND_SLOT_W-1:0] == KSC_ROUND_SLOT_W'(s)))
    end
  end

  // Bypass: the tag set in this cycle, once no other capture holds the patch
  logic lookup_written;

  assign lookup_written = drain_done && (patch_q[drain_q] == lookup_patch_i) &&
      (round_q[drain_q][KSC_ROUND_SLOT_W-1:0] == lookup_slot_i) &&
      !(clear_i || (strobe_i && round_i[KSC_ROUND_SLOT_W-1:0] == lookup_slot_i));
  assign lookup_bypass_o = drain_done && (patch_q[drain_q] == lookup_patch_i) &&
      ((state_q[!drain_q] == BUFFER_IDLE) || (patch_q[!drain_q] != lookup_patch_i));

  assign lookup_tag_o = lookup_written ? drained_tag : tags_q[lookup_slot_i][lookup_patch_i];

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {strobe_i, clear_i, capture_start_i, capture_end_i,
                                   capture_word_valid_i, read_i})
  `KSC_ASSERT(StartWhenReady, start |-> capture_ready_o)
  `KSC_ASSERT(ReadAddressInRange, {1'b0, read_address_next_i} < (AddrW + 1)'(Depth))
  `KSC_ASSERT(OneCaptureKind, !(capture_start_i && capture_word_valid_i))
  `KSC_ASSERT(EndWhileFilling, capture_end_i |-> (state_q[fill_q] == BUFFER_FILL))
  `KSC_ASSERT(IndicesWhileFilling,
              (capture_index_valid_i != '0) |-> (state_q[fill_q] == BUFFER_FILL))
  `KSC_ASSERT(
      WordsFit,
      (capture_word_valid_i && !capture_word_first_i) |-> (state_q[fill_q] == BUFFER_FILL && word_q[fill_q] < KSC_BEAT_W'(Words)))
  `KSC_ASSERT(OneFilling, !(state_q[0] == BUFFER_FILL && state_q[1] == BUFFER_FILL))
  `KSC_COVER(BothBuffersBusy, state_q[0] != BUFFER_IDLE && state_q[1] != BUFFER_IDLE)
  `KSC_COVER(EmptyRound, drain_done && nonzero == '0)
  `KSC_COVER(TagBypass, lookup_written && lookup_bypass_o)

  for (genvar w = 0; w < Words; w++) begin : gen_flag_checks
    `KSC_ASSERT(NonzeroFlags, (state_q[drain_q] == BUFFER_FULL) |->
                (nonzero_q[drain_q][w] == (bits_q[drain_q][w*KSC_WORD_W+:KSC_WORD_W] != '0)))
  end

endmodule
