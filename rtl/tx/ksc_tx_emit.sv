// Segment emitter of the framer. It takes one decided segment at a time, pushes
// its header, its payload (read from the transmit RAM or from the control
// register) and its CRC-32 into a byte queue, and the lane transmitter pops up
// to two bytes per cycle from the queue. Pushes carry up to 8 bytes, so the
// emitter runs well ahead of the lanes and consecutive segments leave with no
// idle byte between them. Every queued byte carries the number of bytes left
// in its segment, which gives the marker pointer at a block start.
`include "ksc_assert.svh"

module ksc_tx_emit
  import ksc_pkg::*;
  import ksc_crc_pkg::*;
#(
    parameter  int unsigned PTR_W  = 13,
    localparam int unsigned AheadW = 8
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Decided segment
    input  logic                                     job_valid_i,
    output logic                                     job_ready_o,
    input  ksc_seg_header_t                          job_header_i,
    input  logic                                     job_from_ram_i,
    input  logic            [        PTR_W-1:0]      job_start_i,
    input  logic            [   KSC_WORD_W-1:0]      job_control_i,
    // Transmit RAM read port and the end of the written bytes
    output logic                                     ram_re_o,
    output logic            [  KSC_BLOCK_W-1:0]      ram_raddr_o,
    input  logic            [   KSC_WORD_W-1:0]      ram_rdata_i,
    input  logic            [        PTR_W-1:0]      commit_ptr_i,
    // Store bytes still to be read by this segment
    output logic                                     read_active_o,
    output logic            [        PTR_W-1:0]      read_ptr_o,
    // Bytes taken for the lanes and not yet sent
    output logic            [       AheadW-1:0]      ahead_o,
    // Lane transmitter
    output logic            [KSC_NUM_LANES-1:0]      byte_valid_o,
    output logic            [KSC_NUM_LANES-1:0][7:0] byte_o,
    input  logic            [KSC_NUM_LANES-1:0]      byte_ready_i,
    output logic            [KSC_POINTER_W-1:0]      pointer_o
);

  localparam int unsigned QueueDepth = 32;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned CountW = QueueW + 1;
  localparam int unsigned PushMax = KSC_BYTES_PER_WORD;
  localparam int unsigned PushW = $clog2(PushMax + 1);
  localparam int unsigned OffsetW = $clog2(KSC_BYTES_PER_WORD);
  localparam int unsigned HeaderBytes = KSC_HEADER_BYTES;
  localparam int unsigned CheckBytes = KSC_CRC_BYTES;
  localparam int unsigned SegmentOverhead = HeaderBytes + CheckBytes;
  localparam int unsigned LeftW = KSC_LEN_W;
  localparam logic [CountW-1:0] DepthCount = CountW'(QueueDepth);

  typedef enum logic [2:0] {
    EmitIdle,
    EmitHeader,
    EmitPayload,
    EmitControl,
    EmitCheck
  } emit_state_e;

  // Queue
  logic [QueueDepth-1:0][7:0] queue_byte_q;
  logic [QueueDepth-1:0][LeftW-1:0] queue_left_q;
  logic [QueueW-1:0] head_q;
  logic [QueueW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] space;

  assign space = DepthCount - count_q;

  // Segment in progress
  emit_state_e state_q;
  emit_state_e state_d;
  ksc_seg_header_t header_q;
  logic from_ram_q;
  logic [KSC_WORD_W-1:0] control_q;
  logic [LeftW-1:0] total_q;
  logic [LeftW-1:0] pushed_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [LeftW-1:0] read_left_q;
  logic data_valid_q;
  logic [PushW-1:0] data_count_q;
  logic [OffsetW-1:0] data_offset_q;

  // Push selection
  logic [PushW-1:0] crc_count_q;
  logic [PushW-1:0] push_count;
  logic [PushMax-1:0][7:0] push_bytes;
  logic push_payload;
  logic push_start;
  logic load_job;
  logic start_now;
  ksc_seg_header_t header_cur;
  logic from_ram_cur;
  emit_state_e state_body;
  logic [HeaderBytes-1:0][7:0] header_bytes;
  logic [KSC_WORD_W-1:0] data_shifted;
  logic [31:0] crc;

  // A job taken while idle pushes its header in the same cycle, straight
  // from the scheduler's job register
  assign start_now = state_q == EmitIdle && job_valid_i && space >= CountW'(HeaderBytes);
  assign header_cur = start_now ? job_header_i : header_q;
  assign from_ram_cur = start_now ? job_from_ram_i : from_ram_q;

  for (genvar b = 0; b < HeaderBytes; b++) begin : gen_header_bytes
    assign header_bytes[b] = header_cur[8*(HeaderBytes-1-b)+:8];
  end

  always_comb begin
    if (header_cur.length == '0) begin
      state_body = EmitCheck;
    end else if (from_ram_cur) begin
      state_body = EmitPayload;
    end else begin
      state_body = EmitControl;
    end
  end

  assign data_shifted = ram_rdata_i >> (8 * data_offset_q);

  always_comb begin
    push_count = '0;
    push_bytes = '0;
    push_payload = 1'b0;
    push_start = 1'b0;
    load_job = 1'b0;
    state_d = state_q;

    unique case (state_q)
      EmitIdle: begin
        load_job = job_valid_i;
        if (start_now) begin
          push_count = PushW'(HeaderBytes);
          for (int b = 0; b < HeaderBytes; b++) begin
            push_bytes[b] = header_bytes[b];
          end
          push_payload = 1'b1;
          push_start   = 1'b1;
          state_d      = state_body;
        end else if (job_valid_i) begin
          state_d = EmitHeader;
        end
      end
      EmitHeader: begin
        if (space >= CountW'(HeaderBytes)) begin
          push_count = PushW'(HeaderBytes);
          for (int b = 0; b < HeaderBytes; b++) begin
            push_bytes[b] = header_bytes[b];
          end
          push_payload = 1'b1;
          push_start   = 1'b1;
          state_d      = state_body;
        end
      end
      EmitPayload: begin
        if (data_valid_q) begin
          push_count   = data_count_q;
          push_bytes   = data_shifted;
          push_payload = 1'b1;
          if (read_left_q == '0) begin
            state_d = EmitCheck;
          end
        end
      end
      EmitControl: begin
        if (space >= CountW'(PushMax)) begin
          push_count = PushW'(header_q.length);
          push_bytes = control_q;
          push_payload = 1'b1;
          state_d = EmitCheck;
        end
      end
      EmitCheck: begin
        if (space >= CountW'(CheckBytes)) begin
          push_count = PushW'(CheckBytes);
          push_bytes[CheckBytes-1:0] = crc;
          load_job = job_valid_i;
          state_d = job_valid_i ? EmitHeader : EmitIdle;
        end
      end
      default: state_d = EmitIdle;
    endcase
  end

  assign job_ready_o = load_job;

  // Running CRC-32 over header and payload. The pushed bytes are registered
  // first, because the push selection and the eight-byte update do not fit in
  // one cycle together. The update is computed for every byte count and then
  // selected, which keeps the per-byte enables out of the XOR trees.
  //
  // The check bytes are taken from the update of the last payload push in the
  // cycle after it, not from the register a cycle later. A two-byte payload
  // that straddles a word boundary arrives as two one-byte pushes, and with
  // the extra cycle two lanes would run dry before the check.
  logic crc_start_q;
  logic [PushMax-1:0][7:0] crc_data_q;
  logic [31:0] crc_q;
  logic [31:0] crc_seed;
  logic [PushMax:0][31:0] crc_after;

  assign crc_seed = crc_start_q ? Crc32Init : crc_q;
  assign crc_after[0] = crc_seed;

  for (genvar b = 0; b < PushMax; b++) begin : gen_crc_byte
    assign crc_after[b+1] = crc32_update_byte(crc_after[b], crc_data_q[b]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_start_q <= 1'b0;
      crc_count_q <= '0;
      crc_data_q <= '0;
      crc_q <= Crc32Init;
    end else begin
      crc_start_q <= push_start;
      crc_count_q <= push_payload ? push_count : '0;
      crc_data_q <= push_bytes;
      crc_q <= crc_after[crc_count_q];
    end
  end

  assign crc = crc32_finalize(crc_after[crc_count_q]);

  // Payload reads, one word per cycle while the queue has room for it. The
  // first read goes out with the header push, because a short segment
  // started from an empty queue would otherwise leave the lanes waiting.
  logic [PTR_W-1:0] read_ptr_cur;
  logic [LeftW-1:0] read_left_cur;
  logic [LeftW-1:0] total_cur;
  logic [LeftW-1:0] pushed_cur;
  logic [OffsetW-1:0] read_offset;
  logic [PushW-1:0] read_room;
  logic [PushW-1:0] read_chunk;
  logic [PTR_W-1:0] committed;
  logic [CountW-1:0] reserved;
  logic read_issue;

  assign read_ptr_cur = start_now ? job_start_i : read_ptr_q;
  assign read_left_cur = start_now ? (job_from_ram_i ? job_header_i.length : '0) : read_left_q;
  assign total_cur = start_now ? job_header_i.length + LeftW'(SegmentOverhead) : total_q;
  assign pushed_cur = start_now ? '0 : pushed_q;
  assign read_offset = read_ptr_cur[OffsetW-1:0];
  assign read_room = PushW'(KSC_BYTES_PER_WORD) - PushW'(read_offset);
  assign read_chunk = (LeftW'(read_room) < read_left_cur) ? read_room : PushW'(read_left_cur);
  // The distance is read as signed, since a new segment can be decided
  // before the writer has flushed the word it starts in
  assign committed = commit_ptr_i - read_ptr_cur;
  assign reserved = count_q + CountW'(push_count);
  assign read_issue = (state_q == EmitPayload || push_start) && read_left_cur != '0 &&
      reserved <= DepthCount - CountW'(PushMax) && !committed[PTR_W-1] &&
      committed >= PTR_W'(read_chunk);

  assign ram_re_o = read_issue;
  assign ram_raddr_o = read_ptr_cur[OffsetW+:KSC_BLOCK_W];

  // Pops by the lane transmitter
  logic [1:0] pop_count;
  logic [LeftW-1:0] popped_left;

  assign byte_valid_o[0] = count_q != '0;
  assign byte_valid_o[1] = count_q > CountW'(1);
  assign byte_o[0] = queue_byte_q[head_q];
  assign byte_o[1] = queue_byte_q[head_q+1'b1];

  always_comb begin
    pop_count   = 2'd0;
    popped_left = '0;
    if (byte_ready_i[0] && byte_valid_o[0]) begin
      pop_count   = 2'd1;
      popped_left = queue_left_q[head_q];
      if (byte_ready_i[1] && byte_valid_o[1]) begin
        pop_count   = 2'd2;
        popped_left = queue_left_q[head_q+1'b1];
      end
    end
  end

  // State
  logic [AheadW-1:0] ahead_q;
  logic [ LeftW-1:0] pointer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EmitIdle;
      header_q <= '0;
      from_ram_q <= 1'b0;
      control_q <= '0;
      total_q <= '0;
      pushed_q <= '0;
      read_ptr_q <= '0;
      read_left_q <= '0;
      data_valid_q <= 1'b0;
      data_count_q <= '0;
      data_offset_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      ahead_q <= '0;
      pointer_q <= '0;
    end else begin
      state_q <= state_d;

      if (load_job) begin
        header_q <= job_header_i;
        from_ram_q <= job_from_ram_i;
        control_q <= job_control_i;
        total_q <= job_header_i.length + LeftW'(SegmentOverhead);
      end
      if (load_job && !start_now) begin
        pushed_q <= '0;
        read_ptr_q <= job_start_i;
        read_left_q <= job_from_ram_i ? job_header_i.length : '0;
      end else begin
        pushed_q <= pushed_cur + LeftW'(push_count);
        if (read_issue) begin
          read_ptr_q  <= read_ptr_cur + PTR_W'(read_chunk);
          read_left_q <= read_left_cur - LeftW'(read_chunk);
        end else if (start_now) begin
          read_ptr_q  <= read_ptr_cur;
          read_left_q <= read_left_cur;
        end
      end

      data_valid_q <= read_issue;
      if (read_issue) begin
        data_count_q  <= read_chunk;
        data_offset_q <= read_offset;
      end

      head_q <= head_q + QueueW'(pop_count);
      tail_q <= tail_q + QueueW'(push_count);
      count_q <= count_q + CountW'(push_count) - CountW'(pop_count);
      ahead_q <= ahead_q + (load_job ? AheadW'(job_header_i.length) + AheadW'(SegmentOverhead) : '0)
          - AheadW'(pop_count);
      if (pop_count != '0) begin
        pointer_q <= popped_left;
      end
    end
  end

  // Queue storage; byte b of a push lands at tail + b
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < PushMax; b++) begin
      if (PushW'(b) < push_count) begin
        queue_byte_q[tail_q+QueueW'(b)] <= push_bytes[b];
        queue_left_q[tail_q+QueueW'(b)] <= total_cur - pushed_cur - LeftW'(b + 1);
      end
    end
  end

  assign read_active_o = state_q != EmitIdle && from_ram_q;
  assign read_ptr_o = read_ptr_q;
  assign ahead_o = ahead_q;
  assign pointer_o = KSC_POINTER_W'(pointer_q);


  // Assertions
  `KSC_ASSERT_KNOWN(JobValidKnown, job_valid_i)
  `KSC_ASSERT_KNOWN(ReadyKnown, byte_ready_i)
  `KSC_ASSERT(QueueBound, count_q <= DepthCount)
  `KSC_ASSERT(PushFits, CountW'(push_count) <= space + CountW'(pop_count))
  `KSC_ASSERT(ReadyInOrder, byte_ready_i[1] |-> byte_ready_i[0])
  `KSC_ASSERT(OnlyWrittenBytesRead, read_issue |-> committed >= PTR_W'(read_chunk))
  `KSC_ASSERT(AheadCoversQueue, AheadW'(count_q) <= ahead_q)
  // A segment on the lanes must never run dry, or idle bytes would land in it
  `KSC_ASSERT(NoUnderrunFirst, byte_ready_i[0] && pointer_q != '0 |-> byte_valid_o[0])
  `KSC_ASSERT(NoUnderrunSecond,
              byte_ready_i[1] && byte_valid_o[0] && queue_left_q[head_q] != '0 |-> byte_valid_o[1])
  `KSC_COVER(BackToBack, state_q == EmitCheck && load_job)
  `KSC_COVER(HeaderFromIdle, start_now)
  `KSC_COVER(QueueFull, count_q == DepthCount)

endmodule
