// Segment scheduler alone, with the index RAM and the emitter modelled by the
// testbench: a booked NAK retransmission that is still waiting when its entry's
// deadline passes is dropped, and one that is taken in time goes out
`timescale 1ns / 1ps

module tb_tx_sched;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned PtrW = $clog2(KSC_TXBUF_WORDS * KSC_BYTES_PER_WORD) + 2;
  localparam int unsigned IndexW = PtrW + $bits(ksc_tx_seg_desc_t) - KSC_ROUND_W + KSC_ROUND_TAG_W;
  localparam int unsigned AheadW = 8;
  localparam int unsigned Overhead = KSC_HEADER_BYTES + KSC_CRC_BYTES;
  localparam int unsigned SweepBound = 2 * KSC_REPLAY_ENTRIES;
  localparam logic [KSC_TX_TIME_W-1:0] Deadline = KSC_TX_TIME_W'(KSC_SEND_DEADLINE_DEFAULT);

  logic clk;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic [KSC_TX_TIME_W-1:0] now;
  logic nak_valid;
  logic [KSC_SEQ_W-1:0] nak_seq;
  logic [KSC_SEQ_W-1:0] built_seq;
  logic [PtrW-1:0] write_ptr;
  logic [KSC_SEQ_W-1:0] send_seq;
  logic [PtrW-1:0] new_ptr;
  logic index_re;
  logic [KSC_SEQ_W-1:0] index_raddr;
  logic [IndexW-1:0] index_rdata;
  logic [AheadW-1:0] ahead;
  logic job_valid;
  logic job_ready;
  ksc_seg_header_t job_header;
  logic job_from_ram;
  logic [PtrW-1:0] job_start;
  logic [KSC_WORD_W-1:0] job_control;
  logic ack_ready;
  logic [KSC_BLOCK_W-1:0] block_word;

  ksc_tx_sched #(
      .PTR_W(PtrW)
  ) u_sched (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (now),
      .send_deadline_i(Deadline),
      .retry_horizon_i(16'hFFFF),
      .enable_i       (1'b1),
      .ret_locked_i   (1'b1),
      .lane_mask_i    (2'b11),
      .next_mask_i    (2'b11),
      .block_word_i   (block_word),
      .restart_i      (1'b0),
      .nak_valid_i    (nak_valid),
      .nak_seq_i      (nak_seq),
      .ack_valid_i    (1'b0),
      .ack_ready_o    (ack_ready),
      .ack_tag_i      ('0),
      .ack_addr_i     ('0),
      .ack_status_i   ('0),
      .built_seq_i    (built_seq),
      .ready_seq_i    (built_seq),
      .write_ptr_i    (write_ptr),
      .send_seq_o     (send_seq),
      .new_ptr_o      (new_ptr),
      .index_re_o     (index_re),
      .index_raddr_o  (index_raddr),
      .index_rdata_i  (index_rdata),
      .ahead_i        (ahead),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .job_header_o   (job_header),
      .job_from_ram_o (job_from_ram),
      .job_start_o    (job_start),
      .job_control_o  (job_control)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Block word of the lanes, which run on without markers in this testbench
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_word <= '0;
    else block_word <= block_word + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Replay index, read one cycle after the address
  // ---------------------------------------------------------------------------

  logic [IndexW-1:0] index_store[KSC_REPLAY_ENTRIES];

  always_ff @(posedge clk) begin
    if (index_re) index_rdata <= index_store[index_raddr];
  end

  // Builds one DATA segment: its index entry first, then the built number
  task automatic build_segment(input int unsigned length, output int unsigned number);
    logic [IndexW-1:0] word;
    number = built_seq;
    word = {
      write_ptr,
      SEG_DATA,
      3'(CODING_RAW),
      1'b0,
      KSC_PATCH_W'(number % KSC_MAX_PATCHES),
      KSC_DIST_W'(5),
      KSC_ROUND_TAG_W'(number),
      KSC_LEN_W'(length),
      now
    };
    @(negedge clk);
    index_store[number] = word;
    @(negedge clk);
    write_ptr = write_ptr + PtrW'(length);
    built_seq = built_seq + 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Emitter and lanes: every job taken adds its bytes to the queue ahead of the
  // lanes, which send two bytes a cycle while they run
  // ---------------------------------------------------------------------------

  bit lanes_run;
  ksc_seg_header_t taken[$];
  logic [KSC_WORD_W-1:0] taken_control[$];
  logic [KSC_TX_TIME_W-1:0] withdrawn_at;
  bit seen_withdraw = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      logic [AheadW:0] next;
      next = {1'b0, ahead};
      if (job_valid && job_ready) next = next + (AheadW + 1)'(job_header.length + Overhead);
      if (lanes_run) next = (next > 2) ? next - 2 : '0;
      ahead <= AheadW'(next);
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && job_valid && job_ready) begin
      taken.push_back(job_header);
      taken_control.push_back(job_control);
    end
  end

  // A held job that drops without being taken was withdrawn
  logic held_q;
  ksc_seg_header_t held_header_q;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      held_q <= 1'b0;
    end else begin
      if (held_q && !job_valid) begin
        seen_withdraw = 1'b1;
        withdrawn_at  = now;
        tb_check(held_header_q.replay, $sformatf(
                 "a job that is not a replay was withdrawn: %p", held_header_q));
      end
      held_q <= job_valid && !job_ready;
      held_header_q <= job_header;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  function automatic bit replay_taken(input int unsigned number);
    foreach (taken[i]) begin
      if (taken[i].replay && taken[i].seq == KSC_SEQ_W'(number)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic send_nak(input int unsigned number);
    @(negedge clk);
    nak_valid = 1'b1;
    nak_seq   = KSC_SEQ_W'(number);
    @(negedge clk);
    nak_valid = 1'b0;
  endtask

  task automatic wait_started(input int unsigned number);
    int unsigned guard;
    guard = 0;
    while (send_seq == KSC_SEQ_W'(number)) begin
      @(posedge clk);
      guard++;
      if (guard > 1000) begin
        tb_check(1'b0, $sformatf("segment %0d never started", number));
        return;
      end
    end
  endtask

  // The transmitter's STATUS payload: DROP notices, NAKs ignored and
  // retransmissions sent
  task automatic next_status(output logic [KSC_WORD_W-1:0] status);
    int unsigned start;
    int unsigned guard;
    start = taken.size();
    guard = 0;
    forever begin
      @(posedge clk);
      for (int i = start; i < taken.size(); i++) begin
        if (taken[i].kind == SEG_CONTROL && taken[i].coding == 3'(CONTROL_STATUS)) begin
          status = taken_control[i];
          return;
        end
      end
      start = taken.size();
      guard++;
      if (guard > 2 * KSC_STATUS_INTERVAL) begin
        tb_check(1'b0, "no STATUS segment");
        status = '0;
        return;
      end
    end
  endtask

  initial begin
    int unsigned first;
    int unsigned second;
    logic [KSC_TX_TIME_W-1:0] strobe;
    logic [KSC_WORD_W-1:0] status;

    nak_valid = 1'b0;
    nak_seq   = '0;
    built_seq = '0;
    write_ptr = '0;
    job_ready = 1'b1;
    lanes_run = 1'b1;
    foreach (index_store[i]) index_store[i] = '0;
    u_clock.release_reset(5);
    repeat (5) @(posedge clk);

    // A NAK retransmission that waits behind a stalled emitter until its
    // deadline passes is dropped
    build_segment(40, first);
    strobe = now;
    wait_started(first);
    repeat (20) @(posedge clk);
    @(negedge clk);
    job_ready = 1'b0;
    lanes_run = 1'b0;
    send_nak(first);
    repeat (4) @(posedge clk);
    tb_check(
        job_valid && job_header.replay && job_header.seq == KSC_SEQ_W'(first), $sformatf(
        "the NAK of %0d booked no retransmission: valid %b header %p", first, job_valid, job_header
        ));
    repeat (Deadline + SweepBound) @(posedge clk);
    tb_check(seen_withdraw, "the retransmission still waits after its deadline and a full sweep");
    if (seen_withdraw) begin
      tb_check(KSC_TX_TIME_W'(withdrawn_at - strobe) >= Deadline, $sformatf(
               "retransmission dropped %0d cycles after the deadline reference, before the deadline",
               KSC_TX_TIME_W'(withdrawn_at - strobe)
               ));
    end
    @(negedge clk);
    job_ready = 1'b1;
    lanes_run = 1'b1;
    repeat (200) @(posedge clk);
    tb_check(!replay_taken(first), $sformatf(
             "segment %0d was retransmitted after its deadline", first));
    next_status(status);
    tb_check(status[63:48] == 16'd0, $sformatf(
             "STATUS counts %0d retransmissions, expected 0", status[63:48]));
    tb_check(status[31:16] == 16'd0, $sformatf(
             "STATUS counts %0d DROP notices, expected 0", status[31:16]));
    $display(
        "withdrawn: retransmission of %0d dropped %0d cycles after its deadline reference, STATUS %h",
        first, KSC_TX_TIME_W'(withdrawn_at - strobe), status);

    // The same NAK with the emitter running is answered
    build_segment(40, second);
    wait_started(second);
    repeat (20) @(posedge clk);
    send_nak(second);
    repeat (100) @(posedge clk);
    tb_check(replay_taken(second), $sformatf("the NAK of %0d was not answered", second));
    next_status(status);
    tb_check(status[63:48] == 16'd1, $sformatf(
             "STATUS counts %0d retransmissions, expected 1", status[63:48]));

    tb_finish();
  end

  initial begin
    #5ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
