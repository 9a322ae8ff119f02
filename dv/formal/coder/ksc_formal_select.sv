// Proof harness of the coder's coding choice (the byte and choice stages of
// ksc_tx_coder_size) against the specification's choice (ksc_formal_choose):
// for any bit counts of SPARSE and RICE k = 2 to 6 at a round's end, any
// distance code from 1 to 12 and any compression mode, the round handed to
// pass two carries the coding and the length that the specification sends
// (shortest in bytes, ties to the lowest coding number, forced modes with
// the RAW fall-back, ties between RICE k to the smaller k), and an erasure
// round carries its cause.
//
// The proof cuts the sizing stage's totals free (the registers total_*_q),
// so they hold any value in every cycle; the harness keeps each set of
// totals that is marked valid and checks the round one cycle later. Its
// input rule is that the round's distance code is valid, which the ingest
// and the transmit registers keep (a COMMIT with an invalid distance is
// refused). The sizing proof shows that the totals are the round's bit
// counts. Invariant for the induction: the pick stage holds the bytes of
// the kept totals (PickMatches).
`include "ksc_assert.svh"

module ksc_formal_select
  import ksc_pkg::*;
  import ksc_tx_coder_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_i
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
  logic unused_decision_valid;
  ksc_pair_decision_t unused_decision;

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
      // PAIR is never allowed here, so the proof covers the seven independent codings
      .pair_allowed_i  ('0),
      .decision_valid_o(unused_decision_valid),
      .decision_o      (unused_decision)
  );

  // The totals, free after the cut
  logic total_valid;
  logic [KSC_SIZE_BITS_W-1:0] total_sparse;
  logic [KSC_RICE_CODINGS-1:0][KSC_SIZE_BITS_W-1:0] total_rice;
  logic [KSC_DIST_W-1:0] total_distance;
  ksc_comp_mode_e total_mode;
  ksc_round_status_e total_status;

  assign total_valid = u_size.total_valid_q;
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

  // The round of the kept totals, one cycle later
  logic kept_q;
  ksc_round_status_e status_q;
  logic [2:0] coding_q;
  logic [BytesW-1:0] length_q;
  logic [KSC_NUM_CODINGS-1:0][BytesW-1:0] bytes_q;
  logic [KSC_DIST_W-1:0] distance_q;
  ksc_comp_mode_e mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= 1'b0;
      status_q <= ROUND_OK;
      coding_q <= '0;
      length_q <= '0;
      bytes_q <= '0;
      distance_q <= '0;
      mode_q <= COMP_AUTO;
    end else begin
      kept_q <= total_valid;
      if (total_valid) begin
        status_q <= total_status;
        coding_q <= coding;
        length_q <= length;
        bytes_q <= bytes;
        distance_q <= total_distance;
        mode_q <= total_mode;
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

  always_comb begin
    choice_exact = (round_valid == kept_q);
    if (kept_q) begin
      unique case (status_q)
        ROUND_OK: begin
          choice_exact = choice_exact && (round.desc.kind == SEG_DATA) &&
              (round.desc.coding == coding_q) && (BytesW'(round.desc.length) == length_q);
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
      (u_size.pick_rice_coding_q == rice_best)));

`ifdef FORMAL
  // Valid distance codes only
  always_comb begin
    if (rst_ni && total_valid) begin
      assume (ksc_distance_valid(total_distance));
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
