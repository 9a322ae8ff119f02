// Send deadline of every segment, read at the transmit build's ports
`timescale 1ns / 1ps

module tb_tx_deadline_check
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      round_strobe_i,
    input logic                                      s_axis_tvalid_i,
    input logic                                      s_axis_tready_i,
    input logic                                      s_axis_tlast_i,
    input ksc_ingest_user_t                          s_axis_tuser_i,
    input logic             [KSC_NUM_LANES-1:0][7:0] phy_tx_data_i,
    input int unsigned                               send_deadline_i,
    // Bytes of the segment that a DROP notice stands for, 0 where the coding is not forced
    input int unsigned                               drop_bytes_i
);

  typedef struct {
    longint unsigned last_slot;
    longint unsigned limit;
    longint unsigned start;
    int unsigned patch;
    int unsigned seq;
  } drop_span_t;

  longint unsigned cycle = 0;
  longint unsigned last_strobe;
  bit any_strobe;
  bit round_open;
  ksc_ingest_user_t open_user;
  longint unsigned reference[int unsigned];  // key patch * 16 + low four bits of the tag

  bit aligned;
  int unsigned block_word;
  ksc_lane_mask_t block_mask;
  longint unsigned slot;
  longint unsigned segment_slot;
  longint unsigned segment_start;
  tb_segment_reader reader = new();
  drop_span_t drop_spans[$];

  int unsigned checked;
  int unsigned replays;
  int unsigned late;
  int unsigned drops;
  int unsigned drops_checked;
  int unsigned early_drops;
  longint unsigned worst_slack;
  bit any_slack;
  // Cycles by which the closest DROP's segment would have missed its deadline
  longint unsigned closest_drop;
  bit any_drop_span;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Deadline references: the last strobe at or before a patch round's first beat
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      any_strobe = 1'b0;
      round_open = 1'b0;
      reference.delete();
    end else begin
      if (round_strobe_i === 1'b1) begin
        last_strobe = cycle;
        any_strobe = 1'b1;
      end
      if (s_axis_tvalid_i === 1'b1 && s_axis_tready_i === 1'b1) begin
        if (!round_open || s_axis_tuser_i.patch != open_user.patch
            || s_axis_tuser_i.round != open_user.round) begin
          if (any_strobe) reference[s_axis_tuser_i.patch*16+s_axis_tuser_i.round[3:0]] = last_strobe;
        end
        open_user  = s_axis_tuser_i;
        round_open = !s_axis_tlast_i;
      end
    end
  end

  task automatic segment_done();
    ksc_seg_header_t header;
    int unsigned key;
    longint unsigned limit;
    header = reader.header();
    if (header.kind == SEG_CONTROL) return;
    key = header.patch * 16 + header.round;
    if (!reference.exists(key)) begin
      tb_error($sformatf("deadline: seq %0d names patch %0d round %0d with no beat before it",
                         header.seq, header.patch, header.round));
      return;
    end
    limit = reference[key] + send_deadline_i;

    // A replay needs only its first byte out before the deadline
    if (header.replay) begin
      replays++;
      tb_check(segment_start < limit, $sformatf(
               "deadline: replay of seq %0d (patch %0d) starts in cycle %0d, deadline cycle %0d",
               header.seq, header.patch, segment_start, limit));
      return;
    end

    if (header.kind == SEG_DROP) begin
      drops++;
      $display("tb: deadline: DROP of seq %0d (patch %0d) from cycle %0d, deadline cycle %0d",
               header.seq, header.patch, segment_start, limit);
      if (drop_bytes_i != 0) begin
        drop_spans.push_back('{last_slot: segment_slot + drop_bytes_i - 1, limit: limit,
                               start: segment_start, patch: header.patch, seq: header.seq});
      end
      return;
    end

    checked++;
    if (cycle < limit && (!any_slack || limit - cycle < worst_slack)) begin
      worst_slack = limit - cycle;
      any_slack = 1'b1;
    end
    if (cycle >= limit) late++;
    tb_check(cycle < limit, $sformatf(
             "deadline: seq %0d (patch %0d) runs from cycle %0d to %0d, deadline cycle %0d (strobe %0d + %0d)",
             header.seq, header.patch, segment_start, cycle, limit, reference[key],
             send_deadline_i));
  endtask

  // A DROP stands only for a segment that would have ended late had it started where the DROP did
  function automatic void drop_span_end();
    while (drop_spans.size() != 0 && drop_spans[0].last_slot == slot) begin
      drop_span_t span;
      span = drop_spans.pop_front();
      drops_checked++;
      if (cycle < span.limit) early_drops++;
      if (cycle >= span.limit && (!any_drop_span || cycle - span.limit < closest_drop)) begin
        closest_drop = cycle - span.limit;
        any_drop_span = 1'b1;
      end
      tb_check(cycle >= span.limit, $sformatf(
               "deadline: DROP of seq %0d (patch %0d) from cycle %0d, but %0d bytes from there end in cycle %0d, before the deadline cycle %0d",
               span.seq, span.patch, span.start, drop_bytes_i, cycle, span.limit));
    end
  endfunction

  task automatic logical_byte(input byte unsigned value);
    case (reader.push(value))
      TB_READ_START: begin
        segment_slot  = slot;
        segment_start = cycle;
      end
      TB_READ_DONE: segment_done();
      default: begin
      end
    endcase
    drop_span_end();
    slot++;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      aligned = 1'b0;
      reader.clear();
      drop_spans.delete();
    end else begin
      if (!aligned && phy_tx_data_i[0] == KSC_MARKER_SYNC && phy_tx_data_i[1] == KSC_MARKER_SYNC) begin
        aligned = 1'b1;
        block_word = 0;
      end
      if (aligned) begin
        if (block_word == 1) block_mask = phy_tx_data_i[0][6:5];
        if (block_word >= KSC_MARKER_BYTES) begin
          if (block_mask == 2'b11) begin
            logical_byte(phy_tx_data_i[0]);
            logical_byte(phy_tx_data_i[1]);
          end else begin
            logical_byte(phy_tx_data_i[block_mask[0]?0 : 1]);
          end
        end
        block_word = (block_word + 1) % KSC_BLOCK_WORDS;
      end
    end
  end

  initial begin
    aligned = 1'b0;
    slot = 0;
    checked = 0;
    replays = 0;
    late = 0;
    drops = 0;
    drops_checked = 0;
    early_drops = 0;
    worst_slack = 0;
    any_slack = 1'b0;
    closest_drop = 0;
    any_drop_span = 1'b0;
  end

  // Spans still open are DROPs whose segment would have run past the end of the test
  function automatic void close();
    tb_check(drop_spans.size() == 0, $sformatf(
             "deadline: %0d DROP spans not closed by the end of the test", drop_spans.size()));
  endfunction

  final begin
    $display("tb: deadline: %0d segments checked, %0d late, least slack %0d cycles, %0d replays, %0d DROP notices (%0d with their span checked, %0d could have ended in time)",
             checked, late, worst_slack, replays, drops, drops_checked, early_drops);
    if (any_drop_span) begin
      $display("tb: deadline: the closest DROP's segment would have ended %0d cycles after its deadline cycle",
               closest_drop);
    end
  end

endmodule
