// Segment framing of one link, up to two logical bytes per cycle. The first
// stage checks a five-byte header candidate ending at every byte (CRC-7, field
// rules and the CRC-32 state after the header), so the second stage, which
// walks the two bytes in order, can take a header wherever one ends: at the
// expected place, or anywhere while searching after a header-check failure.
// A search candidate must lie 0 to KSC_SEARCH_AHEAD - 1 numbers ahead of E;
// if its CRC-32 then fails we search on from the byte after it. A marker
// with a pointer ends the search at the byte it points to. Every segment end is handed on with a
// snapshot of its header, CRC-32 result, buffer reservation and RAW count.
`include "ksc_assert.svh"

module ksc_rx_segment_parse
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  ksc_rx_bytes_t                          bytes_i,
    input  logic            [  KSC_SEQ_W-1:0]      expected_i,
    // Segment buffer reservation and writes
    input  logic            [            5:0]      free_words_i,
    input  logic                                   descriptor_room_i,
    input  logic            [            4:0]      reserve_base_i,
    output logic                                   reserve_valid_o,
    output logic            [            3:0]      reserve_words_o,
    output logic            [            1:0]      write_valid_o,
    output logic            [            1:0][7:0] write_addr_o,
    output logic            [            1:0][7:0] write_data_o,
    // Segment ends
    output logic                                   end_valid_o,
    output ksc_seg_header_t                        end_header_o,
    output logic                                   end_crc_ok_o,
    output logic                                   end_search_o,
    output logic                                   end_fits_o,
    output logic            [            3:0]      end_words_o,
    output logic            [KSC_COUNT_W-1:0]      end_raw_count_o,
    output logic            [ KSC_WORD_W-1:0]      end_payload_o,
    // Events
    output logic                                   header_bad_o,
    output logic                                   restart_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned HistoryBytes = KSC_HEADER_BYTES - 1;
  // CRC-32 register after a whole segment including its own CRC bytes
  localparam logic [Crc32Width-1:0] Crc32Residue = 32'hDEBB_20E3;
  localparam logic [8:0] MarkerTimeout = 9'(KSC_BLOCK_WORDS + 64);
  localparam logic [KSC_SEQ_W-1:0] SearchAhead = KSC_SEQ_W'(KSC_SEARCH_AHEAD);

  typedef enum logic [2:0] {
    ParseIdle,
    ParseHeader,
    ParseBody,
    ParseSearch,
    ParseSkip
  } parse_state_e;

  // Header field rules of the specification
  function automatic logic header_fields_ok(
      input ksc_seg_kind_e kind, input logic [2:0] coding, input logic [KSC_PATCH_W-1:0] patch,
      input logic [KSC_DIST_W-1:0] distance, input logic [KSC_ROUND_TAG_W-1:0] round,
      input logic [KSC_LEN_W-1:0] length);
    logic distance_ok;
    logic [KSC_LEN_W-1:0] raw_bytes;
    distance_ok = ksc_distance_valid(distance);
    raw_bytes   = ksc_raw_bytes(distance);
    unique case (kind)
      SEG_DATA: begin
        if (coding == 3'(CODING_RAW)) begin
          return distance_ok && (length == raw_bytes);
        end
        return distance_ok && (coding <= 3'(CODING_RICE6)) && (length <= raw_bytes);
      end
      SEG_ERASURE: begin
        return distance_ok && (coding <= 3'(ERASE_CAUSE_HISTORY)) && (length == '0);
      end
      SEG_DROP: begin
        return distance_ok && (coding == '0) && (length == '0);
      end
      default: begin
        if ((patch != '0) || (distance != '0) || (round != '0)) begin
          return 1'b0;
        end
        if (coding == 3'(CONTROL_STATUS)) begin
          return length == KSC_LEN_W'(KSC_STATUS_PAYLOAD);
        end
        if (coding == 3'(CONTROL_WRITE_ACK)) begin
          return length == KSC_LEN_W'(KSC_WRITE_ACK_PAYLOAD);
        end
        return 1'b0;
      end
    endcase
  endfunction

  function automatic logic [3:0] popcount8(input logic [7:0] value);
    logic [3:0] total;
    total = '0;
    for (int i = 0; i < 8; i++) begin
      total = total + 4'(value[i]);
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate stage
  // ---------------------------------------------------------------------------

  logic [HistoryBytes-1:0][7:0] history_q;
  logic [HistoryBytes-1:0][7:0] history_d;
  logic [Slots-1:0][KSC_HEADER_BYTES-1:0][7:0] window;
  ksc_seg_header_t [Slots-1:0] cand_header;
  logic [Slots-1:0] cand_good;
  logic [Slots-1:0][Crc32Width-1:0] cand_crc;

  // Byte 4 of a window is the newest, byte 0 the header's first
  assign window[0] = {history_q, bytes_i.data[0]};
  assign window[1] = {history_q[HistoryBytes-2:0], bytes_i.data[0], bytes_i.data[1]};

  for (genvar j = 0; j < Slots; j++) begin : gen_candidate
    logic [Crc32Width-1:0] header_crc;
    assign cand_header[j] = ksc_seg_header_t'(window[j]);
    assign cand_good[j] = (crc7(
        cand_header[j][39:7]
    ) == cand_header[j].check) && header_fields_ok(
        cand_header[j].kind,
        cand_header[j].coding,
        cand_header[j].patch,
        cand_header[j].distance,
        cand_header[j].round,
        cand_header[j].length
    );
    always_comb begin
      header_crc = Crc32Init;
      for (int k = KSC_HEADER_BYTES - 1; k >= 0; k--) begin
        header_crc = crc32_update_byte(header_crc, window[j][k]);
      end
    end
    assign cand_crc[j] = header_crc;
  end

  always_comb begin
    history_d = history_q;
    unique case (bytes_i.valid)
      2'b01:   history_d = {history_q[HistoryBytes-2:0], bytes_i.data[0]};
      2'b11:   history_d = {history_q[HistoryBytes-3:0], bytes_i.data[0], bytes_i.data[1]};
      default: history_d = history_q;
    endcase
  end

  ksc_rx_bytes_t bytes_q;
  ksc_seg_header_t [Slots-1:0] cand_header_q;
  logic [Slots-1:0] cand_good_q;
  logic [Slots-1:0][Crc32Width-1:0] cand_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= {HistoryBytes{KSC_IDLE_BYTE}};
      bytes_q <= '0;
      cand_header_q <= '0;
      cand_good_q <= '0;
      cand_crc_q <= '0;
    end else begin
      history_q <= history_d;
      bytes_q <= bytes_i;
      cand_header_q <= cand_header;
      cand_good_q <= cand_good & bytes_i.valid;
      cand_crc_q <= cand_crc;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing stage
  // ---------------------------------------------------------------------------

  parse_state_e state_q;
  parse_state_e state_d;
  logic [KSC_POINTER_W-1:0] count_q;
  logic [KSC_POINTER_W-1:0] count_d;
  logic [KSC_LEN_W-1:0] index_q;
  logic [KSC_LEN_W-1:0] index_d;
  logic [Crc32Width-1:0] crc_q;
  logic [Crc32Width-1:0] crc_d;
  logic [KSC_COUNT_W-1:0] raw_count_q;
  logic [KSC_COUNT_W-1:0] raw_count_d;
  logic [KSC_WORD_W-1:0] payload_q;
  logic [KSC_WORD_W-1:0] payload_d;
  ksc_seg_header_t header_q;
  ksc_seg_header_t header_d;
  logic search_q;
  logic search_d;
  logic fits_q;
  logic fits_d;
  logic [3:0] words_q;
  logic [3:0] words_d;
  logic [4:0] base_q;
  logic [4:0] base_d;

  logic end_fire;
  ksc_seg_header_t end_header;
  logic end_crc_ok;
  logic end_search;
  logic end_fits;
  logic [3:0] end_words;
  logic [KSC_COUNT_W-1:0] end_raw_count;
  logic [KSC_WORD_W-1:0] end_payload;
  logic header_bad;
  logic reserve_fire;
  logic [3:0] reserve_words;

  logic [KSC_POINTER_W-1:0] skip_pointer_q;
  logic [Slots-1:0] take;
  logic [Slots-1:0] search_hit;
  logic [Slots-1:0][3:0] need_words;

  for (genvar j = 0; j < Slots; j++) begin : gen_search
    logic [KSC_SEQ_W-1:0] ahead;
    assign ahead = cand_header_q[j].seq - expected_i;
    assign search_hit[j] = cand_good_q[j] && (ahead < SearchAhead);
    assign need_words[j] = (cand_header_q[j].kind == SEG_CONTROL) ? 4'd0 :
        4'((cand_header_q[j].length + 7'd7) >> 3);
  end

  always_comb begin
    state_d = state_q;
    count_d = count_q;
    index_d = index_q;
    crc_d = crc_q;
    raw_count_d = raw_count_q;
    payload_d = payload_q;
    header_d = header_q;
    search_d = search_q;
    fits_d = fits_q;
    words_d = words_q;
    base_d = base_q;
    end_fire = 1'b0;
    end_header = header_q;
    end_crc_ok = 1'b0;
    end_search = 1'b0;
    end_fits = 1'b0;
    end_words = '0;
    end_raw_count = '0;
    end_payload = '0;
    header_bad = 1'b0;
    reserve_fire = 1'b0;
    reserve_words = '0;
    write_valid_o = '0;
    write_addr_o = '0;
    write_data_o = '0;

    // A marker pointer ends a search
    if (bytes_q.block_start && ((state_q == ParseSearch) || (state_q == ParseSkip)) &&
        (bytes_q.pointer != KSC_POINTER_NONE)) begin
      if (bytes_q.pointer == '0) begin
        state_d = ParseIdle;
      end else begin
        state_d = ParseSkip;
        count_d = bytes_q.pointer;
      end
    end

    take = '0;
    for (int j = 0; j < Slots; j++) begin
      if (bytes_q.valid[j]) begin
        unique case (state_d)
          ParseIdle: begin
            if (bytes_q.data[j] != KSC_IDLE_BYTE) begin
              state_d = ParseHeader;
              count_d = 10'd1;
            end
          end
          ParseHeader: begin
            if (count_d == 10'(KSC_HEADER_BYTES - 1)) begin
              if (cand_good_q[j]) begin
                take[j]  = 1'b1;
                search_d = 1'b0;
              end else begin
                header_bad = 1'b1;
                state_d = ParseSearch;
              end
            end else begin
              count_d = count_d + 1'b1;
            end
          end
          ParseSearch: begin
            if (search_hit[j]) begin
              take[j]  = 1'b1;
              search_d = 1'b1;
            end
          end
          ParseSkip: begin
            // Only a header that straddles the marker can end in the first
            // bytes of the block; any other candidate lies inside the segment
            // in flight.
            if (search_hit[j] && ((skip_pointer_q - count_d) < 10'(KSC_HEADER_BYTES - 1))) begin
              take[j]  = 1'b1;
              search_d = 1'b1;
            end else begin
              count_d = count_d - 1'b1;
              if (count_d == '0) begin
                state_d = ParseIdle;
              end
            end
          end
          ParseBody: begin
            if (index_d < header_d.length) begin
              raw_count_d = raw_count_d + KSC_COUNT_W'(popcount8(bytes_q.data[j]));
              if (index_d < 7'(KSC_BYTES_PER_WORD)) begin
                payload_d[8*index_d[2:0]+:8] = bytes_q.data[j];
              end
              if (fits_d && (words_d != '0)) begin
                write_valid_o[j] = 1'b1;
                write_addr_o[j]  = {base_d, 3'b000} + 8'(index_d);
                write_data_o[j]  = bytes_q.data[j];
              end
              index_d = index_d + 1'b1;
            end
            crc_d   = crc32_update_byte(crc_d, bytes_q.data[j]);
            count_d = count_d - 1'b1;
            if (count_d == '0) begin
              end_fire = 1'b1;
              end_header = header_d;
              end_crc_ok = (crc_d == Crc32Residue);
              end_search = search_d;
              end_fits = fits_d;
              end_words = fits_d ? words_d : 4'd0;
              end_raw_count = raw_count_d;
              end_payload = payload_d;
              state_d = (search_d && !end_crc_ok) ? ParseSearch : ParseIdle;
            end
          end
          default: state_d = ParseIdle;
        endcase

        // Header taken: reserve the buffer words and start the body
        if (take[j]) begin
          header_d = cand_header_q[j];
          crc_d = cand_crc_q[j];
          index_d = '0;
          raw_count_d = '0;
          payload_d = '0;
          count_d = 10'(cand_header_q[j].length) + 10'(KSC_CRC_BYTES);
          words_d = need_words[j];
          fits_d = (6'(need_words[j]) <= free_words_i) && descriptor_room_i;
          base_d = reserve_base_i;
          reserve_fire = fits_d && (need_words[j] != '0);
          reserve_words = need_words[j];
          state_d = ParseBody;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ParseIdle;
      count_q <= '0;
      index_q <= '0;
      crc_q <= Crc32Init;
      raw_count_q <= '0;
      payload_q <= '0;
      header_q <= '0;
      search_q <= 1'b0;
      fits_q <= 1'b0;
      words_q <= '0;
      base_q <= '0;
      skip_pointer_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      index_q <= index_d;
      crc_q <= crc_d;
      raw_count_q <= raw_count_d;
      payload_q <= payload_d;
      header_q <= header_d;
      search_q <= search_d;
      fits_q <= fits_d;
      words_q <= words_d;
      base_q <= base_d;
      if (bytes_q.block_start) begin
        skip_pointer_q <= bytes_q.pointer;
      end
    end
  end

  // Segment end snapshot
  logic end_valid_q;
  ksc_seg_header_t end_header_q;
  logic end_crc_ok_q;
  logic end_search_q;
  logic end_fits_q;
  logic [3:0] end_words_q;
  logic [KSC_COUNT_W-1:0] end_raw_count_q;
  logic [KSC_WORD_W-1:0] end_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_header_q <= '0;
      end_crc_ok_q <= 1'b0;
      end_search_q <= 1'b0;
      end_fits_q <= 1'b0;
      end_words_q <= '0;
      end_raw_count_q <= '0;
      end_payload_q <= '0;
    end else begin
      end_valid_q <= end_fire;
      if (end_fire) begin
        end_header_q <= end_header;
        end_crc_ok_q <= end_crc_ok;
        end_search_q <= end_search;
        end_fits_q <= end_fits;
        end_words_q <= end_words;
        end_raw_count_q <= end_raw_count;
        end_payload_q <= end_payload;
      end
    end
  end

  assign reserve_valid_o = reserve_fire;
  assign reserve_words_o = reserve_words;
  assign end_valid_o = end_valid_q;
  assign end_header_o = end_header_q;
  assign end_crc_ok_o = end_crc_ok_q;
  assign end_search_o = end_search_q;
  assign end_fits_o = end_fits_q;
  assign end_words_o = end_words_q;
  assign end_raw_count_o = end_raw_count_q;
  assign end_payload_o = end_payload_q;

  // ---------------------------------------------------------------------------
  // Restart flag
  // ---------------------------------------------------------------------------

  // The flag counts once per run of flagged markers. A gap in block starts
  // means the lanes were lost, and the next flagged marker counts again.
  logic restart_seen_q;
  logic [8:0] marker_gap_q;
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seen_q <= 1'b0;
      marker_gap_q <= '0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= bytes_q.block_start && bytes_q.restart && !restart_seen_q;
      if (bytes_q.block_start) begin
        restart_seen_q <= bytes_q.restart;
        marker_gap_q   <= '0;
      end else if (marker_gap_q == MarkerTimeout) begin
        restart_seen_q <= 1'b0;
      end else begin
        marker_gap_q <= marker_gap_q + 1'b1;
      end
    end
  end

  logic unused_mask;
  assign unused_mask = ^bytes_q.lane_mask;

  assign header_bad_o = header_bad;
  assign restart_o = restart_q;

  `KSC_ASSERT_KNOWN(BytesKnown, {bytes_i.valid, bytes_i.block_start})
  `KSC_ASSERT(SlotZeroFirst, bytes_i.valid != 2'b10)
  `KSC_ASSERT(NoBytesAtBlockStart, bytes_i.block_start |-> bytes_i.valid == 2'b00)
  `KSC_ASSERT(EndsApart, end_valid_q |-> !end_fire)
  `KSC_ASSERT(BodyFits, (state_q == ParseBody) |-> count_q <= 10'(KSC_MAX_PAYLOAD + KSC_CRC_BYTES))
  `KSC_COVER(SearchCover, state_q == ParseSearch)
  `KSC_COVER(SearchTakeCover, (state_q == ParseSearch) && (state_d == ParseBody))
  `KSC_COVER(SkipCover, state_q == ParseSkip)

endmodule
