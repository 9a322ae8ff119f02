// Return-lane transmitter of one link: 256-word blocks on one lane, each
// starting with a marker (lane 0, mask 01, the restart flag in the first
// blocks after reset, the pointer to the first message boundary), then
// messages and idle bytes. Messages go out whole: NAK, then NAK_REPORT, then
// WRITE, then LANE. Reconstruction's report requests have no ready, so they
// wait in a small queue and one that finds it full is dropped. While the
// received marker mask differs from the wanted one, a LANE message is sent
// once in every block; near the block end it goes ahead of the others so that
// no block misses it.
`include "ksc_assert.svh"

module ksc_rx_return_tx
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // NAKs from the segment checker
    input  logic                               nak_valid_i,
    output logic                               nak_ready_o,
    input  logic           [    KSC_SEQ_W-1:0] nak_seq_i,
    input  logic                               nak_report_i,
    // Report requests from reconstruction
    input  logic                               report_valid_i,
    input  logic           [    KSC_SEQ_W-1:0] report_seq_i,
    output logic                               report_drop_o,
    // Forwarded writes from the control
    input  logic                               fwd_valid_i,
    output logic                               fwd_ready_o,
    input  logic           [    KSC_TAG_W-1:0] fwd_tag_i,
    input  logic           [KSC_TX_ADDR_W-1:0] fwd_addr_i,
    input  logic           [             31:0] fwd_data_i,
    // Lane state
    input  logic           [KSC_NUM_LANES-1:0] lane_up_i,
    input  logic           [KSC_NUM_LANES-1:0] lane_allow_i,
    input  ksc_lane_mask_t                     mask_seen_i,
    // Return-lane word
    output logic           [              7:0] ret_tx_data_o
);

  localparam int unsigned MessageBytes = KSC_WRITE_BYTES;
  localparam logic [KSC_BLOCK_W-1:0] LastMarkerWord = KSC_BLOCK_W'(KSC_MARKER_BYTES - 1);
  // From here on a LANE message still owed in this block goes first
  localparam logic [KSC_BLOCK_W-1:0] LaneUrgent = KSC_BLOCK_W'(KSC_BLOCK_WORDS - 2 * MessageBytes);
  localparam logic [3:0] RestartBlocks = 4'(KSC_RESTART_BLOCKS);
  localparam int unsigned ReportDepth = 16;
  localparam int unsigned ReportCountW = $clog2(ReportDepth + 1);

  logic [KSC_BLOCK_W-1:0] position_q;
  logic [3:0] blocks_q;
  logic [MessageBytes-1:0][7:0] message_q;
  logic [MessageBytes-1:0][7:0] message_d;
  logic [3:0] left_q;
  logic [3:0] left_d;
  logic lane_sent_q;
  logic lane_sent_d;
  logic [KSC_MARKER_BYTES-1:0][7:0] marker_q;
  logic [7:0] data_q;
  logic [7:0] data_d;

  // Wanted lanes
  ksc_lane_mask_t wanted;
  logic lane_needed;

  assign wanted = lane_up_i & lane_allow_i;
  assign lane_needed = (lane_up_i != '0) && (wanted != '0) && (wanted != mask_seen_i);

  // Report queue
  logic report_ready;
  logic report_queued;
  logic report_pop;
  logic [KSC_SEQ_W-1:0] report_head;
  logic [ReportCountW-1:0] report_count;

  ksc_fifo #(
      .WIDTH(KSC_SEQ_W),
      .DEPTH(ReportDepth)
  ) u_report_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(report_valid_i),
      .push_ready_o(report_ready),
      .push_data_i (report_seq_i),
      .pop_valid_o (report_queued),
      .pop_ready_i (report_pop),
      .pop_data_o  (report_head),
      .count_o     (report_count)
  );

  assign report_drop_o = report_valid_i && !report_ready;

  // Marker of the next block
  ksc_marker_t marker;

  always_comb begin
    marker = '0;
    marker.sync = KSC_MARKER_SYNC;
    marker.restart = (blocks_q < RestartBlocks);
    marker.lane_mask = 2'b01;
    marker.lane = '0;
    marker.pointer = KSC_POINTER_W'(left_q);
    marker.check = crc8_update_byte(
      crc8_update_byte(
        crc8_update_byte(
          Crc8Init, marker.sync
        ),
        {
          marker.restart, marker.lane_mask, marker.lane, marker.reserved, marker.pointer[9:8]
        }
      ),
      marker.pointer[7:0]
    );
  end

  // Messages, byte 0 first, each ending in its CRC-8
  logic [KSC_NAK_BYTES-1:0][7:0] nak_message;
  logic [KSC_NAK_BYTES-1:0][7:0] report_message;
  logic [KSC_SEQ_W-1:0] report_seq;
  logic [KSC_WRITE_BYTES-1:0][7:0] write_message;
  logic [KSC_LANE_MSG_BYTES-1:0][7:0] lane_message;

  logic [KSC_WRITE_BYTES-2:0][7:0] write_body;
  logic [7:0] write_check;

  assign write_body = {fwd_data_i, fwd_addr_i, fwd_tag_i, MSG_WRITE};

  always_comb begin
    write_check = Crc8Init;
    for (int i = 0; i < KSC_WRITE_BYTES - 1; i++) begin
      write_check = crc8_update_byte(write_check, write_body[i]);
    end
  end

  always_comb begin
    nak_message[0] = MSG_NAK;
    nak_message[1] = 8'(nak_seq_i);
    nak_message[2] = crc8_update_byte(crc8_update_byte(Crc8Init, nak_message[0]), nak_message[1]);

    report_message[0] = MSG_NAK_REPORT;
    report_message[1] = 8'(report_seq);
    report_message[2] =
        crc8_update_byte(crc8_update_byte(Crc8Init, report_message[0]), report_message[1]);

    write_message = {write_check, write_body};

    lane_message[0] = MSG_LANE;
    lane_message[1] = 8'(wanted);
    lane_message[2] =
        crc8_update_byte(crc8_update_byte(Crc8Init, lane_message[0]), lane_message[1]);
  end

  // Byte selection
  logic in_marker;
  logic free_slot;
  logic send_lane;
  logic send_nak;
  logic send_report;
  logic send_write;
  logic checker_nak;
  logic checker_report;

  // The checker's own reports go before reconstruction's
  assign checker_nak = nak_valid_i && !nak_report_i;
  assign checker_report = nak_valid_i && nak_report_i;
  assign report_seq = checker_report ? nak_seq_i : report_head;

  assign in_marker = (position_q <= LastMarkerWord);
  assign free_slot = !in_marker && (left_q == '0);
  assign send_lane = free_slot && lane_needed && !lane_sent_q &&
      ((position_q >= LaneUrgent) || (!nak_valid_i && !report_queued && !fwd_valid_i));
  assign send_nak = free_slot && !send_lane && checker_nak;
  assign send_report = free_slot && !send_lane && !checker_nak && (checker_report || report_queued);
  assign send_write = free_slot && !send_lane && !nak_valid_i && !report_queued && fwd_valid_i;
  assign report_pop = send_report && !checker_report;

  always_comb begin
    message_d = message_q;
    left_d = left_q;
    lane_sent_d = lane_sent_q;
    data_d = KSC_IDLE_BYTE;

    if (in_marker) begin
      data_d = (position_q == '0) ? marker[31:24] : marker_q[3-position_q[1:0]];
    end else if (left_q != '0) begin
      data_d = message_q[0];
      message_d = {8'hFF, message_q[MessageBytes-1:1]};
      left_d = left_q - 1'b1;
    end else if (send_lane) begin
      data_d = lane_message[0];
      message_d = {
        {(MessageBytes - KSC_LANE_MSG_BYTES + 1) {8'hFF}}, lane_message[KSC_LANE_MSG_BYTES-1:1]
      };
      left_d = 4'(KSC_LANE_MSG_BYTES - 1);
      lane_sent_d = 1'b1;
    end else if (send_nak) begin
      data_d = nak_message[0];
      message_d = {{(MessageBytes - KSC_NAK_BYTES + 1) {8'hFF}}, nak_message[KSC_NAK_BYTES-1:1]};
      left_d = 4'(KSC_NAK_BYTES - 1);
    end else if (send_report) begin
      data_d = report_message[0];
      message_d = {{(MessageBytes - KSC_NAK_BYTES + 1) {8'hFF}}, report_message[KSC_NAK_BYTES-1:1]};
      left_d = 4'(KSC_NAK_BYTES - 1);
    end else if (send_write) begin
      data_d = write_message[0];
      message_d = {8'hFF, write_message[KSC_WRITE_BYTES-1:1]};
      left_d = 4'(KSC_WRITE_BYTES - 1);
    end

    if (position_q == '1) begin
      lane_sent_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      blocks_q <= '0;
      message_q <= {MessageBytes{KSC_IDLE_BYTE}};
      left_q <= '0;
      lane_sent_q <= 1'b0;
      marker_q <= '0;
      data_q <= KSC_IDLE_BYTE;
    end else begin
      position_q <= position_q + 1'b1;
      if ((position_q == '1) && (blocks_q != RestartBlocks)) begin
        blocks_q <= blocks_q + 1'b1;
      end
      message_q <= message_d;
      left_q <= left_d;
      lane_sent_q <= lane_sent_d;
      if (position_q == '0) begin
        marker_q <= marker;
      end
      data_q <= data_d;
    end
  end

  assign nak_ready_o   = send_nak || (send_report && checker_report);
  assign fwd_ready_o   = send_write;
  assign ret_tx_data_o = data_q;

  `KSC_ASSERT_KNOWN(HandshakesKnown, {nak_valid_i, report_valid_i, fwd_valid_i, lane_up_i,
                                      lane_allow_i})
  `KSC_ASSERT(NakKindKnown, nak_valid_i |-> !$isunknown({nak_seq_i, nak_report_i}))
  `KSC_ASSERT(ReportSeqKnown, report_valid_i |-> !$isunknown(report_seq_i))
  `KSC_ASSERT(NakHeld, nak_valid_i && !nak_ready_o |=> nak_valid_i && $stable
                       ({nak_seq_i, nak_report_i}))
  `KSC_ASSERT(WriteHeld, fwd_valid_i && !fwd_ready_o |=> fwd_valid_i)
  `KSC_ASSERT(OneStart, $onehot0({send_lane, send_nak, send_report, send_write}))
  `KSC_ASSERT(NakBeforeReport, send_report |-> !checker_nak)
  `KSC_ASSERT(ReportsBeforeWrite, send_write |-> !report_queued && !nak_valid_i)
  `KSC_ASSERT(ReportPopOnlyQueued, report_pop |-> report_queued)
  `KSC_ASSERT(ReportDropOnlyFull,
              report_drop_o && (report_count != '0) |-> report_count == ReportCountW'(ReportDepth))
  `KSC_ASSERT(ReportQueueKept, report_queued && !report_pop |=> report_queued && $stable
                               (report_head))
  `KSC_ASSERT(ReportQueueGrows,
              report_valid_i && report_ready && !report_pop |=> report_count == $past(report_count)
              + 1'b1)
  `KSC_COVER(ReportSentCover, send_report)
  `KSC_COVER(ReportQueueSentCover, report_pop)
  `KSC_COVER(ReportDropCover, report_drop_o)
  `KSC_COVER(ReportBehindNakCover, report_queued && send_nak)
  `KSC_ASSERT(LeftInRange, left_q < 4'(MessageBytes))
  `KSC_COVER(LaneCover, send_lane)
  `KSC_COVER(StraddleCover, in_marker && (left_q != '0))

endmodule
