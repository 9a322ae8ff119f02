// Transmit registers, written by WRITE messages from the return lane.
// Every write is decoded in the cycle it arrives, applied at the next edge and
// queued for a WRITE_ACK. A COMMIT copies the active new patch version to the
// old one and the staged patch configuration to the new one, with its switch
// round. When the acknowledgement queue is full the write is dropped without
// an acknowledgement, which the receiver's forwarding retry covers because
// writes are idempotent. A COMMIT that repeats the write just applied, with
// its tag and switch round, is acknowledged again and leaves the versions.
`include "ksc_assert.svh"

module ksc_tx_regs
  import ksc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            wr_valid_i,
    input  logic        [    KSC_TAG_W-1:0] wr_tag_i,
    input  logic        [KSC_TX_ADDR_W-1:0] wr_addr_i,
    input  logic        [             31:0] wr_data_i,
    output ksc_tx_cfg_t                     cfg_o,
    output logic                            ack_valid_o,
    input  logic                            ack_ready_i,
    output logic        [    KSC_TAG_W-1:0] ack_tag_o,
    output logic        [KSC_TX_ADDR_W-1:0] ack_addr_o,
    output logic        [              7:0] ack_status_o
);

  localparam int unsigned AckDepth = 4;
  localparam int unsigned AckWidth = KSC_TAG_W + KSC_TX_ADDR_W + 8;
  localparam int unsigned AckCountWidth = $clog2(AckDepth + 1);
  localparam logic [KSC_TX_TIME_W-1:0] SendDeadlineReset = KSC_TX_TIME_W'(KSC_SEND_DEADLINE_DEFAULT);
  localparam logic [KSC_TX_TIME_W-1:0] SendDeadlineMax = KSC_TX_TIME_W'(KSC_SEND_DEADLINE_MAX);
  localparam logic [KSC_TX_TIME_W-1:0] RetryHorizonReset = '1;
  localparam logic [KSC_TX_ADDR_W-1:0] PatchAddrMask = 8'hF0;
  localparam logic [KSC_KEY_INTERVAL_W-1:0] KeyIntervalReset =
      KSC_KEY_INTERVAL_W'(KSC_KEY_INTERVAL_DEFAULT);
  localparam logic [KSC_TX_TIME_W-1:0] NakWaitReset = KSC_TX_TIME_W'(KSC_NAK_WAIT_DEFAULT);

  localparam logic [7:0] StatusDone = 8'd0;
  localparam logic [7:0] StatusUnknown = 8'd1;
  localparam logic [7:0] StatusRefused = 8'd2;

  logic enable_q;
  logic [KSC_TX_TIME_W-1:0] send_deadline_q;
  logic [KSC_TX_TIME_W-1:0] retry_horizon_q;
  logic [KSC_KEY_INTERVAL_W-1:0] key_interval_q;
  logic [KSC_TX_TIME_W-1:0] nak_wait_q;
  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] staged_q;
  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] patch_old_q;
  ksc_tx_patch_cfg_t [KSC_MAX_PATCHES-1:0] patch_new_q;
  logic [KSC_ROUND_W-1:0] switch_round_q;
  logic switch_valid_q;
  logic last_commit_q;
  logic [KSC_TAG_W-1:0] last_commit_tag_q;
  logic commit_q;

  logic ack_push_ready;
  logic apply;
  logic is_patch;
  logic [KSC_PATCH_W-1:0] patch_index;
  logic staged_bad;
  logic send_deadline_bad;
  logic commit_repeat;
  logic [7:0] status;

  // Address decode
  assign is_patch = (wr_addr_i & PatchAddrMask) == KSC_TX_REG_PATCH_BASE;
  assign patch_index = wr_addr_i[KSC_PATCH_W-1:0];

  always_comb begin
    staged_bad = 1'b0;
    for (int p = 0; p < KSC_MAX_PATCHES; p++) begin
      if (staged_q[p].enable && !ksc_distance_valid(staged_q[p].distance)) begin
        staged_bad = 1'b1;
      end
    end
  end

  assign send_deadline_bad = wr_data_i[KSC_TX_TIME_W-1:0] > SendDeadlineMax;

  // The forwarding sends a write again only while it is the last one, so a
  // COMMIT right behind an applied COMMIT with the same tag and round is the
  // same write
  assign commit_repeat = last_commit_q && (wr_tag_i == last_commit_tag_q) &&
      (wr_data_i[KSC_ROUND_W-1:0] == switch_round_q);

  always_comb begin
    status = StatusDone;
    if (is_patch) begin
      status = StatusDone;
    end else begin
      unique case (wr_addr_i)
        KSC_TX_REG_CTRL, KSC_TX_REG_RETRY_HORIZON: status = StatusDone;
        KSC_TX_REG_SEND_DEADLINE: status = send_deadline_bad ? KSC_WRITE_VALUE_REFUSED : StatusDone;
        KSC_TX_REG_COMMIT: status = staged_bad ? StatusRefused : StatusDone;
        KSC_TX_REG_KEY_INTERVAL:
        status = (wr_data_i[KSC_KEY_INTERVAL_W-1:0] == '0) ? KSC_WRITE_VALUE_REFUSED : StatusDone;
        KSC_TX_REG_NAK_WAIT: status = StatusDone;
        default: status = StatusUnknown;
      endcase
    end
  end

  assign apply = wr_valid_i && ack_push_ready;

  // Register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      send_deadline_q <= SendDeadlineReset;
      retry_horizon_q <= RetryHorizonReset;
      key_interval_q <= KeyIntervalReset;
      nak_wait_q <= NakWaitReset;
      staged_q <= '0;
      patch_old_q <= '0;
      patch_new_q <= '0;
      switch_round_q <= '0;
      switch_valid_q <= 1'b0;
    end else if (apply && status == StatusDone) begin
      if (is_patch) begin
        staged_q[patch_index] <= ksc_tx_patch_cfg_t'(wr_data_i[$bits(ksc_tx_patch_cfg_t)-1:0]);
      end else begin
        unique case (wr_addr_i)
          KSC_TX_REG_CTRL: enable_q <= wr_data_i[0];
          KSC_TX_REG_SEND_DEADLINE: send_deadline_q <= wr_data_i[KSC_TX_TIME_W-1:0];
          KSC_TX_REG_RETRY_HORIZON: retry_horizon_q <= wr_data_i[KSC_TX_TIME_W-1:0];
          KSC_TX_REG_KEY_INTERVAL: key_interval_q <= wr_data_i[KSC_KEY_INTERVAL_W-1:0];
          KSC_TX_REG_NAK_WAIT: nak_wait_q <= wr_data_i[KSC_TX_TIME_W-1:0];
          KSC_TX_REG_COMMIT: begin
            if (!commit_repeat) begin
              patch_old_q <= patch_new_q;
              patch_new_q <= staged_q;
              switch_round_q <= wr_data_i[KSC_ROUND_W-1:0];
              switch_valid_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Last applied write, when it was a COMMIT that took effect, and the cycle
  // after the versions changed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_commit_q <= 1'b0;
      last_commit_tag_q <= '0;
      commit_q <= 1'b0;
    end else begin
      commit_q <= apply && (wr_addr_i == KSC_TX_REG_COMMIT) && (status == StatusDone) &&
          !commit_repeat;
      if (apply) begin
        last_commit_q <= (wr_addr_i == KSC_TX_REG_COMMIT) && (status == StatusDone);
        last_commit_tag_q <= wr_tag_i;
      end
    end
  end

  // Outputs
  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q;
    cfg_o.send_deadline = send_deadline_q;
    cfg_o.retry_horizon = retry_horizon_q;
    cfg_o.key_interval = key_interval_q;
    cfg_o.nak_wait = nak_wait_q;
    cfg_o.patch_old = patch_old_q;
    cfg_o.patch_new = patch_new_q;
    cfg_o.switch_round = switch_round_q;
    cfg_o.switch_valid = switch_valid_q;
    cfg_o.commit = commit_q;
  end

  // Acknowledgement queue
  logic [AckWidth-1:0] ack_data;
  logic [AckCountWidth-1:0] ack_count;

  ksc_fifo #(
      .WIDTH(AckWidth),
      .DEPTH(AckDepth)
  ) u_ack_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(wr_valid_i),
      .push_ready_o(ack_push_ready),
      .push_data_i ({wr_tag_i, wr_addr_i, status}),
      .pop_valid_o (ack_valid_o),
      .pop_ready_i (ack_ready_i),
      .pop_data_o  (ack_data),
      .count_o     (ack_count)
  );

  assign {ack_tag_o, ack_addr_o, ack_status_o} = ack_data;

  // Assertions
  `KSC_ASSERT_KNOWN(WriteValidKnown, wr_valid_i)
  `KSC_ASSERT(WriteFieldsKnown, wr_valid_i |-> !$isunknown({wr_tag_i, wr_addr_i, wr_data_i}))
  `KSC_ASSERT(AckHeld, ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(ack_data))
  `KSC_ASSERT(AckCountBound, ack_count <= AckCountWidth'(AckDepth))
  `KSC_ASSERT(KeyIntervalNonZero, key_interval_q != '0)
  for (genvar p = 0; p < KSC_MAX_PATCHES; p++) begin : gen_version_checks
    `KSC_ASSERT(NewDistanceValid,
                patch_new_q[p].enable |-> ksc_distance_valid(patch_new_q[p].distance))
    `KSC_ASSERT(OldDistanceValid,
                patch_old_q[p].enable |-> ksc_distance_valid(patch_old_q[p].distance))
  end
  `KSC_ASSERT(SendDeadlineCapped, send_deadline_q <= SendDeadlineMax)
  `KSC_COVER(CommitRefused, apply && wr_addr_i == KSC_TX_REG_COMMIT && status == StatusRefused)
  `KSC_COVER(CommitRepeated, apply && wr_addr_i == KSC_TX_REG_COMMIT && status == StatusDone &&
                             commit_repeat)
  `KSC_COVER(KeyIntervalRefused,
             apply && wr_addr_i == KSC_TX_REG_KEY_INTERVAL && status == KSC_WRITE_VALUE_REFUSED)
  `KSC_COVER(SendDeadlineRefused,
             apply && wr_addr_i == KSC_TX_REG_SEND_DEADLINE && status == KSC_WRITE_VALUE_REFUSED)
  `KSC_COVER(WriteDropped, wr_valid_i && !ack_push_ready)

endmodule
