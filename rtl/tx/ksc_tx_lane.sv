// Lane transmitter: blocks of 256 words with a marker in words 0 to 3 on both
// lanes, then logical bytes from the framer, striped over both lanes or sent on
// the one active lane. The framer's pointer (bytes left of the segment in
// flight) and the mask asked for by the last LANE message are taken when a
// block starts and hold for the whole block.
`include "ksc_assert.svh"

module ksc_tx_lane
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    lane_valid_i,
    input  ksc_lane_mask_t                          lane_mask_i,
    input  logic           [KSC_NUM_LANES-1:0]      byte_valid_i,
    input  logic           [KSC_NUM_LANES-1:0][7:0] byte_i,
    output logic           [KSC_NUM_LANES-1:0]      byte_ready_o,
    input  logic           [KSC_POINTER_W-1:0]      pointer_i,
    output ksc_lane_mask_t                          mask_o,
    output ksc_lane_mask_t                          next_mask_o,
    output logic                                    restart_o,
    output logic           [  KSC_BLOCK_W-1:0]      block_word_o,
    output logic           [KSC_NUM_LANES-1:0][7:0] phy_tx_data_o
);

  localparam int unsigned RestartCountWidth = $clog2(KSC_RESTART_BLOCKS + 1);
  localparam logic [RestartCountWidth-1:0] RestartBlocks = RestartCountWidth'(KSC_RESTART_BLOCKS);
  localparam logic [KSC_BLOCK_W-1:0] MarkerLastWord = KSC_BLOCK_W'(KSC_MARKER_BYTES - 1);
  localparam ksc_lane_mask_t BothLanes = 2'b11;
  localparam logic [KSC_POINTER_W-1:0] OneLaneCapacity = KSC_POINTER_W'(KSC_BLOCK_PAYLOAD_BYTES);
  localparam logic [KSC_POINTER_W-1:0] TwoLaneCapacity = KSC_POINTER_W'(2 * KSC_BLOCK_PAYLOAD_BYTES);

  logic [KSC_BLOCK_W-1:0] word_q;
  logic [RestartCountWidth-1:0] blocks_q;
  ksc_lane_mask_t wanted_mask_q;
  ksc_lane_mask_t block_mask_q;
  logic block_restart_q;
  logic [KSC_POINTER_W-1:0] block_pointer_q;
  logic [KSC_NUM_LANES-1:0][7:0] phy_q;
  logic [KSC_NUM_LANES-1:0][7:0] phy_d;

  logic block_start;
  logic in_marker;
  logic two_lane;
  logic [KSC_POINTER_W-1:0] capacity;
  logic [KSC_POINTER_W-1:0] pointer;

  assign block_start = word_q == '0;
  assign in_marker = word_q <= MarkerLastWord;
  assign two_lane = block_mask_q == BothLanes;

  // Pointer of the block about to start; a segment that ends on the last byte
  // of the block has its next byte outside it
  assign capacity = (wanted_mask_q == BothLanes) ? TwoLaneCapacity : OneLaneCapacity;
  assign pointer = (pointer_i >= capacity) ? KSC_POINTER_NONE : pointer_i;

  // Block state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      blocks_q <= '0;
      wanted_mask_q <= BothLanes;
      block_mask_q <= BothLanes;
      block_restart_q <= 1'b1;
      block_pointer_q <= '0;
    end else begin
      word_q <= word_q + 1'b1;
      if (lane_valid_i && lane_mask_i != '0) begin
        wanted_mask_q <= lane_mask_i;
      end
      if (block_start) begin
        block_mask_q <= wanted_mask_q;
        block_restart_q <= blocks_q < RestartBlocks;
        block_pointer_q <= pointer;
        if (blocks_q < RestartBlocks) begin
          blocks_q <= blocks_q + 1'b1;
        end
      end
    end
  end

  // Markers
  logic [KSC_NUM_LANES-1:0][KSC_MARKER_BYTES-1:0][7:0] marker;

  for (genvar l = 0; l < KSC_NUM_LANES; l++) begin : gen_marker
    ksc_marker_t fields;
    logic [7:0] check;

    always_comb begin
      fields = '0;
      fields.sync = KSC_MARKER_SYNC;
      fields.restart = block_restart_q;
      fields.lane_mask = block_mask_q;
      fields.lane = KSC_LANE_W'(l);
      fields.pointer = block_pointer_q;
      check = Crc8Init;
      check = crc8_update_byte(check, fields[31:24]);
      check = crc8_update_byte(check, fields[23:16]);
      check = crc8_update_byte(check, fields[15:8]);
      fields.check = check;
    end

    // Byte 0 goes first, so it sits in the top byte of the packed marker
    for (genvar b = 0; b < KSC_MARKER_BYTES; b++) begin : gen_byte
      assign marker[l][b] = fields[8*(KSC_MARKER_BYTES-1-b)+:8];
    end
  end

  // Byte slots offered to the framer
  always_comb begin
    byte_ready_o = '0;
    if (!in_marker) begin
      byte_ready_o = two_lane ? 2'b11 : 2'b01;
    end
  end

  // Lane words
  always_comb begin
    phy_d = {KSC_NUM_LANES{KSC_IDLE_BYTE}};
    if (in_marker) begin
      for (int l = 0; l < KSC_NUM_LANES; l++) begin
        phy_d[l] = marker[l][word_q[1:0]];
      end
    end else if (two_lane) begin
      for (int l = 0; l < KSC_NUM_LANES; l++) begin
        if (byte_valid_i[l]) begin
          phy_d[l] = byte_i[l];
        end
      end
    end else begin
      for (int l = 0; l < KSC_NUM_LANES; l++) begin
        if (block_mask_q[l] && byte_valid_i[0]) begin
          phy_d[l] = byte_i[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_q <= {KSC_NUM_LANES{KSC_IDLE_BYTE}};
    end else begin
      phy_q <= phy_d;
    end
  end

  assign phy_tx_data_o = phy_q;
  assign mask_o = block_mask_q;
  assign next_mask_o = wanted_mask_q;
  assign restart_o = block_restart_q;
  assign block_word_o = word_q;

  // Assertions
  `KSC_ASSERT_KNOWN(LaneMessageKnown, lane_valid_i)
  `KSC_ASSERT(BytesInOrder, !byte_valid_i[0] |-> !byte_valid_i[1])
  `KSC_ASSERT(BlockMaskNotEmpty, block_mask_q != '0)
  `KSC_ASSERT(MaskOnlyAtBlockStart, !block_start |=> $stable(block_mask_q))
  `KSC_ASSERT(BlockTakesNextMask, block_start |=> block_mask_q == $past(next_mask_o))
  `KSC_ASSERT_KNOWN(PhyKnown, phy_q)
  `KSC_COVER(OneLaneBlock, block_start && wanted_mask_q != BothLanes)
  `KSC_COVER(PointerInFlight, block_start && pointer != '0)

endmodule
