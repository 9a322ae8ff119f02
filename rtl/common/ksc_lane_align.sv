// Marker alignment of one lane, used by the receive lanes and by the return
// lane. We look for a marker (sync byte and good CRC-8) at all 8 bit offsets of
// the last five words at once, lock after good_markers_i good markers at
// 256-word spacing, and drop the lock after bad_markers_i bad or missing
// markers in a row or after phy_valid_i has been low for invalid_cycles_i
// cycles. While locked, block_start_o pulses with the decoded marker one cycle
// after the marker's last word (marker_good_o clear if its check failed), and
// valid_o with data_o then carries the 252 data words of the block.
// lock_next_o is set while the next good marker, due within the deskew range
// and a few words, will lock the lane, and position_o is the block word index
// of the newest word in the history.
`include "ksc_assert.svh"

module ksc_lane_align
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic        [7:0] data_i,
    input  logic              phy_valid_i,
    input  logic        [3:0] bad_markers_i,
    input  logic        [3:0] good_markers_i,
    input  logic        [7:0] invalid_cycles_i,
    output logic              valid_o,
    output logic        [7:0] data_o,
    output logic              block_start_o,
    output ksc_marker_t       marker_o,
    output logic              marker_good_o,
    output logic              locked_o,
    output logic              lock_next_o,
    output logic        [7:0] position_o
);

  localparam int unsigned History = KSC_MARKER_BYTES + 1;
  localparam int unsigned Offsets = 8;
  localparam logic [KSC_BLOCK_W-1:0] MarkerLastWord = KSC_BLOCK_W'(KSC_MARKER_BYTES - 1);
  localparam logic [KSC_BLOCK_W-1:0] LockLead = KSC_BLOCK_W'(KSC_MAX_DESKEW_WORDS + 4);

  typedef enum logic [1:0] {
    AlignHunt,
    AlignVerify,
    AlignLocked
  } align_state_e;

  align_state_e state_q;
  align_state_e state_d;
  logic [History-1:0][7:0] word_q;
  logic [History-1:0] word_valid_q;
  logic [2:0] offset_q;
  logic [2:0] offset_d;
  logic [KSC_BLOCK_W-1:0] position_q;
  logic [KSC_BLOCK_W-1:0] position_d;
  logic [3:0] good_count_q;
  logic [3:0] good_count_d;
  logic [3:0] bad_count_q;
  logic [3:0] bad_count_d;
  logic [7:0] invalid_count_q;
  logic [7:0] invalid_count_d;
  logic valid_q;
  logic [7:0] data_q;
  logic block_start_q;
  ksc_marker_t marker_q;
  logic marker_good_q;

  logic [3:0] good_needed;
  logic [3:0] bad_allowed;
  logic [7:0] invalid_allowed;
  logic phy_lost;
  logic history_valid;
  logic marker_word;
  logic marker_seen;

  // Shifted words and marker match per bit offset
  logic [Offsets-1:0][KSC_MARKER_BYTES-1:0][7:0] shifted;
  logic [Offsets-1:0] match;
  logic hunt_found;
  logic [2:0] hunt_offset;

  for (genvar s = 0; s < Offsets; s++) begin : gen_offset
    for (genvar k = 0; k < KSC_MARKER_BYTES; k++) begin : gen_word
      if (s == 0) begin : gen_aligned
        assign shifted[s][k] = word_q[k];
      end else begin : gen_shift
        assign shifted[s][k] = {word_q[k][7-s:0], word_q[k+1][7:8-s]};
      end
    end

    // Marker byte 0 is the oldest of the four words
    assign match[s] = (shifted[s][3] == KSC_MARKER_SYNC) && (crc8_update_byte(
        crc8_update_byte(crc8_update_byte(Crc8Init, shifted[s][3]), shifted[s][2]), shifted[s][1]
    ) == shifted[s][0]);
  end

  always_comb begin
    hunt_found  = 1'b0;
    hunt_offset = '0;
    for (int s = Offsets - 1; s >= 0; s--) begin
      if (match[s]) begin
        hunt_found  = 1'b1;
        hunt_offset = 3'(s);
      end
    end
  end

  // Settings, zero taken as one
  assign good_needed = (good_markers_i == '0) ? 4'd1 : good_markers_i;
  assign bad_allowed = (bad_markers_i == '0) ? 4'd1 : bad_markers_i;
  assign invalid_allowed = (invalid_cycles_i == '0) ? 8'd1 : invalid_cycles_i;

  assign history_valid = &word_valid_q;
  assign phy_lost = (invalid_count_q >= invalid_allowed);
  assign marker_word = (position_q == MarkerLastWord);
  assign marker_seen = (state_q == AlignHunt) ? (history_valid && hunt_found) : marker_word;

  // Lock state
  always_comb begin
    state_d = state_q;
    offset_d = offset_q;
    position_d = position_q + 1'b1;
    good_count_d = good_count_q;
    bad_count_d = bad_count_q;
    invalid_count_d = phy_valid_i ? '0 :
        ((invalid_count_q == '1) ? invalid_count_q : invalid_count_q + 1'b1);

    unique case (state_q)
      AlignHunt: begin
        if (history_valid && hunt_found) begin
          offset_d = hunt_offset;
          position_d = MarkerLastWord + 1'b1;
          good_count_d = 4'd1;
          bad_count_d = '0;
          state_d = (good_needed == 4'd1) ? AlignLocked : AlignVerify;
        end
      end
      AlignVerify: begin
        if (marker_word) begin
          if (match[offset_q]) begin
            good_count_d = good_count_q + 1'b1;
            if (good_count_q + 1'b1 >= good_needed) begin
              state_d = AlignLocked;
            end
          end else begin
            state_d = AlignHunt;
          end
        end
      end
      AlignLocked: begin
        if (marker_word) begin
          if (match[offset_q]) begin
            bad_count_d = '0;
          end else begin
            bad_count_d = bad_count_q + 1'b1;
            if (bad_count_q + 1'b1 >= bad_allowed) begin
              state_d = AlignHunt;
            end
          end
        end
      end
      default: state_d = AlignHunt;
    endcase

    if (phy_lost) begin
      state_d = AlignHunt;
    end
  end

  // Input history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= {History{KSC_IDLE_BYTE}};
      word_valid_q <= '0;
    end else begin
      word_q <= {word_q[History-2:0], data_i};
      word_valid_q <= {word_valid_q[History-2:0], phy_valid_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AlignHunt;
      offset_q <= '0;
      position_q <= '0;
      good_count_q <= '0;
      bad_count_q <= '0;
      invalid_count_q <= '0;
    end else begin
      state_q <= state_d;
      offset_q <= offset_d;
      position_q <= position_d;
      good_count_q <= good_count_d;
      bad_count_q <= bad_count_d;
      invalid_count_q <= invalid_count_d;
    end
  end

  // Aligned output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q <= KSC_IDLE_BYTE;
      block_start_q <= 1'b0;
      marker_q <= '0;
      marker_good_q <= 1'b0;
    end else begin
      valid_q <= (state_q == AlignLocked) && (state_d == AlignLocked) &&
          (position_q > MarkerLastWord);
      data_q <= shifted[offset_q][0];
      block_start_q <= marker_seen && (state_d == AlignLocked);
      if (marker_seen) begin
        marker_q <= {
          shifted[offset_d][3], shifted[offset_d][2], shifted[offset_d][1], shifted[offset_d][0]
        };
        marker_good_q <= match[offset_d];
      end
    end
  end

  assign valid_o = valid_q;
  assign data_o = data_q;
  assign block_start_o = block_start_q;
  assign marker_o = marker_q;
  assign marker_good_o = marker_good_q;
  assign locked_o = (state_q == AlignLocked);
  // A lane whose locking marker is a block away would only hold the other
  // lane back, so the flag waits until that marker is near
  assign lock_next_o = (state_q == AlignVerify) && (good_count_q + 1'b1 >= good_needed) &&
      (KSC_BLOCK_W'(MarkerLastWord - position_q) <= LockLead);
  assign position_o = position_q;

  `KSC_ASSERT_KNOWN(InputsKnown, {phy_valid_i, bad_markers_i, good_markers_i, invalid_cycles_i})
  `KSC_ASSERT_KNOWN(StateKnown, {state_q, position_q, offset_q})
  `KSC_ASSERT(BlockStartWhileLocked, block_start_o |-> locked_o)
  `KSC_ASSERT(NoDataWithBlockStart, !(block_start_o && valid_o))
  `KSC_ASSERT(DataOnlyWhenLocked, valid_o |-> $past(state_q == AlignLocked))
  `KSC_COVER(LockedCover, locked_o)
  `KSC_COVER(OffsetCover, locked_o && offset_q == 3'd5)

endmodule
