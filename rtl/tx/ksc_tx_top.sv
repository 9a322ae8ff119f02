// Transmit build of Kagu-SCL
`include "ksc_assert.svh"

module ksc_tx_top
  import ksc_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      round_strobe_i,
    input  logic                                      s_axis_tvalid_i,
    output logic                                      s_axis_tready_o,
    input  logic             [   KSC_WORD_W-1:0]      s_axis_tdata_i,
    input  logic                                      s_axis_tlast_i,
    input  ksc_ingest_user_t                          s_axis_tuser_i,
    output logic             [KSC_NUM_LANES-1:0][7:0] phy_tx_data_o,
    input  logic             [              7:0]      ret_rx_data_i,
    input  logic                                      ret_rx_valid_i
);

  // Reset
  logic rst_n;

  ksc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Time base for deadline references
  logic [KSC_TX_TIME_W-1:0] time_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // Return lane and registers
  logic nak_valid;
  logic [KSC_SEQ_W-1:0] nak_seq;
  logic report_valid;
  logic wr_valid;
  logic [KSC_TAG_W-1:0] wr_tag;
  logic [KSC_TX_ADDR_W-1:0] wr_addr;
  logic [31:0] wr_data;
  logic lane_valid;
  ksc_lane_mask_t lane_mask;
  logic ret_locked;
  ksc_tx_cfg_t cfg;
  logic ack_valid;
  logic ack_ready;
  logic [KSC_TAG_W-1:0] ack_tag;
  logic [KSC_TX_ADDR_W-1:0] ack_addr;
  logic [7:0] ack_status;

  ksc_tx_return u_return (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ret_rx_data_i (ret_rx_data_i),
      .ret_rx_valid_i(ret_rx_valid_i),
      .nak_valid_o   (nak_valid),
      .nak_seq_o     (nak_seq),
      .report_valid_o(report_valid),
      .wr_valid_o    (wr_valid),
      .wr_tag_o      (wr_tag),
      .wr_addr_o     (wr_addr),
      .wr_data_o     (wr_data),
      .lane_valid_o  (lane_valid),
      .lane_mask_o   (lane_mask),
      .locked_o      (ret_locked)
  );

  ksc_tx_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .wr_valid_i  (wr_valid),
      .wr_tag_i    (wr_tag),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .cfg_o       (cfg),
      .ack_valid_o (ack_valid),
      .ack_ready_i (ack_ready),
      .ack_tag_o   (ack_tag),
      .ack_addr_o  (ack_addr),
      .ack_status_o(ack_status)
  );

  // Ingest and coder
  logic evt_valid;
  logic evt_ready;
  ksc_event_beat_t evt;
  logic discard;
  logic seg_valid;
  logic seg_ready;
  ksc_tx_payload_t seg;
  logic [KSC_MAX_PATCHES-1:0] pair_allowed;
  logic decision_valid;
  ksc_pair_decision_t decision;

  ksc_tx_ingest u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .round_strobe_i (round_strobe_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .cfg_i          (cfg),
      .time_i         (time_q),
      .evt_valid_o    (evt_valid),
      .evt_ready_i    (evt_ready),
      .evt_o          (evt),
      .discard_o      (discard)
  );

  ksc_tx_coder u_coder (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .evt_valid_i     (evt_valid),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .pair_allowed_i  (pair_allowed),
      .decision_valid_o(decision_valid),
      .decision_o      (decision),
      .seg_valid_o     (seg_valid),
      .seg_ready_i     (seg_ready),
      .seg_o           (seg)
  );

  // Framer and lanes
  ksc_lane_mask_t active_mask;
  ksc_lane_mask_t next_mask;
  logic restart;
  logic [KSC_NUM_LANES-1:0] byte_valid;
  logic [KSC_NUM_LANES-1:0][7:0] byte_data;
  logic [KSC_NUM_LANES-1:0] byte_ready;
  logic [KSC_POINTER_W-1:0] pointer;
  logic [KSC_BLOCK_W-1:0] block_word;
  logic nak_known;
  logic [KSC_PATCH_W-1:0] nak_patch;
  logic nak_full;
  logic drop_valid;
  logic [KSC_PATCH_W-1:0] drop_patch;
  logic data_end_valid;
  logic [KSC_PATCH_W-1:0] data_end_patch;

  ksc_tx_framer u_framer (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .seg_valid_i     (seg_valid),
      .seg_ready_o     (seg_ready),
      .seg_i           (seg),
      .time_i          (time_q),
      .cfg_i           (cfg),
      .nak_valid_i     (nak_valid),
      .nak_seq_i       (nak_seq),
      .ret_locked_i    (ret_locked),
      .ack_valid_i     (ack_valid),
      .ack_ready_o     (ack_ready),
      .ack_tag_i       (ack_tag),
      .ack_addr_i      (ack_addr),
      .ack_status_i    (ack_status),
      .lane_mask_i     (active_mask),
      .next_mask_i     (next_mask),
      .restart_i       (restart),
      .byte_valid_o    (byte_valid),
      .byte_o          (byte_data),
      .byte_ready_i    (byte_ready),
      .pointer_o       (pointer),
      .block_word_i    (block_word),
      .nak_known_o     (nak_known),
      .nak_patch_o     (nak_patch),
      .nak_full_o      (nak_full),
      .drop_valid_o    (drop_valid),
      .drop_patch_o    (drop_patch),
      .data_end_valid_o(data_end_valid),
      .data_end_patch_o(data_end_patch)
  );

  // Pair state. A round's last word tells whether the round itself rules
  // out pairing, and a NAK of either kind names its patch a cycle after it
  // arrives.
  logic round_done;
  logic round_key;
  logic nak_any_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      nak_any_q <= 1'b0;
    end else begin
      nak_any_q <= nak_valid || report_valid;
    end
  end

  assign round_done = evt_valid && evt_ready && evt.last;
  assign round_key = evt.status != ROUND_OK || evt.reset || !evt.prev_data ||
      evt.pair_mode == PAIR_OFF;

  ksc_tx_pair_state u_pair_state (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .time_i           (time_q),
      .key_interval_i   (cfg.key_interval),
      .nak_wait_i       (cfg.nak_wait),
      .round_done_i     (round_done),
      .round_patch_i    (evt.patch),
      .round_key_i      (round_key),
      .decision_valid_i (decision_valid),
      .decision_i       (decision),
      .nak_patch_valid_i(nak_any_q && nak_known),
      .nak_patch_i      (nak_patch),
      .drop_valid_i     (drop_valid),
      .drop_patch_i     (drop_patch),
      .data_end_valid_i (data_end_valid),
      .data_end_patch_i (data_end_patch),
      .nak_full_i       (nak_full),
      .lane_msg_i       (lane_valid),
      .ret_locked_i     (ret_locked),
      .pair_allowed_o   (pair_allowed)
  );

  ksc_tx_lane u_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .lane_valid_i (lane_valid),
      .lane_mask_i  (lane_mask),
      .byte_valid_i (byte_valid),
      .byte_i       (byte_data),
      .byte_ready_o (byte_ready),
      .pointer_i    (pointer),
      .mask_o       (active_mask),
      .next_mask_o  (next_mask),
      .restart_o    (restart),
      .block_word_o (block_word),
      .phy_tx_data_o(phy_tx_data_o)
  );

  // The transmitter has no counter for discarded beats
  logic unused_discard;
  assign unused_discard = discard;

  // Assertions
`ifndef SYNTHESIS
  // A run from a random state whose synchronized reset starts low sees no
  // falling reset edge, so the simulator keeps the flops random until the
  // first clock edge, where silicon has already cleared them. The reset check
  // therefore starts at the second edge.
  logic first_edge;

  initial begin
    first_edge = 1'b1;
  end

  always @(posedge clk_i) begin
    first_edge <= 1'b0;
  end

  // Idle lanes and no return-lane message taken
  logic lanes_idle;
  logic return_taken;

  assign lanes_idle   = phy_tx_data_o == {KSC_NUM_LANES{KSC_IDLE_BYTE}};
  assign return_taken = nak_valid || report_valid || wr_valid || lane_valid;
`endif

  `KSC_ASSERT_KNOWN_CLK(ReadyKnown, s_axis_tready_o, clk_i, rst_n)
  `KSC_ASSERT_KNOWN_CLK(PhyKnown, phy_tx_data_o, clk_i, rst_n)
  `KSC_ASSERT_CLK(QuietInReset,
                  !rst_n && !first_edge |-> !s_axis_tready_o && lanes_idle && !return_taken, clk_i,
                  1'b1)

  // A report-only NAK whose entry is still indexed names its patch to the pair state
  `KSC_COVER_CLK(ReportNakKnown, $past(report_valid) && nak_known, clk_i, rst_n)

endmodule
