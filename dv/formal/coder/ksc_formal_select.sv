// Proof harness of the coder's coding choice (the byte and choice stages of
// ksc_tx_coder_size) against the specification's choice (ksc_formal_choose):
// for any bit counts of SPARSE and RICE k = 2 to 6 at a round's end, any
// distance code from 1 to 12 and any compression mode, the round handed to
// pass two carries the coding and the length that the specification sends
// (shortest in bytes, ties to the lowest coding number, forced modes with
// the RAW fall-back, ties between RICE k to the smaller k), and an erasure
// round carries its cause. With PAIR_FREE set, pair-allowed is free too and
// the check covers the PAIR decision: PAIR is sent under AUTO only when
// strictly shorter than the coding the mode gives, under ALWAYS when within
// the RAW bytes, with the specification's inner coding and length.
//
// The proof cuts the sizing stage's totals free (the registers total_*_q),
// so they hold any value in every cycle; the harness keeps each set of
// totals that is marked valid and checks the round one cycle later. Its
// input rules are that the round's distance code is valid, which the ingest
// and the transmit registers keep (a COMMIT with an invalid distance is
// refused), and that the PAIR totals are within what a round can give. The
// sizing proof shows that the totals are the round's bit counts. Invariant
// for the induction: the pick stage holds the bytes of the kept totals
// (PickMatches).
`include "ksc_assert.svh"

module ksc_formal_select
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
#(
    parameter bit PAIR_FREE = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       init_i,
    input logic [KSC_MAX_PATCHES-1:0] pair_allowed_i
);

  localparam int unsigned BytesW = KSC_SIZE_BYTES_W;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic round_valid;
  ksc_coder_round_t round;
  logic unused_ready;
  logic unused_we;
  logic [KSC_STORE_ADDR_W-1:0] unused_waddr;
  logic [KSC_STORE_W-1:0] unused_wdata;

  logic [KSC_WORD_W-1:0] unused_prev;
  logic [KSC_MASK_BANKS-1:0] unused_mask_we;
  logic [KSC_MASK_BANKS-1:0][KSC_MASK_BANK_ADDR_W-1:0] unused_mask_waddr;
  logic [KSC_MASK_BANKS-1:0][KSC_WORD_W-1:0] unused_mask_wdata;
  logic decision_valid;
  ksc_pair_decision_t decision;
  logic [KSC_MAX_PATCHES-1:0] pair_allowed;

  // Without PAIR_FREE the proof covers the seven independent codings only
  assign pair_allowed = PAIR_FREE ? pair_allowed_i : '0;

  ksc_tx_coder_size u_size (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (1'b0),
      .evt_ready_o     (unused_ready),
      .evt_i           ('0),
      .store_we_o      (unused_we),
      .store_waddr_o   (unused_waddr),
      .store_wdata_o   (unused_wdata),
      .round_valid_o   (round_valid),
      .round_o         (round),
      .free_valid_i    (1'b0),
      .free_words_i    ('0),
      .prev_wdata_o    (unused_prev),
      .mask_we_o       (unused_mask_we),
      .mask_waddr_o    (unused_mask_waddr),
      .mask_wdata_o    (unused_mask_wdata),
      .pair_allowed_i  (pair_allowed),
      .decision_valid_o(decision_valid),
      .decision_o      (decision)
  );

  // The totals, free after the cut
  logic total_valid;
  logic [KSC_SIZE_BITS_W-1:0] total_sparse;
  logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] total_rice;
  logic [KSC_DIST_W-1:0] total_distance;
  ksc_comp_mode_e total_mode;
  ksc_round_status_e total_status;
  logic [KSC_SIZE_BITS_W-1:0] total_new_sparse;
  logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] total_new_rice;
  logic [KSC_MASK_LEN_W-1:0] total_mask;

  assign total_valid = u_size.total_valid_q;
  assign total_new_sparse = u_size.total_new_sparse_q;
  assign total_new_rice = u_size.total_new_rice_q;
  assign total_mask = u_size.total_mask_q;
  assign total_sparse = u_size.total_sparse_q;
  assign total_rice = u_size.total_rice_q;
  assign total_distance = u_size.total_round_q.distance;
  assign total_mode = u_size.total_round_q.comp_mode;
  assign total_status = u_size.total_round_q.status;

  // Bytes of all seven codings, as the specification counts them
  logic [KSC_NUM_CODINGS-1:0][BytesW-1:0] bytes;

  always_comb begin
    bytes[CODING_RAW] = BytesW'(ksc_raw_bytes(total_distance));
    bytes[CODING_SPARSE] = BytesW'(((KSC_SIZE_BITS_W + 1)'(total_sparse) + 7) >> 3);
    for (int unsigned k = 0; k < KSC_RICE_CODINGS; k++) begin
      bytes[CODING_RICE2+k] = BytesW'(((KSC_SIZE_BITS_W + 1)'(total_rice[k]) + 7) >> 3);
    end
  end

  logic [2:0] coding;
  logic [BytesW-1:0] length;

  ksc_formal_choose #(
      .BYTES_W(BytesW)
  ) u_choose (
      .bytes_i (bytes),
      .mode_i  (total_mode),
      .coding_o(coding),
      .length_o(length)
  );

  // PAIR as the specification sizes it: the inner coding with the fewest
  // bits for N(r), ties to the lower code, NONE when N(r) is empty (its
  // SPARSE bits are zero then and only then), and ceil((3 + m + bits) / 8)
  localparam int unsigned PairBitsW = KSC_SIZE_BITS_W + 2;

  logic [KSC_RICE_CODINGS:0][KSC_SIZE_BITS_W-1:0] new_bits;
  logic [2:0] inner;
  logic [PairBitsW-1:0] pair_bits;
  logic [BytesW-1:0] pair_bytes;

  always_comb begin
    new_bits[0] = total_new_sparse;
    for (int unsigned k = 0; k < KSC_RICE_CODINGS; k++) begin
      new_bits[1+k] = total_new_rice[k];
    end
    inner = INNER_SPARSE;
    for (int unsigned c = INNER_RICE2; c <= INNER_RICE6; c++) begin
      if (new_bits[c-1] < new_bits[inner-1]) begin
        inner = 3'(c);
      end
    end
    if (total_new_sparse == '0) begin
      inner = INNER_NONE;
    end
    pair_bits = PairBitsW'(KSC_INNER_CODING_W) + PairBitsW'(total_mask) +
        ((inner == INNER_NONE) ? '0 : PairBitsW'(new_bits[inner-1]));
    pair_bytes = BytesW'((pair_bits + PairBitsW'(7)) >> 3);
  end

  // The round of the kept totals, one cycle later
  logic kept_q;
  ksc_round_status_e status_q;
  logic [2:0] coding_q;
  logic [BytesW-1:0] length_q;
  logic [KSC_NUM_CODINGS-1:0][BytesW-1:0] bytes_q;
  logic [KSC_DIST_W-1:0] distance_q;
  ksc_comp_mode_e mode_q;
  logic [2:0] inner_q;
  logic [BytesW-1:0] pair_bytes_q;
  logic [KSC_MASK_LEN_W-1:0] mask_q;
  logic [KSC_PATCH_W-1:0] patch_q;
  logic may_pair_round_q;
  ksc_pair_mode_e pair_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= 1'b0;
      status_q <= ROUND_OK;
      coding_q <= '0;
      length_q <= '0;
      bytes_q <= '0;
      distance_q <= '0;
      mode_q <= COMP_AUTO;
      inner_q <= '0;
      pair_bytes_q <= '0;
      mask_q <= '0;
      patch_q <= '0;
      may_pair_round_q <= 1'b0;
      pair_mode_q <= PAIR_OFF;
    end else begin
      kept_q <= total_valid;
      if (total_valid) begin
        status_q <= total_status;
        coding_q <= coding;
        length_q <= length;
        bytes_q <= bytes;
        distance_q <= total_distance;
        mode_q <= total_mode;
        inner_q <= inner;
        pair_bytes_q <= pair_bytes;
        mask_q <= total_mask;
        patch_q <= u_size.total_round_q.patch;
        may_pair_round_q <= (total_status == ROUND_OK) && u_size.total_round_q.prev_data &&
            !u_size.total_round_q.reset;
        pair_mode_q <= u_size.total_round_q.pair_mode;
      end
    end
  end

  logic choice_exact;
  logic pick_matches;
  logic [2:0] rice_best;

  // The shortest RICE k of the kept totals, ties to the smaller k
  always_comb begin
    rice_best = CODING_RICE2;
    for (int unsigned c = CODING_RICE3; c <= CODING_RICE6; c++) begin
      if (bytes_q[c] < bytes_q[rice_best]) begin
        rice_best = 3'(c);
      end
    end
  end

  // PAIR is sent if the round may pair (pair-allowed of its patch is
  // sampled in the cycle of the decision) and its pair mode takes it
  logic may_pair;
  logic send_pair;

  assign may_pair = may_pair_round_q && pair_allowed[patch_q];

  always_comb begin
    unique case (pair_mode_q)
      PAIR_AUTO: send_pair = may_pair && (pair_bytes_q < length_q);
      PAIR_ALWAYS: send_pair = may_pair && (pair_bytes_q <= bytes_q[CODING_RAW]);
      default: send_pair = 1'b0;
    endcase
  end

  always_comb begin
    choice_exact = (round_valid == kept_q) &&
        (decision_valid == (kept_q && status_q == ROUND_OK));
    if (kept_q) begin
      unique case (status_q)
        ROUND_OK: begin
          choice_exact = choice_exact && (round.desc.kind == SEG_DATA) &&
              (decision.patch == patch_q) && (decision.paired == send_pair) &&
              (round.pair == send_pair);
          if (send_pair) begin
            choice_exact = choice_exact && (round.desc.coding == CODING_PAIR) &&
                (BytesW'(round.desc.length) == pair_bytes_q) && (round.inner == inner_q) &&
                (round.mask_bits == mask_q);
          end else begin
            choice_exact = choice_exact && (round.desc.coding == coding_q) &&
                (BytesW'(round.desc.length) == length_q);
          end
        end
        ROUND_READOUT: begin
          choice_exact = choice_exact && (round.desc.kind == SEG_ERASURE) &&
              (round.desc.coding == ERASE_CAUSE_READOUT);
        end
        ROUND_INCOMPLETE: begin
          choice_exact = choice_exact && (round.desc.kind == SEG_ERASURE) &&
              (round.desc.coding == ERASE_CAUSE_INCOMPLETE);
        end
        default: begin
          choice_exact = choice_exact && (round.desc.kind == SEG_ERASURE) &&
              (round.desc.coding == ERASE_CAUSE_HISTORY);
        end
      endcase
    end
  end

  assign pick_matches = (u_size.pick_valid_q == kept_q) && (!kept_q ||
      ((u_size.pick_round_q.distance == distance_q) &&
      (u_size.pick_round_q.status == status_q) && (u_size.pick_round_q.comp_mode == mode_q) &&
      (BytesW'(u_size.pick_sparse_q) == bytes_q[CODING_SPARSE]) &&
      (BytesW'(u_size.pick_rice_q) == bytes_q[rice_best]) &&
      (u_size.pick_rice_coding_q == rice_best) && (u_size.pick_round_q.patch == patch_q) &&
      (u_size.pick_round_q.pair_mode == pair_mode_q) && ((u_size.pick_round_q.status == ROUND_OK &&
      u_size.pick_round_q.prev_data && !u_size.pick_round_q.reset) == may_pair_round_q) &&
      (u_size.pick_pair_q == pair_bytes_q) && (3'(u_size.pick_inner_q) == inner_q) &&
      (u_size.pick_mask_bits_q == mask_q)));

`ifdef FORMAL
  // Valid distance codes only, and PAIR totals that a round can give: m is
  // at most 624, and no coding of N(r) takes more than 6,240 bits (624
  // indices of 10 bits, while RICE k needs at most 624 (k + 1) + 624 >> k)
  localparam int unsigned NewBitsMax = KSC_MAX_STABILIZERS * KSC_STAB_W;

  always_comb begin
    if (rst_ni && total_valid) begin
      assume (ksc_distance_valid(total_distance));
      assume (total_mask <= KSC_MASK_LEN_W'(KSC_MAX_STABILIZERS));
      assume (total_new_sparse <= KSC_SIZE_BITS_W'(NewBitsMax));
      for (int unsigned k = 0; k < KSC_RICE_CODINGS; k++) begin
        assume (total_new_rice[k] <= KSC_SIZE_BITS_W'(NewBitsMax));
      end
    end
  end

  ChoiceExact :
  assert property (@(posedge clk_i) !rst_ni || choice_exact);
  PickMatches :
  assert property (@(posedge clk_i) !rst_ni || pick_matches);
`else
  `KSC_ASSERT(ChoiceExact, choice_exact)
  `KSC_ASSERT(PickMatches, pick_matches)
`endif

endmodule
