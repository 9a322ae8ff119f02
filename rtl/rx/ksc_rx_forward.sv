// One link's forwarding queue. A write of the address takes a new tag and
// offers the WRITE to the return lane; once it is taken, a timer waits for the
// WRITE_ACK with that tag and the write is offered again on time-out, until
// the retry limit is spent and the write fails. The link's last STATUS
// payload is captured for the TX_STATUS register.
`include "ksc_assert.svh"

module ksc_rx_forward
  import ksc_pkg::*;
  import ksc_rx_control_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Register writes, only taken while idle
    input  logic                         data_we_i,
    input  logic                         addr_we_i,
    input  logic [                 31:0] wdata_i,
    input  logic [KSC_FWD_TIMEOUT_W-1:0] timeout_i,
    input  logic [  KSC_FWD_RETRY_W-1:0] retry_limit_i,
    // WRITE message to the return lane
    output logic                         fwd_valid_o,
    input  logic                         fwd_ready_i,
    output logic [        KSC_TAG_W-1:0] fwd_tag_o,
    output logic [    KSC_TX_ADDR_W-1:0] fwd_addr_o,
    output logic [                 31:0] fwd_data_o,
    // CONTROL payloads from the segment checker
    input  logic                         ack_valid_i,
    input  logic [        KSC_TAG_W-1:0] ack_tag_i,
    input  logic [                  7:0] ack_status_i,
    input  logic                         txstat_valid_i,
    input  logic [       KSC_WORD_W-1:0] txstat_i,
    // Register view
    output logic                         busy_o,
    output logic [                 31:0] data_o,
    output logic [    KSC_TX_ADDR_W-1:0] addr_o,
    output logic [                 31:0] status_o,
    output logic [                 31:0] tx_status_o,
    output logic                         fail_o
);

  // One more bit than the retry limit, so a limit of 15 still counts 16 sends
  localparam int unsigned AttemptW = KSC_FWD_RETRY_W + 1;
  localparam logic [KSC_FWD_RETRY_W-1:0] AttemptsShown = '1;

  ksc_fwd_state_e state_q;
  ksc_fwd_state_e state_d;
  logic [31:0] data_q;
  logic [KSC_TX_ADDR_W-1:0] addr_q;
  logic [KSC_TAG_W-1:0] tag_q;
  logic [AttemptW-1:0] attempts_q;
  logic [KSC_FWD_TIMEOUT_W-1:0] timer_q;
  logic acked_q;
  logic failed_q;
  logic refused_q;
  logic [31:0] tx_status_q;

  logic ack_match;
  logic sent;
  logic timed_out;
  logic retries_spent;

  assign ack_match = ack_valid_i && (ack_tag_i == tag_q) && (state_q != FWD_IDLE);
  assign sent = (state_q == FWD_SEND) && fwd_ready_i;
  assign timed_out = (state_q == FWD_WAIT) && (timer_q == '0) && !ack_match;
  assign retries_spent = attempts_q > AttemptW'(retry_limit_i);

  // Queue state. An acknowledgement of an earlier send can arrive while a
  // resend is offered, and the offer is then held until it is taken.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FWD_IDLE: begin
        if (addr_we_i) begin
          state_d = FWD_SEND;
        end
      end
      FWD_SEND: begin
        if (sent) begin
          state_d = (acked_q || ack_match) ? FWD_IDLE : FWD_WAIT;
        end
      end
      FWD_WAIT: begin
        if (ack_match) begin
          state_d = FWD_IDLE;
        end else if (timed_out) begin
          state_d = retries_spent ? FWD_IDLE : FWD_SEND;
        end
      end
      default: state_d = FWD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FWD_IDLE;
      data_q <= '0;
      addr_q <= '0;
      tag_q <= '0;
      attempts_q <= '0;
      timer_q <= '0;
      acked_q <= 1'b0;
      failed_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      state_q <= state_d;

      // New write
      if (data_we_i && state_q == FWD_IDLE) begin
        data_q <= wdata_i;
      end
      if (addr_we_i && state_q == FWD_IDLE) begin
        addr_q <= wdata_i[KSC_TX_ADDR_W-1:0];
        tag_q <= tag_q + 1'b1;
        attempts_q <= AttemptW'(1);
        acked_q <= 1'b0;
        failed_q <= 1'b0;
        refused_q <= 1'b0;
      end

      // Acknowledgement
      if (ack_match) begin
        acked_q   <= 1'b1;
        refused_q <= (ack_status_i != 8'd0);
      end

      // Time-out and resend
      if (sent) begin
        timer_q <= timeout_i;
      end else if (state_q == FWD_WAIT && timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
      if (timed_out) begin
        if (retries_spent) begin
          failed_q <= 1'b1;
        end else begin
          attempts_q <= attempts_q + 1'b1;
        end
      end
    end
  end

  // Last STATUS payload: bytes 0, 2 and 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_status_q <= '0;
    end else if (txstat_valid_i) begin
      tx_status_q <= '0;
      tx_status_q[KSC_TX_STATUS_FLAGS_LSB+:KSC_TX_STATUS_FLAGS_W] <= txstat_i[7:0];
      tx_status_q[KSC_TX_STATUS_DROPS_LSB+:KSC_TX_STATUS_DROPS_W] <= txstat_i[31:16];
    end
  end

  // Outputs
  logic [KSC_FWD_RETRY_W-1:0] attempts_shown;

  assign attempts_shown = attempts_q[AttemptW-1] ? AttemptsShown : attempts_q[KSC_FWD_RETRY_W-1:0];

  assign fwd_valid_o = (state_q == FWD_SEND);
  assign fwd_tag_o = tag_q;
  assign fwd_addr_o = addr_q;
  assign fwd_data_o = data_q;
  assign busy_o = (state_q != FWD_IDLE);
  assign data_o = data_q;
  assign addr_o = addr_q;
  always_comb begin
    status_o = '0;
    status_o[KSC_FWD_STATUS_BUSY_BIT] = busy_o;
    status_o[KSC_FWD_STATUS_ACKED_BIT] = acked_q;
    status_o[KSC_FWD_STATUS_FAILED_BIT] = failed_q;
    status_o[KSC_FWD_STATUS_REFUSED_BIT] = refused_q;
    status_o[KSC_FWD_STATUS_TAG_LSB+:KSC_TAG_W] = tag_q;
    status_o[KSC_FWD_STATUS_ATTEMPTS_LSB+:KSC_FWD_STATUS_ATTEMPTS_W] = attempts_shown;
  end
  assign tx_status_o = tx_status_q;

  logic unused_txstat;

  assign unused_txstat = ^{txstat_i[KSC_WORD_W-1:32], txstat_i[15:8]};
  assign fail_o = timed_out && retries_spent;

  // Assertions
  `KSC_ASSERT_KNOWN(StateKnown, state_q)
  `KSC_ASSERT_KNOWN(ControlKnown, {data_we_i, addr_we_i, fwd_ready_i, ack_valid_i, txstat_valid_i})
  `KSC_ASSERT(OfferHeld, fwd_valid_o && !fwd_ready_i |=> fwd_valid_o && $stable
                         ({fwd_tag_o, fwd_addr_o, fwd_data_o}))
  `KSC_ASSERT(WritesWhileIdle, (data_we_i || addr_we_i) |-> state_q == FWD_IDLE)
  `KSC_ASSERT(AttemptsCounted, busy_o |-> attempts_q != '0)
  `KSC_COVER(AckDuringResend, state_q == FWD_SEND && ack_match && attempts_q > 1)
  `KSC_COVER(WriteFailed, fail_o)

endmodule
