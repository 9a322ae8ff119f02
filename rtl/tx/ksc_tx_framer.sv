// Frame builder. Coded segments are numbered in build order and their payloads
// packed byte by byte into the 256 x 64 transmit RAM, which is a circular
// store that also serves replays. The replay index (one entry per sequence
// number modulo 128) records where each payload starts and its header fields.
// The scheduler picks the next segment for the lanes and the emitter frames it
// with a fresh header check and CRC-32. The writer stalls the coder only when
// the next word would overwrite bytes that are unsent or being replayed.
`include "ksc_assert.svh"

module ksc_tx_framer
  import ksc_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Coded segments
    input  logic                                     seg_valid_i,
    output logic                                     seg_ready_o,
    input  ksc_tx_payload_t                          seg_i,
    input  logic            [KSC_TX_TIME_W-1:0]      time_i,
    input  ksc_tx_cfg_t                              cfg_i,
    // Return lane
    input  logic                                     nak_valid_i,
    input  logic            [    KSC_SEQ_W-1:0]      nak_seq_i,
    input  logic                                     ret_locked_i,
    // Write acknowledgements
    input  logic                                     ack_valid_i,
    output logic                                     ack_ready_o,
    input  logic            [    KSC_TAG_W-1:0]      ack_tag_i,
    input  logic            [KSC_TX_ADDR_W-1:0]      ack_addr_i,
    input  logic            [              7:0]      ack_status_i,
    // Lane transmitter
    input  ksc_lane_mask_t                           lane_mask_i,
    input  ksc_lane_mask_t                           next_mask_i,
    input  logic                                     restart_i,
    output logic            [KSC_NUM_LANES-1:0]      byte_valid_o,
    output logic            [KSC_NUM_LANES-1:0][7:0] byte_o,
    input  logic            [KSC_NUM_LANES-1:0]      byte_ready_i,
    output logic            [KSC_POINTER_W-1:0]      pointer_o,
    input  logic            [  KSC_BLOCK_W-1:0]      block_word_i,
    // Events for the pair state
    output logic                                     nak_known_o,
    output logic            [  KSC_PATCH_W-1:0]      nak_patch_o,
    output logic                                     nak_full_o,
    output logic                                     drop_valid_o,
    output logic            [  KSC_PATCH_W-1:0]      drop_patch_o,
    output logic                                     data_end_valid_o,
    output logic            [  KSC_PATCH_W-1:0]      data_end_patch_o
);

  localparam int unsigned StoreBytes = KSC_TXBUF_WORDS * KSC_BYTES_PER_WORD;
  localparam int unsigned StoreAddrW = $clog2(StoreBytes);
  // Two wrap bits keep replay distances unambiguous over 64 segments
  localparam int unsigned PtrW = StoreAddrW + 2;
  localparam int unsigned OffsetW = $clog2(KSC_BYTES_PER_WORD);
  localparam int unsigned WordAddrW = $clog2(KSC_TXBUF_WORDS);
  localparam int unsigned IndexW = PtrW + $bits(ksc_tx_seg_desc_t) - KSC_ROUND_W + KSC_ROUND_TAG_W;
  localparam int unsigned AheadW = 8;
  localparam logic [PtrW-1:0] StoreLimit = PtrW'(StoreBytes);
  // The free space takes two cycles to compute, so two more words may have
  // been written since. One word more is kept free because the tail word is
  // written whole, with zeros above the write pointer, and would otherwise
  // reach into the oldest unsent word.
  localparam logic [PtrW-1:0] ReadySpace = PtrW'(4 * KSC_BYTES_PER_WORD);
  // The scheduler's send number counts originals that have started on the
  // lanes, so number n is assigned only after n - 62 has started. That keeps
  // the rule that n - 64 has started before n is assigned, with two spare.
  localparam logic [KSC_SEQ_W-1:0] UnsentLimit = KSC_SEQ_W'(KSC_SEQ_WINDOW - 2);

  // Writer
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] commit_ptr_q;
  logic [KSC_WORD_W-1:0] tail_word_q;
  logic [KSC_SEQ_W-1:0] built_seq_q;
  logic [KSC_SEQ_W-1:0] ready_seq;
  logic [PtrW-1:0] space_q;
  logic [KSC_SEQ_W-1:0] send_seq;
  logic [KSC_SEQ_W-1:0] unsent;

  logic accept;
  logic [3:0] bytes_in;
  logic [OffsetW-1:0] fill;
  logic [KSC_WORD_W-1:0] data_masked;
  logic [KSC_WORD_W-1:0] low_word;
  logic [KSC_WORD_W-1:0] high_word;
  logic [OffsetW+1:0] fill_after;
  logic ram_we;
  logic [WordAddrW-1:0] ram_waddr;
  logic [KSC_WORD_W-1:0] ram_wdata;
  logic store_re;
  logic [WordAddrW-1:0] store_raddr;
  logic [KSC_WORD_W-1:0] store_rdata;

  assign unsent = built_seq_q - send_seq;
  // A segment goes to the lanes as soon as its first word is stored, so the
  // scheduler sees it in that cycle and its index entry is forwarded from the
  // write. The coder sends the words of a segment on consecutive cycles.
  assign ready_seq = built_seq_q + KSC_SEQ_W'(accept && seg_i.first);
  assign seg_ready_o = space_q >= ReadySpace && unsent < UnsentLimit;
  assign accept = seg_valid_i && seg_ready_o;
  assign bytes_in = accept ? seg_i.bytes : '0;
  assign fill = write_ptr_q[OffsetW-1:0];
  assign fill_after = (OffsetW + 2)'(fill) + (OffsetW + 2)'(bytes_in);

  always_comb begin
    data_masked = '0;
    for (int b = 0; b < KSC_BYTES_PER_WORD; b++) begin
      if (4'(b) < bytes_in) begin
        data_masked[8*b+:8] = seg_i.data[8*b+:8];
      end
    end
  end

  assign low_word  = tail_word_q | (data_masked << (8 * fill));
  assign high_word = (fill == '0) ? '0 : data_masked >> (8 * (KSC_BYTES_PER_WORD - int'(fill)));

  // Every cycle that adds bytes writes the whole tail word, so the RAM always
  // holds what the tail register holds. Bytes that spill into the next word
  // are written in the following cycle at the latest.
  always_comb begin
    ram_we = 1'b0;
    ram_waddr = write_ptr_q[OffsetW+:WordAddrW];
    ram_wdata = low_word;
    if (bytes_in != '0) begin
      ram_we = 1'b1;
    end else if (commit_ptr_q != write_ptr_q) begin
      ram_we = 1'b1;
      ram_wdata = tail_word_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      commit_ptr_q <= '0;
      tail_word_q  <= '0;
      built_seq_q  <= '0;
    end else begin
      if (bytes_in != '0) begin
        write_ptr_q <= write_ptr_q + PtrW'(bytes_in);
        if (fill_after >= (OffsetW + 2)'(KSC_BYTES_PER_WORD)) begin
          tail_word_q <= high_word;
          commit_ptr_q <= {write_ptr_q[PtrW-1:OffsetW], {OffsetW{1'b0}}} +
              PtrW'(KSC_BYTES_PER_WORD);
        end else begin
          tail_word_q  <= low_word;
          commit_ptr_q <= write_ptr_q + PtrW'(bytes_in);
        end
      end else begin
        commit_ptr_q <= write_ptr_q;
      end
      if (accept && seg_i.first) begin
        built_seq_q <= built_seq_q + 1'b1;
      end
    end
  end

  ksc_ram_1r1w #(
      .DEPTH(KSC_TXBUF_WORDS),
      .WIDTH(KSC_WORD_W)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  // Replay index
  logic index_we;
  logic [IndexW-1:0] index_wdata;
  logic index_re;
  logic [KSC_SEQ_W-1:0] index_raddr;
  logic [IndexW-1:0] index_rdata;
  logic [IndexW-1:0] index_ram_rdata;
  logic index_forward_q;
  logic [IndexW-1:0] index_forward_data_q;

  assign index_we = accept && seg_i.first;
  assign index_wdata = {
    write_ptr_q,
    seg_i.desc.kind,
    seg_i.desc.coding,
    seg_i.desc.reset,
    seg_i.desc.patch,
    seg_i.desc.distance,
    seg_i.desc.round[KSC_ROUND_TAG_W-1:0],
    seg_i.desc.length,
    seg_i.desc.strobe_time
  };

  ksc_ram_1r1w #(
      .DEPTH(KSC_REPLAY_ENTRIES),
      .WIDTH(IndexW)
  ) u_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (index_we),
      .waddr_i(built_seq_q),
      .wdata_i(index_wdata),
      .re_i   (index_re),
      .raddr_i(index_raddr),
      .rdata_o(index_ram_rdata)
  );

  // The RAM returns the old entry when it is read in the cycle it is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_forward_q <= 1'b0;
      index_forward_data_q <= '0;
    end else begin
      index_forward_q <= index_we && index_re && index_raddr == built_seq_q;
      if (index_we) begin
        index_forward_data_q <= index_wdata;
      end
    end
  end

  assign index_rdata = index_forward_q ? index_forward_data_q : index_ram_rdata;

  // Patch of each index entry, in flops beside the RAM so that a NAK of
  // either kind finds its patch in the cycle it arrives. The lookup runs on
  // the return lane's sequence field in every cycle, and the NAK_REPORT that
  // qualifies it never enters the framer. An entry counts from its build
  // until its number is retired, 65 numbers later, whatever its deadline did.
  localparam logic [KSC_SEQ_W-1:0] SeqWindow = KSC_SEQ_W'(KSC_SEQ_WINDOW);

  logic [KSC_REPLAY_ENTRIES-1:0] index_held_q;
  logic [KSC_REPLAY_ENTRIES-1:0][KSC_PATCH_W-1:0] index_patch_q;
  logic [KSC_SEQ_W-1:0] index_retired;
  logic [KSC_SEQ_W-1:0] nak_since;
  logic nak_known_q;
  logic [KSC_PATCH_W-1:0] nak_patch_q;

  assign index_retired = built_seq_q - KSC_SEQ_W'(KSC_SEQ_WINDOW + 1);
  assign nak_since = built_seq_q - nak_seq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_held_q  <= '0;
      index_patch_q <= '0;
      nak_known_q   <= 1'b0;
      nak_patch_q   <= '0;
    end else begin
      index_held_q[index_retired] <= 1'b0;
      if (index_we) begin
        index_held_q[built_seq_q]  <= 1'b1;
        index_patch_q[built_seq_q] <= seg_i.desc.patch;
      end
      nak_known_q <= index_held_q[nak_seq_i] && nak_since != '0 && nak_since <= SeqWindow;
      nak_patch_q <= index_patch_q[nak_seq_i];
    end
  end

  assign nak_known_o = nak_known_q;
  assign nak_patch_o = nak_patch_q;

  // Scheduler
  logic [PtrW-1:0] new_ptr;
  logic [AheadW-1:0] ahead;
  logic job_valid;
  logic job_ready;
  ksc_seg_header_t job_header;
  logic job_from_ram;
  logic [PtrW-1:0] job_start;
  logic [KSC_WORD_W-1:0] job_control;

  ksc_tx_sched #(
      .PTR_W(PtrW)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .send_deadline_i (cfg_i.send_deadline),
      .retry_horizon_i (cfg_i.retry_horizon),
      .enable_i        (cfg_i.enable),
      .ret_locked_i    (ret_locked_i),
      .lane_mask_i     (lane_mask_i),
      .next_mask_i     (next_mask_i),
      .block_word_i    (block_word_i),
      .restart_i       (restart_i),
      .nak_valid_i     (nak_valid_i),
      .nak_seq_i       (nak_seq_i),
      .ack_valid_i     (ack_valid_i),
      .ack_ready_o     (ack_ready_o),
      .ack_tag_i       (ack_tag_i),
      .ack_addr_i      (ack_addr_i),
      .ack_status_i    (ack_status_i),
      .built_seq_i     (built_seq_q),
      .ready_seq_i     (ready_seq),
      .write_ptr_i     (write_ptr_q),
      .send_seq_o      (send_seq),
      .new_ptr_o       (new_ptr),
      .index_re_o      (index_re),
      .index_raddr_o   (index_raddr),
      .index_rdata_i   (index_rdata),
      .ahead_i         (ahead),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_header_o    (job_header),
      .job_from_ram_o  (job_from_ram),
      .job_start_o     (job_start),
      .job_control_o   (job_control),
      .nak_full_o      (nak_full_o),
      .drop_valid_o    (drop_valid_o),
      .drop_patch_o    (drop_patch_o),
      .data_end_valid_o(data_end_valid_o),
      .data_end_patch_o(data_end_patch_o)
  );

  // Emitter
  logic read_active;
  logic [PtrW-1:0] read_ptr;

  ksc_tx_emit #(
      .PTR_W(PtrW)
  ) u_emit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_header_i  (job_header),
      .job_from_ram_i(job_from_ram),
      .job_start_i   (job_start),
      .job_control_i (job_control),
      .ram_re_o      (store_re),
      .ram_raddr_o   (store_raddr),
      .ram_rdata_i   (store_rdata),
      .commit_ptr_i  (commit_ptr_q),
      .read_active_o (read_active),
      .read_ptr_o    (read_ptr),
      .ahead_o       (ahead),
      .byte_valid_o  (byte_valid_o),
      .byte_o        (byte_o),
      .byte_ready_i  (byte_ready_i),
      .pointer_o     (pointer_o)
  );

  // Free space behind the oldest byte still needed: the next unsent payload,
  // the decided segment and the one being read. The distances are registered
  // before the largest is taken, to keep the subtractions out of one cycle.
  logic [PtrW-1:0] used_new_raw;
  logic [PtrW-1:0] used_new_d;
  logic [PtrW-1:0] used_job_d;
  logic [PtrW-1:0] used_read_d;
  logic [PtrW-1:0] used_new_q;
  logic [PtrW-1:0] used_job_q;
  logic [PtrW-1:0] used_read_q;
  logic [PtrW-1:0] used;

  // A segment cut through to the lanes moves the next unsent payload ahead of
  // the writer, which counts as nothing used
  assign used_new_raw = write_ptr_q - new_ptr;
  assign used_new_d = used_new_raw[PtrW-1] ? '0 : used_new_raw;
  assign used_job_d = (job_valid && job_from_ram) ? write_ptr_q - job_start : '0;
  assign used_read_d = read_active ? write_ptr_q - read_ptr : '0;

  function automatic logic [PtrW-1:0] most_used(input logic [PtrW-1:0] new_bytes,
                                                 input logic [PtrW-1:0] job_bytes,
                                                 input logic [PtrW-1:0] read_bytes);
    logic [PtrW-1:0] most;
    most = new_bytes;
    if (job_bytes > most) begin
      most = job_bytes;
    end
    if (read_bytes > most) begin
      most = read_bytes;
    end
    return most;
  endfunction

  assign used = most_used(used_new_q, used_job_q, used_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_new_q <= '0;
      used_job_q <= '0;
      used_read_q <= '0;
      space_q <= '0;
    end else begin
      used_new_q <= used_new_d;
      used_job_q <= used_job_d;
      used_read_q <= used_read_d;
      space_q <= StoreLimit - used;
    end
  end

  // The patch versions are for the ingest, the pair settings for the pair state
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.patch_old,
    cfg_i.patch_new,
    cfg_i.switch_round,
    cfg_i.switch_valid,
    cfg_i.commit,
    cfg_i.key_interval,
    cfg_i.nak_wait
  };

  // Segment framing as the coder promises it
  logic in_segment_q;
  logic [KSC_LEN_W-1:0] segment_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_segment_q <= 1'b0;
      segment_bytes_q <= '0;
    end else if (accept) begin
      in_segment_q <= !seg_i.last;
      segment_bytes_q <= (seg_i.first ? '0 : segment_bytes_q) + KSC_LEN_W'(seg_i.bytes);
    end
  end

  // Assertions
  `KSC_ASSERT(FirstStartsSegment, accept |-> seg_i.first == !in_segment_q)
  `KSC_ASSERT(SegmentContiguous, in_segment_q && seg_ready_o |-> seg_valid_i)
  `KSC_COVER(SegmentGap, in_segment_q && seg_ready_o && !seg_valid_i)
  `KSC_ASSERT(
      SegmentLength,
      accept && seg_i.last |-> (seg_i.first ? '0 : segment_bytes_q) + KSC_LEN_W'(seg_i.bytes) == seg_i.desc.length)
  `KSC_ASSERT_KNOWN(SegValidKnown, seg_valid_i)
  `KSC_ASSERT(SegFieldsKnown, seg_valid_i |-> !$isunknown({seg_i.first, seg_i.last, seg_i.bytes}))
  `KSC_ASSERT(SegHeld, seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(seg_i))
  `KSC_ASSERT(SegBytesBound, seg_valid_i |-> seg_i.bytes <= 4'(KSC_BYTES_PER_WORD))
  `KSC_ASSERT(SegLengthBound, seg_valid_i |-> seg_i.desc.length <= KSC_LEN_W'(KSC_MAX_PAYLOAD))
  `KSC_ASSERT(StoreNotOverrun, used <= StoreLimit)

  // A RAM write covers its whole word, which must hold no byte still needed
`ifndef SYNTHESIS
  logic [PtrW-1:0] word_reach;

  assign word_reach = most_used(used_new_d, used_job_d, used_read_d) +
      PtrW'(KSC_BYTES_PER_WORD - 1) - PtrW'(fill);
`endif

  `KSC_ASSERT(StoreWordFree, ram_we |-> word_reach < StoreLimit)
  `KSC_ASSERT(CommitBehindWrite, write_ptr_q - commit_ptr_q < PtrW'(KSC_BYTES_PER_WORD))
  `KSC_ASSERT(UnsentBound, unsent <= UnsentLimit)
  `KSC_ASSERT(NakPatchKnown, nak_known_q |-> !$isunknown(nak_patch_q))
  `KSC_COVER(NakOfRetiredEntry, nak_valid_i && !index_held_q[nak_seq_i])
  `KSC_ASSERT(AssignAfterWindowStarted,
              accept && seg_i.first |-> unsent < KSC_SEQ_W'(KSC_SEQ_WINDOW))

endmodule
