// Return-lane transmitter against a byte-level deframer, and the lane aligner on the same stream
module tb_rxlink_return;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Blocks = 40;
  localparam int unsigned BitOffset = 5;
  // Report requests that may wait for the return lane (replay protocol, "Key rounds")
  localparam int unsigned ReportDepth = 16;

  logic clk;
  logic rst_n;
  int unsigned error_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic nak_valid;
  logic nak_ready;
  logic [6:0] nak_seq;
  logic nak_report;
  logic report_valid;
  logic [6:0] report_seq;
  logic report_drop;
  logic fwd_valid;
  logic fwd_ready;
  logic [7:0] fwd_tag;
  logic [7:0] fwd_addr;
  logic [31:0] fwd_data;
  logic [1:0] lane_up;
  logic [1:0] lane_allow;
  logic [1:0] mask_seen;
  logic [7:0] ret_data;

  ksc_rx_return_tx u_return (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .nak_valid_i   (nak_valid),
      .nak_ready_o   (nak_ready),
      .nak_seq_i     (nak_seq),
      .nak_report_i  (nak_report),
      .report_valid_i(report_valid),
      .report_seq_i  (report_seq),
      .report_drop_o (report_drop),
      .fwd_valid_i   (fwd_valid),
      .fwd_ready_o   (fwd_ready),
      .fwd_tag_i     (fwd_tag),
      .fwd_addr_i    (fwd_addr),
      .fwd_data_i    (fwd_data),
      .lane_up_i     (lane_up),
      .lane_allow_i  (lane_allow),
      .mask_seen_i   (mask_seen),
      .ret_tx_data_o (ret_data)
  );

  // The aligner sees the stream shifted by a few bits
  logic [7:0] previous;
  logic [7:0] shifted;
  logic align_valid;
  logic [7:0] align_data;
  logic align_block_start;
  ksc_marker_t align_marker;
  logic align_good;
  logic align_locked;
  logic align_lock_next;
  logic [7:0] align_position;

  always @(posedge clk) previous <= ret_data;
  assign shifted = 8'({ret_data, previous} >> BitOffset);

  ksc_lane_align u_align (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .data_i          (shifted),
      .phy_valid_i     (1'b1),
      .bad_markers_i   (4'd3),
      .good_markers_i  (4'd2),
      .invalid_cycles_i(8'd64),
      .valid_o         (align_valid),
      .data_o          (align_data),
      .block_start_o   (align_block_start),
      .marker_o        (align_marker),
      .marker_good_o   (align_good),
      .locked_o        (align_locked),
      .lock_next_o     (align_lock_next),
      .position_o      (align_position)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic [6:0] sent_nak[$];
  logic [6:0] sent_report[$];
  logic [47:0] sent_write[$];
  int unsigned lane_phase;
  bit reports;
  int unsigned burst_left;

  initial begin
    tb_seed_process(1);
    forever @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nak_valid <= 1'b0;
        nak_seq <= '0;
        nak_report <= 1'b0;
        report_valid <= 1'b0;
        report_seq <= '0;
        burst_left = 0;
        fwd_valid <= 1'b0;
        fwd_tag   <= '0;
        fwd_addr  <= '0;
        fwd_data  <= '0;
      end else begin
        if (nak_valid && nak_ready && !nak_report) sent_nak.push_back(nak_seq);
        if (nak_valid && nak_ready && nak_report) sent_report.push_back(nak_seq);
        if (fwd_valid && fwd_ready) sent_write.push_back({fwd_tag, fwd_addr, fwd_data});
        if (!nak_valid || nak_ready) begin
          nak_valid  <= ($urandom_range(0, 99) < 4);
          nak_seq    <= 7'($urandom);
          nak_report <= reports && ($urandom_range(0, 99) < 30);
        end

        // Reconstruction's requests: single pulses and bursts long enough to fill the queue
        if (reports && block >= 1 && burst_left == 0) begin
          if ($urandom_range(0, 999) < 8) burst_left = $urandom_range(26, 1);
          else if ($urandom_range(0, 999) < 5) burst_left = 1;
        end
        report_valid <= (burst_left != 0);
        report_seq   <= 7'($urandom);
        if (burst_left != 0) burst_left--;
        if (!fwd_valid || fwd_ready) begin
          fwd_valid <= ($urandom_range(0, 99) < 2);
          fwd_tag   <= 8'($urandom);
          fwd_addr  <= 8'($urandom);
          fwd_data  <= $urandom;
        end
        if (fwd_valid && fwd_ready && nak_valid) begin
          $error("WRITE taken while a NAK waits");
          error_count++;
        end
      end
    end
  end

  // Lane state changes only at block starts, in phases of several blocks
  always_comb begin
    unique case (lane_phase % 5)
      0: {lane_up, lane_allow, mask_seen} = {2'b11, 2'b11, 2'b11};
      1: {lane_up, lane_allow, mask_seen} = {2'b01, 2'b11, 2'b11};
      2: {lane_up, lane_allow, mask_seen} = {2'b11, 2'b10, 2'b01};
      3: {lane_up, lane_allow, mask_seen} = {2'b00, 2'b11, 2'b11};
      default: {lane_up, lane_allow, mask_seen} = {2'b11, 2'b11, 2'b01};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Deframer
  // ---------------------------------------------------------------------------

  int unsigned position;
  int unsigned block;
  byte unsigned marker[$];
  byte unsigned message[$];
  int unsigned message_length;
  int unsigned lane_messages;
  logic [1:0] lane_mask_sent;
  int unsigned naks_seen;
  int unsigned writes_seen;
  byte unsigned logical[$];

  // Report queue model
  logic [6:0] queued_report[$];
  int unsigned reports_accepted;
  int unsigned reports_popped;
  int unsigned drops_expected;
  int unsigned drops_seen;
  int unsigned checker_reports_seen;
  int unsigned queue_reports_seen;
  bit message_from_checker;
  bit last_checker_nak;
  bit last_checker_report_taken;
  bit last_report_waiting;

  function automatic int unsigned length_of(input byte unsigned kind);
    if (kind == MSG_NAK) return KSC_NAK_BYTES;
    if (kind == MSG_NAK_REPORT) return KSC_NAK_BYTES;
    if (kind == MSG_WRITE) return KSC_WRITE_BYTES;
    if (kind == MSG_LANE) return KSC_LANE_MSG_BYTES;
    return 0;
  endfunction

  task automatic end_of_block();
    logic [1:0] wanted;
    bit needed;
    wanted = lane_up & lane_allow;
    needed = (lane_up != 0) && (wanted != 0) && (wanted != mask_seen);
    if (needed && (lane_messages == 0 || lane_mask_sent != wanted)) begin
      $error("block %0d: no LANE message with mask %b", block, wanted);
      error_count++;
    end
    if (!needed && lane_messages != 0) begin
      $error("block %0d: LANE message sent while not needed", block);
      error_count++;
    end
  endtask

  task automatic take_message();
    byte unsigned body[$];
    body = message[0:message.size()-2];
    if (ref_crc8(body) != message[message.size()-1]) begin
      $error("message %p with a bad check", message);
      error_count++;
    end
    if (message[0] == MSG_NAK) begin
      naks_seen++;
      if (sent_nak.size() == 0 || message[1] != 8'(sent_nak[0])) begin
        $error("NAK %0h not expected", message[1]);
        error_count++;
      end
      if (sent_nak.size() != 0) void'(sent_nak.pop_front());
    end else if (message[0] == MSG_NAK_REPORT) begin
      logic [6:0] want;
      if (message_from_checker) begin
        checker_reports_seen++;
        want = (sent_report.size() != 0) ? sent_report.pop_front() : 'x;
      end else begin
        queue_reports_seen++;
        want = (queued_report.size() != 0) ? queued_report.pop_front() : 'x;
      end
      if (message[1] !== 8'(want)) begin
        $error("NAK_REPORT %0h, expected %0h (from the %s)", message[1], want,
               message_from_checker ? "checker" : "queue");
        error_count++;
      end
    end else if (message[0] == MSG_WRITE) begin
      logic [47:0] want;
      writes_seen++;
      want = (sent_write.size() != 0) ? sent_write.pop_front() : '0;
      if ({message[1], message[2], message[6], message[5], message[4], message[3]} != want) begin
        $error("WRITE %p, expected %h", message, want);
        error_count++;
      end
    end else begin
      lane_messages++;
      lane_mask_sent = 2'(message[1]);
    end
  endtask

  // A message on the lane started one cycle before its first byte shows, so
  // the byte seen now tells what started last cycle

  // A message that starts now: NAKs before NAK_REPORTs before WRITEs
  task automatic message_started(input byte unsigned kind);
    if (kind == MSG_NAK_REPORT) begin
      message_from_checker = last_checker_report_taken;
      if (!message_from_checker) reports_popped++;
      if (last_checker_nak) begin
        $error("NAK_REPORT started while a NAK waited");
        error_count++;
      end
    end
    if (kind == MSG_WRITE && last_report_waiting) begin
      $error("WRITE started while a NAK_REPORT waited");
      error_count++;
    end
  endtask

  task automatic model_reports();
    int unsigned waiting;
    bit drop;
    waiting = reports_accepted - reports_popped;
    drop = report_valid && (waiting == ReportDepth);
    if (report_drop !== drop) begin
      $error("report request drop %b, expected %b with %0d waiting", report_drop, drop, waiting);
      error_count++;
    end
    if (drop) drops_expected++;
    if (report_drop) drops_seen++;
    if (report_valid && !drop) begin
      reports_accepted++;
      queued_report.push_back(report_seq);
    end
    last_checker_nak = nak_valid && !nak_report;
    last_checker_report_taken = nak_valid && nak_ready && nak_report;
    last_report_waiting = (waiting != 0) || (nak_valid && nak_report);
  endtask

  // The first sample after reset is still the reset value of the output register
  bit started;

  always @(posedge clk) begin
    if (rst_n && !started) begin
      started = 1'b1;
      model_reports();
    end else if (rst_n) begin
      byte unsigned value;
      value = ret_data;
      if (position < 4) begin
        marker.push_back(value);
        if (position == 3) begin
          logic [9:0] pointer;
          logic [9:0] want;
          byte unsigned head[$];
          head = marker[0:2];
          pointer = {marker[1][1:0], marker[2]};
          want = (message.size() == 0) ? 10'd0 : 10'(message_length - message.size());
          if (marker[0] != 8'hF6 || ref_crc8(
                  head
              ) != marker[3] || marker[1][6:0] != {2'b01, 1'b0, 2'b00, pointer[9:8]} ||
                  marker[1][7] != (block < KSC_RESTART_BLOCKS) || pointer != want) begin
            $error("block %0d: marker %p, pointer expected %0d", block, marker, want);
            error_count++;
          end
          marker.delete();
        end
      end else begin
        logical.push_back(value);
        if (message.size() == 0) begin
          if (value != 8'hFF) begin
            if (length_of(value) == 0) begin
              $error("unknown message type %0h", value);
              error_count++;
            end else begin
              message.push_back(value);
              message_length = length_of(value);
              message_started(value);
            end
          end
        end else begin
          message.push_back(value);
          if (message.size() == message_length) begin
            take_message();
            message.delete();
          end
        end
      end
      model_reports();
      if (position == 255) begin
        end_of_block();
        lane_messages = 0;
        block++;
        lane_phase = block / 3;
      end
      position = (position + 1) % 256;
    end
  end

  // Aligned bytes of the locked aligner must be the logical bytes, in order
  int unsigned aligned_checked;
  int aligned_start;
  byte unsigned aligned[$];

  always @(posedge clk) begin
    if (rst_n && align_valid) aligned.push_back(align_data);
    if (rst_n && align_block_start && !align_good) begin
      $error("aligner reports a bad marker on a clean stream");
      error_count++;
    end
  end

  // The aligner starts with the first block after it locked. Its first bytes
  // can all be idle, which also match earlier idle runs of the logical stream,
  // so we take the start that matches the longest run of aligned bytes.
  task automatic check_aligned();
    int unsigned best;
    aligned_start = -1;
    best = 0;
    for (int i = 0; i < logical.size() && best < aligned.size(); i++) begin
      int unsigned run;
      run = 0;
      while (run < aligned.size() && i + run < logical.size() &&
             logical[i+run] == aligned[run]) begin
        run++;
      end
      if (run > best) begin
        best = run;
        aligned_start = i;
      end
    end
    if (aligned_start < 0 || aligned.size() < 1000 || logical.size() - aligned_start < 1000) begin
      $error("aligned stream not found (%0d bytes)", aligned.size());
      error_count++;
      return;
    end
    foreach (aligned[k]) begin
      if (aligned_start + k >= logical.size()) break;
      if (aligned[k] != logical[aligned_start+k]) begin
        $error("aligned byte %0d: %h, expected %h", k, aligned[k], logical[aligned_start+k]);
        error_count++;
        break;
      end
      aligned_checked++;
    end
  endtask

  initial begin
    error_count = 0;
    reports = $test$plusargs("reports");
    position = 0;
    block = 0;
    lane_phase = 0;
    rst_n = 1'b0;
    #23 rst_n = 1'b1;
    wait (block == Blocks);
    check_aligned();
    $display("%0d NAKs, %0d WRITEs, %0d aligned bytes checked from logical byte %0d, %0d errors",
             naks_seen, writes_seen, aligned_checked, aligned_start, error_count);
    if (naks_seen < 100 || writes_seen < 50) begin
      $error("too few messages");
      error_count++;
    end
    $display("%0d NAK_REPORTs from the checker, %0d from the queue, %0d requests dropped",
             checker_reports_seen, queue_reports_seen, drops_seen);
    if (reports && (checker_reports_seen < 20 || queue_reports_seen < 50 || drops_seen < 5)) begin
      $error("too few NAK_REPORTs or drops");
      error_count++;
    end
    if (!reports && (checker_reports_seen != 0 || queue_reports_seen != 0 || drops_seen != 0)) begin
      $error("NAK_REPORTs without report requests");
      error_count++;
    end
    if (drops_seen != drops_expected) begin
      $error("%0d requests dropped, expected %0d", drops_seen, drops_expected);
      error_count++;
    end
    if (error_count == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
