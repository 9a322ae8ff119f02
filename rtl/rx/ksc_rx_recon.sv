// Reconstruction engine of one link. The front end takes each segment's head,
// looks the patch up in the map version of its round, reserves the segment's
// cells in the VOQ store and feeds the payload to the decoder, or for a PAIR
// segment to the PAIR engine, which merges it with its reference and feeds the
// merged words to the decoder as RAW words by itself while the front end goes
// on with the next segments. Status segments and failed reservations become a
// single FINAL cell in segment order, bitmap segments run alone, and every DATA
// segment in the round window is decoded for the reference store.
`include "ksc_assert.svh"

module ksc_rx_recon
  import ksc_pkg::*;
  import ksc_rx_recon_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              seg_valid_i,
    output logic                              seg_ready_o,
    input  ksc_rx_payload_t                   seg_i,
    input  ksc_link_map_t                     map_old_i,
    input  ksc_link_map_t                     map_new_i,
    input  ksc_rx_version_t                   version_i,
    input  logic            [KSC_ROUND_W-1:0] round_i,
    input  logic            [KSC_ROUND_W-1:0] round_index_i,
    input  logic                              strobe_i,
    input  logic                              reference_clear_i,
    output logic                              reserve_valid_o,
    output logic            [ KSC_PORT_W-1:0] reserve_port_o,
    output logic            [            8:0] reserve_cells_o,
    input  logic                              reserve_ok_i,
    output logic                              release_valid_o,
    output logic            [ KSC_PORT_W-1:0] release_port_o,
    output logic            [            8:0] release_cells_o,
    output logic                              enq_valid_o,
    output logic            [ KSC_PORT_W-1:0] enq_port_o,
    output ksc_cell_t                         enq_cell_o,
    output logic                              overflow_o,
    output logic                              disabled_o,
    output logic                              aged_o,
    output logic                              report_valid_o,
    output logic            [  KSC_SEQ_W-1:0] report_seq_o,
    output logic                              count_pair_o,
    output logic                              count_reference_o
);

  localparam int unsigned DecodeWidth = 4;
  localparam int unsigned CellsW = KSC_RECON_CELLS_W;
  localparam int unsigned AgeLimit = 3;

  // ---------------------------------------------------------------------------
  // Segment head: map lookup and the cells to reserve
  // ---------------------------------------------------------------------------

  ksc_rx_seg_desc_t head;
  logic head_new;
  ksc_map_entry_t head_entry;
  logic head_enabled;
  logic head_data;
  logic [KSC_COUNT_W-1:0] head_defects;
  logic [KSC_ROUND_W-1:0] head_age;
  logic head_aged;
  logic head_number_aged;
  logic head_pair;

  assign head = seg_i.desc;
  assign head_new = ksc_rx_use_new(
      version_i.new_valid, version_i.switch_reached, version_i.switch_index, head.round_index
  );
  assign head_entry = head_new ? map_new_i[head.patch] : map_old_i[head.patch];
  assign head_enabled = (head_new || version_i.old_valid) && head_entry.enable;
  assign head_data = (head.status == REC_DATA) || (head.status == REC_DATA_RESET);
  assign head_pair = head_data && (head.coding == CODING_PAIR);

  // A segment 3 rounds old is past its cut-off, and a cell of it could land in
  // round r + 4 after the 2-bit round slot is reused, so it is dropped here
  // like a disabled one. Age and slot come from the round index, because a
  // ROUND write makes the numbers jump.
  assign head_age = round_index_i - head.round_index;
  assign head_aged = head_age >= KSC_ROUND_W'(AgeLimit);

  // The reference store is keyed by number and takes only the current number
  // and the three before it. After a ROUND write a young round can carry a
  // number outside that range, and its events are then not kept.
  assign head_number_aged = (round_i - head.round) >= KSC_ROUND_W'(AgeLimit);

  assign head_defects = (head.coding == CODING_RAW) ? head.raw_count :
      ksc_recon_code_bound(head.coding, head.distance, {head.length, 3'b000});

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    RECON_HEAD         = 4'd0,
    RECON_RESERVE      = 4'd1,
    RECON_OVERFLOW     = 4'd2,
    RECON_START        = 4'd3,
    RECON_FEED         = 4'd4,
    RECON_DRAIN        = 4'd5,
    RECON_BITMAP       = 4'd6,
    RECON_BITMAP_OUT   = 4'd7,
    RECON_BITMAP_FINAL = 4'd8,
    RECON_PAIR_WAIT    = 4'd9,
    RECON_PAIR_SIZE    = 4'd10,
    RECON_PAIR_IN      = 4'd11,
    RECON_PAIR_START   = 4'd12
  } recon_state_e;

  recon_state_e state_q;
  ksc_rx_seg_desc_t desc_q;
  ksc_map_entry_t entry_q;
  logic enabled_q;
  logic aged_q;
  logic number_aged_q;
  logic data_q;
  logic bitmap_q;
  logic raw_q;
  logic [KSC_COUNT_W-1:0] defects_q;
  ksc_recon_layout_t layout_q;
  logic words_done_q;
  logic [CellsW-1:0] reserve_cells;
  logic pair_q;
  logic pair_fail_q;
  logic silent_q;
  logic from_pair_q;
  logic word_first_q;
  logic [2:0] inner_q;
  ksc_recon_ref_tag_t tag_q;

  logic take_word;
  logic last_taken;
  logic decode_ready;
  logic [DecodeWidth-1:0] decode_valid;
  logic [DecodeWidth-1:0][KSC_STAB_W-1:0] decode_index;
  logic decode_done;
  logic reserve_go;
  logic reserve_attempt;
  logic start_ok;
  logic context_valid;
  logic context_ready;
  ksc_recon_context_t segment;
  logic backend_idle;
  logic capture;
  logic capture_ready;
  logic reference_settled;
  logic patch_settled;
  logic lookup_settled;
  logic lookup_bypass;
  logic pair_start;
  logic pair_ready;
  logic pair_start_silent;
  logic pair_word_ready;
  logic pair_out_valid;
  logic pair_out_ready;
  logic [KSC_WORD_W-1:0] pair_out_word;
  logic pair_out_last;
  logic pair_busy;
  logic reference_event;

  // PAIR segments that own the decoder (ksc_rx_recon_feed)
  logic pair_owns;
  logic pair_pending;
  logic pair_free;
  logic [KSC_PATCH_W-1:0] pair_patch;
  logic pair_take;
  logic pair_decode_start;
  logic fe_decode_start;
  logic decode_active;

  logic [KSC_WORD_W-1:0] raw_word;
  logic [KSC_COUNT_W-1:0] pair_count;
  logic bitmap_enq;
  ksc_cell_t bitmap_cell;
  logic bitmap_sent_last;

  logic [KSC_ROUND_SLOT_W-1:0] reference_slot;
  logic [KSC_PATCH_W-1:0] lookup_patch;
  logic [KSC_ROUND_SLOT_W-1:0] lookup_slot;
  logic lookup_patch_busy;
  ksc_recon_ref_tag_t lookup_tag;
  logic pair_read;
  logic [KSC_RECON_REF_ADDR_W-1:0] pair_read_address_next;
  logic [KSC_WORD_W-1:0] pair_read_data;
  logic pair_match;
  logic [KSC_COUNT_W-1:0] pair_inner_bound;

  logic head_take;

  // Word source: the segment, or the merged words of a PAIR segment
  logic source_valid;
  logic source_ready;
  logic [KSC_WORD_W-1:0] source_data;
  logic [3:0] source_bytes;
  logic source_last;

  assign source_valid = from_pair_q ? pair_out_valid : seg_valid_i;
  assign source_data = from_pair_q ? pair_out_word : seg_i.data;
  assign source_bytes = from_pair_q ? 4'(KSC_BYTES_PER_WORD) : seg_i.bytes;
  assign source_last = from_pair_q ? pair_out_last : seg_i.last;

  // A DATA segment inside the round window writes its events as the reference
  assign capture = data_q && !aged_q && !number_aged_q;

  // A PAIR segment's bound is the reference's count plus what its inner code
  // can hold, capped at the stabilizer count. The sum and the cap are left to
  // the reservation's cycle, which has time to spare, because the inner
  // bound's multiply fills the sizing cycle.
  logic [  KSC_COUNT_W:0] pair_defects;
  logic [ KSC_STAB_W-1:0] pair_limit;
  logic [KSC_COUNT_W-1:0] defects;

  assign pair_defects = (KSC_COUNT_W + 1)'(defects_q) + (KSC_COUNT_W + 1)'(tag_q.count);
  assign pair_limit   = ksc_stabilizers(desc_q.distance);

  always_comb begin
    defects = defects_q;
    if (pair_q) begin
      defects = (pair_defects > (KSC_COUNT_W + 1)'(pair_limit)) ? KSC_COUNT_W'(pair_limit) :
          KSC_COUNT_W'(pair_defects);
    end
  end

  // The cell count is taken from the registered bound, because the bound's
  // multiply fills the cycle of the head word.
  always_comb begin
    if (!data_q) begin
      reserve_cells = CellsW'(1);
    end else if (bitmap_q) begin
      reserve_cells = CellsW'(ksc_beats(desc_q.distance)) + 1'b1;
    end else if (defects == '0) begin
      reserve_cells = CellsW'(1);
    end else begin
      reserve_cells = CellsW'((defects + 10'd3) >> 2);
    end
  end

  logic status_push;

  // A bitmap segment waits for the back end, the decoder and the PAIR engine
  // to empty and for a free reference bitmap, since it writes its cells and
  // starts its reference capture itself
  always_comb begin
    if (!enabled_q) begin
      reserve_go = 1'b1;
    end else if (data_q && bitmap_q) begin
      reserve_go = backend_idle && !decode_active && capture_ready && !pair_busy && !pair_owns;
    end else begin
      reserve_go = context_ready;
    end
  end

  assign reserve_attempt = (state_q == RECON_RESERVE) && enabled_q && reserve_go;
  assign reserve_valid_o = reserve_attempt || (state_q == RECON_OVERFLOW);
  assign reserve_port_o = entry_q.port;
  assign reserve_cells_o = (state_q == RECON_OVERFLOW) ? CellsW'(1) : reserve_cells;
  assign disabled_o = (state_q == RECON_RESERVE) && !enabled_q && !aged_q;
  assign aged_o = (state_q == RECON_RESERVE) && aged_q;
  assign overflow_o = reserve_attempt && !reserve_ok_i;

  // Words of a segment that is not decoded are dropped as soon as its head is
  // registered
  always_comb begin
    unique case (state_q)
      RECON_RESERVE: source_ready = (reserve_go && (!data_q || aged_q)) || fe_decode_start ||
          pair_start;
      RECON_START: source_ready = fe_decode_start;
      RECON_OVERFLOW: source_ready = !words_done_q && !data_q;
      RECON_DRAIN: source_ready = 1'b1;
      RECON_FEED: source_ready = decode_ready;
      RECON_BITMAP: source_ready = !words_done_q && (raw_q || decode_ready);
      RECON_PAIR_IN: source_ready = 1'b1;
      RECON_PAIR_START: source_ready = pair_start;
      default: source_ready = 1'b0;
    endcase
  end

  assign seg_ready_o = source_ready && !from_pair_q;
  assign take_word   = source_valid && source_ready;
  assign last_taken  = take_word && source_last;

  always_comb begin
    fe_decode_start = 1'b0;
    if (reserve_attempt && reserve_ok_i && data_q && !pair_q) begin
      fe_decode_start = bitmap_q ? !raw_q : (start_ok && capture_ready);
    end else if (state_q == RECON_START) begin
      fe_decode_start = start_ok && capture_ready && source_valid;
    end
  end

  // A PAIR segment is merged whatever happens to its cells. The engine takes
  // it with its first word once it is free, in the cycle of the reservation
  // or later.
  always_comb begin
    pair_start = 1'b0;
    if (pair_q && data_q && pair_ready && pair_free) begin
      if (state_q == RECON_RESERVE) begin
        pair_start = enabled_q ? (reserve_attempt && reserve_ok_i) : capture;
      end else if (state_q == RECON_PAIR_START) begin
        pair_start = 1'b1;
      end
    end
  end

  // Cells of a bitmap PAIR segment are written by the front end from the
  // merged words; every other PAIR segment feeds the decoder by itself
  assign pair_start_silent = silent_q || !enabled_q;

  // A PAIR segment without its reference leaves as a REFERENCE erasure
  assign reference_event = (state_q == RECON_RESERVE) && pair_fail_q && reserve_go;
  assign report_valid_o = reference_event;
  assign report_seq_o = desc_q.seq;
  assign count_reference_o = reference_event && enabled_q;
  assign count_pair_o = pair_start;

  // Contexts of record and status segments, in segment order
  always_comb begin
    segment = '0;
    segment.status_only = 1'b1;
    segment.status = pair_fail_q ? REC_REFERENCE : desc_q.status;
    segment.distance = desc_q.distance;
    segment.patch = desc_q.patch;
    segment.round_slot = desc_q.round_index[KSC_ROUND_SLOT_W-1:0];
    segment.slot = entry_q.slot;
    segment.port = entry_q.port;
    segment.cells = CellsW'(1);
    context_valid = 1'b0;
    if (state_q == RECON_OVERFLOW) begin
      segment.status = REC_OVERFLOW;
      context_valid  = reserve_ok_i;
    end else if (reserve_attempt && reserve_ok_i && !(data_q && bitmap_q)) begin
      context_valid = 1'b1;
      if (data_q) begin
        segment.status_only = 1'b0;
        segment.reset = desc_q.reset;
        segment.cells = reserve_cells;
      end
    end
  end

  assign status_push = context_valid && segment.status_only;

  // ---------------------------------------------------------------------------
  // Decoder stage
  // ---------------------------------------------------------------------------

  logic [DecodeWidth-1:0] record_valid;
  logic record_end;
  ksc_recon_layout_t decode_layout;
  logic [KSC_BEAT_W-1:0] pair_out_number;

  ksc_rx_recon_feed #(
      .DecodeWidth(DecodeWidth)
  ) u_feed (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fe_start_i         (fe_decode_start),
      .fe_coding_i        (raw_q ? 3'(CODING_RAW) : desc_q.coding),
      .fe_code_i          (desc_q.distance),
      .fe_word_valid_i    (source_valid && (fe_decode_start || (state_q == RECON_FEED) ||
                           ((state_q == RECON_BITMAP) && !raw_q && !words_done_q))),
      .fe_word_i          (source_data),
      .fe_bytes_i         (source_bytes),
      .fe_last_i          (source_last),
      .fe_bitmap_i        (bitmap_q && !silent_q),
      .fe_silent_i        (silent_q),
      .fe_layout_i        (layout_q),
      .fe_patch_i         (desc_q.patch),
      .fe_round_i         (desc_q.round),
      .status_push_i      (status_push),
      .start_ok_o         (start_ok),
      .active_o           (decode_active),
      .pair_start_i       (pair_start),
      .pair_owner_i       (pair_start_silent || !bitmap_q),
      .pair_silent_i      (pair_start_silent),
      .pair_valid_i       (pair_out_valid),
      .pair_word_i        (pair_out_word),
      .pair_last_i        (pair_out_last),
      .pair_number_i      (pair_out_number),
      .pair_take_o        (pair_take),
      .pair_owns_o        (pair_owns),
      .pair_pending_o     (pair_pending),
      .pair_free_o        (pair_free),
      .pair_patch_o       (pair_patch),
      .strobe_i           (strobe_i),
      .round_i            (round_i),
      .clear_i            (reference_clear_i),
      .word_capture_i     ((state_q == RECON_BITMAP) && bitmap_enq),
      .word_first_i       (word_first_q),
      .word_last_i        (source_last),
      .word_i             (raw_word),
      .capture_ready_o    (capture_ready),
      .settled_o          (reference_settled),
      .patch_settled_o    (patch_settled),
      .lookup_patch_i     (lookup_patch),
      .lookup_slot_i      (lookup_slot),
      .lookup_tag_o       (lookup_tag),
      .lookup_bypass_o    (lookup_bypass),
      .read_i             (pair_read),
      .read_address_next_i(pair_read_address_next),
      .read_data_o        (pair_read_data),
      .pair_decode_start_o(pair_decode_start),
      .word_ready_o       (decode_ready),
      .index_valid_o      (decode_valid),
      .index_o            (decode_index),
      .done_o             (decode_done),
      .record_valid_o     (record_valid),
      .record_end_o       (record_end),
      .layout_o           (decode_layout)
  );

  // ---------------------------------------------------------------------------
  // Record mapper and packer
  // ---------------------------------------------------------------------------

  logic pack_enq_valid;
  logic [KSC_PORT_W-1:0] pack_enq_port;
  ksc_cell_t pack_enq_cell;

  ksc_rx_recon_pack #(
      .LINK        (LINK),
      .DECODE_WIDTH(DecodeWidth)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .context_valid_i(context_valid),
      .context_ready_o(context_ready),
      .context_i      (segment),
      .index_valid_i  (record_valid),
      .index_i        (decode_index),
      .end_i          (record_end),
      .layout_i       (decode_layout),
      .enq_valid_o    (pack_enq_valid),
      .enq_port_o     (pack_enq_port),
      .enq_cell_o     (pack_enq_cell),
      .release_valid_o(release_valid_o),
      .release_port_o (release_port_o),
      .release_cells_o(release_cells_o),
      .idle_o         (backend_idle)
  );

  // ---------------------------------------------------------------------------
  // Bitmap cells
  // ---------------------------------------------------------------------------

  ksc_rx_recon_bitmap #(
      .LINK       (LINK),
      .DecodeWidth(DecodeWidth)
  ) u_bitmap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (head_take),
      .collect_i    (state_q == RECON_BITMAP),
      .send_i       (state_q == RECON_BITMAP_OUT),
      .final_i      (state_q == RECON_BITMAP_FINAL),
      .raw_i        (raw_q),
      .word_valid_i (source_valid && !words_done_q),
      .word_i       (source_data),
      .word_bytes_i (source_bytes),
      .index_valid_i(decode_valid),
      .index_i      (decode_index),
      .desc_i       (desc_q),
      .slot_i       (entry_q.slot),
      .pair_i       (pair_q),
      .pair_count_i (pair_count),
      .enq_o        (bitmap_enq),
      .cell_o       (bitmap_cell),
      .raw_word_o   (raw_word),
      .sent_last_o  (bitmap_sent_last)
  );

  assign enq_valid_o = pack_enq_valid || bitmap_enq;
  assign enq_port_o  = bitmap_enq ? entry_q.port : pack_enq_port;
  assign enq_cell_o  = bitmap_enq ? bitmap_cell : pack_enq_cell;

  // ---------------------------------------------------------------------------
  // Reference store and PAIR decoder
  // ---------------------------------------------------------------------------

  assign reference_slot = KSC_ROUND_SLOT_W'(desc_q.round - 1'b1);

  // The head cycle looks up the segment on the input, so that a PAIR segment
  // whose reference is settled is sized in the next cycle
  assign lookup_patch = (state_q == RECON_HEAD) ? head.patch : desc_q.patch;
  assign lookup_slot = (state_q == RECON_HEAD) ? KSC_ROUND_SLOT_W'(head.round - 1'b1) :
      reference_slot;

  // An earlier PAIR segment of the patch that has not started its decoding
  assign lookup_patch_busy = pair_pending && (pair_patch == lookup_patch);
  assign lookup_settled = (patch_settled || lookup_bypass) && !lookup_patch_busy;

  assign pair_out_ready = pair_owns ? pair_take :
      (from_pair_q && (state_q == RECON_BITMAP) && !words_done_q);

  ksc_rx_recon_pair u_pair (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .inner_i            (inner_q),
      .patch_i            (desc_q.patch),
      .length_i           (desc_q.length),
      .distance_i         (desc_q.distance),
      .round_i            (desc_q.round),
      .tag_i              (tag_q),
      .match_o            (pair_match),
      .inner_bound_o      (pair_inner_bound),
      .ready_o            (pair_ready),
      .start_i            (pair_start),
      .every_word_i       (bitmap_q && !pair_start_silent),
      .word_valid_i       (seg_valid_i && (pair_start || (state_q == RECON_PAIR_IN))),
      .word_ready_o       (pair_word_ready),
      .word_i             (seg_i.data),
      .word_bytes_i       (seg_i.bytes),
      .word_last_i        (seg_i.last),
      .read_o             (pair_read),
      .read_address_next_o(pair_read_address_next),
      .read_data_i        (pair_read_data),
      .out_valid_o        (pair_out_valid),
      .out_ready_i        (pair_out_ready),
      .out_word_o         (pair_out_word),
      .out_last_o         (pair_out_last),
      .out_number_o       (pair_out_number),
      .count_o            (pair_count),
      .busy_o             (pair_busy)
  );

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic words_done_after;
  recon_state_e pair_next;

  assign head_take = (state_q == RECON_HEAD) && seg_valid_i;
  assign words_done_after = words_done_q || last_taken;

  // After the engine took a PAIR segment's first word: a bitmap segment's
  // cells are written from the merged words, any other leaves the front end
  // with its last word
  always_comb begin
    if (!last_taken) begin
      pair_next = RECON_PAIR_IN;
    end else if (bitmap_q && !pair_start_silent) begin
      pair_next = RECON_BITMAP;
    end else begin
      pair_next = RECON_HEAD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RECON_HEAD;
      desc_q <= '0;
      entry_q <= '0;
      enabled_q <= 1'b0;
      aged_q <= 1'b0;
      number_aged_q <= 1'b0;
      data_q <= 1'b0;
      bitmap_q <= 1'b0;
      raw_q <= 1'b0;
      defects_q <= '0;
      layout_q <= '0;
      words_done_q <= 1'b0;
      pair_q <= 1'b0;
      pair_fail_q <= 1'b0;
      silent_q <= 1'b0;
      from_pair_q <= 1'b0;
      word_first_q <= 1'b0;
      inner_q <= '0;
      tag_q <= '0;
    end else begin
      words_done_q <= words_done_after;

      unique case (state_q)
        RECON_HEAD: begin
          if (head_take) begin
            if (!head_pair || head_aged) begin
              state_q <= RECON_RESERVE;
            end else if (lookup_settled) begin
              state_q <= RECON_PAIR_SIZE;
              tag_q   <= lookup_tag;
            end else begin
              state_q <= RECON_PAIR_WAIT;
            end
          end
        end
        RECON_PAIR_WAIT: begin
          if (lookup_settled) begin
            state_q <= RECON_PAIR_SIZE;
            tag_q   <= lookup_tag;
          end
        end
        RECON_PAIR_SIZE: begin
          state_q <= RECON_RESERVE;
          if (pair_match) begin
            raw_q <= 1'b1;
            defects_q <= pair_inner_bound;
          end else begin
            pair_fail_q <= 1'b1;
            data_q <= 1'b0;
            bitmap_q <= 1'b0;
          end
        end
        RECON_PAIR_START, RECON_PAIR_IN: begin
          if ((state_q == RECON_PAIR_IN) || pair_start) begin
            state_q <= pair_next;
            if (pair_next == RECON_BITMAP) begin
              from_pair_q  <= 1'b1;
              words_done_q <= 1'b0;
            end
          end
        end
        RECON_RESERVE: begin
          if (!enabled_q) begin
            if (capture) begin
              silent_q <= 1'b1;
              if (!pair_q) begin
                state_q <= RECON_START;
              end else begin
                state_q <= pair_start ? pair_next : RECON_PAIR_START;
              end
            end else begin
              state_q <= last_taken ? RECON_HEAD : RECON_DRAIN;
            end
          end else if (reserve_go) begin
            if (!reserve_ok_i) begin
              state_q <= RECON_OVERFLOW;
            end else if (!data_q) begin
              state_q <= last_taken ? RECON_HEAD : RECON_DRAIN;
            end else if (pair_q) begin
              state_q <= pair_start ? pair_next : RECON_PAIR_START;
              if (pair_start && (pair_next == RECON_BITMAP)) begin
                from_pair_q  <= 1'b1;
                words_done_q <= 1'b0;
              end
            end else if (bitmap_q) begin
              state_q <= RECON_BITMAP;
            end else begin
              if (!fe_decode_start) begin
                state_q <= RECON_START;
              end else begin
                state_q <= last_taken ? RECON_HEAD : RECON_FEED;
              end
            end
          end
        end
        RECON_OVERFLOW: begin
          if (data_q) begin
            state_q  <= pair_q ? RECON_PAIR_START : RECON_START;
            silent_q <= 1'b1;
          end else begin
            state_q <= words_done_after ? RECON_HEAD : RECON_DRAIN;
          end
        end
        RECON_START: begin
          if (fe_decode_start) begin
            state_q <= last_taken ? RECON_HEAD : RECON_FEED;
          end
        end
        RECON_FEED, RECON_DRAIN: begin
          if (last_taken) begin
            state_q <= RECON_HEAD;
          end
        end
        RECON_BITMAP: begin
          if (take_word) begin
            word_first_q <= 1'b0;
          end
          if (raw_q ? last_taken : decode_done) begin
            state_q <= raw_q ? RECON_BITMAP_FINAL : RECON_BITMAP_OUT;
          end
        end
        RECON_BITMAP_OUT: begin
          if (bitmap_sent_last) begin
            state_q <= RECON_BITMAP_FINAL;
          end
        end
        RECON_BITMAP_FINAL: begin
          state_q <= RECON_HEAD;
        end
        default: state_q <= RECON_HEAD;
      endcase

      if (head_take) begin
        desc_q <= head;
        entry_q <= head_entry;
        enabled_q <= head_enabled && !head_aged;
        aged_q <= head_aged;
        number_aged_q <= head_number_aged;
        data_q <= head_data;
        bitmap_q <= head_data && head_entry.bitmap;
        raw_q <= head.coding == CODING_RAW;
        defects_q <= head_defects;
        layout_q.half <= ksc_stabilizers(head.distance) >> 1;
        layout_q.width <= ksc_row_width(head.distance);
        layout_q.reciprocal <= KSC_RECON_ROW_RECIPROCAL[head.distance];
        words_done_q <= 1'b0;
        pair_q <= head_pair;
        pair_fail_q <= 1'b0;
        silent_q <= 1'b0;
        from_pair_q <= 1'b0;
        word_first_q <= 1'b1;
        inner_q <= seg_i.data[2:0];
      end

    end
  end

  logic unused;

  assign unused = ^{version_i.timing_old, version_i.timing_new, version_i.switch_round, desc_q,
                    entry_q.enable, entry_q.bitmap};

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {seg_valid_i, reserve_ok_i})
  `KSC_ASSERT(HeadRoundKnown, head_take |-> !$isunknown({round_i, round_index_i}))
  `KSC_ASSERT(HeldWhileWaiting, (seg_valid_i && !seg_ready_o) |=> seg_valid_i)
  `KSC_ASSERT(HeadFirst, head_take |-> seg_i.first)
  `KSC_ASSERT(NoWordAtHead, (state_q == RECON_HEAD) |-> !seg_ready_o)
  `KSC_ASSERT(OkOnlyWhenAsked, reserve_ok_i |-> reserve_valid_o)
  `KSC_ASSERT(AgedNotReserved, aged_q |-> !reserve_attempt)
  `KSC_ASSERT(PairTagHeld, ((state_q == RECON_RESERVE) && pair_q) |-> $stable(tag_q))
  `KSC_ASSERT(OneCellSource, !(pack_enq_valid && bitmap_enq))
  `KSC_ASSERT(
      BitmapAlone,
      (state_q inside {RECON_BITMAP, RECON_BITMAP_OUT, RECON_BITMAP_FINAL}) |-> (backend_idle && !pair_owns))
  `KSC_COVER(HeadDuringDecode, head_take && decode_active)
  `KSC_COVER(AgedSegment, aged_o)

  // Pair coding
  `KSC_ASSERT(PairMatchesTag, pair_start |-> pair_match)
  `KSC_ASSERT(PairReadsSettled, (pair_read && pair_start) |-> patch_settled)
  `KSC_ASSERT(PairReady, pair_start |-> pair_ready)
  `KSC_ASSERT(OneDecoderStart, !(fe_decode_start && pair_decode_start))
  `KSC_COVER(PairDecoded, pair_start)
  `KSC_COVER(PairSilent, pair_start && !enabled_q)
  `KSC_COVER(ReferenceErasure, reference_event && enabled_q)
  `KSC_COVER(ReferenceWait, (state_q == RECON_PAIR_WAIT) && !lookup_settled)
  `KSC_COVER(ReferenceBypass, (state_q inside {RECON_HEAD, RECON_PAIR_WAIT}) && lookup_bypass &&
                              !patch_settled && (state_q == RECON_PAIR_WAIT || head_take))
  `KSC_COVER(PairOverlap, (state_q == RECON_PAIR_WAIT) && lookup_settled && !reference_settled)
  `KSC_COVER(OlderSlot, pair_start && ((round_index_i - desc_q.round_index) >= KSC_ROUND_W'(2)))
  `KSC_COVER(NumberAgedCapture, data_q && !aged_q && number_aged_q)

`ifndef SYNTHESIS
  // The PAIR engine takes every payload word that holds bits of its stream.
  // With an inner code the stream runs to the end of the payload. With NONE
  // (inner code 0 or 7) it ends after the mask, so the engine may finish
  // while the front end still passes the zero padding.
  logic [KSC_BEAT_W:0] pair_word_number_q;
  logic pair_inner_none;
  int unsigned pair_stream_bits;
  logic pair_word_in_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_word_number_q <= '0;
    end else if (pair_start) begin
      pair_word_number_q <= (KSC_BEAT_W + 1)'(1);
    end else if ((state_q == RECON_PAIR_IN) && take_word) begin
      pair_word_number_q <= pair_word_number_q + 1'b1;
    end
  end

  assign pair_inner_none = (inner_q == 3'(INNER_NONE)) || (inner_q == 3'd7);
  assign pair_stream_bits = pair_inner_none ? 32'd3 + 32'(tag_q.count) : 32'(desc_q.length) * 8;
  assign pair_word_in_stream = 32'(pair_word_number_q) * KSC_WORD_W < pair_stream_bits;

  `KSC_ASSERT(PairTakesEveryWord,
              ((state_q == RECON_PAIR_IN) && pair_word_in_stream) |-> pair_word_ready)
  `KSC_COVER(PairPaddingPassed, (state_q == RECON_PAIR_IN) && seg_valid_i && !pair_word_ready)
`endif


endmodule
