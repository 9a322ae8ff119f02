// Proof harness of the PAIR engine's walk and merge (ksc_rx_recon_pair)
// against the specification's pair decoder (ksc_formal_pair_decode). At
// distance code DIST_CODE a round is one word, so every PAIR segment is one
// payload word and one merged word, which must be D(r - 1) under the repeat
// mask united with N(r). The reference store is modelled by its read rule:
// the address is registered a cycle ahead, and the data of a read shows in the
// next cycle and holds until the next read.
`include "ksc_assert.svh"

module ksc_formal_pair
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1,
    // Payloads from the specification's pair encoder for free events of
    // round r, instead of free payload bytes
    parameter bit SPEC_SOURCE = 1'b0,
    // Ties the owed words to the engine's output entries, and takes a word
    // whenever all three entries are full (for the induction)
    parameter bit INDUCTION = 1'b0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          init_i,
    input logic                          start_i,
    input logic [      KSC_LEN_W-1:0]    length_i,
    input logic [     KSC_WORD_W-1:0]    word_i,
    input logic [     KSC_WORD_W-1:0]    previous_i,
    input logic [     KSC_WORD_W-1:0]    events_i,
    input logic [    KSC_ROUND_W-1:0]    round_i,
    input logic [    KSC_PATCH_W-1:0]    patch_i,
    input logic                          every_i,
    input logic                          out_ready_i
);

  localparam int unsigned Distance = 2 * int'(DIST_CODE) + 1;
  localparam int unsigned Stabilizers = Distance * Distance - 1;
  localparam int unsigned RawBytes = (Stabilizers + 7) / 8;
  localparam int unsigned RawBits = 8 * RawBytes;
  localparam logic [KSC_WORD_W-1:0] EventMask = KSC_WORD_W'((65'd1 << Stabilizers) - 1);
  localparam int unsigned Queue = 5;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // The reference of round r - 1 and its tag
  logic [KSC_WORD_W-1:0] previous;
  logic [KSC_COUNT_W-1:0] previous_count;
  ksc_recon_ref_tag_t tag;

  assign previous = previous_i & EventMask;

  always_comb begin
    previous_count = '0;
    for (int unsigned b = 0; b < Stabilizers; b++) begin
      previous_count = previous_count + KSC_COUNT_W'(previous[b]);
    end
    tag = '0;
    tag.valid = 1'b1;
    tag.round = round_i - 1'b1;
    tag.distance = DIST_CODE;
    tag.count = previous_count;
    tag.mask[0] = (previous != '0);
  end

  logic [KSC_LEN_W-1:0] length;
  logic [KSC_WORD_W-1:0] word;
  logic [3:0] bytes;
  logic [KSC_WORD_W-1:0] payload;

  if (SPEC_SOURCE) begin : gen_spec_source
    ksc_formal_pair_encode #(
        .DIST_CODE(DIST_CODE)
    ) u_encode (
        .prev_events_i  (previous),
        .events_i       (events_i & EventMask),
        .mode_i         (COMP_AUTO),
        .pair_mode_i    (PAIR_ALWAYS),
        .may_pair_i     (1'b1),
        .coding_o       (),
        .length_o       (),
        .payload_o      (),
        .pair_length_o  (length),
        .pair_payload_o (word),
        .alone_coding_o (),
        .alone_length_o (),
        .alone_payload_o()
    );
  end else begin : gen_free_source
    assign length = length_i;
    assign word = word_i;
  end

  assign bytes = 4'(length);

  always_comb begin
    payload = '0;
    for (int unsigned b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) < bytes) begin
        payload[8*b+:8] = word[8*b+:8];
      end
    end
  end

  logic match;
  logic ready;
  logic start;
  logic read;
  logic [KSC_RECON_REF_ADDR_W-1:0] read_address_next;
  logic [KSC_RECON_REF_ADDR_W-1:0] read_address_q;
  logic [KSC_RECON_REF_ADDR_W-1:0] base_now;
  logic [KSC_RECON_REF_ADDR_W-1:0] base_q;
  logic [KSC_ROUND_W-1:0] round_last_q;
  logic [KSC_PATCH_W-1:0] patch_last_q;
  logic mask_last_q;
  logic [KSC_WORD_W-1:0] read_data_q;
  logic [KSC_WORD_W-1:0] reference_q;
  logic out_valid;
  logic [KSC_WORD_W-1:0] out_word;
  logic out_last;
  logic [KSC_BEAT_W-1:0] out_number;

  // The engine takes its round, patch and tag mask from the cycle before the
  // start, as the front end holds them from the sizing cycle on
  logic inputs_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_last_q <= '0;
      patch_last_q <= '0;
      mask_last_q <= 1'b0;
    end else begin
      round_last_q <= round_i;
      patch_last_q <= patch_i;
      mask_last_q <= tag.mask[0];
    end
  end

  assign inputs_held = (round_i == round_last_q) && (patch_i == patch_last_q) &&
      (tag.mask[0] == mask_last_q);

  // The front end starts a segment only when the engine is ready and the tag
  // matches, with its one payload word
  assign start = start_i && ready && match && (length != '0) &&
      (32'(length) <= 32'(RawBytes)) && inputs_held;

  ksc_rx_recon_pair u_pair (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inner_i     (word[2:0]),
      .patch_i     (patch_i),
      .length_i    (length),
      .distance_i  (DIST_CODE),
      .round_i     (round_i),
      .tag_i       (tag),
      .match_o     (match),
      .inner_bound_o(),
      .ready_o     (ready),
      .start_i     (start),
      .every_word_i(every_i),
      .word_valid_i(start),
      .word_ready_o(),
      .word_i      (word),
      .word_bytes_i(bytes),
      .word_last_i (1'b1),
      .read_o      (read),
      .read_address_next_o(read_address_next),
      .read_data_i (read_data_q),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready_i),
      .out_word_o  (out_word),
      .out_last_o  (out_last),
      .out_number_o(out_number),
      .count_o     (),
      .busy_o      ()
  );

  // Reference store reads: one word per round at these distances
  assign base_now = ksc_recon_ref_address(KSC_ROUND_SLOT_W'(round_i - 1'b1), patch_i, '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
      reference_q <= '0;
      read_address_q <= '0;
      base_q <= '0;
    end else begin
      read_address_q <= read_address_next;
      if (start) begin
        reference_q <= previous;
        base_q <= base_now;
      end
      if (read) begin
        read_data_q <= (read_address_q != (start ? base_now : base_q)) ? '0 :
            (start ? previous : reference_q);
      end
    end
  end

  // The merged word that the specification gives each started segment
  logic [KSC_WORD_W-1:0] expected;
  logic reference_missing;

  ksc_formal_pair_decode #(
      .DIST_CODE(DIST_CODE),
      .MAX_BITS (RawBits)
  ) u_spec (
      .coding_i     (3'(CODING_PAIR)),
      .length_i     (length),
      .payload_i    (payload[RawBits-1:0]),
      .prev_events_i(previous),
      .events_o     (expected),
      .reference_o  (reference_missing)
  );

  logic [Queue-1:0][KSC_WORD_W-1:0] owed_q;
  logic [2:0] owed_count_q;
  logic out_take;

  assign out_take = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_count_q <= '0;
    end else begin
      automatic logic [Queue-1:0][KSC_WORD_W-1:0] next = owed_q;
      automatic logic [2:0] count = owed_count_q;
      if (out_take) begin
        for (int i = 0; i < Queue - 1; i++) begin
          next[i] = next[i+1];
        end
        count = count - 1'b1;
      end
      if (start) begin
        next[count] = expected;
        count = count + 1'b1;
      end
      owed_q <= next;
      owed_count_q <= count;
    end
  end

  // PairExact: each merged word is the next one owed, word 0 and the last of
  // its segment; MatchMeansDecodable: a matching tag leaves room for the mask
  logic pair_exact;
  logic match_decodable;

  assign pair_exact = !out_take || ((owed_count_q != '0) && (out_word == owed_q[0]) &&
      (out_number == '0) && out_last);
  assign match_decodable = !start || !reference_missing;

`ifdef FORMAL
  if (INDUCTION) begin : gen_induction
    logic entries_match;

    always_comb begin
      entries_match = (32'(owed_count_q) == 32'(u_pair.out_count_q) + 32'(u_pair.active_q)) &&
          (u_pair.out_count_q <= 2'd3);
      for (int i = 0; i < 3; i++) begin
        if ((2'(i) < u_pair.out_count_q) && ((u_pair.out_q[i].data != owed_q[i]) ||
            (u_pair.out_q[i].number != '0) || !u_pair.out_q[i].last)) begin
          entries_match = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume ((u_pair.out_count_q != 2'd3) || out_ready_i);
      end
    end

    EntriesMatch :
    assert property (@(posedge clk_i) !rst_ni || entries_match);
  end

  PairExact :
  assert property (@(posedge clk_i) !rst_ni || pair_exact);
  MatchDecodable :
  assert property (@(posedge clk_i) !rst_ni || match_decodable);
  OwedFits :
  assert property (@(posedge clk_i) !rst_ni || (owed_count_q <= 3'(Queue - 1)));
`else
  `KSC_ASSERT(PairExact, pair_exact)
  `KSC_ASSERT(MatchDecodable, match_decodable)
  `KSC_ASSERT(OwedFits, owed_count_q <= 3'(Queue - 1))
`endif

  logic unused;

  assign unused = ^{patch_i, init_i, length_i, word_i, events_i};

endmodule
