// Transmit link of the unit testbenches: registers, framer and lane transmitter
`timescale 1ns / 1ps

module tb_txlink_harness
  import ksc_pkg::*;
#(
    // With the return lane receiver in place, its NAKs join those of the NAK
    // ports, and register writes and lane selects come from it alone.
    // Without it the return lane counts as locked.
    parameter bit RETURN_LANE = 1'b0
) (
    output logic                                 clk_o,
    input  logic                                 rst_ni,
    input  logic            [         15:0]      time_i,
    // Coded segments
    input  logic                                 seg_valid_i,
    output logic                                 seg_ready_o,
    input  ksc_tx_payload_t                      seg_i,
    // Return lane
    input  logic            [          7:0]      ret_data_i,
    input  logic                                 ret_valid_i,
    output logic                                 ret_locked_o,
    // Direct NAKs, register writes and lane selects
    input  logic                                 nak_valid_i,
    input  logic            [KSC_SEQ_W-1:0]      nak_seq_i,
    input  logic                                 wr_valid_i,
    input  logic            [          7:0]      wr_tag_i,
    input  logic            [          7:0]      wr_addr_i,
    input  logic            [         31:0]      wr_data_i,
    input  logic                                 lane_valid_i,
    input  ksc_lane_mask_t                       lane_mask_i,
    // Observed
    output ksc_tx_cfg_t                          cfg_o,
    output ksc_lane_mask_t                       active_mask_o,
    output logic            [          1:0][7:0] phy_o
);

  logic return_nak_valid;
  logic [KSC_SEQ_W-1:0] return_nak_seq;
  logic framer_nak_valid;
  logic [KSC_SEQ_W-1:0] framer_nak_seq;
  logic wr_valid;
  logic [7:0] wr_tag;
  logic [7:0] wr_addr;
  logic [31:0] wr_data;
  logic lane_valid;
  ksc_lane_mask_t lane_mask;
  logic ack_valid;
  logic ack_ready;
  logic [7:0] ack_tag;
  logic [7:0] ack_addr;
  logic [7:0] ack_status;
  logic restart;
  logic [1:0] byte_valid;
  logic [1:0][7:0] byte_data;
  logic [1:0] byte_ready;
  logic [KSC_POINTER_W-1:0] pointer;
  logic [KSC_BLOCK_W-1:0] block_word;
  ksc_lane_mask_t next_mask;

  tb_ksc_clock u_clock (
      .clk_o (clk_o),
      .rst_no()
  );

  // Return lane or ports
  if (RETURN_LANE) begin : gen_return
    ksc_tx_return u_return (
        .clk_i         (clk_o),
        .rst_ni        (rst_ni),
        .ret_rx_data_i (ret_data_i),
        .ret_rx_valid_i(ret_valid_i),
        .nak_valid_o   (return_nak_valid),
        .nak_seq_o     (return_nak_seq),
        .wr_valid_o    (wr_valid),
        .wr_tag_o      (wr_tag),
        .wr_addr_o     (wr_addr),
        .wr_data_o     (wr_data),
        .lane_valid_o  (lane_valid),
        .lane_mask_o   (lane_mask),
        .locked_o      (ret_locked_o)
    );
  end else begin : gen_ports
    assign return_nak_valid = 1'b0;
    assign return_nak_seq = nak_seq_i;
    assign wr_valid = wr_valid_i;
    assign wr_tag = wr_tag_i;
    assign wr_addr = wr_addr_i;
    assign wr_data = wr_data_i;
    assign lane_valid = lane_valid_i;
    assign lane_mask = lane_mask_i;
    assign ret_locked_o = 1'b1;
  end

  // A NAK from the ports reaches the framer in the exact cycle it is driven
  assign framer_nak_valid = return_nak_valid || nak_valid_i;
  assign framer_nak_seq   = nak_valid_i ? nak_seq_i : return_nak_seq;

  ksc_tx_regs u_regs (
      .clk_i       (clk_o),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_valid),
      .wr_tag_i    (wr_tag),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .cfg_o       (cfg_o),
      .ack_valid_o (ack_valid),
      .ack_ready_i (ack_ready),
      .ack_tag_o   (ack_tag),
      .ack_addr_o  (ack_addr),
      .ack_status_o(ack_status)
  );

  ksc_tx_framer u_framer (
      .clk_i       (clk_o),
      .rst_ni      (rst_ni),
      .seg_valid_i (seg_valid_i),
      .seg_ready_o (seg_ready_o),
      .seg_i       (seg_i),
      .time_i      (time_i),
      .cfg_i       (cfg_o),
      .nak_valid_i (framer_nak_valid),
      .nak_seq_i   (framer_nak_seq),
      .ret_locked_i(ret_locked_o),
      .ack_valid_i (ack_valid),
      .ack_ready_o (ack_ready),
      .ack_tag_i   (ack_tag),
      .ack_addr_i  (ack_addr),
      .ack_status_i(ack_status),
      .lane_mask_i (active_mask_o),
      .next_mask_i (next_mask),
      .restart_i   (restart),
      .byte_valid_o(byte_valid),
      .byte_o      (byte_data),
      .byte_ready_i(byte_ready),
      .pointer_o   (pointer),
      .block_word_i(block_word)
  );

  ksc_tx_lane u_lane (
      .clk_i        (clk_o),
      .rst_ni       (rst_ni),
      .lane_valid_i (lane_valid),
      .lane_mask_i  (lane_mask),
      .byte_valid_i (byte_valid),
      .byte_i       (byte_data),
      .byte_ready_o (byte_ready),
      .pointer_i    (pointer),
      .mask_o       (active_mask_o),
      .next_mask_o  (next_mask),
      .restart_o    (restart),
      .block_word_o (block_word),
      .phy_tx_data_o(phy_o)
  );

endmodule
