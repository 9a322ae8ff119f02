// Segment scheduler of the framer. It decides which segment goes to the lanes
// next: NAK replays, new segments (or their DROP notices), proactive copies,
// write acknowledgements and status, in that order, from the queue heads and
// the prefetched index entries. Everything but a NAK replay waits until about
// eight lane cycles of bytes are left queued, so a NAK passes every segment
// that has not started but one. It also keeps the live flags of the replay
// index and follows each original onto the lanes to learn when it starts and
// ends, which is what books a proactive copy.
`include "ksc_assert.svh"

module ksc_tx_sched
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
  import ksc_tx_sched_pkg::*;
#(
    parameter int unsigned PTR_W = 13,
    localparam int unsigned IndexW = PTR_W + $bits(
        ksc_tx_seg_desc_t
    ) - KSC_ROUND_W + KSC_ROUND_TAG_W,
    localparam int unsigned AheadW = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic            [KSC_TX_TIME_W-1:0] time_i,
    input  logic            [KSC_TX_TIME_W-1:0] send_deadline_i,
    input  logic            [KSC_TX_TIME_W-1:0] retry_horizon_i,
    input  logic                                enable_i,
    input  logic                                ret_locked_i,
    input  ksc_lane_mask_t                      lane_mask_i,
    input  ksc_lane_mask_t                      next_mask_i,
    input  logic            [  KSC_BLOCK_W-1:0] block_word_i,
    input  logic                                restart_i,
    // NAKs from the return lane
    input  logic                                nak_valid_i,
    input  logic            [    KSC_SEQ_W-1:0] nak_seq_i,
    // Write acknowledgements
    input  logic                                ack_valid_i,
    output logic                                ack_ready_o,
    input  logic            [    KSC_TAG_W-1:0] ack_tag_i,
    input  logic            [KSC_TX_ADDR_W-1:0] ack_addr_i,
    input  logic            [              7:0] ack_status_i,
    // Store state
    input  logic            [    KSC_SEQ_W-1:0] built_seq_i,
    input  logic            [    KSC_SEQ_W-1:0] ready_seq_i,
    input  logic            [        PTR_W-1:0] write_ptr_i,
    output logic            [    KSC_SEQ_W-1:0] send_seq_o,
    output logic            [        PTR_W-1:0] new_ptr_o,
    // Index RAM read port
    output logic                                index_re_o,
    output logic            [    KSC_SEQ_W-1:0] index_raddr_o,
    input  logic            [       IndexW-1:0] index_rdata_i,
    // Bytes queued for the lanes and not yet sent
    input  logic            [       AheadW-1:0] ahead_i,
    // Next segment for the emitter
    output logic                                job_valid_o,
    input  logic                                job_ready_i,
    output ksc_seg_header_t                     job_header_o,
    output logic                                job_from_ram_o,
    output logic            [        PTR_W-1:0] job_start_o,
    output logic            [   KSC_WORD_W-1:0] job_control_o,
    // Events for the pair state
    output logic                                nak_full_o,
    output logic                                drop_valid_o,
    output logic            [  KSC_PATCH_W-1:0] drop_patch_o,
    output logic                                data_end_valid_o,
    output logic            [  KSC_PATCH_W-1:0] data_end_patch_o
);

  localparam int unsigned Entries = KSC_REPLAY_ENTRIES;
  localparam int unsigned CounterW = 16;
  localparam int unsigned StoreBytes = KSC_TXBUF_WORDS * KSC_BYTES_PER_WORD;
  // A replay's protection stalls the writer, so the replay must leave room for
  // the rest of a segment that is being cut through to the lanes while it is
  // written, or that segment would run dry. The writer also runs up to four
  // cycles past a decision before it sees the protection.
  localparam int unsigned IntactMargin = KSC_MAX_PAYLOAD + 5 * KSC_BYTES_PER_WORD;
  localparam logic [PTR_W-1:0] IntactLimit = PTR_W'(StoreBytes - IntactMargin);
  localparam logic [KSC_SEQ_W-1:0] SeqWindow = KSC_SEQ_W'(KSC_SEQ_WINDOW);
  localparam int unsigned SegmentOverhead = KSC_HEADER_BYTES + KSC_CRC_BYTES;
  // Status is made due this long before the interval ends, so that it still
  // leaves inside the interval behind two long segments on one lane.
  localparam int unsigned StatusMargin = 256;
  // Bytes left queued for the lanes before anything but a NAK replay is
  // decided, which keeps segments back to back
  localparam logic [AheadW-1:0] OneLaneAheadBytes = AheadW'(8);
  localparam logic [AheadW-1:0] TwoLaneAheadBytes = AheadW'(16);
  localparam int unsigned StatusTimerW = $clog2(KSC_STATUS_INTERVAL);
  localparam logic [StatusTimerW-1:0] StatusDueCount = StatusTimerW'(KSC_STATUS_INTERVAL - StatusMargin);
  localparam int unsigned IdleW = $clog2(KSC_STATUS_IDLE_CYCLES);
  localparam logic [IdleW-1:0] IdleLast = IdleW'(KSC_STATUS_IDLE_CYCLES - 1);

  // Originals handed to the emitter and not yet started on the lanes, in
  // number order. Offsets count bytes handed to the emitter.
  localparam int unsigned OffsetW = 12;
  localparam int unsigned StartDepth = 8;

  typedef struct packed {
    logic [KSC_SEQ_W-1:0] seq;
    logic [OffsetW-1:0] start;
    logic [OffsetW-1:0] finish;
    logic [KSC_TX_TIME_W-1:0] strobe_time;
    logic drop;
    logic data;
    logic [KSC_PATCH_W-1:0] patch;
  } original_t;

  function automatic ksc_seg_header_t seal(input ksc_seg_header_t header);
    ksc_seg_header_t sealed;
    sealed = header;
    sealed.check = crc7(header[$bits(ksc_seg_header_t)-1:KSC_HEADER_CHECK_W]);
    return sealed;
  endfunction

  // Sequence state
  logic [KSC_SEQ_W-1:0] decided_seq_q;
  logic [KSC_SEQ_W-1:0] start_seq_q;
  logic [PTR_W-1:0] new_ptr_q;
  logic [KSC_SEQ_W-1:0] unsent;
  logic new_pending;

  assign unsent = ready_seq_i - decided_seq_q;
  assign new_pending = unsent != '0;

  // NAK queue, copy stack and replay flags
  logic [Entries-1:0] live_q;
  logic nak_pending;
  logic nak_pop;
  logic [KSC_SEQ_W-1:0] nak_head;
  logic nak_reject;
  logic copy_offer;
  logic [KSC_SEQ_W-1:0] copy_seq;
  logic copy_pending;
  logic copy_pop;
  logic [KSC_SEQ_W-1:0] copy_head;
  logic [KSC_SEQ_W-1:0] copy_entry_seq;
  logic copy_entry_booked;

  ksc_tx_sched_queue u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ret_locked_i       (ret_locked_i),
      .built_seq_i        (built_seq_i),
      .start_seq_i        (start_seq_q),
      .live_i             (live_q),
      .nak_valid_i        (nak_valid_i),
      .nak_seq_i          (nak_seq_i),
      .nak_reject_o       (nak_reject),
      .nak_full_o         (nak_full_o),
      .copy_offer_i       (copy_offer),
      .copy_seq_i         (copy_seq),
      .nak_pending_o      (nak_pending),
      .nak_head_o         (nak_head),
      .nak_pop_i          (nak_pop),
      .copy_pending_o     (copy_pending),
      .copy_head_o        (copy_head),
      .copy_pop_i         (copy_pop),
      .copy_entry_seq_i   (copy_entry_seq),
      .copy_entry_booked_o(copy_entry_booked)
  );

  // Lane time counts the lane's blocks and block words, so a block starts
  // where its low byte is 0. Its offset from the time base is constant.
  localparam int unsigned MarkerWords = KSC_MARKER_BYTES;
  localparam int unsigned FreeWords = KSC_BLOCK_WORDS - MarkerWords;
  localparam int unsigned BlockCountW = KSC_TX_TIME_W - KSC_BLOCK_W;
  localparam int unsigned SlotW = 13;

  logic [BlockCountW-1:0] block_q;
  logic [KSC_TX_TIME_W-1:0] limit_offset_q;
  logic first_word_q;
  logic [SlotW-1:0] room_q;

  // Pop cycles must come before the deadline reference plus SEND_DEADLINE - 1,
  // since a byte taken in cycle c leaves in c + 1. The free words left in
  // the block (room) and the block's first word are registered a cycle early
  // to keep them off the decision path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
      limit_offset_q <= '0;
      first_word_q <= 1'b1;
      room_q <= SlotW'(FreeWords);
    end else begin
      if (block_word_i == '1) begin
        block_q <= block_q + 1'b1;
      end
      limit_offset_q <= send_deadline_i - 1'b1 + {block_q, block_word_i} - time_i;
      first_word_q <= block_word_i == '1;
      room_q <= block_word_i >= KSC_BLOCK_W'(MarkerWords - 1) && block_word_i != '1 ?
          SlotW'(KSC_BLOCK_W'(~block_word_i)) : SlotW'(FreeWords);
    end
  end

  // Index prefetch
  logic [KSC_TX_SOURCES-1:0] consume;
  logic [KSC_TX_SOURCES-1:0] entry_valid;
  logic [KSC_TX_SOURCES-1:0][PTR_W-1:0] entry_start;
  ksc_tx_seg_desc_t [KSC_TX_SOURCES-1:0] entry_desc;
  logic [KSC_TX_SOURCES-1:0][KSC_TX_TIME_W-1:0] entry_limit;
  logic [KSC_SEQ_W-1:0] nak_entry_seq;
  logic sweep_expired;
  logic [KSC_SEQ_W-1:0] sweep_seq;

  ksc_tx_sched_prefetch #(
      .PTR_W(PTR_W)
  ) u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .send_deadline_i (send_deadline_i),
      .limit_offset_i  (limit_offset_q),
      .nak_pending_i   (nak_pending),
      .nak_head_i      (nak_head),
      .new_pending_i   (new_pending),
      .new_seq_i       (decided_seq_q),
      .copy_pending_i  (copy_pending),
      .copy_head_i     (copy_head),
      .index_re_o      (index_re_o),
      .index_raddr_o   (index_raddr_o),
      .index_rdata_i   (index_rdata_i),
      .consume_i       (consume),
      .entry_valid_o   (entry_valid),
      .entry_start_o   (entry_start),
      .entry_desc_o    (entry_desc),
      .entry_limit_o   (entry_limit),
      .nak_entry_seq_o (nak_entry_seq),
      .copy_entry_seq_o(copy_entry_seq),
      .sweep_expired_o (sweep_expired),
      .sweep_seq_o     (sweep_seq)
  );

  // Lane cycles ahead of a decision. A job decided now can be taken by the
  // lanes two cycles later at the earliest, so its first slot is the number
  // of slots in this cycle and the next. A held job taken from an idle
  // emitter can be taken one cycle later, which leaves this cycle's slot
  // empty when the lanes hold less than a slot's bytes.
  logic job_valid_q;
  logic [AheadW-1:0] job_bytes_q;
  logic two_lane;
  logic block_two;
  logic next_two;
  logic [SlotW-1:0] room_bytes;
  logic [2:0] first_bytes;
  logic [AheadW-1:0] queued;
  logic lane_room;
  logic word_free;
  logic next_word_free;
  logic [1:0] first_slot;
  logic [AheadW-1:0] lane_width;
  logic [AheadW:0] ahead_slots;
  logic [KSC_BLOCK_W-1:0] word_free_before;
  logic [KSC_TX_SOURCES-1:0] end_ok;
  logic [KSC_TX_SOURCES-1:0] start_ok;
  logic [KSC_TX_SOURCES-1:0] intact;

  // A held job is taken in every cycle that decides, so its bytes count
  // without the emitter's ready, which keeps that ready off the deadline path
  assign two_lane = lane_mask_i == 2'b11;
  assign queued = ahead_i + (job_valid_q ? job_bytes_q : '0);
  assign lane_room = queued <= (two_lane ? TwoLaneAheadBytes : OneLaneAheadBytes);

  assign word_free = block_word_i >= KSC_BLOCK_W'(MarkerWords);
  assign next_word_free = block_word_i >= KSC_BLOCK_W'(MarkerWords - 1) && block_word_i != '1;
  assign first_slot = 2'(word_free) + 2'(next_word_free);
  assign lane_width = two_lane ? AheadW'(2) : AheadW'(1);
  assign ahead_slots = (AheadW + 1)'(job_valid_q && word_free && ahead_i < lane_width ?
      lane_width : ahead_i) + (AheadW + 1)'(job_valid_q ? job_bytes_q : '0);
  assign word_free_before = word_free ? block_word_i - KSC_BLOCK_W'(MarkerWords) : '0;

  // Widths of this block and of every later one. In its first word a block
  // still shows the mask of the one before, and takes the next mask at the
  // end of that word.
  assign block_two = first_word_q ? next_mask_i == 2'b11 : two_lane;
  assign next_two = next_mask_i == 2'b11;
  assign room_bytes = block_two ? room_q << 1 : room_q;
  assign first_bytes = block_two ? {first_slot, 1'b0} : {1'b0, first_slot};

  // Capacity is the number of bytes the lanes can take from now until the
  // entry's limit: the rest of this block at its width, then the later
  // blocks at the next block's width. The limit's block count less ours is
  // taken up to 3, which is more than any segment behind the queue needs.
  // A limit in this block gives a negative base, so the sum still holds.
  for (genvar s = 0; s < KSC_TX_SOURCES; s++) begin : gen_checks
    logic [BlockCountW-1:0] blocks_left;
    logic expired;
    logic limit_two;
    logic [KSC_BLOCK_W-1:0] limit_word;
    logic [KSC_BLOCK_W-1:0] limit_free_before;
    logic [SlotW-1:0] limit_bytes;
    logic [SlotW-1:0] base;
    logic signed [SlotW-1:0] capacity;
    logic [SlotW-1:0] length_last;
    logic [SlotW-1:0] end_bytes;
    logic [SlotW-1:0] first_end_bytes;
    logic [PTR_W-1:0] age;

    assign blocks_left = entry_limit[s][KSC_TX_TIME_W-1:KSC_BLOCK_W] - block_q;
    assign expired = blocks_left[BlockCountW-1];
    assign limit_two = blocks_left == '0 ? block_two : next_two;
    assign limit_word = entry_limit[s][KSC_BLOCK_W-1:0];
    assign limit_free_before = (limit_word >= KSC_BLOCK_W'(MarkerWords)) ?
        limit_word - KSC_BLOCK_W'(MarkerWords) : '0;
    assign limit_bytes = limit_two ? SlotW'(limit_free_before) << 1 : SlotW'(limit_free_before);

    always_comb begin
      if (blocks_left == '0) begin
        base = block_two ? -SlotW'(2 * FreeWords) : -SlotW'(FreeWords);
      end else if (blocks_left == BlockCountW'(1)) begin
        base = '0;
      end else if (blocks_left == BlockCountW'(2)) begin
        base = next_two ? SlotW'(2 * FreeWords) : SlotW'(FreeWords);
      end else begin
        base = next_two ? SlotW'(4 * FreeWords) : SlotW'(2 * FreeWords);
      end
    end

    assign capacity = $signed(room_bytes + base + limit_bytes);
    assign length_last = SlotW'(entry_desc[s].length) + SlotW'(SegmentOverhead - 1);
    assign end_bytes = SlotW'(ahead_slots) + length_last;
    assign first_end_bytes = SlotW'(first_bytes) + length_last;

    // The last byte is taken behind the queue, or from the first slot the
    // job can reach
    assign end_ok[s] = !expired && $signed(end_bytes) < capacity &&
        $signed(first_end_bytes) < capacity;
    assign start_ok[s] = !expired && $signed(SlotW'(ahead_slots)) < capacity &&
        $signed(SlotW'(first_bytes)) < capacity;

    // With one width throughout, capacity is the free slots before the limit
    // times that width
    `KSC_ASSERT(CapacityOneWidth, !expired && blocks_left < BlockCountW'(3) && block_two == next_two
                |-> capacity == (block_two ? 2 : 1) * $signed(
                    SlotW'(blocks_left) * SlotW'(FreeWords) + SlotW'(limit_free_before) -
                    SlotW'(word_free_before)))

    assign age = write_ptr_i - entry_start[s];
    assign intact[s] = entry_desc[s].length == '0 || age <= IntactLimit;
  end

  // Decision
  logic [KSC_SEQ_W-1:0] nak_since;
  logic [KSC_SEQ_W-1:0] copy_since;
  logic nak_entry_live;
  logic copy_entry_live;
  logic decide;
  logic take_job;
  logic status_due_q;
  logic [StatusTimerW-1:0] status_timer_q;
  logic idle_armed_q;
  logic [IdleW-1:0] idle_count_q;
  logic [CounterW-1:0] drops_q;
  logic [CounterW-1:0] ignored_q;
  logic [CounterW-1:0] replays_q;
  logic count_drop;
  logic count_late_nak;
  logic send_status;
  ksc_seg_header_t header;
  ksc_seg_header_t job_header_q;
  logic job_from_ram_q;
  logic [PTR_W-1:0] job_start_q;
  logic [KSC_WORD_W-1:0] job_control_q;
  logic [KSC_WORD_W-1:0] control;
  logic from_ram;
  logic [PTR_W-1:0] start;

  // A push onto the copy stack changes its head, which leaves a stale copy entry
  logic copy_fresh;

  assign copy_fresh = copy_entry_seq == copy_head;

  assign nak_since = built_seq_i - nak_entry_seq;
  assign copy_since = built_seq_i - copy_entry_seq;
  assign nak_entry_live = nak_since != '0 && nak_since <= SeqWindow && live_q[nak_entry_seq];
  assign copy_entry_live = copy_since != '0 && copy_since <= SeqWindow && live_q[copy_entry_seq];

  assign decide = !job_valid_q || job_ready_i;

  always_comb begin
    consume = '0;
    nak_pop = 1'b0;
    copy_pop = 1'b0;
    ack_ready_o = 1'b0;
    take_job = 1'b0;
    count_drop = 1'b0;
    count_late_nak = 1'b0;
    send_status = 1'b0;
    from_ram = 1'b0;
    start = '0;
    control = '0;
    header = '0;

    if (decide) begin
      if (nak_pending) begin
        if (entry_valid[SOURCE_NAK]) begin
          consume[SOURCE_NAK] = 1'b1;
          nak_pop = 1'b1;
          if (nak_entry_live && intact[SOURCE_NAK] && start_ok[SOURCE_NAK]) begin
            take_job = 1'b1;
            from_ram = entry_desc[SOURCE_NAK].length != '0;
            start = entry_start[SOURCE_NAK];
            header.kind = entry_desc[SOURCE_NAK].kind;
            header.coding = entry_desc[SOURCE_NAK].coding;
            header.replay = 1'b1;
            header.reset = entry_desc[SOURCE_NAK].reset;
            header.patch = entry_desc[SOURCE_NAK].patch;
            header.distance = entry_desc[SOURCE_NAK].distance;
            header.round = entry_desc[SOURCE_NAK].round[KSC_ROUND_TAG_W-1:0];
            header.seq = nak_entry_seq;
            header.length = entry_desc[SOURCE_NAK].length;
          end else begin
            count_late_nak = 1'b1;
          end
        end
      end else if (new_pending) begin
        if (entry_valid[SOURCE_NEW]) begin
          consume[SOURCE_NEW] = 1'b1;
          take_job = 1'b1;
          header.patch = entry_desc[SOURCE_NEW].patch;
          header.distance = entry_desc[SOURCE_NEW].distance;
          header.round = entry_desc[SOURCE_NEW].round[KSC_ROUND_TAG_W-1:0];
          header.seq = decided_seq_q;
          if (end_ok[SOURCE_NEW]) begin
            from_ram = entry_desc[SOURCE_NEW].length != '0;
            start = entry_start[SOURCE_NEW];
            header.kind = entry_desc[SOURCE_NEW].kind;
            header.coding = entry_desc[SOURCE_NEW].coding;
            header.reset = entry_desc[SOURCE_NEW].reset;
            header.length = entry_desc[SOURCE_NEW].length;
          end else begin
            header.kind = SEG_DROP;
            count_drop  = 1'b1;
          end
        end
      end else if (copy_pending) begin
        if (entry_valid[SOURCE_COPY]) begin
          consume[SOURCE_COPY] = 1'b1;
          copy_pop = copy_fresh;
          if (copy_fresh && copy_entry_booked && copy_entry_live &&
              intact[SOURCE_COPY] && start_ok[SOURCE_COPY]) begin
            take_job = 1'b1;
            from_ram = entry_desc[SOURCE_COPY].length != '0;
            start = entry_start[SOURCE_COPY];
            header.kind = entry_desc[SOURCE_COPY].kind;
            header.coding = entry_desc[SOURCE_COPY].coding;
            header.replay = 1'b1;
            header.reset = entry_desc[SOURCE_COPY].reset;
            header.patch = entry_desc[SOURCE_COPY].patch;
            header.distance = entry_desc[SOURCE_COPY].distance;
            header.round = entry_desc[SOURCE_COPY].round[KSC_ROUND_TAG_W-1:0];
            header.seq = copy_entry_seq;
            header.length = entry_desc[SOURCE_COPY].length;
          end
        end
      end else if (ack_valid_i) begin
        ack_ready_o = 1'b1;
        take_job = 1'b1;
        header.kind = SEG_CONTROL;
        header.coding = CONTROL_WRITE_ACK;
        header.seq = ready_seq_i;
        header.length = KSC_LEN_W'(KSC_WRITE_ACK_PAYLOAD);
        control[31:0] = {8'h00, ack_status_i, ack_addr_i, ack_tag_i};
      end else if (status_due_q) begin
        send_status = 1'b1;
        take_job = 1'b1;
        header.kind = SEG_CONTROL;
        header.coding = CONTROL_STATUS;
        header.seq = ready_seq_i;
        header.length = KSC_LEN_W'(KSC_STATUS_PAYLOAD);
        control = {
          replays_q,
          ignored_q,
          drops_q,
          8'h00,
          3'b000,
          enable_i,
          lane_mask_i,
          ret_locked_i,
          restart_i
        };
      end
    end

    // Only a NAK replay is taken while the lanes have more queued than
    // lane_room allows. The hold acts on the enables alone, which keeps it
    // off the header's deadline path.
    if (!nak_pending && !lane_room) begin
      consume = '0;
      copy_pop = 1'b0;
      ack_ready_o = 1'b0;
      take_job = 1'b0;
      count_drop = 1'b0;
      send_status = 1'b0;
    end
  end

  // Job register. A replay whose entry stops being live while it waits here
  // is withdrawn, since it has not started.
  logic job_original_q;
  logic job_nak_q;
  logic job_data_q;
  logic [KSC_TX_TIME_W-1:0] job_strobe_q;
  logic job_handoff;
  logic job_withdraw;
  logic count_replay;

  assign job_handoff = job_valid_q && job_ready_i;
  assign job_withdraw = job_valid_q && !job_ready_i && job_header_q.replay &&
      !live_q[job_header_q.seq];
  assign count_replay = job_handoff && job_header_q.replay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_header_q <= '0;
      job_from_ram_q <= 1'b0;
      job_start_q <= '0;
      job_control_q <= '0;
      job_bytes_q <= '0;
      job_original_q <= 1'b0;
      job_nak_q <= 1'b0;
      job_data_q <= 1'b0;
      job_strobe_q <= '0;
    end else if (decide) begin
      job_valid_q <= take_job;
      if (take_job) begin
        job_header_q <= seal(header);
        job_from_ram_q <= from_ram;
        job_start_q <= start;
        job_control_q <= control;
        job_bytes_q <= AheadW'(header.length) + AheadW'(SegmentOverhead);
        job_original_q <= consume[SOURCE_NEW];
        job_nak_q <= consume[SOURCE_NAK];
        job_data_q <= consume[SOURCE_NEW] && entry_desc[SOURCE_NEW].kind == SEG_DATA;
        job_strobe_q <= entry_desc[SOURCE_NEW].strobe_time;
      end
    end else if (job_withdraw) begin
      job_valid_q <= 1'b0;
    end
  end

  // Originals on the lanes. The emitter's byte count behind the handed bytes
  // tells which bytes have gone out, so an original has started once the byte
  // at its start offset has gone and has ended once its last byte has.
  logic [OffsetW-1:0] handed_q;
  logic [OffsetW-1:0] popped;
  logic start_push;
  logic start_push_ready;
  logic start_pending;
  logic start_pop;
  original_t start_entry;
  original_t start_head;
  logic [$clog2(StartDepth+1)-1:0] start_count;
  logic [OffsetW-1:0] start_distance;
  logic original_started;
  logic sending_q;
  original_t sending_entry_q;
  logic [OffsetW-1:0] finish_distance;
  logic original_ended;
  logic [KSC_TX_TIME_W-1:0] end_elapsed;

  assign popped = handed_q - OffsetW'(ahead_i);
  assign start_push = job_handoff && job_original_q;
  assign start_entry = '{
          seq: job_header_q.seq,
          start: handed_q,
          finish: handed_q + OffsetW'(job_bytes_q),
          strobe_time: job_strobe_q,
          drop: job_header_q.kind == SEG_DROP,
          data: job_data_q,
          patch: job_header_q.patch
      };

  ksc_fifo #(
      .WIDTH($bits(original_t)),
      .DEPTH(StartDepth)
  ) u_start_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(start_push),
      .push_ready_o(start_push_ready),
      .push_data_i (start_entry),
      .pop_valid_o (start_pending),
      .pop_ready_i (start_pop),
      .pop_data_o  (start_head),
      .count_o     (start_count)
  );

  assign start_distance = popped - start_head.start;
  assign original_started = start_pending && !start_distance[OffsetW-1] && start_distance != '0;
  assign start_pop = original_started;
  assign finish_distance = popped - sending_entry_q.finish;
  assign original_ended = sending_q && !finish_distance[OffsetW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
      start_seq_q <= '0;
      sending_q <= 1'b0;
      sending_entry_q <= '0;
    end else begin
      if (job_handoff) begin
        handed_q <= handed_q + OffsetW'(job_bytes_q);
      end
      if (original_started) begin
        start_seq_q <= start_seq_q + 1'b1;
        sending_q <= 1'b1;
        sending_entry_q <= start_head;
      end else if (original_ended) begin
        sending_q <= 1'b0;
      end
    end
  end

  // A late original books its proactive copy, and marks its entry replayed,
  // when it ends
  assign end_elapsed = time_i - sending_entry_q.strobe_time;
  assign copy_seq = sending_entry_q.seq;
  assign copy_offer = original_ended && !sending_entry_q.drop && end_elapsed > retry_horizon_i;

  // A DATA original that was dropped ends with its DROP notice
  assign drop_valid_o = count_drop;
  assign drop_patch_o = entry_desc[SOURCE_NEW].patch;
  assign data_end_valid_o = original_ended && sending_entry_q.data;
  assign data_end_patch_o = sending_entry_q.patch;

  assign job_valid_o = job_valid_q;
  assign job_header_o = job_header_q;
  assign job_from_ram_o = job_from_ram_q;
  assign job_start_o = job_start_q;
  assign job_control_o = job_control_q;

  // Sequence, flags, counters and status
  logic new_taken;
  logic status_idle;
  logic [KSC_SEQ_W-1:0] built_seen_q;
  logic [KSC_SEQ_W-1:0] retired_seq;
  logic count_withdrawn;

  assign new_taken = consume[SOURCE_NEW];
  assign status_idle = idle_armed_q && !new_pending && idle_count_q == IdleLast;
  // Assigning number n retires n - 64, the number 65 below the next one
  assign retired_seq = built_seq_i - KSC_SEQ_W'(KSC_SEQ_WINDOW + 1);
  assign count_withdrawn = job_withdraw && job_nak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_seq_q <= '0;
      new_ptr_q <= '0;
      live_q <= '0;
      built_seen_q <= '0;
      drops_q <= '0;
      ignored_q <= '0;
      replays_q <= '0;
      status_due_q <= 1'b0;
      status_timer_q <= '0;
      idle_armed_q <= 1'b0;
      idle_count_q <= '0;
    end else begin
      if (new_taken) begin
        decided_seq_q <= decided_seq_q + 1'b1;
        new_ptr_q <= new_ptr_q + PTR_W'(entry_desc[SOURCE_NEW].length);
      end

      // Live flags. The flag of a newly assigned number is set last, so it
      // wins over a sweep that read the entry before it was written.
      live_q[retired_seq] <= 1'b0;
      if (sweep_expired) begin
        live_q[sweep_seq] <= 1'b0;
      end
      if (count_drop) begin
        live_q[decided_seq_q] <= 1'b0;
      end
      built_seen_q <= built_seq_i;
      if (built_seen_q != built_seq_i) begin
        live_q[built_seen_q] <= 1'b1;
      end

      drops_q <= drops_q + CounterW'(count_drop);
      replays_q <= replays_q + CounterW'(count_replay);
      ignored_q <= ignored_q + CounterW'(nak_reject) + CounterW'(count_late_nak) +
          CounterW'(count_withdrawn);

      // Status after the new-segment queue has stayed empty for the idle
      // wait, so it never lands between the segments of one round
      if (send_status) begin
        idle_armed_q <= 1'b0;
      end else if (new_taken) begin
        idle_armed_q <= 1'b1;
        idle_count_q <= '0;
      end else if (idle_armed_q) begin
        if (new_pending) begin
          idle_count_q <= '0;
        end else if (idle_count_q == IdleLast) begin
          idle_armed_q <= 1'b0;
        end else begin
          idle_count_q <= idle_count_q + 1'b1;
        end
      end

      if (send_status) begin
        status_due_q   <= 1'b0;
        status_timer_q <= '0;
      end else begin
        status_timer_q <= status_timer_q + 1'b1;
        if (status_idle || status_timer_q >= StatusDueCount) begin
          status_due_q <= 1'b1;
        end
      end
    end
  end

  assign send_seq_o = start_seq_q;
  assign new_ptr_o  = new_ptr_q;

  logic unused;
  assign unused = ^{
    intact[SOURCE_NEW],
    start_count,
    sending_entry_q.start,
    end_ok[SOURCE_NAK],
    end_ok[SOURCE_COPY],
    start_ok[SOURCE_NEW]
  };

  // Assertions
  `KSC_ASSERT(FirstWordFollowsLane, first_word_q == (block_word_i == '0))
  `KSC_ASSERT(RoomFollowsLane, room_q == SlotW'(FreeWords) - SlotW'(word_free_before))
  `KSC_COVER(WidthChangeAhead, decide && block_two != next_two && consume != '0)
  `KSC_ASSERT(JobHeld, job_valid_o && !job_ready_i && !job_withdraw |=> job_valid_o && $stable
                       (job_header_o))
  `KSC_ASSERT(WithdrawOnlyReplays, job_withdraw |-> job_header_q.replay)
  `KSC_ASSERT(StartQueueRoom, start_push |-> start_push_ready)
  `KSC_ASSERT(OriginalsInOrder, original_started |-> start_head.seq == start_seq_q)
  `KSC_ASSERT(OneOriginalOnLanes, original_started && sending_q |-> original_ended)
  `KSC_ASSERT(StartedBeforeDecided, decided_seq_q - start_seq_q <= KSC_SEQ_W'(StartDepth + 1))
  `KSC_ASSERT(AckTakenOnlyWhenValid, ack_ready_o |-> ack_valid_i)
  `KSC_ASSERT(UnsentBelowWindow, unsent <= SeqWindow)
  `KSC_ASSERT(CopyTakenOnlyBooked, consume[SOURCE_COPY] && take_job |-> copy_entry_booked)
  `KSC_ASSERT(OneDecisionPerCycle, $onehot0({consume, ack_ready_o, send_status}))
  `KSC_COVER(StatusAfterIdle, status_idle)
  `KSC_COVER(DropSent, count_drop)
  `KSC_COVER(NakReplay, consume[SOURCE_NAK] && take_job)
  `KSC_COVER(CopySent, consume[SOURCE_COPY] && take_job)
  `KSC_COVER(CopyEntryStale, consume[SOURCE_COPY] && !copy_fresh)
  `KSC_COVER(ReplayWithdrawn, job_withdraw)
  `KSC_COVER(DeadlineSwept, sweep_expired && live_q[sweep_seq])

endmodule
