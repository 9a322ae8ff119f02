// Segment framing of one link, up to two logical bytes per cycle. The first
// stage (ksc_rx_segment_candidate) checks a five-byte header candidate ending
// at every byte, so the second stage can take a header wherever one ends: at
// the expected place, or anywhere while searching if it lies 0 to
// KSC_SEARCH_AHEAD - 1 numbers ahead of E. A search candidate is only
// confirmed by its CRC-32, so a second tracker follows the newest candidate
// beside the header being followed, which a third candidate replaces only if
// it is itself a search candidate. When one passes, the other is dropped. A
// marker with a pointer ends a search that has no candidate open, and after
// the lanes lost their place the parser waits for one.
`include "ksc_assert.svh"

module ksc_rx_segment_parse
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
(
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  ksc_rx_bytes_t                                                         bytes_i,
    input  logic            [         KSC_SEQ_W-1:0]                              expected_i,
    input  logic            [    KSC_SEQ_WINDOW-1:0]                              wanted_i,
    // Segment buffer reservation and writes
    input  logic            [  KSC_SEGBUF_INDEX_W:0]                              free_words_i,
    input  logic                                                                  descriptor_room_i,
    input  logic            [KSC_SEGBUF_INDEX_W-1:0]                              reserve_base_i,
    output logic                                                                  reserve_valid_o,
    output logic            [KSC_SEGBUF_INDEX_W-1:0]                              reserve_words_o,
    output logic            [                   1:0][1:0]                         write_valid_o,
    output logic            [                   1:0][1:0][KSC_SEGBUF_INDEX_W+2:0] write_addr_o,
    output logic            [                   1:0][7:0]                         write_data_o,
    // Segment ends
    output logic                                                                  end_valid_o,
    output ksc_seg_header_t                                                       end_header_o,
    output logic                                                                  end_crc_ok_o,
    output logic                                                                  end_search_o,
    output logic                                                                  end_fits_o,
    output logic            [                   3:0]                              end_words_o,
    output logic                                                                  end_skip_o,
    output logic            [       KSC_COUNT_W-1:0]                              end_raw_count_o,
    output logic            [        KSC_WORD_W-1:0]                              end_payload_o,
    // Events
    output logic                                                                  header_bad_o,
    output logic                                                                  restart_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Trackers = 2;
  localparam int unsigned BodyW = $clog2(KSC_MAX_PAYLOAD + KSC_CRC_BYTES + 1);
  // CRC-32 register after a whole segment including its own CRC bytes
  localparam logic [Crc32Width-1:0] Crc32Residue = 32'hDEBB_20E3;
  localparam logic [8:0] MarkerTimeout = 9'(KSC_BLOCK_WORDS + 64);
  localparam logic [KSC_SEQ_W-1:0] SearchAhead = KSC_SEQ_W'(KSC_SEARCH_AHEAD);
  localparam int unsigned RegionWords = KSC_SEGBUF_REGION_WORDS;
  localparam int unsigned FreeW = KSC_SEGBUF_INDEX_W + 1;

  typedef enum logic [2:0] {
    ParseIdle,
    ParseHeader,
    ParseBody,
    ParseSearch,
    ParseSkip,
    ParseLost
  } parse_state_e;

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

  ksc_seg_header_t [Slots-1:0] cand_header_q;
  logic [Slots-1:0] cand_good_q;
  logic [Slots-1:0][Crc32Width-1:0] cand_crc_q;
  logic [Slots-1:0] cand_wanted_q;
  logic [Slots-1:0] cand_original_q;

  ksc_rx_segment_candidate u_candidate (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (bytes_i.valid),
      .data_i    (bytes_i.data),
      .wanted_i  (wanted_i),
      .header_o  (cand_header_q),
      .good_o    (cand_good_q),
      .crc_o     (cand_crc_q),
      .wanted_o  (cand_wanted_q),
      .original_o(cand_original_q)
  );

  ksc_rx_bytes_t bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes_q <= '0;
    end else begin
      bytes_q <= bytes_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing stage
  // ---------------------------------------------------------------------------

  // One segment body in progress per tracker. Tracker k writes its payload k
  // regions past the reservation pointer and reserves nothing until its
  // segment ends, so a search candidate that fails leaves nothing behind. The
  // second tracker runs only while the lead is an unconfirmed search candidate.
  typedef struct packed {
    logic                          active;
    logic                          search;
    logic                          fits;
    logic [3:0]                    words;
    logic [KSC_SEGBUF_INDEX_W-1:0] base;
    logic [BodyW-1:0]              left;
    logic [KSC_LEN_W-1:0]          index;
    logic [KSC_COUNT_W-1:0]        raw_count;
    logic [KSC_WORD_W-1:0]         payload;
    logic [Crc32Width-1:0]         crc;
    ksc_seg_header_t               header;
  } tracker_t;

  typedef struct packed {
    ksc_seg_header_t        header;
    logic                   crc_ok;
    logic                   search;
    logic                   fits;
    logic                   skip;
    logic [3:0]             words;
    logic [KSC_COUNT_W-1:0] raw_count;
    logic [KSC_WORD_W-1:0]  payload;
  } seg_end_t;

  // A segment that fails its CRC-32 reserves no words. Its record leaves the
  // buffer without a payload, and a candidate beside it keeps its region.
  function automatic seg_end_t end_of(input tracker_t tracker, input logic region,
                                      input logic crc_ok);
    seg_end_t result;
    logic unused_fields;
    unused_fields = ^{tracker.active, tracker.base, tracker.left, tracker.index, tracker.crc};
    result.header = tracker.header;
    result.crc_ok = crc_ok;
    result.search = tracker.search;
    result.fits = tracker.fits;
    result.words = (tracker.fits && crc_ok) ? tracker.words : 4'd0;
    result.skip = region && tracker.fits && crc_ok && (tracker.words != '0);
    result.raw_count = tracker.raw_count;
    result.payload = tracker.payload;
    return result;
  endfunction

  function automatic tracker_t consume(input tracker_t tracker, input logic [7:0] data);
    tracker_t result;
    result = tracker;
    if (tracker.index < tracker.header.length) begin
      result.raw_count = tracker.raw_count + KSC_COUNT_W'(popcount8(data));
      if (tracker.index < KSC_LEN_W'(KSC_BYTES_PER_WORD)) begin
        result.payload[8*tracker.index[2:0]+:8] = data;
      end
      result.index = tracker.index + 1'b1;
    end
    result.left = tracker.left - 1'b1;
    return result;
  endfunction

  parse_state_e state_q;
  parse_state_e state_d;
  logic [KSC_POINTER_W-1:0] count_q;
  logic [KSC_POINTER_W-1:0] count_d;
  logic [2:0] skip_seen_q;
  logic [2:0] skip_seen_d;
  logic [2:0] tail_q;
  logic [2:0] tail_d;
  logic restart_armed_q;
  tracker_t [Trackers-1:0] track_q;
  tracker_t [Trackers-1:0] track_d;
  logic lead_q;
  logic lead_d;

  logic [Slots-1:0] search_hit;
  logic [Slots-1:0][3:0] need_words;
  tracker_t [Slots-1:0] fresh;
  logic [Trackers-1:0][KSC_SEGBUF_INDEX_W-1:0] region_base;
  logic [Slots-1:0][Trackers-1:0] region_fits;

  for (genvar k = 0; k < Trackers; k++) begin : gen_region
    assign region_base[k] = reserve_base_i + KSC_SEGBUF_INDEX_W'(k * RegionWords);
  end

  for (genvar j = 0; j < Slots; j++) begin : gen_search
    logic [KSC_SEQ_W-1:0] ahead;
    assign ahead = cand_header_q[j].seq - expected_i;
    assign search_hit[j] = cand_good_q[j] &&
        ((ahead < SearchAhead) || (ahead[KSC_SEQ_W-1] && cand_wanted_q[j]) ||
         (restart_armed_q && cand_original_q[j]));
    assign need_words[j] = (cand_header_q[j].kind == SEG_CONTROL) ? 4'd0 :
        4'((cand_header_q[j].length + 7'd7) >> 3);

    // A tracker that starts on the header ending in this slot
    always_comb begin
      fresh[j] = '0;
      fresh[j].active = 1'b1;
      fresh[j].words = need_words[j];
      fresh[j].left = BodyW'(cand_header_q[j].length) + BodyW'(KSC_CRC_BYTES);
      fresh[j].crc = cand_crc_q[j];
      fresh[j].header = cand_header_q[j];
    end

    for (genvar k = 0; k < Trackers; k++) begin : gen_fits
      assign region_fits[j][k] = descriptor_room_i &&
          ((FreeW'(need_words[j]) + FreeW'(k * RegionWords)) <= free_words_i);
    end
  end

  // CRC-32 after one and after two bytes of the cycle, from the registers, so
  // the second byte's check does not wait for the first byte's decisions. A
  // tracker started on the first byte's header takes the second byte alone and
  // can't end on it, because every body has at least the four CRC-32 bytes.
  logic [Trackers-1:0][Crc32Width-1:0] crc_one;
  logic [Trackers-1:0][Crc32Width-1:0] crc_two;
  logic [Crc32Width-1:0] crc_fresh;
  logic [Trackers-1:0] pass_one;
  logic [Trackers-1:0] pass_two;
  logic pass_fresh;
  logic [Trackers-1:0] done_one;
  logic [Trackers-1:0] done_two;
  logic [Trackers-1:0] fresh_slot;

  for (genvar k = 0; k < Trackers; k++) begin : gen_crc
    assign crc_one[k]  = crc32_update_byte(track_q[k].crc, bytes_q.data[0]);
    assign crc_two[k]  = crc32_update_byte(crc_one[k], bytes_q.data[1]);
    assign pass_one[k] = (crc_one[k] == Crc32Residue);
    assign pass_two[k] = (crc_two[k] == Crc32Residue);
    assign done_one[k] = (track_q[k].left == BodyW'(1));
    assign done_two[k] = (track_q[k].left == BodyW'(2));
  end

  assign crc_fresh  = crc32_update_byte(cand_crc_q[0], bytes_q.data[1]);
  assign pass_fresh = (crc_fresh == Crc32Residue);

  logic end_fire;
  seg_end_t end_record;
  logic first_fire;
  seg_end_t first_record;
  logic header_bad;
  logic started;
  logic evicted;
  logic dropped;
  logic [Trackers-1:0] done;
  logic [Trackers-1:0] pass;
  logic body_byte;
  logic skip_take;
  logic tail_take;
  logic [2:0] tail_now;
  logic span_close;
  logic span_failed;
  logic span_take;
  logic header_take;
  logic lead;
  logic other;
  logic region;

  always_comb begin
    state_d = state_q;
    count_d = count_q;
    skip_seen_d = skip_seen_q;
    tail_d = tail_q;
    track_d = track_q;
    lead_d = lead_q;
    end_fire = 1'b0;
    end_record = '0;
    first_fire = 1'b0;
    first_record = '0;
    header_bad = 1'b0;
    started = 1'b0;
    fresh_slot = '0;
    evicted = 1'b0;
    dropped = 1'b0;
    done = '0;
    pass = '0;
    body_byte = 1'b0;
    skip_take = 1'b0;
    tail_take = 1'b0;
    tail_now = tail_q;
    span_close = 1'b0;
    span_failed = 1'b0;
    span_take = 1'b0;
    header_take = 1'b0;
    lead = lead_q;
    other = !lead_q;
    region = 1'b0;
    write_valid_o = '0;
    write_addr_o = '0;
    write_data_o = bytes_q.data;

    // Lanes lost. A segment that was cut can't pass its CRC-32, so it ends
    // now, and search candidates are dropped.
    if (bytes_q.lost) begin
      if (track_q[lead_q].active && !track_q[lead_q].search) begin
        end_record = end_of(track_q[lead_q], lead_q, 1'b0);
        end_fire   = 1'b1;
      end
      track_d[0].active = 1'b0;
      track_d[1].active = 1'b0;
      tail_d = '0;
      state_d = ParseLost;
    end

    // A marker pointer ends a search
    if (bytes_q.block_start &&
        ((state_q == ParseSearch) || (state_q == ParseSkip) || (state_q == ParseLost))) begin
      if (bytes_q.pointer == KSC_POINTER_NONE) begin
        if (state_q == ParseLost) begin
          state_d = ParseSearch;
        end
      end else if (bytes_q.pointer == '0) begin
        state_d = ParseIdle;
      end else begin
        state_d = ParseSkip;
        count_d = bytes_q.pointer;
        skip_seen_d = '0;
      end
    end

    for (int j = 0; j < Slots; j++) begin
      if (bytes_q.valid[j]) begin
        lead = lead_d;
        other = !lead_d;
        skip_take = 1'b0;
        tail_take = 1'b0;
        tail_now = tail_d;
        span_close = 1'b0;
        span_failed = 1'b0;
        header_take = 1'b0;
        if (j == 1) begin
          first_fire = end_fire;
          first_record = end_record;
          end_fire = 1'b0;
        end
        if (tail_now != '0) begin
          tail_d = tail_now - 1'b1;
        end

        // Body bytes
        body_byte = track_d[lead].active;
        for (int k = 0; k < Trackers; k++) begin
          done[k] = 1'b0;
          pass[k] = 1'b0;
          if (track_d[k].active) begin
            if (track_d[k].fits && (track_d[k].words != '0) &&
                (track_d[k].index < track_d[k].header.length)) begin
              write_valid_o[k][j] = 1'b1;
              write_addr_o[k][j] = {track_d[k].base, 3'b000} +
                  (KSC_SEGBUF_INDEX_W + 3)'(track_d[k].index);
            end
            track_d[k] = consume(track_d[k], bytes_q.data[j]);
            if (j == 0) begin
              track_d[k].crc = crc_one[k];
              done[k] = done_one[k];
              pass[k] = pass_one[k];
            end else if (fresh_slot[k]) begin
              track_d[k].crc = crc_fresh;
              pass[k] = pass_fresh;
            end else begin
              track_d[k].crc = crc_two[k];
              done[k] = done_two[k];
              pass[k] = pass_two[k];
            end
          end
        end

        // A parsed header's span ends here with no candidate left open. Whether
        // a candidate ending on the same byte may start is known without the
        // CRC-32, which only decides whether it stays active.
        span_close = body_byte && done[lead] && !track_d[lead].search &&
            (!track_d[other].active || done[other]);
        span_failed = span_close && !pass[lead] && !(track_d[other].active && pass[other]);

        // Segment ends, the older tracker first
        if (body_byte) begin
          if (done[lead] && pass[lead]) begin
            end_record = end_of(track_d[lead], lead, 1'b1);
            end_fire = 1'b1;
            track_d[0].active = 1'b0;
            track_d[1].active = 1'b0;
            state_d = ParseIdle;
          end else if (track_d[other].active && done[other] && pass[other]) begin
            // The lead was a false header around a real one
            end_record = end_of(track_d[other], other, 1'b1);
            end_fire = 1'b1;
            track_d[0].active = 1'b0;
            track_d[1].active = 1'b0;
            state_d = ParseIdle;
          end else if (done[lead] && !track_d[lead].search) begin
            // A header that passed its check but whose CRC-32 fails may show a
            // wrong length, so the search goes on from its second byte. An
            // open candidate takes the lead, and otherwise a header that ends
            // on its last byte or started in its last bytes is still taken.
            end_record = end_of(track_d[lead], lead, 1'b0);
            end_fire = 1'b1;
            track_d[lead].active = 1'b0;
            if (done[other]) begin
              track_d[other].active = 1'b0;
            end
            if (track_d[other].active) begin
              lead_d = other;
            end else begin
              state_d = ParseIdle;
              tail_d  = 3'(KSC_HEADER_BYTES - 1);
            end
          end else begin
            // Search candidates that failed their CRC-32 are dropped
            if (done[lead]) begin
              track_d[lead].active = 1'b0;
              dropped = 1'b1;
            end
            if (track_d[other].active && done[other]) begin
              track_d[other].active = 1'b0;
            end
            if (!track_d[lead].active) begin
              lead_d = other;
              if (!track_d[other].active) begin
                state_d = ParseSearch;
              end
            end
          end
        end

        // Bytes outside a body, and header takes
        if (!body_byte) begin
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
                  header_take = 1'b1;
                  track_d[0] = fresh[j];
                  fresh_slot[0] = 1'b1;
                  track_d[0].search = 1'b0;
                  track_d[0].fits = region_fits[j][0];
                  track_d[0].base = region_base[0];
                  lead_d = 1'b0;
                  started = 1'b1;
                  state_d = ParseBody;
                end else begin
                  header_bad = 1'b1;
                  state_d = ParseSearch;
                end
              end else begin
                count_d = count_d + 1'b1;
              end
            end
            ParseSkip: begin
              // Only a header that straddles the marker can end in the first
              // bytes of the block; any other candidate lies inside the segment
              // in flight.
              if (search_hit[j] && (skip_seen_d < 3'(KSC_HEADER_BYTES - 1))) begin
                skip_take = 1'b1;
              end else begin
                count_d = count_d - 1'b1;
                if (skip_seen_d < 3'(KSC_HEADER_BYTES - 1)) begin
                  skip_seen_d = skip_seen_d + 1'b1;
                end
                if (count_d == '0) begin
                  state_d = ParseIdle;
                end
              end
            end
            default: ;
          endcase
        end

        // A header that started in the last bytes of a failed segment. The
        // tail runs only in ParseIdle and ParseHeader, and is counted from the
        // byte after the segment, so it does not wait for this byte's CRC-32.
        tail_take = search_hit[j] && (tail_now != '0);

        // Search candidates. With both trackers busy, the older candidate makes
        // room, so false candidates ahead of a real header never hide it. A
        // header taken at its expected place is never replaced, and the newest
        // candidate follows beside it.
        if (search_hit[j] && ((state_d == ParseSearch) || skip_take || tail_take)) begin
          track_d[0] = fresh[j];
          fresh_slot[0] = 1'b1;
          track_d[0].search = 1'b1;
          track_d[0].fits = region_fits[j][0];
          track_d[0].base = region_base[0];
          lead_d = 1'b0;
          started = 1'b1;
          state_d = ParseBody;
          tail_d = '0;
        end else if (search_hit[j] && (state_d == ParseBody) && !header_take) begin
          if (track_d[lead_d].search && track_d[!lead_d].active) begin
            region  = lead_d;
            lead_d  = !lead_d;
            evicted = 1'b1;
          end else begin
            region = !lead_d;
          end
          track_d[region] = fresh[j];
          fresh_slot[region] = 1'b1;
          track_d[region].search = 1'b1;
          track_d[region].fits = region_fits[j][region];
          track_d[region].base = region_base[region];
          started = 1'b1;
        end else if (search_hit[j] && span_close) begin
          // A header ending on the last byte of a failed span. Its condition
          // does not wait for the CRC-32, so it comes last in this chain, and
          // only the active bit and the state take the CRC-32 result.
          track_d[0] = fresh[j];
          fresh_slot[0] = 1'b1;
          track_d[0].active = span_failed;
          track_d[0].search = 1'b1;
          track_d[0].fits = region_fits[j][0];
          track_d[0].base = region_base[0];
          if (span_failed) begin
            lead_d = 1'b0;
            started = 1'b1;
            span_take = 1'b1;
            state_d = ParseBody;
            tail_d = '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ParseIdle;
      count_q <= '0;
      skip_seen_q <= '0;
      tail_q <= '0;
      track_q <= '0;
      lead_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      track_q <= track_d;
      lead_q <= lead_d;
      skip_seen_q <= skip_seen_d;
      tail_q <= tail_d;
    end
  end

  // Segment end and its reservation, one cycle later. A parsed header that
  // fails on the first byte of a cycle and the candidate beside it that passes
  // on the second both end in that cycle. The candidate's end then goes out a
  // cycle later, which is safe because its successor needs a five-byte header
  // and four CRC bytes. The next tracker starts two cycles after the end it
  // follows at the earliest, when the pointer has moved.
  logic end_valid_q;
  seg_end_t end_q;
  logic reserve_valid_q;
  logic [KSC_SEGBUF_INDEX_W-1:0] reserve_words_q;
  logic late_valid_q;
  seg_end_t late_q;
  logic out_fire;
  seg_end_t out_record;

  always_comb begin
    if (late_valid_q) begin
      out_fire   = 1'b1;
      out_record = late_q;
    end else if (first_fire) begin
      out_fire   = 1'b1;
      out_record = first_record;
    end else begin
      out_fire   = end_fire;
      out_record = end_record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
      late_q <= '0;
    end else begin
      late_valid_q <= first_fire && end_fire;
      if (first_fire) begin
        late_q <= end_record;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_q <= '0;
      reserve_valid_q <= 1'b0;
      reserve_words_q <= '0;
    end else begin
      end_valid_q <= out_fire;
      reserve_valid_q <= out_fire && (out_record.words != '0);
      if (out_fire) begin
        end_q <= out_record;
        reserve_words_q <= KSC_SEGBUF_INDEX_W'(out_record.words) +
            (out_record.skip ? KSC_SEGBUF_INDEX_W'(RegionWords) : '0);
      end
    end
  end

  assign reserve_valid_o = reserve_valid_q;
  assign reserve_words_o = reserve_words_q;
  assign end_valid_o = end_valid_q;
  assign end_header_o = end_q.header;
  assign end_crc_ok_o = end_q.crc_ok;
  assign end_search_o = end_q.search;
  assign end_fits_o = end_q.fits;
  assign end_words_o = end_q.words;
  assign end_skip_o = end_q.skip;
  assign end_raw_count_o = end_q.raw_count;
  assign end_payload_o = end_q.payload;

  // ---------------------------------------------------------------------------
  // Restart flag
  // ---------------------------------------------------------------------------

  // The flag counts once per run of flagged markers. A gap in block starts
  // means the lanes were lost, and the next flagged marker counts again.
  logic restart_seen_q;
  logic [8:0] marker_gap_q;
  logic restart_q;

  // Armed as in the window until an original or DROP is taken, so that the
  // search takes the new run's numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_armed_q <= 1'b0;
    end else if (restart_q) begin
      restart_armed_q <= 1'b1;
    end else if (end_valid_q && end_q.crc_ok && end_q.fits && !end_q.header.replay &&
                 (end_q.header.kind != SEG_CONTROL)) begin
      restart_armed_q <= 1'b0;
    end
  end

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
  `KSC_ASSERT(NoBytesAtBlockStart, bytes_i.block_start |-> bytes_i.valid == 2'b00)
  `KSC_ASSERT(
      BodyFits,
      (state_q == ParseBody) |-> track_q[lead_q].active && (track_q[lead_q].left <= BodyW'(KSC_MAX_PAYLOAD + KSC_CRC_BYTES)))
  `KSC_ASSERT(SecondNeedsLead,
              track_q[!lead_q].active |-> (state_q == ParseBody) && track_q[lead_q].active)
  `KSC_ASSERT(ParsedInFirst, track_q[1].active |-> track_q[1].search)
  `KSC_ASSERT(LostAlone, bytes_q.lost |-> (bytes_q.valid == 2'b00) && !bytes_q.block_start)
  `KSC_ASSERT(TailOutsideBody,
              (tail_q != '0) |-> (state_q == ParseIdle) || (state_q == ParseHeader))
  `KSC_ASSERT(NothingOpenWhenLost,
              (state_q == ParseLost) |-> !track_q[0].active && !track_q[1].active)
  `KSC_ASSERT(RegionsAtBase, track_q[0].active |-> track_q[0].base == region_base[0])
  `KSC_ASSERT(SecondRegionAtBase, track_q[1].active |-> track_q[1].base == region_base[1])
  `KSC_ASSERT(StartAfterReservation, started |-> !reserve_valid_q)
  `KSC_ASSERT(
      WritesApart,
      !(write_valid_o[0][0] && write_valid_o[1][0] && (write_addr_o[0][0] == write_addr_o[1][0])))
  `KSC_ASSERT(SkipOnlyConfirmed, out_fire && out_record.skip |-> out_record.crc_ok)
  `KSC_ASSERT(LateEndAlone, late_valid_q |-> !first_fire && !end_fire && !started)
  `KSC_COVER(SearchCover, state_q == ParseSearch)
  `KSC_COVER(SearchTakeCover, (state_q == ParseSearch) && (state_d == ParseBody))
  `KSC_COVER(SkipCover, state_q == ParseSkip)
  `KSC_COVER(SecondCover, track_q[!lead_q].active)
  `KSC_COVER(TakeOverCover, dropped && track_d[lead_d].active)
  `KSC_COVER(EvictCover, evicted)
  `KSC_COVER(SecondRegionCover, out_fire && out_record.skip)
  `KSC_COVER(BesideParsedCover, track_q[1].active && !track_q[0].search && (lead_q == 1'b0))
  `KSC_COVER(TailTakeCover, (tail_q != '0) && started)
  `KSC_COVER(SpanEndTakeCover, span_take)
  `KSC_COVER(LateEndCover, late_valid_q)
  `KSC_COVER(LostCutCover, bytes_q.lost && track_q[lead_q].active)
  `KSC_COVER(RestartSearchCover,
             restart_armed_q && (state_q == ParseSearch) && (state_d == ParseBody))

endmodule
