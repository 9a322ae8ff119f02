// Return-lane receiver. The lane aligner gives us the data words of each block
// once it has locked, and a byte-serial parser picks NAK, NAK_REPORT, WRITE
// and LANE messages out of the idle fill. A message is passed on only when its CRC-8
// matches, and an unknown type byte is skipped on its own. Losing the lock
// drops a half-received message, and no NAK is passed on while unlocked.
`include "ksc_assert.svh"

module ksc_tx_return
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic           [              7:0] ret_rx_data_i,
    input  logic                               ret_rx_valid_i,
    output logic                               nak_valid_o,
    output logic           [    KSC_SEQ_W-1:0] nak_seq_o,
    output logic                               report_valid_o,
    output logic                               wr_valid_o,
    output logic           [    KSC_TAG_W-1:0] wr_tag_o,
    output logic           [KSC_TX_ADDR_W-1:0] wr_addr_o,
    output logic           [             31:0] wr_data_o,
    output logic                               lane_valid_o,
    output ksc_lane_mask_t                     lane_mask_o,
    output logic                               locked_o
);

  localparam logic [3:0] BadMarkers = 4'(KSC_LANE_BAD_MARKERS_DEFAULT);
  localparam logic [3:0] GoodMarkers = 4'(KSC_LANE_GOOD_MARKERS_DEFAULT);
  localparam logic [7:0] InvalidCycles = 8'(KSC_LANE_INVALID_CYCLES_DEFAULT);
  // Bytes after the type byte, check included
  localparam int unsigned FieldBytes = KSC_WRITE_BYTES - 2;
  localparam int unsigned CountWidth = 3;
  localparam logic [CountWidth-1:0] NakLast = CountWidth'(KSC_NAK_BYTES - 1);
  localparam logic [CountWidth-1:0] WriteLast = CountWidth'(KSC_WRITE_BYTES - 1);
  localparam logic [CountWidth-1:0] LaneLast = CountWidth'(KSC_LANE_MSG_BYTES - 1);

  // Lane alignment
  logic align_valid;
  logic [7:0] align_data;
  logic align_block_start;
  ksc_marker_t align_marker;
  logic align_marker_good;
  logic align_locked;
  logic align_lock_next;
  logic [KSC_BLOCK_W-1:0] align_position;

  ksc_lane_align u_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .data_i          (ret_rx_data_i),
      .phy_valid_i     (ret_rx_valid_i),
      .bad_markers_i   (BadMarkers),
      .good_markers_i  (GoodMarkers),
      .invalid_cycles_i(InvalidCycles),
      .valid_o         (align_valid),
      .data_o          (align_data),
      .block_start_o   (align_block_start),
      .marker_o        (align_marker),
      .marker_good_o   (align_marker_good),
      .locked_o        (align_locked),
      .lock_next_o     (align_lock_next),
      .position_o      (align_position)
  );

  // Message parser
  logic busy_q;
  ksc_msg_type_e type_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] last_q;
  logic [FieldBytes-1:0][7:0] field_q;
  logic [7:0] check_q;

  logic known_type;
  logic [CountWidth-1:0] last_for_type;
  logic at_check;
  logic check_good;

  always_comb begin
    known_type = 1'b1;
    last_for_type = NakLast;
    unique case (align_data)
      MSG_NAK:        last_for_type = NakLast;
      MSG_WRITE:      last_for_type = WriteLast;
      MSG_LANE:       last_for_type = LaneLast;
      MSG_NAK_REPORT: last_for_type = NakLast;
      default:        known_type = 1'b0;
    endcase
  end

  assign at_check   = busy_q && count_q == last_q;
  assign check_good = align_data == check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      type_q  <= MSG_NAK;
      count_q <= '0;
      last_q  <= '0;
      field_q <= '0;
      check_q <= Crc8Init;
    end else if (!align_locked) begin
      busy_q <= 1'b0;
    end else if (align_valid) begin
      if (!busy_q) begin
        if (known_type) begin
          busy_q  <= 1'b1;
          type_q  <= ksc_msg_type_e'(align_data);
          count_q <= CountWidth'(1);
          last_q  <= last_for_type;
          check_q <= crc8_update_byte(Crc8Init, align_data);
        end
      end else if (at_check) begin
        busy_q <= 1'b0;
      end else begin
        field_q[count_q-1'b1] <= align_data;
        count_q <= count_q + 1'b1;
        check_q <= crc8_update_byte(check_q, align_data);
      end
    end
  end

  // Outputs
  logic deliver;
  logic nak_valid_q;
  logic report_valid_q;
  logic wr_valid_q;
  logic lane_valid_q;
  logic [KSC_SEQ_W-1:0] nak_seq_q;
  logic [KSC_TAG_W-1:0] wr_tag_q;
  logic [KSC_TX_ADDR_W-1:0] wr_addr_q;
  logic [31:0] wr_data_q;
  ksc_lane_mask_t lane_mask_q;

  assign deliver = align_locked && align_valid && at_check && check_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nak_valid_q <= 1'b0;
      report_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
      lane_valid_q <= 1'b0;
      nak_seq_q <= '0;
      wr_tag_q <= '0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      lane_mask_q <= '0;
    end else begin
      nak_valid_q <= deliver && type_q == MSG_NAK;
      report_valid_q <= deliver && type_q == MSG_NAK_REPORT;
      wr_valid_q <= deliver && type_q == MSG_WRITE;
      lane_valid_q <= deliver && type_q == MSG_LANE;
      if (deliver) begin
        nak_seq_q <= field_q[0][KSC_SEQ_W-1:0];
        wr_tag_q <= field_q[0];
        wr_addr_q <= field_q[1];
        wr_data_q <= {field_q[5], field_q[4], field_q[3], field_q[2]};
        lane_mask_q <= field_q[0][KSC_NUM_LANES-1:0];
      end
    end
  end

  // The lock is checked again on the way out, so a NAK never follows a lost lock
  assign nak_valid_o = nak_valid_q && align_locked;
  assign nak_seq_o = nak_seq_q;
  assign report_valid_o = report_valid_q && align_locked;
  assign wr_valid_o = wr_valid_q;
  assign wr_tag_o = wr_tag_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;
  assign lane_valid_o = lane_valid_q;
  assign lane_mask_o = lane_mask_q;
  assign locked_o = align_locked;

  // The marker fields and position are not needed on the return lane
  logic unused_align;
  assign unused_align = ^{align_block_start, align_marker, align_marker_good, align_lock_next,
                          align_position};

  // Assertions
  `KSC_ASSERT_KNOWN(PhyValidKnown, ret_rx_valid_i)
  `KSC_ASSERT(OneMessageAtATime, $onehot0({nak_valid_q, report_valid_q, wr_valid_q, lane_valid_q}))
  `KSC_ASSERT(NakOnlyWhileLocked, (nak_valid_o || report_valid_o) |-> locked_o)
  `KSC_ASSERT(CountInMessage, busy_q |-> count_q != '0 && count_q <= last_q)
  `KSC_COVER(NakTaken, nak_valid_o)
  `KSC_COVER(NakReportTaken, report_valid_o)
  `KSC_COVER(WriteTaken, wr_valid_o)
  `KSC_COVER(LaneTaken, lane_valid_o)
  `KSC_COVER(BadCheck, align_locked && align_valid && at_check && !check_good)

endmodule
