// NAK queue and copy stack of the segment scheduler, with the replayed and
// booked flags of the replay index. A NAK is queued only for a live original
// that has started and has no replay pending, and a late original that ends on
// the lanes books a proactive copy. The decision pops both from the heads.
`include "ksc_assert.svh"

module ksc_tx_sched_queue
  import ksc_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          ret_locked_i,
    input  logic [         KSC_SEQ_W-1:0] built_seq_i,
    input  logic [         KSC_SEQ_W-1:0] start_seq_i,
    input  logic [KSC_REPLAY_ENTRIES-1:0] live_i,
    // NAKs from the return lane
    input  logic                          nak_valid_i,
    input  logic [         KSC_SEQ_W-1:0] nak_seq_i,
    output logic                          nak_reject_o,
    output logic                          nak_full_o,
    // Late original that has just ended on the lanes
    input  logic                          copy_offer_i,
    input  logic [         KSC_SEQ_W-1:0] copy_seq_i,
    // Queue heads for the decision
    output logic                          nak_pending_o,
    output logic [         KSC_SEQ_W-1:0] nak_head_o,
    input  logic                          nak_pop_i,
    output logic                          copy_pending_o,
    output logic [         KSC_SEQ_W-1:0] copy_head_o,
    input  logic                          copy_pop_i,
    input  logic [         KSC_SEQ_W-1:0] copy_entry_seq_i,
    output logic                          copy_entry_booked_o
);

  localparam int unsigned Entries = KSC_REPLAY_ENTRIES;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  // Room for the copies of a whole round of 16 patches
  localparam int unsigned CopyDepth = 16;
  localparam int unsigned CopyPtrW = $clog2(CopyDepth);
  localparam int unsigned CopyCountW = $clog2(CopyDepth + 1);
  localparam logic [KSC_SEQ_W-1:0] SeqWindow = KSC_SEQ_W'(KSC_SEQ_WINDOW);

  // NAK queue
  logic nak_push;
  logic nak_push_ready;
  logic [FifoCountW-1:0] nak_count;
  logic copy_push;

  ksc_fifo #(
      .WIDTH(KSC_SEQ_W),
      .DEPTH(FifoDepth)
  ) u_nak_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(nak_push),
      .push_ready_o(nak_push_ready),
      .push_data_i (nak_seq_i),
      .pop_valid_o (nak_pending_o),
      .pop_ready_i (nak_pop_i),
      .pop_data_o  (nak_head_o),
      .count_o     (nak_count)
  );

  // Copy stack. The newest booking is taken first, because the copies of a
  // round's last segments are the ones no NAK can still save, while an older
  // booking that runs out of time falls back on its NAK. A push onto a full
  // stack overwrites the oldest booking, which then keeps only its NAK. The
  // stack holds numbers only; the booked flags decide what is still wanted.
  logic [CopyDepth-1:0][KSC_SEQ_W-1:0] copy_stack_q;
  logic [CopyPtrW-1:0] copy_top_q;
  logic [CopyCountW-1:0] copy_count_q;
  logic [CopyPtrW-1:0] copy_head_ptr;
  logic [Entries-1:0] copy_booked_q;

  assign copy_head_ptr = copy_top_q - 1'b1;
  assign copy_pending_o = copy_count_q != '0;
  assign copy_head_o = copy_stack_q[copy_head_ptr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_stack_q <= '0;
      copy_top_q   <= '0;
      copy_count_q <= '0;
    end else if (copy_push && copy_pop_i) begin
      copy_stack_q[copy_head_ptr] <= copy_seq_i;
    end else if (copy_push) begin
      copy_stack_q[copy_top_q] <= copy_seq_i;
      copy_top_q <= copy_top_q + 1'b1;
      if (copy_count_q != CopyCountW'(CopyDepth)) begin
        copy_count_q <= copy_count_q + 1'b1;
      end
    end else if (copy_pop_i) begin
      copy_top_q   <= copy_head_ptr;
      copy_count_q <= copy_count_q - 1'b1;
    end
  end

  // NAK check
  logic [Entries-1:0] replayed_q;
  logic [KSC_SEQ_W-1:0] nak_since_started;
  logic [KSC_SEQ_W-1:0] nak_since_built;
  logic nak_sent;
  logic nak_live;
  logic nak_open;

  // Sent means the first byte of the original has left for the lanes. The
  // window check on the built number covers the cycle before the retired
  // entry's live flag clears.
  assign nak_since_started = start_seq_i - nak_seq_i;
  assign nak_since_built = built_seq_i - nak_seq_i;
  assign nak_sent = nak_since_started != '0 && nak_since_started <= SeqWindow;
  assign nak_live = live_i[nak_seq_i] && nak_since_built != '0 && nak_since_built <= SeqWindow;
  // A booked copy that has not been decided yet gives way to the NAK
  assign nak_open = !replayed_q[nak_seq_i] || copy_booked_q[nak_seq_i];
  assign nak_push = nak_valid_i && ret_locked_i && nak_live && nak_sent && nak_open &&
      nak_push_ready && !(copy_push && copy_seq_i == nak_seq_i) &&
      !(copy_pop_i && copy_entry_seq_i == nak_seq_i);
  assign nak_reject_o = nak_valid_i && !nak_push;
  assign nak_full_o = nak_valid_i && ret_locked_i && !nak_push_ready;

  // Copy booking
  assign copy_push = copy_offer_i && live_i[copy_seq_i] && !replayed_q[copy_seq_i];
  assign copy_entry_booked_o = copy_booked_q[copy_entry_seq_i];

  // Replayed and booked flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= '0;
      copy_booked_q <= '0;
    end else begin
      // The next number to be built is far outside the window, so its flags
      // can be cleared in every cycle before the entry is written again
      replayed_q[built_seq_i] <= 1'b0;
      copy_booked_q[built_seq_i] <= 1'b0;
      if (copy_pop_i) begin
        copy_booked_q[copy_entry_seq_i] <= 1'b0;
      end
      if (nak_push) begin
        replayed_q[nak_seq_i] <= 1'b1;
        copy_booked_q[nak_seq_i] <= 1'b0;
      end
      if (copy_push) begin
        replayed_q[copy_seq_i] <= 1'b1;
        copy_booked_q[copy_seq_i] <= 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^nak_count;

  // Assertions
  `KSC_ASSERT_KNOWN(NakValidKnown, nak_valid_i)
  `KSC_ASSERT(NakSeqKnown, nak_valid_i |-> !$isunknown(nak_seq_i))
  `KSC_ASSERT(NakNeedsSentLive, nak_push |-> live_i[nak_seq_i] && nak_sent)
  `KSC_ASSERT(OneReplayPerNak, nak_push |-> !replayed_q[nak_seq_i] || copy_booked_q[nak_seq_i])
  `KSC_ASSERT(BookedIsReplayed, nak_valid_i && copy_booked_q[nak_seq_i] |-> replayed_q[nak_seq_i])
  `KSC_ASSERT(NakNotWithTakenCopy, !(nak_push && copy_pop_i && copy_entry_seq_i == nak_seq_i))
  `KSC_ASSERT(CopyCountBound, copy_count_q <= CopyCountW'(CopyDepth))
  `KSC_ASSERT(NakCopyExclusive, !(nak_push && copy_push && nak_seq_i == copy_seq_i))
  `KSC_COVER(CopyBooked, copy_push)
  `KSC_COVER(NakTakesBookedCopy, nak_push && copy_booked_q[nak_seq_i])
  `KSC_COVER(CopyStackFull, copy_push && !copy_pop_i && copy_count_q == CopyCountW'(CopyDepth))
  `KSC_COVER(NakBeforeStart, nak_valid_i && live_i[nak_seq_i] && !nak_sent)
  `KSC_COVER(NakIgnored, nak_reject_o)
  `KSC_COVER(NakQueueFull, nak_full_o)

endmodule
