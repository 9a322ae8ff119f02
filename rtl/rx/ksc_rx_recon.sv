// Reconstruction engine of one link. Each checked segment is looked up in the
// map version of its round, its cells are reserved in the VOQ store before the
// first one is written, and it is rebuilt into cells of compact defect records
// or bitmap words. The last defect cell carries the patch round's final
// information; a FINAL cell is sent for status segments, for rounds without
// defect cells and after bitmap cells. A failed reservation sends only a
// FINAL cell with status OVERFLOW, or nothing if even that cell does not fit.
`include "ksc_assert.svh"

module ksc_rx_recon
  import ksc_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             seg_valid_i,
    output logic                             seg_ready_o,
    input  ksc_rx_payload_t                  seg_i,
    input  ksc_link_map_t                    map_old_i,
    input  ksc_link_map_t                    map_new_i,
    input  ksc_rx_version_t                  version_i,
    output logic                             reserve_valid_o,
    output logic            [KSC_PORT_W-1:0] reserve_port_o,
    output logic            [           8:0] reserve_cells_o,
    input  logic                             reserve_ok_i,
    output logic                             release_valid_o,
    output logic            [KSC_PORT_W-1:0] release_port_o,
    output logic            [           8:0] release_cells_o,
    output logic                             enq_valid_o,
    output logic            [KSC_PORT_W-1:0] enq_port_o,
    output ksc_cell_t                        enq_cell_o,
    output logic                             overflow_o,
    output logic                             disabled_o
);

  localparam int unsigned CellsW = 9;
  localparam int unsigned Records = KSC_RECORDS_PER_CELL;
  localparam int unsigned BitmapW = KSC_MAX_BEATS * KSC_WORD_W;
  localparam int unsigned RowShift = 11;
  localparam int unsigned BoundShift = 13;

  // Reciprocals for the row of an index, ceil(2^11 / W) with W = code + 1
  function automatic logic [10:0] row_reciprocal(input logic [KSC_DIST_W-1:0] code);
    unique case (code)
      4'd1: return 11'd1024;
      4'd2: return 11'd683;
      4'd3: return 11'd512;
      4'd4: return 11'd410;
      4'd5: return 11'd342;
      4'd6: return 11'd293;
      4'd7: return 11'd256;
      4'd8: return 11'd228;
      4'd9: return 11'd205;
      4'd10: return 11'd187;
      4'd11: return 11'd171;
      4'd12: return 11'd158;
      default: return 11'd0;
    endcase
  endfunction

  // Reciprocals for the defect bound floor(8 * length / q), ceil(2^13 / q)
  function automatic logic [11:0] bound_reciprocal(input logic [3:0] divisor);
    unique case (divisor)
      4'd3: return 12'd2731;
      4'd4: return 12'd2048;
      4'd5: return 12'd1639;
      4'd6: return 12'd1366;
      4'd7: return 12'd1171;
      4'd8: return 12'd1024;
      4'd9: return 12'd911;
      4'd10: return 12'd820;
      default: return 12'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Segment head: map lookup and the cells to reserve
  // ---------------------------------------------------------------------------

  ksc_rx_seg_desc_t head;
  logic head_new;
  ksc_map_entry_t head_entry;
  logic head_enabled;
  logic head_data;
  logic head_bitmap;
  logic [3:0] head_divisor;
  logic [KSC_LEN_W+2:0] head_length_bits;
  logic [KSC_LEN_W+14:0] head_product;
  logic [KSC_COUNT_W-1:0] head_bound;
  logic [KSC_COUNT_W-1:0] head_defects;

  assign head = seg_i.desc;
  assign head_new = version_i.new_valid && ksc_round_at_or_after(
      head.round, version_i.switch_round
  );
  assign head_entry = head_new ? map_new_i[head.patch] : map_old_i[head.patch];
  assign head_enabled = (head_new || version_i.old_valid) && head_entry.enable;
  assign head_data = (head.status == REC_DATA) || (head.status == REC_DATA_RESET);
  assign head_bitmap = head_entry.bitmap;

  // SPARSE fields are index-width bits, a RICE k code at least k + 1 bits
  assign head_divisor = (head.coding == CODING_SPARSE) ? ksc_index_width(
      head.distance
  ) : (4'(head.coding) + 4'd1);
  assign head_length_bits = {head.length, 3'b000};
  assign head_product = (KSC_LEN_W + 15)'(head_length_bits) * (KSC_LEN_W + 15)'(bound_reciprocal(
      head_divisor
  ));
  assign head_bound = KSC_COUNT_W'(head_product >> BoundShift);
  assign head_defects = (head.coding == CODING_RAW) ? head.raw_count : head_bound;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RECON_IDLE       = 3'd0,
    RECON_RESERVE    = 3'd1,
    RECON_OVERFLOW   = 3'd2,
    RECON_STATUS     = 3'd3,
    RECON_DRAIN      = 3'd4,
    RECON_DECODE     = 3'd5,
    RECON_FLUSH      = 3'd6,
    RECON_BITMAP_OUT = 3'd7
  } recon_state_e;

  recon_state_e state_q;
  ksc_rx_seg_desc_t desc_q;
  ksc_map_entry_t entry_q;
  logic enabled_q;
  logic data_q;
  logic bitmap_q;
  logic [KSC_COUNT_W-1:0] defects_q;
  logic [CellsW-1:0] reserve_cells;
  logic [CellsW-1:0] cells_q;
  logic [CellsW-1:0] written_q;
  ksc_release_rec_e final_status_q;
  logic raw_q;

  logic take_word;
  logic word_last;
  logic decode_start;
  logic decode_ready;
  logic [1:0] decode_valid;
  logic [1:0][KSC_STAB_W-1:0] decode_index;
  logic finished_q;
  logic decode_done;
  logic mapper_busy;
  logic enq;
  ksc_cell_t enq_cell;
  logic segment_end;

  // The cell count is taken from the registered bound in RESERVE, because the
  // bound's multiply fills the cycle of the head word.
  always_comb begin
    if (!data_q) begin
      reserve_cells = CellsW'(1);
    end else if (bitmap_q) begin
      reserve_cells = CellsW'(ksc_beats(desc_q.distance)) + 1'b1;
    end else if (defects_q == '0) begin
      reserve_cells = CellsW'(1);
    end else begin
      reserve_cells = CellsW'((defects_q + 10'd3) >> 2);
    end
  end

  assign word_last = seg_i.last;
  assign take_word = seg_valid_i && seg_ready_o;

  always_comb begin
    unique case (state_q)
      RECON_DRAIN: seg_ready_o = 1'b1;
      RECON_DECODE: seg_ready_o = (raw_q && bitmap_q) ? 1'b1 : decode_ready;
      default: seg_ready_o = 1'b0;
    endcase
  end

  assign reserve_valid_o = ((state_q == RECON_RESERVE) && enabled_q) || (state_q == RECON_OVERFLOW);
  assign reserve_port_o = entry_q.port;
  assign reserve_cells_o = (state_q == RECON_OVERFLOW) ? CellsW'(1) : reserve_cells;
  assign decode_start = (state_q == RECON_RESERVE) && enabled_q && reserve_ok_i && data_q &&
      !(raw_q && bitmap_q);
  assign disabled_o = (state_q == RECON_RESERVE) && !enabled_q;
  assign overflow_o = (state_q == RECON_RESERVE) && enabled_q && !reserve_ok_i;

  // ---------------------------------------------------------------------------
  // Decoder and record mapper
  // ---------------------------------------------------------------------------

  ksc_rx_recon_decode u_decode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (decode_start),
      .coding_i     (desc_q.coding),
      .code_i       (desc_q.distance),
      .word_valid_i (seg_valid_i && (state_q == RECON_DECODE) && !(raw_q && bitmap_q)),
      .word_ready_o (decode_ready),
      .word_i       (seg_i.data),
      .word_bytes_i (seg_i.bytes),
      .word_last_i  (word_last),
      .index_valid_o(decode_valid),
      .index_o      (decode_index),
      .done_o       (decode_done)
  );

  // Three stages: index, then type, index within the type and row, then column
  logic [KSC_STAB_W-1:0] half_q;
  logic [KSC_X_W-1:0] width_q;
  logic [10:0] reciprocal_q;
  logic [1:0] stage1_valid_q;
  logic [1:0][KSC_STAB_W-1:0] stage1_index_q;
  logic [1:0] stage2_valid_q;
  logic [1:0] stage2_type_q;
  logic [1:0][KSC_STAB_W-1:0] stage2_within_q;
  logic [1:0][KSC_Y_W-1:0] stage2_row_q;
  logic [1:0] stage3_valid_q;
  ksc_cell_record_t [1:0] stage3_record_q;

  logic [1:0] index_type;
  logic [1:0][KSC_STAB_W-1:0] index_within;
  logic [1:0][KSC_STAB_W+10:0] row_product;
  logic [1:0][KSC_STAB_W-1:0] column_full;

  for (genvar i = 0; i < 2; i++) begin : gen_map
    assign index_type[i] = stage1_index_q[i] >= half_q;
    assign index_within[i] = index_type[i] ? stage1_index_q[i] - half_q : stage1_index_q[i];
    assign row_product[i] = (KSC_STAB_W + 11)'(index_within[i]) * (KSC_STAB_W + 11)'(reciprocal_q);
    assign column_full[i] = stage2_within_q[i] -
        KSC_STAB_W'(stage2_row_q[i]) * KSC_STAB_W'(width_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= '0;
      stage1_index_q <= '0;
      stage2_valid_q <= '0;
      stage2_type_q <= '0;
      stage2_within_q <= '0;
      stage2_row_q <= '0;
      stage3_valid_q <= '0;
      stage3_record_q <= '0;
    end else begin
      stage1_valid_q  <= (bitmap_q || state_q != RECON_DECODE) ? 2'b00 : decode_valid;
      stage1_index_q  <= decode_index;
      stage2_valid_q  <= stage1_valid_q;
      stage2_type_q   <= index_type;
      stage2_within_q <= index_within;
      for (int i = 0; i < 2; i++) begin
        stage2_row_q[i] <= KSC_Y_W'(row_product[i] >> RowShift);
        stage3_record_q[i].stype <= stage2_type_q[i];
        stage3_record_q[i].y <= stage2_row_q[i];
        stage3_record_q[i].x <= KSC_X_W'(column_full[i]);
      end
      stage3_valid_q <= stage2_valid_q;
    end
  end

  // The last records are merged in the cycle they leave the third stage, so
  // the flush may follow right after
  assign mapper_busy = (stage1_valid_q != '0) || (stage2_valid_q != '0);

  // ---------------------------------------------------------------------------
  // Record packer: four records per cell. For RAW the count is known, so the
  // last cell goes out at once; otherwise a full cell waits as pending until
  // we know whether more records follow.
  // ---------------------------------------------------------------------------

  ksc_cell_record_t [Records-1:0] part_q;
  logic [1:0] part_count_q;
  ksc_cell_record_t [Records-1:0] pending_q;
  logic pending_valid_q;
  logic [KSC_COUNT_W-1:0] total_q;

  logic [2:0] arriving;
  logic [2:0] filled;
  ksc_cell_record_t [Records:0] merged;
  logic full;
  logic [KSC_COUNT_W-1:0] total_after;
  logic raw_complete;

  assign arriving = 3'(stage3_valid_q[0]) + 3'(stage3_valid_q[1]);
  assign filled = 3'(part_count_q) + arriving;
  assign full = (filled >= 3'd4);
  assign total_after = total_q + KSC_COUNT_W'(arriving);
  assign raw_complete = raw_q && (arriving != '0) && (total_after == desc_q.raw_count) &&
      (filled <= 3'd4);

  always_comb begin
    merged = '0;
    for (int i = 0; i < Records; i++) begin
      if (2'(i) < part_count_q) begin
        merged[i] = part_q[i];
      end
    end
    merged[part_count_q]   = stage3_record_q[0];
    merged[part_count_q+1] = stage3_record_q[1];
  end

  // ---------------------------------------------------------------------------
  // Cell writer
  // ---------------------------------------------------------------------------

  ksc_final_info_t final_info;
  logic [BitmapW-1:0] bitmap_bits_q;
  logic [KSC_BEAT_W-1:0] bitmap_word_q;
  logic flush_second_q;

  always_comb begin
    final_info = '0;
    final_info.status = final_status_q;
    final_info.count = (data_q && raw_q) ? desc_q.raw_count : (data_q ? total_q : '0);
    final_info.distance = desc_q.distance;
    final_info.reset = data_q && desc_q.reset;
  end

  function automatic ksc_cell_t make_cell(input ksc_cell_kind_e kind, input logic last,
                                          input logic [KSC_WORD_W-1:0] data);
    ksc_cell_t made;
    made.tag.kind = kind;
    made.tag.last = last;
    made.tag.link = KSC_LINK_W'(LINK);
    made.tag.patch = desc_q.patch;
    made.tag.slot = entry_q.slot;
    made.tag.round_slot = desc_q.round[KSC_ROUND_SLOT_W-1:0];
    made.data = data;
    return made;
  endfunction

  function automatic logic [KSC_WORD_W-1:0] defect_data(
      input ksc_cell_record_t [Records-1:0] records, input logic [2:0] number, input logic last,
      input ksc_final_info_t info);
    ksc_defect_cell_t body;
    body = '0;
    body.records = number;
    for (int i = 0; i < Records; i++) begin
      if (3'(i) < number) begin
        body.record[i] = records[i];
      end
    end
    if (last) begin
      body.final_info = info;
    end
    return body;
  endfunction

  logic [KSC_WORD_W-1:0] raw_word;
  logic [KSC_WORD_W-1:0] final_data;
  logic [KSC_BEAT_W-1:0] bitmap_words;

  assign bitmap_words = ksc_beats(desc_q.distance);
  assign final_data   = {final_info, {(KSC_WORD_W - $bits(ksc_final_info_t)) {1'b0}}};

  always_comb begin
    raw_word = seg_i.data;
    for (int b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) >= seg_i.bytes) begin
        raw_word[8*b+:8] = 8'h00;
      end
    end
  end

  always_comb begin
    enq = 1'b0;
    enq_cell = '0;
    segment_end = 1'b0;
    unique case (state_q)
      RECON_STATUS: begin
        enq = 1'b1;
        enq_cell = make_cell(CELL_FINAL, 1'b1, final_data);
      end
      RECON_DECODE: begin
        if (raw_q && bitmap_q) begin
          if (take_word) begin
            enq = 1'b1;
            enq_cell = make_cell(CELL_BITMAP, 1'b0, raw_word);
          end
        end else if (!bitmap_q) begin
          if (raw_complete) begin
            enq = 1'b1;
            enq_cell = make_cell(
              CELL_DEFECT,
              1'b1,
              defect_data(
                merged[Records-1:0], full ? 3'd4 : filled, 1'b1, final_info)
            );
          end else if (full && (raw_q || pending_valid_q)) begin
            enq = 1'b1;
            enq_cell = make_cell(
              CELL_DEFECT,
              1'b0,
              defect_data(
                raw_q ? merged[Records-1:0] : pending_q, 3'd4, 1'b0, final_info)
            );
          end
        end
      end
      RECON_FLUSH: begin
        if (bitmap_q) begin
          enq = 1'b1;
          enq_cell = make_cell(CELL_FINAL, 1'b1, final_data);
          segment_end = 1'b1;
        end else if (part_count_q != '0 && pending_valid_q && !flush_second_q) begin
          enq = 1'b1;
          enq_cell = make_cell(CELL_DEFECT, 1'b0, defect_data(pending_q, 3'd4, 1'b0, final_info));
        end else if (part_count_q != '0) begin
          enq = 1'b1;
          enq_cell =
              make_cell(CELL_DEFECT, 1'b1, defect_data(part_q, 3'(part_count_q), 1'b1, final_info));
          segment_end = 1'b1;
        end else if (pending_valid_q) begin
          enq = 1'b1;
          enq_cell = make_cell(CELL_DEFECT, 1'b1, defect_data(pending_q, 3'd4, 1'b1, final_info));
          segment_end = 1'b1;
        end else if (total_q == '0) begin
          enq = 1'b1;
          enq_cell = make_cell(CELL_FINAL, 1'b1, final_data);
          segment_end = 1'b1;
        end else begin
          // RAW cells all went out during decoding
          segment_end = 1'b1;
        end
      end
      RECON_BITMAP_OUT: begin
        enq = 1'b1;
        enq_cell = make_cell(CELL_BITMAP, 1'b0, bitmap_bits_q[KSC_WORD_W-1:0]);
      end
      default: begin
      end
    endcase
  end

  assign enq_valid_o = enq;
  assign enq_port_o  = entry_q.port;
  assign enq_cell_o  = enq_cell;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic release_valid_q;
  logic [KSC_PORT_W-1:0] release_port_q;
  logic [CellsW-1:0] release_cells_q;
  logic [CellsW-1:0] written_after;
  logic head_take;

  assign head_take = seg_valid_i && seg_i.first &&
      ((state_q == RECON_IDLE) || ((state_q == RECON_FLUSH) && segment_end));

  assign written_after = written_q + CellsW'(enq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RECON_IDLE;
      desc_q <= '0;
      entry_q <= '0;
      enabled_q <= 1'b0;
      data_q <= 1'b0;
      bitmap_q <= 1'b0;
      raw_q <= 1'b0;
      defects_q <= '0;
      cells_q <= '0;
      written_q <= '0;
      final_status_q <= REC_UNUSED;
      half_q <= '0;
      width_q <= '0;
      reciprocal_q <= '0;
      part_q <= '0;
      part_count_q <= '0;
      pending_q <= '0;
      pending_valid_q <= 1'b0;
      total_q <= '0;
      bitmap_bits_q <= '0;
      bitmap_word_q <= '0;
      flush_second_q <= 1'b0;
      finished_q <= 1'b0;
      release_valid_q <= 1'b0;
      release_port_q <= '0;
      release_cells_q <= '0;
    end else begin
      release_valid_q <= 1'b0;
      written_q <= written_after;

      unique case (state_q)
        RECON_IDLE: begin
        end
        RECON_RESERVE: begin
          cells_q <= reserve_cells;
          if (!enabled_q) begin
            state_q <= RECON_DRAIN;
          end else if (reserve_ok_i) begin
            state_q <= data_q ? RECON_DECODE : RECON_STATUS;
          end else begin
            state_q <= RECON_OVERFLOW;
          end
        end
        RECON_OVERFLOW: begin
          if (reserve_ok_i) begin
            cells_q <= CellsW'(1);
            final_status_q <= REC_OVERFLOW;
            data_q <= 1'b0;
            state_q <= RECON_STATUS;
          end else begin
            state_q <= RECON_DRAIN;
          end
        end
        RECON_STATUS: begin
          state_q <= RECON_DRAIN;
        end
        RECON_DRAIN: begin
          if (take_word && word_last) begin
            state_q <= RECON_IDLE;
          end
        end
        RECON_DECODE: begin
          if (raw_q && bitmap_q) begin
            if (take_word && word_last) begin
              state_q <= RECON_FLUSH;
            end
          end else begin
            // Records in flight
            if (!bitmap_q && (stage3_valid_q != '0)) begin
              total_q <= total_after;
              if (raw_complete) begin
                part_count_q <= '0;
              end else if (full) begin
                part_q <= '0;
                part_q[0] <= merged[Records];
                part_count_q <= 2'(filled - 3'd4);
                pending_q <= merged[Records-1:0];
                pending_valid_q <= !raw_q;
              end else begin
                part_q <= merged[Records-1:0];
                part_count_q <= 2'(filled);
              end
            end
            if (bitmap_q) begin
              total_q <= total_q + KSC_COUNT_W'(decode_valid[0]) + KSC_COUNT_W'(decode_valid[1]);
              for (int i = 0; i < 2; i++) begin
                if (decode_valid[i]) begin
                  bitmap_bits_q[decode_index[i]] <= 1'b1;
                end
              end
            end
            if (decode_done) begin
              finished_q <= 1'b1;
            end
            if (bitmap_q && decode_done) begin
              state_q <= RECON_BITMAP_OUT;
            end else if (finished_q && !mapper_busy) begin
              state_q <= RECON_FLUSH;
            end
          end
        end
        RECON_FLUSH: begin
          if (segment_end) begin
            state_q <= RECON_IDLE;
            release_valid_q <= (cells_q != written_after);
            release_cells_q <= cells_q - written_after;
            release_port_q <= entry_q.port;
          end else begin
            flush_second_q <= 1'b1;
          end
        end
        RECON_BITMAP_OUT: begin
          bitmap_bits_q <= bitmap_bits_q >> KSC_WORD_W;
          bitmap_word_q <= bitmap_word_q + 1'b1;
          if (bitmap_word_q + 1'b1 == bitmap_words) begin
            state_q <= RECON_FLUSH;
          end
        end
        default: state_q <= RECON_IDLE;
      endcase

      // A head waiting behind a flush is taken in the flush's last cycle
      if (head_take) begin
        state_q <= RECON_RESERVE;
        desc_q <= head;
        entry_q <= head_entry;
        enabled_q <= head_enabled;
        data_q <= head_data;
        bitmap_q <= head_data && head_bitmap;
        raw_q <= head.coding == CODING_RAW;
        defects_q <= head_defects;
        written_q <= '0;
        final_status_q <= head.status;
        half_q <= ksc_stabilizers(head.distance) >> 1;
        width_q <= ksc_row_width(head.distance);
        reciprocal_q <= row_reciprocal(head.distance);
        part_count_q <= '0;
        pending_valid_q <= 1'b0;
        total_q <= '0;
        bitmap_bits_q <= '0;
        bitmap_word_q <= '0;
        flush_second_q <= 1'b0;
        finished_q <= 1'b0;
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_port_o  = release_port_q;
  assign release_cells_o = release_cells_q;

  logic unused;

  assign unused = ^{version_i.timing_old, version_i.timing_new, desc_q, entry_q.enable,
                    entry_q.bitmap};

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {seg_valid_i, reserve_ok_i})
  `KSC_ASSERT(HeldWhileWaiting, (seg_valid_i && !seg_ready_o) |=> seg_valid_i)
  `KSC_ASSERT(WithinReservation, enq |-> (written_q < cells_q))
  `KSC_ASSERT(NoWordWhenIdle, (state_q == RECON_IDLE) |-> !seg_ready_o)
  `KSC_ASSERT(
      RawCountMatches,
      (state_q == RECON_FLUSH && raw_q && !bitmap_q && data_q) |-> (total_q == desc_q.raw_count))
  `KSC_ASSERT(OkOnlyWhenAsked, reserve_ok_i |-> reserve_valid_o)

endmodule
